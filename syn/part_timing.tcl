# Timing of one synthesized part and its boundary netlist
# Run with OpenROAD: NTV_TOOL=openroad syn/sta.sh syn/part_timing.tcl <log>
set part $::env(NTV_PART)
set netlist $::env(NTV_NETLIST)
set out $::env(NTV_OUT)
set period 3125.0
set port_max [expr { $period * 0.30 }]

# Read the cell views, both corners and the netlist
foreach lef $::env(NTV_LEFS) {
  read_lef $lef
}
source [file dirname [info script]]/corners.tcl
puts "model: $part reading $netlist"
read_verilog $netlist
link_design $part
read_sdc $::env(NTV_SDC)

# Give the reset its buffer tree before the report, because synthesis leaves one net from the port
# to every control flop
puts "model: $part reset tree [clock format [clock seconds] -format %T]"
source [file dirname [info script]]/reset_tree.tcl
set_dont_use $::env(NTV_DONT_USE)
set chain [ntv_reset_tree BUFx2_ASAP7_75t_R]
set buffers [rsz::repair_design_buffer_count]

# Count combinational cells between the launch and the capture of a path
proc logic_depth { path } {
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] eq "output" } {
      incr depth
    }
  }
  if { ![get_property [get_property $path startpoint] is_port] } {
    incr depth -1
  }
  return $depth
}

proc worst_path { args } {
  set paths [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1]
  if { [llength $paths] == 0 } {
    return {}
  }
  return [lindex $paths 0]
}

proc path_fields { path } {
  if { $path eq {} } {
    return "untimed"
  }
  return [format "%.1f %d %s %s" [get_property $path slack] [logic_depth $path] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Count cells, flops, macros and area
puts "model: $part counting cells"
set cells 0
set area 0.0
set macros {}
foreach inst [get_cells -hierarchical *] {
  if { [get_property $inst is_hierarchical] } {
    continue
  }
  set cell [get_property $inst liberty_cell]
  set name [get_name $cell]
  if { [string match fake* $name] } {
    lappend macros $name
  } else {
    incr cells
  }
  set area [expr { $area + [get_property $cell area] }]
}
set flops [llength [all_registers -cells -edge_triggered]]

# Write the summary lines
puts "model: $part timing [clock format [clock seconds] -format %T]"
set rpt [open $out/ntv_part.rpt w]
puts $rpt "design $part"
puts $rpt "netlist $netlist"
puts $rpt "cells $cells"
puts $rpt "flops $flops"
puts $rpt "macros [llength $macros] [lsort -unique $macros]"
puts $rpt "area_um2 [format %.1f $area]"
puts $rpt "reset_tree removed $chain added $buffers"
puts $rpt "reg_path [path_fields [worst_path -path_delay max -scenes WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]]"
puts $rpt "all_path [path_fields [worst_path -path_delay max -scenes WC]]"
puts $rpt "hold_path [path_fields [worst_path -path_delay min -scenes BC]]"

# Write the worst paths from the reset at both corners, and stop if it reaches a check untimed
set reset [get_ports rst_n]
set reset_ends [llength [get_fanout -from $reset -endpoints_only -flat]]
puts $rpt "reset_endpoints $reset_ends"
set untimed 0
foreach corner { WC BC } {
  foreach { check delay } { setup max hold min } {
    set path [worst_path -path_delay $delay -scenes $corner -from $reset]
    puts $rpt "reset_${check}_$corner [path_fields $path]"
    if { $path eq {} } {
      incr untimed
    }
  }
}
if { $reset_ends > 0 && $untimed > 0 } {
  close $rpt
  puts "Error: rst_n reaches $reset_ends endpoints but $untimed of its reports found no path"
  exit 1
}

# Measure the sync pulse copies and the other one-bit sync ports
foreach port [get_ports -quiet {sync.*_pulse sync.*_ready sync.flush sync.pic_start}] {
  set name [get_full_name $port]
  if { [get_property $port direction] eq "input" } {
    set loads 0
    foreach pin [get_fanout -from $port -flat -pin_levels 1] {
      if { [get_full_name $pin] ne $name } {
        incr loads
      }
    }
    set ends [llength [get_fanout -from $port -endpoints_only -flat]]
    puts $rpt "port $name input loads $loads endpoints $ends [path_fields \
      [worst_path -path_delay max -scenes WC -from $port]]"
  } else {
    puts $rpt "port $name output [path_fields [worst_path -path_delay max -scenes WC -to $port]]"
  }
}
close $rpt

# Append the worst paths
set rpt $out/ntv_part.rpt
report_checks -path_delay max -scenes WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -digits 1 >> $rpt
report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 -digits 1 >> $rpt
report_checks -path_delay min -scenes BC -digits 1 >> $rpt
report_checks -path_delay max -scenes WC -from [get_ports rst_n] -digits 1 >> $rpt
report_checks -path_delay min -scenes BC -from [get_ports rst_n] -digits 1 >> $rpt

# The model below has one scalar figure per port bit and corner, taken from whole-part searches.
# OpenSTA write_timing_model searches once per input bit over every endpoint, and had not
# finished the slow corner of ntv_mbsyn (123,036 cells) after 5 minutes.
puts "model: $part port figures [clock format [clock seconds] -format %T]"
set starts {}
set start_names [dict create]
foreach port [all_inputs] {
  if { [get_full_name $port] ne "clk" } {
    lappend starts $port
    dict set start_names [get_full_name $port] 1
  }
}
set in_max [expr { $period * 0.30 }]
set in_min [expr { $period * 0.05 }]
set out_max $in_max
set out_min $in_min

# Take the worst feedthrough into every output, at WC for setup and at BC for hold
set through [dict create]
foreach { delay scene } { max WC min BC } {
  foreach path [find_timing_paths -path_delay $delay -scenes $scene -from $starts -to [all_outputs] \
    -group_path_count 1000000 -endpoint_path_count 1] {
    set end [get_full_name [get_property $path endpoint]]
    set last [lindex [get_property $path points] end]
    set arrival [expr { [get_property $last arrival] - ($delay eq "max" ? $in_max : $in_min) }]
    dict set through $end $delay [format %.1f $arrival]
  }
}

puts "model: $part feedthroughs found [clock format [clock seconds] -format %T]"

# Cut the feedthroughs, so that the input slacks end at registers and the output slacks start there
set_false_path -from $starts -to [all_outputs]

proc slack_of { pin kind } {
  set value [get_property $pin $kind]
  if { ![string is double -strict $value] || $value > 1e20 || $value < -1e20 } {
    return {}
  }
  return $value
}

# Write one line per bit: setup and hold margins of an input, the clock to output times of an
# output and its worst feedthrough with the inputs it comes from
proc figure { value } {
  if { $value eq {} } {
    return -
  }
  return [format %.1f $value]
}

set handle [open $out/ports.txt w]
foreach port [get_ports *] {
  set name [get_full_name $port]
  if { $name eq "clk" } {
    continue
  }
  set setup [slack_of $port slack_max]
  set hold [slack_of $port slack_min]
  if { [get_property $port direction] eq "input" } {
    set setup_margin [expr { $setup eq {} ? {} : $period - $in_max - $setup }]
    set hold_margin [expr { $hold eq {} ? {} : $in_min - $hold }]

    # An input that reaches no check reads as a margin of exactly one period
    if { $setup_margin ne {} && abs($setup_margin - $period) < 0.05 } {
      set setup_margin {}
      set hold_margin {}
    }
    puts $handle "input $name [figure $setup_margin] [figure $hold_margin]"
    continue
  }
  set late [expr { $setup eq {} ? {} : $period - $out_max - $setup }]
  set early [expr { $hold eq {} ? {} : $hold - $out_min }]
  set feed "- - -"
  if { [dict exists $through $name max] } {
    set sources {}
    foreach start [get_fanin -to $port -startpoints_only -flat] {
      set start_name [get_full_name $start]
      if { [dict exists $start_names $start_name] } {
        lappend sources $start_name
      }
    }
    set early_feed -
    if { [dict exists $through $name min] } {
      set early_feed [dict get $through $name min]
    }
    set feed "[dict get $through $name max] $early_feed [join $sources ,]"
  }
  puts $handle "output $name [figure $late] [figure $early] $feed"
}
close $handle
puts "model: $part done [clock format [clock seconds] -format %T]"

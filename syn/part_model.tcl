# Timing of one synthesized part and its timing models
# Run with OpenSTA: sta -no_init -exit syn/part_model.tcl
set part $::env(NTV_PART)
set netlist $::env(NTV_NETLIST)
set out $::env(NTV_OUT)
set period 3125.0
set port_max [expr { $period * 0.30 }]

# Read both corners and the netlist
source [file dirname [info script]]/corners.tcl
puts "model: $part reading $netlist"
read_verilog $netlist
link_design $part
read_sdc $::env(NTV_SDC)

# Write the models before the reset input is cut, so that the top sees every arc
puts "model: $part writing the slow and fast corner models"
write_timing_model -scene WC -library_name ${part}_WC -cell_name $part $out/${part}_WC.lib
write_timing_model -scene BC -library_name ${part}_BC -cell_name $part $out/${part}_BC.lib

# Drop the reset input because its net is unbuffered before placement
set_false_path -from [get_ports rst_n]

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
  set cell [get_property $inst liberty_cell]
  if { $cell eq {} } {
    continue
  }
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
puts "model: $part timing"
set rpt [open $out/ntv_part.rpt w]
puts $rpt "design $part"
puts $rpt "netlist $netlist"
puts $rpt "cells $cells"
puts $rpt "flops $flops"
puts $rpt "macros [llength $macros] [lsort -unique $macros]"
puts $rpt "area_um2 [format %.1f $area]"
puts $rpt "reg_path [path_fields [worst_path -path_delay max -scenes WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]]"
puts $rpt "all_path [path_fields [worst_path -path_delay max -scenes WC]]"
puts $rpt "hold_path [path_fields [worst_path -path_delay min -scenes BC]]"

# Measure the sync pulse copies and the other sync ports
foreach port [get_ports -quiet {sync.*}] {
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
puts "model: $part done"

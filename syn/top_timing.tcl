# Timing of ntv_top with every unit as its timing model
# Run with OpenSTA: sta -no_init -exit syn/top_timing.tcl
set netlist $::env(NTV_NETLIST)
set out $::env(NTV_OUT)
set models $::env(NTV_MODELS)
set count $::env(NTV_PATH_COUNT)

# Read both corners, the model of every unit and the top wiring
source [file dirname [info script]]/corners.tcl
foreach model $models {
  puts "top: reading [file tail $model]"
  read_liberty -corner WC ${model}_WC.lib
  read_liberty -corner BC ${model}_BC.lib
}
read_verilog $netlist
link_design ntv_top
read_sdc $::env(NTV_SDC)

# Name the unit of a pin by its instance, or port for a top-level port
proc unit_of { pin } {
  set name [get_full_name $pin]
  if { [regexp {^(u_[A-Za-z0-9]+)/} $name -> unit] } {
    return $unit
  }
  if { [get_property $pin is_port] } {
    return port
  }
  return top
}

# Count the top-level cells between the unit pins of a path
proc top_depth { path } {
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] || [get_property $pin direction] ne "output" } {
      continue
    }
    if { [unit_of $pin] eq "top" } {
      incr depth
    }
  }
  return $depth
}

# List the units a path passes through, so that a feedthrough shows
proc path_units { path } {
  set units {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_property $point pin]]
    if { [lindex $units end] ne $unit && $unit ne "top" } {
      lappend units $unit
    }
  }
  return [join $units >]
}

proc path_line { kind path } {
  return [format "%s %.1f %s %s %s %d %s" $kind [get_property $path slack] \
    [unit_of [get_property $path startpoint]] [unit_of [get_property $path endpoint]] \
    [path_units $path] [top_depth $path] "[get_full_name [get_property $path startpoint]]\
    [get_full_name [get_property $path endpoint]]"]
}

# Write the headline figures
puts "top: timing"
set rpt [open $out/ntv_top.rpt w]
puts $rpt "design ntv_top"
puts $rpt "netlist $netlist"
puts $rpt "cells [sta::network_leaf_instance_count]"

# Write one line per endpoint, worst first, for setup at WC and hold at BC. A path list is
# used up before the next search, because every search frees the paths of the one before.
set paths [find_timing_paths -path_delay max -scenes WC -group_path_count $count \
  -endpoint_path_count 1 -sort_by_slack]
puts $rpt "setup_paths [llength $paths]"
foreach path $paths {
  puts $rpt [path_line setup $path]
}
set paths [find_timing_paths -path_delay min -scenes BC -group_path_count $count \
  -endpoint_path_count 1 -sort_by_slack]
puts $rpt "hold_paths [llength $paths]"
foreach path $paths {
  puts $rpt [path_line hold $path]
}

# Write the worst paths from the reset at both corners. At the top the reset net only joins the
# reset pins of the units, whose models carry the buffer trees inside them.
set reset [get_ports rst_n]
set reset_loads 0
foreach pin [get_fanout -from $reset -flat -pin_levels 1] {
  if { [get_full_name $pin] ne "rst_n" } {
    incr reset_loads
  }
}
puts $rpt "reset_loads $reset_loads"
set untimed 0
foreach corner { WC BC } {
  foreach { check delay } { setup max hold min } {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -from $reset -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts $rpt "reset_${check}_$corner untimed"
      incr untimed
      continue
    }
    puts $rpt [path_line reset_${check}_$corner [lindex $paths 0]]
  }
}
if { $reset_loads > 0 && $untimed > 0 } {
  close $rpt
  puts "Error: rst_n has $reset_loads loads but $untimed of its reports found no path"
  exit 1
}

# Trace every sync pulse copy from the unit that drives it to the unit pins that take it
foreach pin [get_pins -quiet -hierarchical {*/sync.*_pulse}] {
  if { [get_property $pin direction] ne "output" } {
    continue
  }
  set loads {}
  foreach end [get_fanout -from $pin -endpoints_only -flat] {
    lappend loads [get_full_name $end]
  }
  set slack untimed
  set paths [find_timing_paths -path_delay max -scenes WC -through $pin -group_path_count 1]
  if { [llength $paths] > 0 } {
    set slack [format %.1f [get_property [lindex $paths 0] slack]]
  }
  set hold_slack untimed
  set paths [find_timing_paths -path_delay min -scenes BC -through $pin -group_path_count 1]
  if { [llength $paths] > 0 } {
    set hold_slack [format %.1f [get_property [lindex $paths 0] slack]]
  }
  puts $rpt "pulse [get_full_name $pin] slack $slack hold $hold_slack loads [join [lsort $loads] ,]"
}
close $rpt

# Append the worst paths in full
report_checks -path_delay max -scenes WC -group_path_count 3 -endpoint_path_count 1 -digits 1 \
  >> $out/ntv_top.rpt
report_checks -path_delay min -scenes BC -group_path_count 3 -endpoint_path_count 1 -digits 1 \
  >> $out/ntv_top.rpt
puts "top: done"

# Figures per unit of the floorplan database
source $::env(SCRIPTS_DIR)/load.tcl
set stage 2_floorplan
if { [info exists ::env(NTV_TIMING_STAGE)] } {
  set stage $::env(NTV_TIMING_STAGE)
}
load_design $stage.odb $stage.sdc

# Drop the reset input because its net is unbuffered before placement
set_false_path -from [get_ports rst_n]

# Name the unit of an instance or pin by its first hierarchy level
proc unit_of { name } {
  if { [regexp {^(u_[A-Za-z0-9]+)[/.]} $name -> unit] } {
    return $unit
  }
  return top
}

proc unit_of_pin { pin } {
  if { [string match *Port $pin] || [get_property $pin is_port] } {
    return port
  }
  return [unit_of [get_full_name [get_cells -of_objects $pin]]]
}

# Count combinational cells between the launch and the capture of a path
proc logic_depth { path_end } {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] eq "output" } {
      incr depth
    }
  }
  set start [get_property $path_end startpoint]
  if { ![get_property $start is_port] } {
    incr depth -1
  }
  return $depth
}

proc path_line { path_end } {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  return [format "%s %s %.1f %d %s %s" [unit_of_pin $start] [unit_of_pin $end] \
    [get_property $path_end slack] [logic_depth $path_end] [get_full_name $start] \
    [get_full_name $end]]
}

set block [ord::get_db_block]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set units {}

# Count cells, area and macros per unit
puts "units: counting instances"
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set unit [unit_of [$inst getName]]
  if { ![dict exists $units $unit] } {
    dict set units $unit [dict create cells 0 area 0.0 macros 0 endpoints 0 wns {} end {}]
  }
  set inst_area [expr { [$master getWidth] * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    dict with units $unit {
      incr macros
      set area [expr { $area + $inst_area }]
    }
  } elseif { [string match CORE* [$master getType]] && [$master getType] ne "CORE_WELLTAP" } {
    dict with units $unit {
      incr cells
      set area [expr { $area + $inst_area }]
    }
  }
}

# Collect every setup endpoint inside the units: register data pins and macro inputs
puts "units: collecting endpoints"
set endpoints [all_registers -data_pins]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    foreach pin [get_pins -of_objects [get_cells [$inst getName]] -filter "direction == input"] {
      lappend endpoints $pin
    }
  }
}

# Keep the worst setup slack per unit
puts "units: timing [llength $endpoints] endpoints"
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if { $slack eq "" || [string match *INF* $slack] || abs($slack) > 1e20 } {
    continue
  }
  set unit [unit_of_pin $pin]
  if { ![dict exists $units $unit] } {
    dict set units $unit [dict create cells 0 area 0.0 macros 0 endpoints 0 wns {} end {}]
  }
  dict with units $unit {
    incr endpoints
    if { $wns eq "" || $slack < $wns } {
      set wns $slack
      set end $pin
    }
  }
}

# Add the output ports as one more group
set path_end [lindex [find_timing_paths -to [all_outputs] -path_delay max -group_path_count 1] 0]
dict set units port [dict create cells 0 area 0.0 macros 0 \
  endpoints [llength [all_outputs]] wns [get_property $path_end slack] \
  end [get_property $path_end endpoint]]

# Write the unit table with the start of each worst path
set rpt [open $::env(REPORTS_DIR)/ntv_units.rpt w]
puts $rpt "design $::env(DESIGN_NAME)"
puts $rpt "stage $stage"
puts $rpt [format "%-8s %9s %11s %6s %9s %9s %-8s %5s  %s" unit cells area_um2 macros \
  endpoints wns_ps from depth "worst path"]
foreach unit [lsort [dict keys $units]] {
  dict with units $unit {
    if { $end eq "" } {
      puts $rpt [format "%-8s %9d %11.1f %6d %9d %9s %-8s %5s" $unit $cells $area $macros 0 - - -]
      continue
    }
    set path_end [lindex [find_timing_paths -to $end -path_delay max -group_path_count 1] 0]
    set start [get_property $path_end startpoint]
    puts $rpt [format "%-8s %9d %11.1f %6d %9d %9.1f %-8s %5d  %s -> %s" $unit $cells $area \
      $macros $endpoints $wns [unit_of_pin $start] [logic_depth $path_end] \
      [get_full_name $start] [get_full_name $end]]
  }
}

# Trace the sync pulse and the other broadcast nets of the back end
puts "units: tracing the shared nets"
puts $rpt ""
puts $rpt [format "%-14s %-8s %-8s %9s %9s %5s  %s" nets from to registers slack_ps depth \
  "worst path"]
set patterns {}
if { [info exists ::env(NTV_TRACE_NETS)] } {
  set patterns $::env(NTV_TRACE_NETS)
}
foreach pattern $patterns {
  set nets [get_nets -quiet $pattern]
  set reached {}
  set sources {}
  foreach net $nets {
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      dict set sources [unit_of_pin $driver] 1
      foreach pin [get_fanout -from $driver -endpoints_only -flat] {
        dict set reached [unit_of_pin $pin] [get_full_name $pin] $pin
      }
    }
  }
  if { [llength $nets] == 0 } {
    puts $rpt [format "%-14s no net found" $pattern]
    continue
  }
  set from [join [lsort [dict keys $sources]] ,]
  foreach unit [lsort [dict keys $reached]] {
    set ends [dict values [dict get $reached $unit]]
    set paths [find_timing_paths -through $nets -to $ends -path_delay max -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts $rpt [format "%-14s %-8s %-8s %9d %9s" $pattern $from $unit [llength $ends] untimed]
      continue
    }
    set path_end [lindex $paths 0]
    puts $rpt [format "%-14s %-8s %-8s %9d %9.1f %5d  %s -> %s" $pattern $from $unit \
      [llength $ends] [get_property $path_end slack] [logic_depth $path_end] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

# List the failing paths, one per endpoint, worst first
puts $rpt ""
puts $rpt "failing paths: start_unit end_unit slack_ps depth start end"
foreach path_end [find_timing_paths -path_delay max -group_path_count 200 \
  -endpoint_path_count 1 -slack_max 0] {
  puts $rpt "fail [path_line $path_end]"
}

# List the worst paths that start in one unit and end in another
puts $rpt ""
puts $rpt "crossing paths: start_unit end_unit slack_ps depth start end"
set seen {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 2000 \
  -endpoint_path_count 1] {
  set start [unit_of_pin [get_property $path_end startpoint]]
  set end [unit_of_pin [get_property $path_end endpoint]]
  if { $start eq $end || [dict exists $seen $start,$end] } {
    continue
  }
  dict set seen $start,$end 1
  puts $rpt "cross [path_line $path_end]"
}
close $rpt
puts "units: written $::env(REPORTS_DIR)/ntv_units.rpt"

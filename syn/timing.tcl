# Floorplan-stage timing at both corners
source $::env(SCRIPTS_DIR)/load.tcl
set stage 2_floorplan
if { [info exists ::env(NTV_TIMING_STAGE)] } {
  set stage $::env(NTV_TIMING_STAGE)
}

# Read a synthesized netlist directly when the stage is synthesis itself
if { $stage eq "1_2_yosys" } {
  load_design $stage.v $stage.sdc
} else {
  load_design $stage.odb $stage.sdc
}

# Give the reset its buffer tree before the report, because synthesis leaves one net from the port
# to every control flop
source [file dirname [info script]]/reset_tree.tcl
set_dont_use $::env(DONT_USE_CELLS)
set chain [ntv_reset_tree BUFx2_ASAP7_75t_R]
set buffers [rsz::repair_design_buffer_count]

# Count standard cells and macros
set cells 0
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [$master isBlock] } {
    lappend macros [$master getName]
  } elseif { [string match CORE* $type] && $type ne "CORE_WELLTAP" } {
    incr cells
  }
}

# Write the summary lines
set rpt $::env(REPORTS_DIR)/ntv_timing.rpt
set out [open $rpt w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "stage $stage"
puts $out "cells $cells"
puts $out "macros [llength $macros] [lsort -unique $macros]"
puts $out "area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"
puts $out "reset_tree removed $chain added $buffers"
puts $out "setup_wns_ps [format %.1f [worst_slack -max]]"
puts $out "setup_tns_ps [format %.1f [total_negative_slack -max]]"
puts $out "hold_wns_ps [format %.1f [worst_slack -min]]"

# Write the worst path of all and the worst from the reset, per corner and check
proc path_line { path } {
  if { $path eq {} } {
    return untimed
  }
  return [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
set reset_ends [llength [get_fanout -from [get_ports rst_n] -endpoints_only -flat]]
puts $out "reset_endpoints $reset_ends"
set untimed 0
foreach corner { WC BC } {
  foreach { check delay } { setup max hold min } {
    set all [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
    puts $out "${check}_${corner} [path_line [lindex $all 0]]"
    set reset [find_timing_paths -path_delay $delay -scenes $corner -from [get_ports rst_n] \
      -group_path_count 1]
    puts $out "reset_${check}_${corner} [path_line [lindex $reset 0]]"
    if { [llength $reset] == 0 } {
      incr untimed
    }
  }
}

# Measure the sync handshake ports so that the top-level budget can be added up
set period 3125.0
set port_max [expr {$period * 0.30}]
foreach port [get_ports -quiet {sync.*_pulse sync.*_ready sync.flush}] {
  set name [get_full_name $port]
  if { [get_property $port direction] eq "input" } {
    set ends [get_fanout -from $port -endpoints_only -flat]
    set paths [find_timing_paths -from $port -path_delay max -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts $out "port $name input endpoints [llength $ends] untimed"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    set logic [expr {$period - $port_max - $slack}]
    puts $out [format "port %s input endpoints %d slack_ps %.1f logic_ps %.1f" \
      $name [llength $ends] $slack $logic]
  } else {
    set paths [find_timing_paths -to $port -path_delay max -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts $out "port $name output untimed"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    set start [get_full_name [get_property [lindex $paths 0] startpoint]]
    set arrival [expr {$period - $port_max - $slack}]
    puts $out [format "port %s output slack_ps %.1f arrival_ps %.1f from %s" \
      $name $slack $arrival $start]
  }
}
close $out

# Stop when the reset reaches a check that no path was found for
if { $reset_ends > 0 && $untimed > 0 } {
  puts "Error: rst_n reaches $reset_ends endpoints but $untimed of its reports found no path"
  exit 1
}

# Append the worst paths
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -digits 1 >> $rpt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 1 >> $rpt
report_checks -path_delay min -digits 1 >> $rpt
report_checks -path_delay max -scenes WC -from [get_ports rst_n] -digits 1 >> $rpt
report_checks -path_delay min -scenes BC -from [get_ports rst_n] -digits 1 >> $rpt

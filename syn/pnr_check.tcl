# Layout checks after detailed routing
source $::env(SCRIPTS_DIR)/load.tcl
set rpt $::env(REPORTS_DIR)/ntv_pnr.rpt
file delete -force $rpt
# Take the routed design, or the global route of a unit whose detailed route did not finish, so
# that such a unit still reports its timing
set stage 5_route
if { [info exists ::env(NTV_PNR_STAGE)] } {
  set stage $::env(NTV_PNR_STAGE)
}
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]
set block [ord::get_db_block]

# Count standard cells, macros and the die
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [string match CORE* [$master getType]] && [$master getType] ne "CORE_WELLTAP" } {
    incr cells
  }
}
set die [$block getDieArea]
set dbu [$block getDefUnits]
set die_w [expr {([$die xMax] - [$die xMin]) / double($dbu)}]
set die_h [expr {([$die yMax] - [$die yMin]) / double($dbu)}]

# Find signal nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# Count the violations that the detailed router left
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { $stage ne "5_route" } {
  set drc unrouted
} elseif { [file exists $drc_file] } {
  set in [open $drc_file r]
  set drc [regexp -all -line {^\s*violation type:} [read $in]]
  close $in
} else {
  set drc missing
}

# Extract the routed wires and time both corners, or estimate them from the global route
if { $stage eq "5_route" } {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/ntv_pnr.spef
  write_spef $spef
  read_spef $spef
  set parasitics extracted
} else {
  estimate_parasitics -global_routing
  set parasitics global_route
}

proc worst { delay corner } {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
  if { [llength $paths] == 0 } {
    return untimed
  }
  set path [lindex $paths 0]
  return [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set out [open $rpt w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "stage $stage"
puts $out "parasitics $parasitics"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "die_um %.1f %.1f" $die_w $die_h]
puts $out [format "area_um2 %.1f" [expr {[rsz::design_area] * 1e12}]]
puts $out "routed [expr {[design_is_routed] ? 1 : 0}]"
puts $out "unrouted_nets $unrouted"
puts $out "drc $drc"
foreach corner { WC BC } {
  puts $out "setup_$corner [worst max $corner]"
  puts $out "hold_$corner [worst min $corner]"
}
puts $out "setup_tns_ps [format %.1f [total_negative_slack -max]]"
puts $out "hold_tns_ps [format %.1f [total_negative_slack -min]]"
close $out

# Append the worst paths of each corner and check
foreach corner { WC BC } {
  report_checks -path_delay max -scenes $corner -digits 1 >> $rpt
  report_checks -path_delay min -scenes $corner -digits 1 >> $rpt
}

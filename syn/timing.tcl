# Floorplan-stage timing at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

# Drop the reset input from this report because its net is unbuffered
# before placement; the flow times it again once the tree is built.
set_false_path -from [get_ports rst_n]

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
puts $out "cells $cells"
puts $out "macros [llength $macros] [lsort -unique $macros]"
puts $out "area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"
puts $out "setup_wns_ps [format %.1f [worst_slack -max]]"
puts $out "setup_tns_ps [format %.1f [total_negative_slack -max]]"
puts $out "hold_wns_ps [format %.1f [worst_slack -min]]"
close $out

# Append the worst paths
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -digits 1 >> $rpt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 1 >> $rpt
report_checks -path_delay min -digits 1 >> $rpt

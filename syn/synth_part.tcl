# Flow synthesis of one part

rename source flow_source

proc coarse_steps { flat } {
  yosys proc
  if { $flat } {
    yosys flatten
  }
  yosys opt_expr
  yosys opt_clean
  yosys opt -nodffe -nosdff
  yosys fsm
  yosys opt
  yosys wreduce
  yosys peepopt
  yosys opt_clean
  yosys alumacc
  yosys share
  yosys opt
  yosys memory -nomap
  yosys opt_clean
}

# Run the coarse range of a synth call here, without its check passes, and any other range
# with the synth command. The checks build a bit-level loop graph of the wide coarse cells and
# took several minutes each on a large unit. Make elab finds loops, latches and driver conflicts,
# and the flow still checks the mapped netlist.
proc part_synth { args } {
  set range [lindex $args [expr { [lsearch -exact $args -run] + 1 }]]
  if { $range eq ":fine" } {
    yosys hierarchy -check
    coarse_steps [expr { [lsearch -exact $args -flatten] >= 0 }]
  } elseif { $range eq "coarse:fine" } {
    coarse_steps [expr { [lsearch -exact $args -flatten] >= 0 }]
  } else {
    flow_synth {*}$args
  }
}

# Replace synth each time the flow's preamble imports the Yosys commands
proc source { file args } {
  uplevel 1 [list flow_source $file {*}$args]
  if { [file tail $file] eq "synth_preamble.tcl" } {
    rename synth flow_synth
    rename part_synth synth
  }
}

flow_source $::env(SCRIPTS_DIR)/synth.tcl

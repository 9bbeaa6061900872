# Reset tree before placement

# Rebuild the reset net as the flow's placement and resize steps do, and leave every other net as
# it is. Gain buffering of every net before placement put up to 240 ps of buffers on the worst
# port path of ntv_mbsyn, which the later timing repair of the flow would take out again.
proc ntv_reset_tree { buffer } {

  # Collect the buffer chain that synthesis put on the reset
  set chain {}
  set nets [get_nets rst_n]
  while { [llength $nets] > 0 } {
    set next {}
    foreach net $nets {
      foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
        set inst [get_cells -of_objects $pin]
        set cell [get_property $inst liberty_cell]
        if { $cell ne {} && [get_property $cell is_buffer] } {
          lappend chain $inst
          lappend next [get_nets -of_objects [get_pins -of_objects $inst -filter "direction == output"]]
        }
      }
    }
    set nets $next
  }

  # Remove the chain, buffer the port and build one tree on the net behind the port buffer
  if { [llength $chain] > 0 } {
    remove_buffers {*}$chain
  }
  set port_buffer [insert_buffer -buffer_cell $buffer -net [get_nets rst_n] \
    -buffer_name rst_n_port_buffer -net_name rst_n_tree]
  set tree [get_nets -of_objects [get_pins -of_objects $port_buffer -filter "direction == output"]]
  set_dont_touch [get_nets *]
  unset_dont_touch $tree
  repair_design -pre_placement
  unset_dont_touch [get_nets *]
  return [llength $chain]
}

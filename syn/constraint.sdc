# Decoder clock and port delays
set clk_period 3125
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Port delays as a share of the period, separate limits for setup and hold
set in_max [expr {$clk_period * 0.30}]
set in_min [expr {$clk_period * 0.05}]
set out_max [expr {$clk_period * 0.30}]
set out_min [expr {$clk_period * 0.05}]
set inputs [delete_from_list [all_inputs -no_clocks] $clk_port]
set_input_delay -max $in_max -clock clk $inputs
set_input_delay -min $in_min -clock clk $inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# Port loads and drives
set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
# hold compares launch and capture on the same edge, so jitter leaves only skew in its margin
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $data_inputs
set_input_delay -min [expr {$clk_period * 0.2}] -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# these inputs are asynchronous and enter through two-flop synchronizers
set async_inputs [get_ports -quiet {led_de agc_gain_settled}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

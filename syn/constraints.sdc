# =============================================================================
# constraints.sdc : 384 MHz core clock, port delays
# =============================================================================

set clk_period 2604
set io_delay   [expr {$clk_period * 0.3}]

create_clock -name clk -period $clk_period [get_ports clk_i]
# Hold is checked against the same clock edge, so cycle jitter does not enter
# it, and after clock tree synthesis the skew is propagated, not estimated.
# Its uncertainty therefore covers only on-chip variation.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  10 [get_clocks clk]

# Reset is asynchronous and leaves through a synchronizer, so it is not timed.
set_false_path -from [get_ports rst_ni]

# A unit's inputs are launched by flops of its neighbours after their own
# clock insertion delay, which a unit laid out alone does not see, so the
# minimum input delay stands for that delay and the clock to output time.
set io_min   [expr {$clk_period * 0.1}]

set data_in  [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -clock clk -max $io_delay $data_in
set_input_delay  -clock clk -min $io_min   $data_in
set_output_delay -clock clk -max $io_delay [all_outputs]
set_output_delay -clock clk -min 0         [all_outputs]

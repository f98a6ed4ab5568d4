# =============================================================================
# constraints.sdc : 384 MHz core clock, port delays
# =============================================================================

set clk_period 2604

# =============================================================================
# Port budget
# =============================================================================

# A path from one unit's flop to the next unit's flop gets exactly one cycle:
# the sending unit keeps (clk_period - out_max) and the receiving unit
# (clk_period - in_max). The receiving unit keeps the larger share, because
# the units' input logic is deeper than their output logic.
set in_max  [expr {$clk_period * 0.35}]
set out_max [expr {$clk_period - $in_max}]

# A unit's own part of a path from an input to an output
set feedthrough_max [expr {$clk_period * 0.25}]

# Clock tree insertion of a unit layout at the BC corner, the launch and
# capture time of every neighbour.
set clk_insertion 45
# Smallest clock to output of DFFHQNx1 in the BC liberty (5 ps clock slew,
# 0.72 fF load), the earliest a neighbour's flop changes its output.
set clk_to_q_min  32
# Hold of DFFHQNx1 in the BC liberty for clock and data slews up to 40 ps, how
# long a neighbour's flop needs its input after its clock.
set flop_hold     15

set in_min  [expr {$clk_insertion + $clk_to_q_min}]
set out_min [expr {-($clk_insertion + $flop_hold)}]

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period $clk_period [get_ports clk_i]
# Hold is checked against the same clock edge, so cycle jitter does not enter
# it, and after clock tree synthesis the skew is propagated, not estimated.
# Its uncertainty therefore covers only on-chip variation.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  10 [get_clocks clk]

# The port budget assumes every flop clocked clk_insertion after the clock
# edge, so the same delay stands in for the tree until it is built. A
# propagated clock ignores it.
set_clock_latency $clk_insertion [get_clocks clk]

# =============================================================================
# Ports
# =============================================================================

# The top's rst_ni is asynchronous and enters through the reset synchronizer,
# so it is not timed. A unit's rst_ni is that synchronizer's flop output,
# synchronous to clk_i, and is timed like a data input for recovery and
# removal at every flop.
set data_in [delete_from_list [all_inputs] [get_ports clk_i]]
if {[current_design] eq "hwd_dcoh"} {
  set_false_path -from [get_ports rst_ni]
  set data_in [delete_from_list $data_in [get_ports rst_ni]]
}

# The port delays already include the neighbour's clock insertion. The SDC
# that the flow writes after each step drops the option, which no longer
# matters once the clock is propagated.
set_input_delay  -clock clk -network_latency_included -max $in_max  $data_in
set_input_delay  -clock clk -network_latency_included -min $in_min  $data_in
set_output_delay -clock clk -network_latency_included -max $out_max [all_outputs]
set_output_delay -clock clk -network_latency_included -min $out_min [all_outputs]

# A path from an input to an output leaves no room in the budget above,
# because it joins two other units' paths. Its own part is held to
# feedthrough_max, and make synth times the whole path across the units. The
# port delays still count, so the limit is set one cycle above.
set_max_delay [expr {$clk_period + $feedthrough_max}] -ignore_clock_latency \
  -from $data_in -to [all_outputs]

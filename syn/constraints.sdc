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

# Every port delay is taken from the clock at one register of the unit (see
# Ports), which stands for the neighbour's own flop on the same tree. The
# minimum delays are therefore bare flop figures without a clock insertion.
# Smallest clock to output of DFFHQNx1 in the BC liberty (5 ps clock slew,
# 0.72 fF load), the earliest a neighbour's flop changes its output.
set clk_to_q_min  32
# Hold of DFFHQNx1 in the BC liberty for clock and data slews up to 40 ps, how
# long a neighbour's flop needs its input after its clock.
set flop_hold     15

# The BC figures serve both corners, because a port delay cannot be set per
# corner. At WC the hold grows to about 29 ps, but the clock to output grows
# from 32 to at least 69 ps, so the receiving unit's own check covers it.
set in_min  $clk_to_q_min
set out_min [expr {-$flop_hold}]

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period $clk_period [get_ports clk_i]
# Hold is checked against the same clock edge, so cycle jitter does not enter
# it, and after clock tree synthesis the skew is propagated, not estimated.
# Its uncertainty therefore covers only on-chip variation.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  10 [get_clocks clk]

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

# A neighbour on the same clock tree sees about the same insertion as this
# unit at every corner, so the port delays are taken from the clock arrival
# at the register clock pin that sorts first by name. Before the tree is
# built that arrival is the ideal edge, and afterwards it follows the tree
# of each corner without an estimate.
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pins [list [get_full_name $pin] $pin]
}
set reference_pin [lindex [lsort -index 0 $clock_pins] 0 1]

set_input_delay  -clock clk -reference_pin $reference_pin -max $in_max  $data_in
set_input_delay  -clock clk -reference_pin $reference_pin -min $in_min  $data_in
set_output_delay -clock clk -reference_pin $reference_pin -max $out_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min $out_min [all_outputs]

# =============================================================================
# Feedthrough
# =============================================================================

# A path from an input to an output leaves no room in the budget above,
# because it joins two other units' paths. Its own part is held to
# feedthrough_max, and make synth times the whole path across the units. The
# limit is timed on a virtual clock with the same maximum port delays,
# because OpenSTA counts the reference pin arrival at the start of a path
# delay from an input but not at its end. The port delays still count, so
# the limit is set one cycle above.
create_clock -name feedthrough -period $clk_period
set_input_delay  -clock feedthrough -add_delay -max $in_max  $data_in
set_output_delay -clock feedthrough -add_delay -max $out_max [all_outputs]
set_max_delay [expr {$clk_period + $feedthrough_max}] \
  -from [get_clocks feedthrough] -to [get_clocks feedthrough]

# The virtual clock times nothing but that limit, so its crossings with clk
# are false paths. The same paths on clk get a second cycle for setup, which
# leaves them to the limit above, and keep their hold on the launch edge.
set_false_path -from [get_clocks feedthrough] -to [get_clocks clk]
set_false_path -from [get_clocks clk] -to [get_clocks feedthrough]
set_multicycle_path -setup 2 -from $data_in -to [all_outputs]
set_multicycle_path -hold  1 -from $data_in -to [all_outputs]

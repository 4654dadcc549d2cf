# Barite-LPM timing constraints: one 400 MHz clock, times in picoseconds

set clock_period 2500
set input_max 1000
set input_min 40
set output_max 1000
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# Setup keeps 50 ps for jitter and variation. A hold check launches and
# captures on the same edge, so jitter does not apply, and once the clock is
# propagated the tree's own skew is in the timing. The 20 ps left for hold
# covers on-chip variation, because the platform has no derate tables. With
# 50 ps every enabled flop (a flop and a mux on ASAP7) failed hold through its
# own feedback, and brl_cmd ran out of hold buffers.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budget
# The flops on the other side of our ports hang off the same chip clock tree,
# so their clock arrives about as late as ours. We reference every port delay
# to the clock pin of one of our own flops (the first by name, macros left
# out), which tracks the insertion delay at each corner. A fixed delay from the
# clock port could not, because the tree is about twice as slow at WC as at BC.
# The minimum input delay is about the clock-to-output of the platform's flops
# at BC. Before clock-tree synthesis the clock is ideal and the reference adds
# nothing.
set reference_pins {}
foreach pin [all_registers -clock_pins] {
  if { ![string match fake* [get_property [get_cells -of_objects $pin] ref_name]] } {
    lappend reference_pins [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort $reference_pins] 0]]

# A unit laid out alone gets the block's budget at its ports. Two units that
# talk to each other could use 1,450 ps each of one clock this way, so paths
# between units are timed in the whole-build synthesis and not in these runs.
set port_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk -reference_pin $reference_pin $port_inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference_pin $port_inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference_pin [all_outputs]

# The block's rst_n is asynchronous and reaches only the reset synchronizer,
# which times its own release, so it has no path to time. A unit alone gets
# its rst_n from that synchronizer's flop, so there the recovery and removal
# checks of every flop stay in.
if { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) == "brl_top" } {
  set_false_path -from [get_ports rst_n]
}

# Barite-LPM timing constraints: one 400 MHz clock, times in picoseconds

set clock_period 2500
set input_max 1000
set input_min 300
set output_max 1000
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budget
# Inputs come from flops on the same clock tree, inside the block or beside it,
# so the earliest arrival includes the tree's insertion delay. brl_key's tree put
# the clock at its flops about 250 ps after the port, and with 50 ps of minimum
# input delay every input needed hold buffers. We take 300 ps.
# A unit laid out alone gets the block's budget at its ports. Two units that
# talk to each other could use 1,450 ps each of one clock this way, so paths
# between units are timed in the whole-build synthesis and not in these runs.
set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The block's rst_n is asynchronous and reaches only the reset synchronizer,
# which times its own release, so it has no path to time. A unit alone gets
# its rst_n from that synchronizer's flop, so there the recovery and removal
# checks of every flop stay in.
if { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) == "brl_top" } {
  set_false_path -from [get_ports rst_n]
}

# Barite-LPM timing constraints (ps)

set clock_period 2500

create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# Hold gets 20 ps against 50 ps for setup. Jitter does not apply to a
# same-edge check and the propagated clock carries the skew, so 20 ps is left
# for on-chip variation, which the platform has no derate tables for. At 50 ps
# every enabled flop (a flop and a mux on ASAP7) fails hold through its own
# feedback.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
# The flops beyond our ports hang off the same clock tree as ours. After
# clock-tree synthesis syn/insertion.tcl references every port delay to the
# clock pin of the register at the median of our tree, which gives the far
# flops our insertion delay at each corner. Until then the clock is ideal.
source $::env(BRL_ROOT)/syn/ports.tcl
brl_port_delays {}

# The rst_n of a block top reaches only its reset synchronizer and has no path
# to time. A unit alone gets its rst_n from the synchronizer's flop, so its
# recovery and removal checks stay in.
if { [current_design] in $::brl_block_tops } {
  set_false_path -from [get_ports rst_n]
}

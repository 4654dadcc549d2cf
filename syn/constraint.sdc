# Barite-LPM timing constraints (ps)

set clock_period 2500
set input_max 1000
set input_min 40
set output_max 1000
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# Hold gets 20 ps against 50 ps for setup. Jitter does not apply to a
# same-edge check and the propagated clock carries the skew, so 20 ps is left
# for on-chip variation, which the platform has no derate tables for. At 50 ps
# every enabled flop (a flop and a mux on ASAP7) fails hold through its own
# feedback.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budget
# Port delays are referenced to the clock pin of our first flop by name
# (macros left out), so they track the insertion delay at each corner. The
# flops beyond our ports sit on the same clock tree, and the tree is about
# twice as slow at WC as at BC. The minimum input delay is about the
# clock-to-output of the platform's flops at BC.
set reference_pins {}
foreach pin [all_registers -clock_pins] {
  if { ![string match fake* [get_property [get_cells -of_objects $pin] ref_name]] } {
    lappend reference_pins [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort $reference_pins] 0]]

# A unit laid out alone gets the block's budget at its ports. Two neighbouring
# units could each use 1,450 ps of one clock this way, so paths between units
# are timed only in the whole-build synthesis.
set port_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk -reference_pin $reference_pin $port_inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference_pin $port_inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference_pin [all_outputs]

# The block's rst_n reaches only the reset synchronizer and has no path to
# time. A unit alone gets its rst_n from the synchronizer's flop, so its
# recovery and removal checks stay in.
if { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) == "brl_top" } {
  set_false_path -from [get_ports rst_n]
}

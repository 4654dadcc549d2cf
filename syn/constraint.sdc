# Barite-LPM timing constraints: one 400 MHz clock, times in picoseconds

set clock_period 2500
set input_max 1000
set input_min 50
set output_max 1000
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# rst_n is asynchronous and only reaches the reset synchronizer, which times its own release.
set_false_path -from [get_ports rst_n]

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

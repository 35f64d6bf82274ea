# Batiscan-BSU timing constraints

# Clock
# 10.416 ns is 1/96 MHz rounded down, so the block is timed slightly above 96 MHz.
create_clock -name clk -period 10.416 [get_ports clk_i]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# Port environment
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]
set_max_transition 0.5 [all_outputs]

# Input delays
set_input_delay -max 3.1 -clock clk [all_inputs -no_clocks]
set_input_delay -min 0.2 -clock clk [all_inputs -no_clocks]

# Output delays
set_output_delay -max 3.1 -clock clk [all_outputs]
set_output_delay -min -0.1 -clock clk [all_outputs]

# Exceptions
# rst_ni only reaches the two-flop reset synchronizer, which takes its release
# asynchronously and hands it on one cycle later, so no path from the port is
# timed. Its delays above are kept so that every port carries both.
set_false_path -from [get_ports rst_ni]

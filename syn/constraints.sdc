# CLOCK
set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# PORT DELAYS
set_input_delay -max 3.75 -clock clk [all_inputs -no_clocks]
set_input_delay -min 0.50 -clock clk [all_inputs -no_clocks]
set_output_delay -max 3.75 -clock clk [all_outputs]
set_output_delay -min 0.50 -clock clk [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# ASYNCHRONOUS INPUTS
# rst_n asserts asynchronously and is released through the reset synchronizer, so no path from the pin is timed.
set_false_path -from [get_ports rst_n]

# The I2C pins are sampled by a two-flop synchronizer with no phase relation to clk.
set_false_path -from [get_ports {i2c_scl i2c_sda}]

# RESET TREE
# The synchronized reset leaves a flop of the reset synchronizer and is timed for recovery like any register
# path. Synthesis leaves its buffer tree to layout and times the tree that it expects there.

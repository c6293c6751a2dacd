# CLOCK
set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# PORT DELAYS
# Each unit sets these in the layout config from what its neighbours leave of the cycle.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $::env(UNIT_INPUT_MAX) -clock clk $data_inputs
set_input_delay -min $::env(UNIT_INPUT_MIN) -clock clk $data_inputs
set_output_delay -max $::env(UNIT_OUTPUT_MAX) -clock clk [all_outputs]
set_output_delay -min $::env(UNIT_OUTPUT_MIN) -clock clk [all_outputs]

# Ports behind combinational logic in the neighbouring unit
if {[info exists ::env(UNIT_LATE_INPUTS)] && $::env(UNIT_LATE_INPUTS) ne ""} {
  set_input_delay -max $::env(UNIT_LATE_INPUT_MAX) -clock clk [get_ports $::env(UNIT_LATE_INPUTS)]
}
if {[info exists ::env(UNIT_LATE_OUTPUTS)] && $::env(UNIT_LATE_OUTPUTS) ne ""} {
  set_output_delay -max $::env(UNIT_LATE_OUTPUT_MAX) -clock clk [get_ports $::env(UNIT_LATE_OUTPUTS)]
}

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 [all_outputs]

# ASYNCHRONOUS INPUTS
# The I2C pins are sampled by a two-flop synchronizer with no phase relation to clk.
set async_pins [get_ports -quiet {scl sda}]
if {[llength $async_pins] > 0} {
  set_false_path -from $async_pins
}

# RESET TREE
# rst_n is released by the reset synchronizer of the top level, so it is timed like a registered input. Its
# net stays unbuffered until placement, and the layout drops this exception once placement has built it.
set_false_path -to [all_registers -async_pins]

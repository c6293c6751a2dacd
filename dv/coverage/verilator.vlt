`verilator_config

// Only the RTL is measured, and a testbench without counters builds faster.
coverage_off -file "dv/*"

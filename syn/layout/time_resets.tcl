# Placement has buffered the reset net, so recovery and removal are timed from clock tree synthesis on.
unset_path_exceptions -to [all_registers -async_pins]

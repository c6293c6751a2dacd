`verilator_config

// A unit linted alone reads only its own part of the package
lint_off -rule UNUSEDPARAM -file "*rtl/gdk_pkg.sv"

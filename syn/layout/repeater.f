rtl/gdk_pkg.sv
rtl/gdk_repeater.sv

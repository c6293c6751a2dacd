rtl/gdk_pkg.sv
rtl/gdk_timing.sv

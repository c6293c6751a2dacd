rtl/gdk_pkg.sv
rtl/gdk_alloc.sv

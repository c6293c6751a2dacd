rtl/gdk_pkg.sv
rtl/gdk_stc.sv

rtl/gdk_pkg.sv
rtl/gdk_select.sv

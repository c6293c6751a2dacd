rtl/gdk_pkg.sv
rtl/gdk_outfmt.sv

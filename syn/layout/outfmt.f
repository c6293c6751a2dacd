rtl/gdk_pkg.sv
rtl/gdk_ecc_dec.sv
rtl/gdk_outfmt.sv

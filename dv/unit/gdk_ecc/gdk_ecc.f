rtl/gdk_pkg.sv
rtl/gdk_ecc_dec.sv
+incdir+dv/tb
dv/unit/gdk_ecc/tb_gdk_ecc.sv

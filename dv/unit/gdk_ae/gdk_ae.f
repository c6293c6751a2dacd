-f rtl/gdk_ae.f
+incdir+dv/tb
dv/unit/gdk_ae/tb_gdk_ae.sv

-f rtl/gdk_conc_minimal.f
+incdir+dv/tb
dv/tb/gdk_i2c_bfm.sv
dv/tb/gdk_conc_if.sv
dv/tb/gdk_upset_if.sv
dv/tb/gdk_tb_pkg.sv
dv/formal/gdk_bufpath_watch.sv
dv/formal/gdk_bufpath_check.sv
dv/top/tb_top.sv

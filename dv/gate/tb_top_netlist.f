+define+GDK_NETLIST
rtl/gdk_pkg.sv
+incdir+dv/tb
dv/tb/gdk_i2c_bfm.sv
dv/tb/gdk_conc_if.sv
dv/tb/gdk_upset_if.sv
dv/tb/gdk_tb_pkg.sv
dv/top/tb_top.sv

-f rtl/gdk_conc_minimal.f
+incdir+dv/regs
dv/tb/gdk_i2c_bfm.sv
dv/regs/tb_regs.sv

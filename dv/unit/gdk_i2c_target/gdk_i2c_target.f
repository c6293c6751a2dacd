rtl/gdk_pkg.sv
rtl/gdk_sync_2ff.sv
rtl/gdk_i2c_target.sv
dv/tb/gdk_i2c_bfm.sv
dv/unit/gdk_i2c_target/tb_gdk_i2c_target.sv

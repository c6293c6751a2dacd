rtl/gdk_pkg.sv
rtl/gdk_sync_2ff.sv
rtl/gdk_i2c_target.sv

rtl/gdk_pkg.sv
rtl/gdk_cell_cal.sv
rtl/gdk_sum.sv
rtl/gdk_calib.sv
rtl/gdk_select.sv
dv/unit/gdk_calib/tb_gdk_calib_model.sv
dv/unit/gdk_select/tb_gdk_select.sv

rtl/gdk_pkg.sv
rtl/gdk_cell_cal.sv
rtl/gdk_sum.sv
rtl/gdk_calib.sv

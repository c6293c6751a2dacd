rtl/gdk_pkg.sv
rtl/gdk_timing.sv
dv/unit/gdk_timing/tb_gdk_timing.sv

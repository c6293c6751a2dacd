rtl/gdk_pkg.sv
rtl/gdk_compact.sv
dv/unit/gdk_compact/tb_gdk_compact.sv

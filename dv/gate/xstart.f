rtl/gdk_pkg.sv
dv/gate/tb_gdk_xstart.sv

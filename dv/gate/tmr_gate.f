rtl/gdk_pkg.sv
dv/gate/tb_gdk_tmr_gate.sv

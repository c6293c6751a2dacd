rtl/gdk_pkg.sv
rtl/gdk_tmr_copy.sv
rtl/gdk_tmr_reg.sv
rtl/gdk_regfile_status.sv
rtl/gdk_regfile.sv
rtl/gdk_regfile_ae.sv
dv/unit/gdk_regfile/tb_gdk_regfile.sv

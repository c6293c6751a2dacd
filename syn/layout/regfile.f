+define+GDK_MODULES=1
rtl/gdk_pkg.sv
rtl/gdk_tmr_copy.sv
rtl/gdk_tmr_reg.sv
rtl/gdk_regfile_status.sv
rtl/gdk_regfile_ae.sv
rtl/gdk_regfile.sv

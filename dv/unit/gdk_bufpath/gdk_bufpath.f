rtl/gdk_pkg.sv
rtl/gdk_buffer_bank.sv
rtl/gdk_buffer.sv
rtl/gdk_alloc.sv
rtl/gdk_ecc_dec.sv
rtl/gdk_outfmt.sv
dv/formal/gdk_bufpath_wrap.sv
dv/formal/gdk_bufpath_watch.sv
dv/formal/gdk_bufpath_check.sv
+incdir+dv/tb
dv/unit/gdk_bufpath/bufpath_model_pkg.sv
dv/unit/gdk_bufpath/tb_gdk_bufpath.sv

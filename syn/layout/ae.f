rtl/gdk_pkg.sv
rtl/gdk_ae_conv.sv
rtl/gdk_ae_dense.sv
rtl/gdk_ae.sv

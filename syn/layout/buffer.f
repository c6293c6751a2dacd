+define+GDK_DEPTH=96
rtl/gdk_pkg.sv
rtl/gdk_buffer_bank.sv
rtl/gdk_buffer.sv

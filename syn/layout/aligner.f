+define+GDK_MODULES=1
rtl/gdk_pkg.sv
rtl/gdk_lane_align.sv
rtl/gdk_aligner.sv

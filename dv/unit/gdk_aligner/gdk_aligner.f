rtl/gdk_pkg.sv
rtl/gdk_lane_align.sv
rtl/gdk_aligner.sv
dv/unit/gdk_aligner/tb_gdk_aligner_model.sv
dv/unit/gdk_aligner/tb_gdk_aligner.sv

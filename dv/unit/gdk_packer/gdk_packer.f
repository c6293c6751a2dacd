rtl/gdk_pkg.sv
rtl/gdk_compact.sv
rtl/gdk_pack_words.sv
rtl/gdk_packer.sv
+incdir+dv/tb
dv/unit/gdk_packer/tb_gdk_packer.sv

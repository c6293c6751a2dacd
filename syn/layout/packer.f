rtl/gdk_pkg.sv
rtl/gdk_compact.sv
rtl/gdk_pack_words.sv
rtl/gdk_packer.sv

[tasks]
safety
nodrop
order
progress
cover

[options]
~cover: mode prove
~cover: depth 3
cover: mode cover
cover: depth 24
timeout 1200

[engines]
smtbmc yices

[script]
safety: read_slang -D FORMAL -G PROVE=7'b0001111 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_outfmt.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
nodrop: read_slang -D FORMAL -D VALID_CONFIG -G PROVE=7'b1001111 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_outfmt.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
order: read_slang -D FORMAL -G PROVE=7'b0011111 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_outfmt.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
progress: read_slang -D FORMAL -G PROVE=7'b0101111 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_outfmt.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
cover: read_slang -D FORMAL -G PROVE=7'b0000000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_outfmt.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
prep -top gdk_bufpath_formal

[files]
../../rtl/gdk_pkg.sv
../../rtl/gdk_buffer_bank.sv
../../rtl/gdk_buffer.sv
../../rtl/gdk_alloc.sv
../../rtl/gdk_outfmt.sv
gdk_bufpath_check.sv
gdk_bufpath_formal.sv

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang --ignore-assertions --top M44_side -G ONES=0 gold/gdk_pkg.sv gold/gdk_compact.sv gold/gdk_pack_words.sv gold/gdk_packer.sv M44_side.sv
rename M44_side gold
read_slang --ignore-assertions --top M44_side -G ONES=1 gate/gdk_pkg.sv gate/gdk_compact.sv gate/gdk_pack_words.sv gate/gdk_packer.sv M44_side.sv
rename M44_side gate
read_slang --top M44 gold/gdk_pkg.sv M44.sv
prep -top M44
flatten
# Flops without a reset start at zero in both copies, so both begin in the same state
setundef -zero -init
opt -full

[files]
gold/gdk_pkg.sv gold/rtl/gdk_pkg.sv
gold/gdk_compact.sv gold/rtl/gdk_compact.sv
gold/gdk_pack_words.sv gold/rtl/gdk_pack_words.sv
gold/gdk_packer.sv gold/rtl/gdk_packer.sv
gate/gdk_pkg.sv gate/rtl/gdk_pkg.sv
gate/gdk_compact.sv gate/rtl/gdk_compact.sv
gate/gdk_pack_words.sv gate/rtl/gdk_pack_words.sv
gate/gdk_packer.sv gate/rtl/gdk_packer.sv
M44.sv
M44_side.sv

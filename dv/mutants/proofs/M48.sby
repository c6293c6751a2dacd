[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
plugin -i slang
# The sum register of each copy feeds back on itself, so merging cannot share it, and its 256
# multipliers kept the solver busy for more than ten minutes. Both copies take the sums from one
# free input instead. The fault does not touch them, and a free value covers every sum the layer
# can give.
read_slang --ignore-assertions --top gdk_ae_dense gold/gdk_pkg.sv gold/gdk_ae_dense.sv
proc
expose -input w:dense_sum
rename gdk_ae_dense gold
read_slang --ignore-assertions --top gdk_ae_dense gate/gdk_pkg.sv gate/gdk_ae_dense.sv
proc
expose -input w:dense_sum
rename gdk_ae_dense gate
read_slang --top M48 gold/gdk_pkg.sv M48.sv
prep -top M48
flatten
# Flops without a reset start at zero in both copies, so both begin in the same state
setundef -zero -init
opt -full

[files]
gold/gdk_pkg.sv gold/rtl/gdk_pkg.sv
gold/gdk_ae_dense.sv gold/rtl/gdk_ae_dense.sv
gate/gdk_pkg.sv gate/rtl/gdk_pkg.sv
gate/gdk_ae_dense.sv gate/rtl/gdk_ae_dense.sv
M48.sv

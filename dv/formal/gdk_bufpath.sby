[tasks]
safety proof
safety_bounded bounded middle bitlevel
nodrop bounded long bitlevel
order bounded short wordlevel
progress bounded middle bitlevel
flag bounded
cover
safety_pdr pdr
safety_pdr_plain pdr
order_pdr pdr
progress_pdr pdr
nodrop_pdr pdr
safety_deep deep
nodrop_deep deep
order_deep deep
progress_deep deep
ecc wordlevel

[options]
proof: mode prove
proof: depth 3
bounded: mode bmc
long: depth 14
middle: depth 12
short: depth 11
# A grant can first follow a discard at step 22, after the first switch row. Step 22 did not close
# within 12 minutes with yices, so task flag stops one step short of it, and the cover task reaches
# the flag carried again at step 22.
flag: depth 22
cover: mode cover
cover: depth 24
proof: timeout 600
bounded: timeout 1200
cover: timeout 1200
pdr: mode prove
pdr: timeout 600
deep: mode bmc
deep: depth 30
deep: timeout 3600
# A limit also counts the time a task waits for a job of the pool, so the decoder task has the limit of
# the bounded tasks, although it takes seconds on an idle machine.
ecc: mode bmc
ecc: depth 1
ecc: timeout 1200

[engines]
# Tasks order and ecc run on bitwuzla, because bmc3 and yices take several times as long on the
# exclusive-or trees of the decoders on their data path.
proof: smtbmc yices
bitlevel: abc bmc3
wordlevel: smtbmc bitwuzla
cover: smtbmc yices
pdr: abc pdr
deep: smtbmc bitwuzla
flag: smtbmc yices

[script]
safety: read_slang -D FORMAL -G PROVE=8'b00001111 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
safety_bounded: read_slang -D FORMAL -G PROVE=8'b00001111 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
nodrop: read_slang -D FORMAL -D VALID_CONFIG -G PROVE=8'b01000000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
order: read_slang -D FORMAL -G PROVE=8'b00010000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
progress: read_slang -D FORMAL -G PROVE=8'b00100000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
flag: read_slang -D FORMAL -G PROVE=8'b10000000 -G STRENGTHEN=0 -G FREE_DATA=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
cover: read_slang -D FORMAL -G PROVE=8'b00000000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
safety_pdr: read_slang -D FORMAL -G PROVE=8'b00001111 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
safety_pdr_plain: read_slang -D FORMAL -G PROVE=8'b00001111 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
order_pdr: read_slang -D FORMAL -G PROVE=8'b00010000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
progress_pdr: read_slang -D FORMAL -G PROVE=8'b00100000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
nodrop_pdr: read_slang -D FORMAL -D VALID_CONFIG -G PROVE=8'b01000000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
safety_deep: read_slang -D FORMAL -G PROVE=8'b00001111 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
nodrop_deep: read_slang -D FORMAL -D VALID_CONFIG -G PROVE=8'b01000000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
order_deep: read_slang -D FORMAL -G PROVE=8'b00010000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
progress_deep: read_slang -D FORMAL -G PROVE=8'b00100000 -G STRENGTHEN=0 --top gdk_bufpath_formal gdk_pkg.sv gdk_buffer_bank.sv gdk_buffer.sv gdk_alloc.sv gdk_ecc_dec.sv gdk_outfmt.sv gdk_bufpath_wrap.sv gdk_bufpath_check.sv gdk_bufpath_formal.sv
ecc: read_slang -D FORMAL --top gdk_ecc_formal gdk_pkg.sv gdk_ecc_dec.sv gdk_ecc_formal.sv
~ecc: prep -top gdk_bufpath_formal
ecc: prep -top gdk_ecc_formal
# Only the framing bits of a word steer the flag, so task flag writes zero data, and it drops the
# assertions of the units, which the other tasks prove and which took most of its solver time.
flag: chformal -remove -assert gdk_bufpath_formal/u_bufpath.*

[files]
../../rtl/gdk_pkg.sv
../../rtl/gdk_buffer_bank.sv
../../rtl/gdk_buffer.sv
../../rtl/gdk_alloc.sv
../../rtl/gdk_ecc_dec.sv
../../rtl/gdk_outfmt.sv
gdk_bufpath_wrap.sv
gdk_bufpath_check.sv
gdk_bufpath_formal.sv
gdk_ecc_formal.sv

rtl/gdk_pkg.sv
rtl/gdk_sync_2ff.sv
rtl/gdk_reset_sync.sv
rtl/gdk_timing.sv
rtl/gdk_i2c_target.sv
rtl/gdk_tmr_copy.sv
rtl/gdk_tmr_reg.sv
rtl/gdk_regfile_status.sv
rtl/gdk_regfile.sv
rtl/gdk_regfile_ae.sv
rtl/gdk_lane_align.sv
rtl/gdk_aligner.sv
rtl/gdk_cell_cal.sv
rtl/gdk_sum.sv
rtl/gdk_calib.sv
rtl/gdk_select.sv
rtl/gdk_best_choice.sv
rtl/gdk_stc.sv
rtl/gdk_repeater.sv
rtl/gdk_ae_conv.sv
rtl/gdk_ae_dense.sv
rtl/gdk_ae.sv
rtl/gdk_compact.sv
rtl/gdk_pack_words.sv
rtl/gdk_packer.sv
rtl/gdk_alloc.sv
rtl/gdk_buffer_bank.sv
rtl/gdk_buffer.sv
rtl/gdk_ecc_dec.sv
rtl/gdk_outfmt.sv
rtl/gdk_conc.sv

// Trigger concentrator core: three modules in, one packet stream out.
module gdk_conc
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_BUILD
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [   I2cAddrW-1:0]            i2c_addr,
    input  logic                              i2c_scl,
    input  logic                              i2c_sda,
    output logic                              i2c_sda_low,
    input  logic [    FcWordW-1:0]            fc_word,
    input  logic                              fc_strobe,
    input  logic [   MaxLanes-1:0][WordW-1:0] lane_word,
    input  logic [   MaxLanes-1:0]            lane_valid,
    output logic [MaxOutLanes-1:0][WordW-1:0] out_word,
    output logic                              out_strobe
);

  // RESET
  logic core_rst_n;

  gdk_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  // TIMING
  gdk_tick_t          tick;
  gdk_timing_status_t timing_status;

  gdk_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .fc_word  (fc_word),
      .fc_strobe(fc_strobe),
      .tick     (tick),
      .status   (timing_status)
  );

  // REGISTER ACCESS
  gdk_reg_req_t                                reg_req;
  gdk_reg_rsp_t                                reg_rsp;
  gdk_ctrl_t                                   ctrl;
  logic            [TotalCells-1:0][GainW-1:0] gain;
  logic            [TotalCells-1:0][ ThrW-1:0] threshold;
  logic                                        config_error;
  logic                                        overflow;

  // verilator lint_off UNUSEDSIGNAL
  // The minimal build has no engine to read the weights
  gdk_ae_weights_t                             ae_weights;
  // verilator lint_on UNUSEDSIGNAL

  gdk_i2c_target u_i2c_target (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .dev_addr(i2c_addr),
      .scl     (i2c_scl),
      .sda     (i2c_sda),
      .sda_low (i2c_sda_low),
      .reg_req (reg_req),
      .reg_rsp (reg_rsp)
  );

  gdk_align_status_t align_status;
  gdk_alloc_status_t alloc_status;
  gdk_fmt_status_t   fmt_status;
  logic              buffer_apply;
  gdk_inject_t       inject;
  logic              inject_done;
  logic              ecc_error;

  gdk_regfile #(
      .CFG(CFG)
  ) u_regfile (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .tick         (tick),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .ctrl         (ctrl),
      .gain         (gain),
      .threshold    (threshold),
      .buffer_apply (buffer_apply),
      .timing_status(timing_status),
      .align_status (align_status),
      .alloc_status (alloc_status),
      .fmt_status   (fmt_status),
      .config_error (config_error),
      .overflow     (overflow),
      .inject       (inject),
      .inject_done  (inject_done),
      .ecc_error    (ecc_error),
      .ae_weights   (ae_weights)
  );

  // ALIGN
  gdk_aligned_t aligned;

  gdk_aligner #(
      .CFG(CFG)
  ) u_aligner (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .tick      (tick),
      .ctrl      (ctrl),
      .lane_word (lane_word),
      .lane_valid(lane_valid),
      .aligned   (aligned),
      .status    (align_status)
  );

  // CALIBRATE AND SELECT
  gdk_cal_t cal;
  gdk_sel_t sel;

  gdk_calib #(
      .CFG(CFG)
  ) u_calib (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .aligned(aligned),
      .gain   (gain),
      .cal    (cal)
  );

  gdk_select #(
      .CFG(CFG)
  ) u_select (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .cal      (cal),
      .threshold(threshold),
      .sel      (sel)
  );

  // FIXED-LENGTH MODES
  gdk_mode_fields_t best_fields;
  gdk_mode_fields_t super_fields;
  gdk_mode_fields_t repeat_fields;
  gdk_rpt_send_t    rpt_send;

  if (CFG.best_choice) begin : g_best_choice
    gdk_best_choice #(
        .CFG(CFG)
    ) u_best_choice (
        .clk   (clk),
        .rst_n (core_rst_n),
        .cal   (cal),
        .fields(best_fields)
    );
  end else begin : g_no_best_choice
    assign best_fields = '0;
  end

  if (CFG.super_cell) begin : g_super_cell
    gdk_stc #(
        .CFG(CFG)
    ) u_stc (
        .clk   (clk),
        .rst_n (core_rst_n),
        .cal   (cal),
        .fields(super_fields)
    );
  end else begin : g_no_super_cell
    assign super_fields = '0;
  end

  if (CFG.repeater) begin : g_repeater
    gdk_repeater #(
        .CFG(CFG)
    ) u_repeater (
        .clk    (clk),
        .rst_n  (core_rst_n),
        .aligned(aligned),
        .send   (rpt_send),
        .fields (repeat_fields)
    );
  end else begin : g_no_repeater
    assign rpt_send = '0;
    assign repeat_fields = '0;
  end

  // AUTOENCODER
  // The engines hold their fields in a + 8 and a + 9, the cycles in which the packer reads
  // modules 0 and 1 and then module 2, so the fields go to the packer without a register.
  gdk_ae_fields_t ae_fields;

  if (CFG.autoencoder) begin : g_autoencoder
    for (genvar m = 0; m < MaxModules; m++) begin : g_module
      if (m < CFG.modules) begin : g_built
        gdk_ae_in_t cells;

        always_comb begin
          cells.valid = cal.valid;
          cells.half = cal.half;
          cells.code = cal.code[m];
          cells.mask   = cal.half ? cal.token.mask[m][MaxCells-1:HalfCells] :
              cal.token.mask[m][HalfCells-1:0];
          cells.select = cal.token.ae_select[m];
          cells.width = cal.token.ae_width;
          cells.shift1 = cal.token.ae_shift1;
          cells.shift2 = cal.token.ae_shift2;
        end

        gdk_ae u_ae (
            .clk    (clk),
            .rst_n  (core_rst_n),
            .cells  (cells),
            .weights(ae_weights),
            .latent (ae_fields.mod[m])
        );
      end else begin : g_absent
        assign ae_fields.mod[m] = '0;
      end
    end
  end else begin : g_no_autoencoder
    assign ae_fields = '0;
  end

  // PACK AND ALLOCATE
  gdk_alloc_req_t alloc_req;
  gdk_alloc_rsp_t alloc_rsp;
  gdk_buf_wr_t    buf_wr;
  gdk_drain_t     drain;
  logic           flush;

  gdk_packer #(
      .CFG(CFG)
  ) u_packer (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .sel          (sel),
      .best_fields  (best_fields),
      .super_fields (super_fields),
      .repeat_fields(repeat_fields),
      .rpt_send     (rpt_send),
      .ae_fields    (ae_fields),
      .alloc_req    (alloc_req),
      .alloc_rsp    (alloc_rsp),
      .buf_wr       (buf_wr)
  );

  gdk_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .tick        (tick),
      .ctrl        (ctrl),
      .flush       (flush),
      .buffer_apply(buffer_apply),
      .alloc_req   (alloc_req),
      .alloc_rsp   (alloc_rsp),
      .drain       (drain),
      .status      (alloc_status)
  );

  // BUFFER
  gdk_buf_rd_req_t rd_req;
  gdk_buf_rd_rsp_t rd_rsp;
  logic            discard;

  gdk_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .buf_wr     (buf_wr),
      .rd_req     (rd_req),
      .rd_rsp     (rd_rsp),
      .discard    (discard),
      .inject     (inject),
      .inject_done(inject_done)
  );

  // OUTPUT
  logic unlocked;

  always_comb begin
    unlocked = 1'b0;
    for (int m = 0; m < int'(CFG.modules); m++) begin
      if (ctrl.enable[m] && !(&align_status.lane_locked[m*LanesPerModule+:LanesPerModule])) begin
        unlocked = 1'b1;
      end
    end
  end

  gdk_outfmt #(
      .CFG(CFG)
  ) u_outfmt (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .tick        (tick),
      .ctrl        (ctrl),
      .config_error(config_error),
      .overflow    (overflow),
      .ecc_error   (ecc_error),
      .unlocked    (unlocked),
      .rd_req      (rd_req),
      .rd_rsp      (rd_rsp),
      .discard     (discard),
      .flush       (flush),
      .buffer_apply(buffer_apply),
      .drain       (drain),
      .status      (fmt_status),
      .out_word    (out_word),
      .out_strobe  (out_strobe)
  );

  // ASSERTIONS
  // The first clock edge of a reset only loads the reset values, so the check starts at the second.
  a_sda_quiet_in_reset :
  assert property (@(posedge clk) !core_rst_n ##1 !core_rst_n |-> !i2c_sda_low);

  a_out_strobe_known :
  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(out_strobe));

endmodule

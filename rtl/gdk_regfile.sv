// Register file with triplicated configuration, behind the I2C target.
module gdk_regfile
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type req_t = gdk_reg_req_t,
    parameter type rsp_t = gdk_reg_rsp_t,
    parameter type ctrl_t = gdk_ctrl_t,
    parameter type ae_weights_t = gdk_ae_weights_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the phase, the link reset and the counters of the tick are used here.
    input  gdk_tick_t                                      tick,
    // verilator lint_on UNUSEDSIGNAL
    input  req_t                                           reg_req,
    output rsp_t                                           reg_rsp,
    output ctrl_t                                          ctrl,
    output ae_weights_t                                    ae_weights,
    output logic               [TotalCells-1:0][GainW-1:0] gain,
    output logic               [TotalCells-1:0][ ThrW-1:0] threshold,
    input  logic                                           buffer_apply,
    input  gdk_timing_status_t                             timing_status,
    input  gdk_align_status_t                              align_status,
    input  gdk_alloc_status_t                              alloc_status,
    // verilator lint_off UNUSEDSIGNAL
    // The applied pulse of the formatter is not counted.
    input  gdk_fmt_status_t                                fmt_status,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                           config_error,
    output logic                                           overflow,
    output gdk_inject_t                                    inject,
    input  logic                                           inject_done,
    output logic                                           ecc_error
);

  localparam int unsigned ShadowBytes = 5;
  localparam int unsigned CellIndexW = 8;
  localparam int unsigned ModeW = ModeCodeW * MaxModules;
  localparam int unsigned ModuleUpset = 11;
  localparam int unsigned ModuleRegs = 5;
  localparam int unsigned InjectUpset = ModuleUpset + ModuleRegs * MaxModules;
  localparam int unsigned AeUpset = InjectUpset + 1;
  localparam int unsigned AeSettings = 4;
  localparam int unsigned ControlRegs = AeUpset + AeSettings;
  localparam int unsigned AeRegs = AeFilters * AeChannels * AeKernel * AeKernel
      + AeLatents * AeConvOutputs + AeFilters + AeLatents;
  localparam int unsigned AeGroups = (AeRegs + MaxCells - 1) / MaxCells;
  localparam int unsigned UpsetGroups = 1 + 2 * MaxModules + AeGroups;
  localparam int unsigned GroupCountW = 6;
  localparam int unsigned UpsetSumW = $clog2(ControlRegs + 2 * TotalCells + AeRegs + 1);
  localparam int unsigned UpsetLeaves = 2 ** $clog2(UpsetGroups);
  localparam int unsigned LaneCounts = 2 ** LaneCountW;
  localparam logic [2:0] LastMaskByte = 3'(MaxCells / RegDataW - 1);

  localparam logic [MaxModules-1:0] EnableReset = '1;
  localparam logic [LaneCountW-1:0] OutLanesReset = 4'd12;
  localparam logic [LaneHdrW-1:0] RefLatencyReset = 4'd4;
  localparam logic [LockCountW-1:0] LockGoodReset = 4'd4;
  localparam logic [LockCountW-1:0] LockBadReset = 4'd4;
  localparam logic [ModeW-1:0] ModeReset = '0;
  localparam logic [BcCountW-1:0] BcCountReset = 5'd16;
  localparam logic [RptPeriodW-1:0] RptPeriodReset = 8'd1;
  localparam logic [MaxModules-1:0] AeSelectReset = '0;
  localparam logic [AeShift1W-1:0] AeShift1Reset = '0;
  localparam logic [AeShift2W-1:0] AeShift2Reset = '0;
  localparam logic [OccW-1:0] ReservationReset = 9'd64;
  localparam logic [OccW-1:0] CapReset = 9'd96;
  localparam logic [GainW-1:0] GainReset = GainW'(GainUnity);
  localparam logic [ThrW-1:0] ThresholdReset = '1;
  localparam int unsigned BuiltCells = CFG.modules * MaxCells;

  typedef struct packed {
    logic                  valid;
    logic                  threshold;  // else a gain
    logic [CellIndexW-1:0] index;
    logic [ThrW-1:0]       value;
  } pending_t;

  // REQUEST DECODE
  logic                read_request;
  logic                write_request;
  logic [RegAddrW-1:0] address;
  logic [RegDataW-1:0] wdata;

  assign read_request = reg_req.valid && !reg_req.write;
  assign write_request = reg_req.valid && reg_req.write;
  assign address = reg_req.addr;
  assign wdata = reg_req.wdata;

  logic [           1:0] inject_offset;
  logic [           2:0] reservation_offset;
  logic [           2:0] cap_offset;
  logic [           4:0] mask_offset;
  logic [           8:0] gain_offset;
  logic [           9:0] threshold_offset;
  logic                  inject_hit;
  logic                  reservation_hit;
  logic                  cap_hit;
  logic                  mask_hit;
  logic                  gain_hit;
  logic                  threshold_hit;
  logic [   ModuleW-1:0] reservation_module;
  logic [   ModuleW-1:0] cap_module;
  logic [   ModuleW-1:0] mask_module;
  logic [CellIndexW-1:0] gain_index;
  logic [CellIndexW-1:0] threshold_index;
  logic [           2:0] mask_byte;

  assign inject_offset = 2'(address - RegEccInject);
  assign reservation_offset = 3'(address - RegReservation);
  assign cap_offset = 3'(address - RegCap);
  assign mask_offset = 5'(address - RegMask);
  assign gain_offset = 9'(address - RegGain);
  assign threshold_offset = 10'(address - RegThreshold);

  assign inject_hit = register_hit(address, RegEccInject, 4);
  assign reservation_hit = register_hit(address, RegReservation, 2 * MaxModules);
  assign cap_hit = register_hit(address, RegCap, 2 * MaxModules);
  assign mask_byte = mask_offset[2:0];
  assign mask_hit = register_hit(address, RegMask, 8 * MaxModules) && (mask_byte <= LastMaskByte);
  assign gain_hit = register_hit(address, RegGain, 2 * TotalCells);
  assign threshold_hit = register_hit(address, RegThreshold, 4 * TotalCells);

  assign reservation_module = reservation_offset[2:1];
  assign cap_module = cap_offset[2:1];
  assign mask_module = mask_offset[4:3];
  assign gain_index = gain_offset[8:1];
  assign threshold_index = threshold_offset[9:2];

  // SHADOW BYTES
  // One shadow serves every multi-byte register, indexed by byte position.
  logic [ShadowBytes-1:0][RegDataW-1:0] shadow;
  logic                                 shadow_write;
  logic                                 ae_shadow_write;
  logic [            2:0]               shadow_byte;
  logic [       OccW-1:0]               occupancy_word;
  logic [      GainW-1:0]               gain_word;
  logic [       ThrW-1:0]               threshold_word;
  logic [   MaxCells-1:0]               mask_word;

  always_comb begin
    shadow_write = 1'b0;
    shadow_byte  = '0;
    if (write_request) begin
      if ((reservation_hit && !reservation_offset[0]) || (cap_hit && !cap_offset[0])
          || (gain_hit && !gain_offset[0]) || ae_shadow_write) begin
        shadow_write = 1'b1;
      end
      if (threshold_hit && (threshold_offset[1:0] != 2'd3)) begin
        shadow_write = 1'b1;
        shadow_byte  = {1'b0, threshold_offset[1:0]};
      end
      if (inject_hit && (inject_offset != 2'd3)) begin
        shadow_write = 1'b1;
        shadow_byte  = {1'b0, inject_offset};
      end
      if (mask_hit && (mask_byte != LastMaskByte)) begin
        shadow_write = 1'b1;
        shadow_byte  = mask_byte;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
    end else if (shadow_write) begin
      shadow[shadow_byte] <= wdata;
    end
  end

  assign occupancy_word = {wdata[OccW-RegDataW-1:0], shadow[0]};
  assign gain_word = {wdata[GainW-RegDataW-1:0], shadow[0]};
  assign threshold_word = {shadow[2][ThrW-2*RegDataW-1:0], shadow[1:0]};
  assign mask_word = {wdata, shadow[4:0]};

  // CONTROL REGISTERS
  logic [ MaxModules-1:0]               enable_staged;
  logic [ MaxModules-1:0]               enable_active;
  logic [ LaneCountW-1:0]               out_lanes_staged;
  logic [ LaneCountW-1:0]               out_lanes_active;
  logic [   LaneHdrW-1:0]               ref_latency_staged;
  logic [   LaneHdrW-1:0]               ref_latency_active;
  logic [ LockCountW-1:0]               lock_good;
  logic [ LockCountW-1:0]               lock_bad;
  logic [      ModeW-1:0]               mode;
  logic [   BcCountW-1:0]               bc_count;
  logic [ RptPeriodW-1:0]               rpt_period;
  logic [ MaxModules-1:0][    OccW-1:0] reservation_staged;
  logic [ MaxModules-1:0][    OccW-1:0] reservation_active;
  logic [ MaxModules-1:0][    OccW-1:0] cap_staged;
  logic [ MaxModules-1:0][    OccW-1:0] cap_active;
  logic [ MaxModules-1:0][MaxCells-1:0] mask;
  logic [ MaxModules-1:0]               ae_select;
  logic [   AeWidthW-1:0]               ae_width;
  logic [  AeShift1W-1:0]               ae_shift1;
  logic [  AeShift2W-1:0]               ae_shift2;
  logic [ControlRegs-1:0]               control_upset;

  gdk_tmr_reg #(
      .WIDTH(MaxModules),
      .RESET_VALUE(EnableReset)
  ) u_enable_staged (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegEnable)),
      .load_value(wdata[MaxModules-1:0]),
      .value(enable_staged),
      .upset(control_upset[0])
  );

  gdk_tmr_reg #(
      .WIDTH(MaxModules),
      .RESET_VALUE(EnableReset)
  ) u_enable_active (
      .clk(clk),
      .rst_n(rst_n),
      .load(buffer_apply),
      .load_value(enable_staged),
      .value(enable_active),
      .upset(control_upset[1])
  );

  gdk_tmr_reg #(
      .WIDTH(LaneCountW),
      .RESET_VALUE(OutLanesReset)
  ) u_out_lanes_staged (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegOutLanes)),
      .load_value(wdata[LaneCountW-1:0]),
      .value(out_lanes_staged),
      .upset(control_upset[2])
  );

  gdk_tmr_reg #(
      .WIDTH(LaneCountW),
      .RESET_VALUE(OutLanesReset)
  ) u_out_lanes_active (
      .clk(clk),
      .rst_n(rst_n),
      .load(buffer_apply),
      .load_value(out_lanes_staged),
      .value(out_lanes_active),
      .upset(control_upset[3])
  );

  gdk_tmr_reg #(
      .WIDTH(LaneHdrW),
      .RESET_VALUE(RefLatencyReset)
  ) u_ref_latency_staged (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegRefLatency)),
      .load_value(wdata[LaneHdrW-1:0]),
      .value(ref_latency_staged),
      .upset(control_upset[4])
  );

  gdk_tmr_reg #(
      .WIDTH(LaneHdrW),
      .RESET_VALUE(RefLatencyReset)
  ) u_ref_latency_active (
      .clk(clk),
      .rst_n(rst_n),
      .load(tick.link_reset),
      .load_value(ref_latency_staged),
      .value(ref_latency_active),
      .upset(control_upset[5])
  );

  gdk_tmr_reg #(
      .WIDTH(LockCountW),
      .RESET_VALUE(LockGoodReset)
  ) u_lock_good (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegLockGood)),
      .load_value(wdata[LockCountW-1:0]),
      .value(lock_good),
      .upset(control_upset[6])
  );

  gdk_tmr_reg #(
      .WIDTH(LockCountW),
      .RESET_VALUE(LockBadReset)
  ) u_lock_bad (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegLockBad)),
      .load_value(wdata[LockCountW-1:0]),
      .value(lock_bad),
      .upset(control_upset[7])
  );

  gdk_tmr_reg #(
      .WIDTH(ModeW),
      .RESET_VALUE(ModeReset)
  ) u_mode (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegMode)),
      .load_value(wdata[ModeW-1:0]),
      .value(mode),
      .upset(control_upset[8])
  );

  gdk_tmr_reg #(
      .WIDTH(BcCountW),
      .RESET_VALUE(BcCountReset)
  ) u_bc_count (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegBcCount)),
      .load_value(wdata[BcCountW-1:0]),
      .value(bc_count),
      .upset(control_upset[9])
  );

  gdk_tmr_reg #(
      .WIDTH(RptPeriodW),
      .RESET_VALUE(RptPeriodReset)
  ) u_rpt_period (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegRptPeriod)),
      .load_value(wdata),
      .value(rpt_period),
      .upset(control_upset[10])
  );

  gdk_tmr_reg #(
      .WIDTH(MaxModules),
      .RESET_VALUE(AeSelectReset)
  ) u_ae_select (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegAeSelect)),
      .load_value(wdata[MaxModules-1:0]),
      .value(ae_select),
      .upset(control_upset[AeUpset])
  );

  gdk_tmr_reg #(
      .WIDTH(AeWidthW),
      .RESET_VALUE(AeWidthReset)
  ) u_ae_width (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegAeWidth)),
      .load_value(wdata[AeWidthW-1:0]),
      .value(ae_width),
      .upset(control_upset[AeUpset+1])
  );

  gdk_tmr_reg #(
      .WIDTH(AeShift1W),
      .RESET_VALUE(AeShift1Reset)
  ) u_ae_shift1 (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegAeShift1)),
      .load_value(wdata[AeShift1W-1:0]),
      .value(ae_shift1),
      .upset(control_upset[AeUpset+2])
  );

  gdk_tmr_reg #(
      .WIDTH(AeShift2W),
      .RESET_VALUE(AeShift2Reset)
  ) u_ae_shift2 (
      .clk(clk),
      .rst_n(rst_n),
      .load(write_request && (address == RegAeShift2)),
      .load_value(wdata[AeShift2W-1:0]),
      .value(ae_shift2),
      .upset(control_upset[AeUpset+3])
  );

  for (genvar m = 0; m < MaxModules; m++) begin : g_module
    gdk_tmr_reg #(
        .WIDTH(OccW),
        .RESET_VALUE(ReservationReset)
    ) u_reservation_staged (
        .clk(clk),
        .rst_n(rst_n),
        .load(write_request && reservation_hit && reservation_offset[0]
              && (reservation_module == m)),
        .load_value(occupancy_word),
        .value(reservation_staged[m]),
        .upset(control_upset[ModuleUpset+ModuleRegs*m])
    );

    gdk_tmr_reg #(
        .WIDTH(OccW),
        .RESET_VALUE(ReservationReset)
    ) u_reservation_active (
        .clk(clk),
        .rst_n(rst_n),
        .load(buffer_apply),
        .load_value(reservation_staged[m]),
        .value(reservation_active[m]),
        .upset(control_upset[ModuleUpset+ModuleRegs*m+1])
    );

    gdk_tmr_reg #(
        .WIDTH(OccW),
        .RESET_VALUE(CapReset)
    ) u_cap_staged (
        .clk(clk),
        .rst_n(rst_n),
        .load(write_request && cap_hit && cap_offset[0] && (cap_module == m)),
        .load_value(occupancy_word),
        .value(cap_staged[m]),
        .upset(control_upset[ModuleUpset+ModuleRegs*m+2])
    );

    gdk_tmr_reg #(
        .WIDTH(OccW),
        .RESET_VALUE(CapReset)
    ) u_cap_active (
        .clk(clk),
        .rst_n(rst_n),
        .load(buffer_apply),
        .load_value(cap_staged[m]),
        .value(cap_active[m]),
        .upset(control_upset[ModuleUpset+ModuleRegs*m+3])
    );

    gdk_tmr_reg #(
        .WIDTH(MaxCells),
        .RESET_VALUE('0)
    ) u_mask (
        .clk(clk),
        .rst_n(rst_n),
        .load(write_request && mask_hit && (mask_byte == LastMaskByte) && (mask_module == m)),
        .load_value(mask_word),
        .value(mask[m]),
        .upset(control_upset[ModuleUpset+ModuleRegs*m+4])
    );
  end

  // ECC INJECTION
  // The done pulse of the buffer clears only the arming bit, and a commit in the same cycle wins.
  gdk_inject_t inject_written;
  gdk_inject_t inject_next;
  logic        inject_commit;

  assign inject_commit = write_request && inject_hit && (inject_offset == 2'd3);

  always_comb begin
    inject_written = '{
        armed: wdata[0],
        two: wdata[1],
        index: shadow[0][GroupWordW-1:0],
        first: shadow[1][EntryBitW-1:0],
        second: shadow[2][EntryBitW-1:0]
    };
    inject_next = inject;
    inject_next.armed = 1'b0;
    if (inject_commit) begin
      inject_next = inject_written;
    end
  end

  gdk_tmr_reg #(
      .WIDTH($bits(gdk_inject_t)),
      .RESET_VALUE('0)
  ) u_ecc_inject (
      .clk(clk),
      .rst_n(rst_n),
      .load(inject_commit || inject_done),
      .load_value(inject_next),
      .value(inject),
      .upset(control_upset[InjectUpset])
  );

  // GAINS AND THRESHOLDS
  // A commit waits in one pending slot and is loaded in a cycle without
  // tick.first, so the new value shows from the start of a crossing slot.
  // A second commit in the very next cycle pushes the first one out at once
  // and can split a crossing. The I2C target never writes that fast.
  pending_t                                pending;
  logic                                    commit_gain;
  logic                                    commit_threshold;
  logic                                    apply;
  logic     [MaxModules-1:0][MaxCells-1:0] gain_upset;
  logic     [MaxModules-1:0][MaxCells-1:0] threshold_upset;

  assign commit_gain = write_request && gain_hit && gain_offset[0];
  assign commit_threshold = write_request && threshold_hit && (threshold_offset[1:0] == 2'd3);
  assign apply = pending.valid && (!tick.first || commit_gain || commit_threshold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (commit_gain) begin
      pending <= '{valid: 1'b1, threshold: 1'b0, index: gain_index, value: ThrW'(gain_word)};
    end else if (commit_threshold) begin
      pending <= '{valid: 1'b1, threshold: 1'b1, index: threshold_index, value: threshold_word};
    end else if (apply) begin
      pending.valid <= 1'b0;
    end
  end

  for (genvar c = 0; c < BuiltCells; c++) begin : g_cell
    gdk_tmr_reg #(
        .WIDTH(GainW),
        .RESET_VALUE(GainReset)
    ) u_gain (
        .clk(clk),
        .rst_n(rst_n),
        .load(apply && !pending.threshold && (pending.index == c)),
        .load_value(pending.value[GainW-1:0]),
        .value(gain[c]),
        .upset(gain_upset[c/MaxCells][c%MaxCells])
    );

    gdk_tmr_reg #(
        .WIDTH(ThrW),
        .RESET_VALUE(ThresholdReset)
    ) u_threshold (
        .clk(clk),
        .rst_n(rst_n),
        .load(apply && pending.threshold && (pending.index == c)),
        .load_value(pending.value),
        .value(threshold[c]),
        .upset(threshold_upset[c/MaxCells][c%MaxCells])
    );
  end

  // Only a reduced layout of this unit leaves modules out, and their cells keep the reset values.
  for (genvar c = BuiltCells; c < TotalCells; c++) begin : g_absent_cell
    assign gain[c] = GainReset;
    assign threshold[c] = ThresholdReset;
    assign gain_upset[c/MaxCells][c%MaxCells] = 1'b0;
    assign threshold_upset[c/MaxCells][c%MaxCells] = 1'b0;
  end

  // AUTOENCODER WEIGHTS
  gdk_ae_weights_t                ae_set;
  logic            [  AeRegs-1:0] ae_upset;
  logic            [RegDataW-1:0] ae_rdata;

  if (CFG.autoencoder) begin : g_ae
    gdk_regfile_ae #(
        .REGISTERS(AeRegs)
    ) u_ae (
        .clk(clk),
        .rst_n(rst_n),
        .run(tick.run),
        .first(tick.first),
        .write_request(write_request),
        .address(address),
        .wdata(wdata),
        .shadow_low(shadow[0]),
        .shadow_write(ae_shadow_write),
        .rdata(ae_rdata),
        .weights(ae_set),
        .upset(ae_upset)
    );
  end else begin : g_no_ae
    assign ae_shadow_write = 1'b0;
    assign ae_rdata = '0;
    assign ae_set = '0;
    assign ae_upset = '0;
  end

  assign ae_weights = ae_weights_t'(ae_set);

  // ACTIVE CONFIGURATION
  logic [MaxModules-1:0] module_mode_built;
  logic [MaxModules-1:0] ae_select_built;

  always_comb begin
    ctrl = '0;
    ctrl.enable = enable_active;
    ctrl.out_lanes = out_lanes_active;
    ctrl.reservation = reservation_active;
    ctrl.cap = cap_active;
    ctrl.ref_latency = ref_latency_active;
    ctrl.lock_good = lock_good;
    ctrl.lock_bad = lock_bad;
    ctrl.mask = mask;
    ctrl.bc_count = bc_count;
    ctrl.rpt_period = rpt_period;
    ctrl.ae_width = ae_width_used(ae_width);
    ctrl.ae_shift1 = ae_shift1;
    ctrl.ae_shift2 = ae_shift2;
    for (int m = 0; m < MaxModules; m++) begin
      ae_select_built[m] = ae_select[m] && (m < CFG.modules);
      ctrl.ae_select[m] = ae_select_built[m] && CFG.autoencoder;
      module_mode_built[m] = mode_built(CFG, gdk_mode_e'(mode[ModeCodeW*m+:ModeCodeW]));
      ctrl.mode[m] = module_mode_built[m] ? gdk_mode_e'(mode[ModeCodeW*m+:ModeCodeW])
          : MODE_THRESHOLD;
    end
  end

  // CONFIGURATION ERROR
  // The limit check runs once per lane count, so every loop in it folds to
  // constants and only the reservation sums remain as logic.
  gdk_cfg_error_t [LaneCounts-1:0] limit_error;
  gdk_cfg_error_t                  config_error_next;
  gdk_cfg_error_t                  config_error_bits;

  for (genvar lanes = 0; lanes < LaneCounts; lanes++) begin : g_limits
    assign limit_error[lanes] = check_limits(
        CFG, enable_staged, LaneCountW'(lanes), reservation_staged, cap_staged
    );
  end

  always_comb begin
    config_error_next = limit_error[out_lanes_staged];
    config_error_next.mode_not_built = !(&module_mode_built)
        || (!CFG.autoencoder && (ae_select_built != '0));
    config_error_next.ae_width_range = (ae_width == '0) || (ae_width > AeWidthW'(AeMaxWidth));
    config_error_next.n_range = (bc_count == '0) || (bc_count > BcCountW'(MaxBcCount));
    config_error_next.k_range = (rpt_period == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_error_bits <= '0;
    end else begin
      config_error_bits <= config_error_next;
    end
  end

  assign config_error = |config_error_bits;

  // UPSET COUNT
  logic [UpsetGroups-1:0][   MaxCells-1:0] upset_group;
  logic [UpsetGroups-1:0][GroupCountW-1:0] upset_group_count;
  logic [  UpsetSumW-1:0]                  upset_sum;
  logic [  UpsetSumW-1:0]                  upset_increment;

  always_comb begin
    upset_group[0] = MaxCells'(control_upset);
    for (int m = 0; m < MaxModules; m++) begin
      upset_group[1+m] = gain_upset[m];
      upset_group[1+MaxModules+m] = threshold_upset[m];
    end
    for (int group = 0; group < AeGroups; group++) begin
      upset_group[1+2*MaxModules+group] = MaxCells'(ae_upset >> (MaxCells * group));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upset_group_count <= '0;
      upset_increment   <= '0;
    end else begin
      for (int group = 0; group < UpsetGroups; group++) begin
        upset_group_count[group] <= GroupCountW'($countones(upset_group[group]));
      end
      upset_increment <= upset_sum;
    end
  end

  // Add the group counts in a balanced tree to keep the sum within one cycle. A chain of one
  // adder per group is too deep for the clock.
  logic [2*UpsetLeaves-1:1][UpsetSumW-1:0] upset_tree;

  always_comb begin
    upset_tree = '0;
    for (int group = 0; group < UpsetGroups; group++) begin
      upset_tree[UpsetLeaves+group] = UpsetSumW'(upset_group_count[group]);
    end
    for (int node = UpsetLeaves - 1; node >= 1; node--) begin
      upset_tree[node] = upset_tree[2*node] + upset_tree[2*node+1];
    end
  end

  assign upset_sum = upset_tree[1];

  // STATUS AND COUNTERS
  logic [RegDataW-1:0] status_rdata;

  gdk_regfile_status #(
      .req_t (req_t),
      .UpsetW(UpsetSumW)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .phase_locked(tick.run),
      .xid(tick.xid),
      .bunch(tick.bunch),
      .orbit(tick.orbit),
      .reg_req(reg_req),
      .config_error_bits(config_error_bits),
      .upset_increment(upset_increment),
      .timing_status(timing_status),
      .align_status(align_status),
      .alloc_status(alloc_status),
      .fmt_discarded(fmt_status.discarded),
      .fmt_corrected(fmt_status.corrected),
      .fmt_uncorrectable(fmt_status.uncorrectable),
      .rdata(status_rdata),
      .overflow(overflow),
      .ecc_error(ecc_error)
  );

  // READ DATA
  function automatic logic [RegDataW-1:0] select_byte(input logic [8*RegDataW-1:0] value,
                                                      input logic [2:0] index);
    return value[RegDataW*index+:RegDataW];
  endfunction

  logic [4*RegDataW-1:0] inject_read;
  logic [     GainW-1:0] gain_read;
  logic [      ThrW-1:0] threshold_read;
  logic [  RegDataW-1:0] config_rdata;

  logic [      OccW-1:0] reservation_read;
  logic [      OccW-1:0] cap_read;
  logic [  MaxCells-1:0] mask_read;

  always_comb begin
    gain_read = '0;
    threshold_read = '0;
    for (int c = 0; c < TotalCells; c++) begin
      gain_read |= gain[c] & {GainW{gain_index == CellIndexW'(c)}};
      threshold_read |= threshold[c] & {ThrW{threshold_index == CellIndexW'(c)}};
    end
    if (pending.valid && !pending.threshold && (pending.index == gain_index)) begin
      gain_read = pending.value[GainW-1:0];
    end
    if (pending.valid && pending.threshold && (pending.index == threshold_index)) begin
      threshold_read = pending.value;
    end
  end

  assign inject_read = {
    RegDataW'({inject.two, inject.armed}),
    RegDataW'(inject.second),
    RegDataW'(inject.first),
    RegDataW'(inject.index)
  };

  always_comb begin
    reservation_read = '0;
    cap_read = '0;
    mask_read = '0;
    for (int m = 0; m < MaxModules; m++) begin
      reservation_read |= reservation_staged[m] & {OccW{reservation_module == ModuleW'(m)}};
      cap_read |= cap_staged[m] & {OccW{cap_module == ModuleW'(m)}};
      mask_read |= mask[m] & {MaxCells{mask_module == ModuleW'(m)}};
    end
  end

  always_comb begin
    config_rdata = '0;
    case (address)
      RegChipId: config_rdata = ChipIdValue;
      RegRevision: config_rdata = RevisionValue;
      RegBuild:
      config_rdata = RegDataW'({CFG.autoencoder, CFG.repeater, CFG.super_cell, CFG.best_choice});
      RegEnable: config_rdata = RegDataW'(enable_staged);
      RegOutLanes: config_rdata = RegDataW'(out_lanes_staged);
      RegRefLatency: config_rdata = RegDataW'(ref_latency_staged);
      RegLockGood: config_rdata = RegDataW'(lock_good);
      RegLockBad: config_rdata = RegDataW'(lock_bad);
      RegMode: config_rdata = RegDataW'(mode);
      RegBcCount: config_rdata = RegDataW'(bc_count);
      RegRptPeriod: config_rdata = rpt_period;
      RegAeSelect: config_rdata = RegDataW'(ae_select);
      RegAeWidth: config_rdata = RegDataW'(ae_width);
      RegAeShift1: config_rdata = RegDataW'(ae_shift1);
      RegAeShift2: config_rdata = RegDataW'(ae_shift2);
      default: config_rdata = '0;
    endcase
    if (inject_hit) begin
      config_rdata = select_byte(64'(inject_read), {1'b0, inject_offset});
    end
    if (reservation_hit) begin
      config_rdata = select_byte(64'(reservation_read), {2'b0, reservation_offset[0]});
    end
    if (cap_hit) begin
      config_rdata = select_byte(64'(cap_read), {2'b0, cap_offset[0]});
    end
    if (mask_hit) begin
      config_rdata = select_byte(64'(mask_read), mask_byte);
    end
    if (gain_hit) begin
      config_rdata = select_byte(64'(gain_read), {2'b0, gain_offset[0]});
    end
    if (threshold_hit) begin
      config_rdata = select_byte(64'(threshold_read), {1'b0, threshold_offset[1:0]});
    end
  end

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.valid <= read_request;
      reg_rsp.rdata <= read_request ? (config_rdata | status_rdata | ae_rdata) : '0;
    end
  end

  // ASSERTIONS
  localparam int unsigned SwitchedW = MaxModules + LaneCountW + 2 * MaxModules * OccW;
  localparam logic [MaxModules-1:0] AeModules =
      CFG.autoencoder ? MaxModules'((1 << CFG.modules) - 1) : '0;

  logic [SwitchedW-1:0] switched;
  logic [LaneHdrW-1:0] latency;
  logic [TotalCells*(GainW+ThrW)-1:0] cell_settings;
  logic link_reset;
  logic running;
  logic cell_commit;
  logic [MaxModules-1:0] ae_selected;
  logic [AeWidthW-1:0] ae_width_active;

  assign switched = {ctrl.enable, ctrl.out_lanes, ctrl.reservation, ctrl.cap};
  assign latency = ctrl.ref_latency;
  assign cell_settings = {gain, threshold};
  assign link_reset = tick.link_reset;
  assign running = tick.run;
  assign cell_commit = commit_gain || commit_threshold;
  assign ae_selected = ctrl.ae_select;
  assign ae_width_active = ctrl.ae_width;

  // The reset is sampled by disable iff only, never by a flop.
  // verilator lint_off SYNCASYNCNET
  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) read_request |=> reg_rsp.valid);

  no_response_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) !read_request |=> !reg_rsp.valid);

  staged_at_switch :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(switched) |-> $past(buffer_apply));

  latency_at_link_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(latency) |-> $past(link_reset));

  ae_select_only_built :
  assert property (@(posedge clk) disable iff (!rst_n) (ae_selected & ~AeModules) == '0);

  ae_width_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ae_width_active != '0) && (ae_width_active <= AeWidthW'(AeMaxWidth)));

  // Kept on one line, the formatter splits every sampled-value call.
  // verilog_format: off
  property cell_settings_change;
    $changed(cell_settings) && running && $past(running) |-> tick.first || $past(cell_commit);
  endproperty
  // verilog_format: on

  cell_settings_at_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cell_settings_change);

  inject_committed :
  assert property (@(posedge clk) disable iff (!rst_n) inject_commit |=> inject == $past(
      inject_written
  ));

  inject_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_done && !inject_commit |=> !inject.armed);

  pending_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending.valid && !tick.first && !cell_commit |=> !pending.valid);
  // verilator lint_on SYNCASYNCNET

endmodule

// Buffer allocator: reservations, pool, caps, rotating grant and truncation.
module gdk_alloc
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type req_t = gdk_alloc_req_t,
    parameter type rsp_t = gdk_alloc_rsp_t,
    parameter type drain_t = gdk_drain_t,
    parameter type status_t = gdk_alloc_status_t
) (
    input  logic      clk,
    // rst_n also disables the assertions, which counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the buffer reset of tick and the buffer settings of ctrl are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdk_tick_t tick,
    input  gdk_ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      flush,         // buffer reset under way, discard decisions
    input  logic      buffer_apply,  // staged settings take effect
    input  req_t      alloc_req,
    output rsp_t      alloc_rsp,
    input  drain_t    drain,
    output status_t   status
);

  // LIMIT TABLES
  localparam int unsigned Modules = CFG.modules;
  localparam int unsigned LaneCodes = 2 ** LaneCountW;
  localparam int unsigned ValW = 12;  // signed, down to T - 3 * (511 + H)

  typedef logic signed [ValW-1:0] val_t;
  typedef logic [LaneCodes-1:0][OccW:0] table_t;

  function automatic table_t limit_table(input gdk_cfg_t cfg);
    table_t result;
    for (int unsigned lanes = 0; lanes < LaneCodes; lanes++) begin
      result[lanes] = (OccW + 1)'(occupancy_limit(cfg, lanes));
    end
    return result;
  endfunction

  function automatic table_t headroom_table(input gdk_cfg_t cfg);
    table_t result;
    for (int unsigned lanes = 0; lanes < LaneCodes; lanes++) begin
      result[lanes] = (OccW + 1)'(headroom(cfg, lanes));
    end
    return result;
  endfunction

  localparam table_t LimitTable = limit_table(CFG);
  localparam table_t HeadroomTable = headroom_table(CFG);

  // Largest T and H over the lane codes, and the lowest P - E * H the registers allow
  function automatic int table_peak(input table_t values);
    int result;
    result = 0;
    for (int lanes = 0; lanes < LaneCodes; lanes++) begin
      if (int'(values[lanes]) > result) begin
        result = int'(values[lanes]);
      end
    end
    return result;
  endfunction

  function automatic int pool_floor(input gdk_cfg_t cfg);
    int result;
    result = 0;
    for (int lanes = 1; lanes < LaneCodes; lanes++) begin
      int value;
      value = int'(occupancy_limit(cfg, lanes)) -
          int'(cfg.modules) * ((2 ** OccW - 1) + int'(headroom(cfg, lanes)));
      if (value < result) begin
        result = value;
      end
    end
    return result;
  endfunction

  localparam int LimitPeak = table_peak(LimitTable);
  localparam int HeadroomPeak = table_peak(HeadroomTable);
  localparam int PoolFloor = pool_floor(CFG);

  // ACTIVE LIMITS
  logic [LaneCountW-1:0] lanes;
  val_t                  room;
  val_t                  pool_room;
  val_t                  reserved_sum;

  always_comb begin
    if (ctrl.out_lanes == '0) begin
      lanes = LaneCountW'(1);
    end else if (int'(ctrl.out_lanes) > CFG.out_lanes) begin
      lanes = LaneCountW'(CFG.out_lanes);
    end else begin
      lanes = ctrl.out_lanes;
    end
    room = val_t'(HeadroomTable[lanes]);

    reserved_sum = '0;
    pool_room    = '0;
    for (int m = 0; m < Modules; m++) begin
      if (ctrl.enable[m]) begin
        reserved_sum = reserved_sum + val_t'(ctrl.reservation[m]);
        pool_room    = pool_room + room;
      end
    end
  end

  val_t                  limit_total;  // T
  val_t                  limit_pool;  // P
  val_t                  limit_pool_full;  // P - E * H
  val_t                  limit_reserved;
  val_t [MaxModules-1:0] limit_cap;
  val_t [MaxModules-1:0] limit_cap_full;  // C - H
  val_t [MaxModules-1:0] limit_reservation;
  logic [MaxModules-1:0] limit_enable;

  // Registered, so that the grant chain works with the settings that stage 1
  // used a cycle earlier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_total       <= '0;
      limit_pool        <= '0;
      limit_pool_full   <= '0;
      limit_reserved    <= '0;
      limit_cap         <= '0;
      limit_cap_full    <= '0;
      limit_reservation <= '0;
      limit_enable      <= '0;
    end else begin
      limit_total     <= val_t'(LimitTable[lanes]);
      limit_pool      <= val_t'(LimitTable[lanes]) - reserved_sum;
      limit_pool_full <= val_t'(LimitTable[lanes]) - reserved_sum - pool_room;
      limit_reserved  <= reserved_sum;
      for (int m = 0; m < MaxModules; m++) begin
        limit_cap[m]         <= val_t'(ctrl.cap[m]);
        limit_cap_full[m]    <= val_t'(ctrl.cap[m]) - room;
        limit_reservation[m] <= val_t'(ctrl.reservation[m]);
        limit_enable[m]      <= (m < Modules) && ctrl.enable[m];
      end
    end
  end

  // OCCUPANCY
  logic [MaxModules-1:0][OccW-1:0] occupancy;
  logic [MaxModules-1:0][OccW-1:0] granted_words;
  logic                            decide;

  // STAGE 1: PER-MODULE TERMS
  // Each module's own terms do not depend on the other decisions of the
  // crossing, so they are formed a cycle ahead of the grant chain. The pool
  // use of the other modules is summed apart from the module's own, which
  // keeps the reservation path from the register file short. The sum is only
  // read for an enabled module, whose own use it then leaves out exactly.
  val_t [MaxModules-1:0]           pool_now;
  val_t [MaxModules-1:0]           pool_full;
  val_t [MaxModules-1:0]           pool_truncated;
  val_t [MaxModules-1:0]           pool_others;
  val_t [MaxModules-1:0]           step_full;
  val_t [MaxModules-1:0]           step_truncated;
  logic [MaxModules-1:0]           own_full;
  logic [MaxModules-1:0]           own_truncated;
  val_t                            occupancy_total;

  val_t [MaxModules-1:0]           above_now;  // occupancy over the reservation
  val_t [MaxModules-1:0]           above_full;
  val_t [MaxModules-1:0]           above_truncated;

  always_comb begin
    occupancy_total = '0;
    for (int m = 0; m < MaxModules; m++) begin
      above_now[m]       = val_t'(occupancy[m]) - val_t'(ctrl.reservation[m]);
      above_full[m]      = above_now[m] + val_t'(alloc_req.words[m]);
      above_truncated[m] = above_now[m] + val_t'(1);
      own_full[m]        = above_full[m] <= val_t'(0);
      own_truncated[m]   = above_truncated[m] <= val_t'(0);
      pool_now[m]        = (above_now[m] > val_t'(0)) ? above_now[m] : '0;
      pool_full[m]       = own_full[m] ? '0 : above_full[m];
      pool_truncated[m]  = own_truncated[m] ? '0 : above_truncated[m];
      step_full[m]       = pool_full[m] - pool_now[m];
      step_truncated[m]  = pool_truncated[m] - pool_now[m];
      occupancy_total    = occupancy_total + val_t'(occupancy[m]);
    end

    for (int m = 0; m < MaxModules; m++) begin
      pool_others[m] = '0;
      for (int other = 0; other < Modules; other++) begin
        if (other != m && ctrl.enable[other]) begin
          pool_others[m] = pool_others[m] + pool_now[other];
        end
      end
    end
  end

  logic stage_valid;
  logic [MaxModules-1:0][LenW-1:0] stage_words;
  logic [MaxModules-1:0] stage_own_full;
  logic [MaxModules-1:0] stage_own_truncated;
  val_t [MaxModules-1:0] stage_pool_full;  // pool use after the full packet
  val_t [MaxModules-1:0] stage_pool_truncated;
  val_t [MaxModules-1:0] stage_step_full;  // change of the total pool use
  val_t [MaxModules-1:0] stage_step_truncated;
  val_t [MaxModules-1:0] stage_total_full;  // total with the packet, without the modules ahead
  val_t stage_total_truncated;
  val_t [MaxModules-1:0] stage_pool_after_full;  // pool use with the packet, modules ahead left out
  val_t [MaxModules-1:0] stage_pool_after_truncated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid                <= 1'b0;
      stage_words                <= '0;
      stage_own_full             <= '0;
      stage_own_truncated        <= '0;
      stage_pool_full            <= '0;
      stage_pool_truncated       <= '0;
      stage_step_full            <= '0;
      stage_step_truncated       <= '0;
      stage_total_full           <= '0;
      stage_total_truncated      <= '0;
      stage_pool_after_full      <= '0;
      stage_pool_after_truncated <= '0;
    end else begin
      stage_valid <= alloc_req.valid;
      if (alloc_req.valid) begin
        stage_words           <= alloc_req.words;
        stage_own_full        <= own_full;
        stage_own_truncated   <= own_truncated;
        stage_total_truncated <= occupancy_total + val_t'(1);
        for (int m = 0; m < MaxModules; m++) begin
          stage_pool_full[m]            <= pool_full[m];
          stage_pool_truncated[m]       <= pool_truncated[m];
          stage_step_full[m]            <= step_full[m];
          stage_step_truncated[m]       <= step_truncated[m];
          stage_total_full[m]           <= occupancy_total + val_t'(alloc_req.words[m]);
          stage_pool_after_full[m]      <= pool_others[m] + pool_full[m];
          stage_pool_after_truncated[m] <= pool_others[m] + pool_truncated[m];
        end
      end
    end
  end

  // STAGE 2: GRANT CHAIN
  // The fits of every module are formed in parallel for each outcome of the
  // one or two modules ahead of it in grant order, and the chain only selects
  // among them. Three adders and compares in series do not close at 80 MHz.
  typedef enum logic [1:0] {
    GRANT_NONE,
    GRANT_FULL,
    GRANT_TRUNCATED
  } grant_e;

  localparam int unsigned Outcomes = 3;

  // Module that decides distance places ahead of m
  function automatic int unsigned ahead(input int unsigned m, input int unsigned distance);
    int unsigned result;
    result = m;
    for (int unsigned step = 0; step < distance; step++) begin
      result = (result == 0) ? Modules - 1 : result - 1;
    end
    return result;
  endfunction

  function automatic grant_e decision(input logic active, input logic full, input logic truncated);
    if (!active) begin
      return GRANT_NONE;
    end else if (full) begin
      return GRANT_FULL;
    end else if (truncated) begin
      return GRANT_TRUNCATED;
    end
    return GRANT_NONE;
  endfunction

  logic   [   ModuleW-1:0]                             grant_start;
  logic   [MaxModules-1:0]                             error_pending;
  logic   [MaxModules-1:0]                             grant_active;  // decided, not flushed
  logic   [MaxModules-1:0]                             grant_write;
  logic   [MaxModules-1:0]                             grant_truncate;
  logic   [MaxModules-1:0]                             grant_drop;
  logic   [MaxModules-1:0]                             grant_discard;
  logic   [MaxModules-1:0]                             grant_in_reservation;
  val_t   [MaxModules-1:0][Outcomes-1:0]               total_step;
  val_t   [MaxModules-1:0][Outcomes-1:0]               pool_step;
  logic   [MaxModules-1:0][Outcomes-1:0][Outcomes-1:0] full_fits;  // by the outcomes ahead
  logic   [MaxModules-1:0][Outcomes-1:0][Outcomes-1:0] truncated_fits;
  grant_e [MaxModules-1:0]                             outcome;

  // Fits for every outcome ahead
  always_comb begin
    for (int m = 0; m < MaxModules; m++) begin
      total_step[m][GRANT_NONE]      = '0;
      total_step[m][GRANT_FULL]      = val_t'(stage_words[m]);
      total_step[m][GRANT_TRUNCATED] = val_t'(1);
      pool_step[m][GRANT_NONE]       = '0;
      pool_step[m][GRANT_FULL]       = stage_step_full[m];
      pool_step[m][GRANT_TRUNCATED]  = stage_step_truncated[m];
    end

    for (int m = 0; m < MaxModules; m++) begin
      int unsigned first_ahead;
      int unsigned second_ahead;
      first_ahead  = ahead(m, 1);
      second_ahead = ahead(m, 2);
      for (int first = 0; first < Outcomes; first++) begin
        for (int second = 0; second < Outcomes; second++) begin
          val_t total_ahead;
          val_t pool_ahead;
          total_ahead = total_step[first_ahead][first] + total_step[second_ahead][second];
          pool_ahead = pool_step[first_ahead][first] + pool_step[second_ahead][second];
          full_fits[m][first][second] = (stage_total_full[m] + total_ahead <= limit_total)
              && (stage_own_full[m]
                  || ((stage_pool_full[m] <= limit_cap_full[m])
                      && (stage_pool_after_full[m] + pool_ahead <= limit_pool_full)));
          truncated_fits[m][first][second] = (stage_total_truncated + total_ahead <= limit_total)
              && (stage_own_truncated[m]
                  || ((stage_pool_truncated[m] <= limit_cap[m])
                      && (stage_pool_after_truncated[m] + pool_ahead <= limit_pool)));
        end
      end
    end
  end

  // Chain for every grant start
  always_comb begin
    for (int m = 0; m < MaxModules; m++) begin
      grant_active[m] = stage_valid && limit_enable[m] && !flush;
      outcome[m]      = GRANT_NONE;
    end

    for (int start = 0; start < Modules; start++) begin
      grant_e [MaxModules-1:0] chain;
      for (int m = 0; m < MaxModules; m++) begin
        chain[m] = GRANT_NONE;
      end
      for (int step = 0; step < Modules; step++) begin
        int unsigned m;
        grant_e      first;
        grant_e      second;
        m = (start + step >= Modules) ? start + step - Modules : start + step;
        first = (step >= 1) ? chain[ahead(m, 1)] : GRANT_NONE;
        second = (step >= 2) ? chain[ahead(m, 2)] : GRANT_NONE;
        chain[m] = decision(grant_active[m], full_fits[m][first][second],
                            truncated_fits[m][first][second]);
      end
      if (int'(grant_start) == start) begin
        outcome = chain;
      end
    end

    for (int m = 0; m < MaxModules; m++) begin
      grant_write[m]          = outcome[m] != GRANT_NONE;
      grant_truncate[m]       = outcome[m] == GRANT_TRUNCATED;
      grant_drop[m]           = grant_active[m] && outcome[m] == GRANT_NONE;
      grant_discard[m]        = stage_valid && limit_enable[m] && flush;
      grant_in_reservation[m] = stage_own_full[m];
      unique case (outcome[m])
        GRANT_FULL:      granted_words[m] = OccW'(stage_words[m]);
        GRANT_TRUNCATED: granted_words[m] = OccW'(1);
        default:         granted_words[m] = '0;
      endcase
    end
  end

  assign decide = stage_valid && !flush;

  // RESPONSE AND STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_rsp <= '0;
      status    <= '0;
    end else begin
      alloc_rsp.valid    <= stage_valid;
      alloc_rsp.write    <= grant_write;
      alloc_rsp.truncate <= grant_truncate;
      alloc_rsp.error    <= grant_write & error_pending;
      status.accepted    <= grant_write & ~grant_truncate;
      status.truncated   <= grant_truncate;
      status.dropped     <= grant_drop;
      status.discarded   <= grant_discard;
      status.overflow    <= |grant_drop;
    end
  end

  // PENDING ERROR FLAG
  // A drop leaves the flag pending for the module's next written packet. The
  // packets granted from the one that took the flag on are counted from the
  // registered response, and a buffer reset that discards at least that many
  // packets of the module has discarded the flagged one, so the flag is pending
  // again. Once the flagged packet has started, the count stays above the
  // packets of the module that any later discard can find.
  localparam logic [OccW-1:0] FlagCountMax = '1;  // more packets than the buffer holds

  logic [MaxModules-1:0][OccW-1:0] flag_behind;  // 0 while no flagged packet can be discarded
  logic [MaxModules-1:0][OccW-1:0] flag_next;
  logic [MaxModules-1:0]           flag_discarded;

  always_comb begin
    for (int m = 0; m < MaxModules; m++) begin
      logic [OccW-1:0] left;
      flag_discarded[m] = flag_behind[m] != '0 && drain.discarded[m] >= flag_behind[m];
      left = (drain.discarded[m] >= flag_behind[m]) ? '0 : flag_behind[m] - drain.discarded[m];
      if (alloc_rsp.write[m] && alloc_rsp.error[m]) begin
        flag_next[m] = OccW'(1);
      end else if (alloc_rsp.write[m] && left != '0 && left != FlagCountMax) begin
        flag_next[m] = left + 1'b1;
      end else begin
        flag_next[m] = left;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pending <= '0;
      flag_behind   <= '0;
    end else begin
      error_pending <= (error_pending & ~grant_write) | grant_drop | flag_discarded;
      flag_behind   <= flag_next;
    end
  end

  // OCCUPANCY AND GRANT START
  // The occupancy after each outcome is formed beside the fits, so the chain
  // only selects it. The buffer is emptied by the time the flush ends, so the
  // occupancy is held at zero for the whole flush and drains reported
  // meanwhile are ignored.
  logic [MaxModules-1:0][    OccW-1:0]           drained;
  logic [MaxModules-1:0][Outcomes-1:0][OccW-1:0] next_occupancy;

  always_comb begin
    for (int m = 0; m < MaxModules; m++) begin
      drained[m] = occupancy[m] - (drain.valid ? OccW'(drain.words[m]) : OccW'(0));
      next_occupancy[m][GRANT_NONE] = drained[m];
      next_occupancy[m][GRANT_FULL] = drained[m] + OccW'(stage_words[m]);
      next_occupancy[m][GRANT_TRUNCATED] = drained[m] + OccW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy   <= '0;
      grant_start <= '0;
    end else if (flush) begin
      occupancy   <= '0;
      grant_start <= '0;
    end else begin
      for (int m = 0; m < MaxModules; m++) begin
        unique case (outcome[m])
          GRANT_FULL:      occupancy[m] <= next_occupancy[m][GRANT_FULL];
          GRANT_TRUNCATED: occupancy[m] <= next_occupancy[m][GRANT_TRUNCATED];
          default:         occupancy[m] <= next_occupancy[m][GRANT_NONE];
        endcase
      end
      if (decide) begin
        grant_start <= (int'(grant_start) == Modules - 1) ? '0 : grant_start + 1'b1;
      end
    end
  end

  // ASSERTIONS
  if (AllocLatency != 2) begin : g_latency
    $error("the allocator answers in two cycles");
  end

  // H is larger than K, so the tables and the signed limits are checked against their widths.
  if (LimitPeak >= 2 ** (OccW + 1) || HeadroomPeak >= 2 ** (OccW + 1)) begin : g_table_width
    $error("allocator limit tables: T or H does not fit the table width");
  end

  if (PoolFloor < -(2 ** (ValW - 1))) begin : g_value_width
    $error("allocator limits: P - E * H does not fit the signed width");
  end

  // The formal reader takes no implication or sequence, so these checks are left
  // out when FORMAL is defined and serve simulation only.
`ifndef FORMAL
  logic [OccW+1:0] occupancy_sum;
  always_comb begin
    occupancy_sum = '0;
    for (int m = 0; m < MaxModules; m++) begin
      occupancy_sum = occupancy_sum + (OccW + 2)'(occupancy[m]);
    end
  end

  for (genvar m = 0; m < MaxModules; m++) begin : g_module_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        drain.valid && !flush |-> OccW'(drain.words[m]) <= occupancy[m] + granted_words[m]);

    assert property (@(posedge clk) disable iff (!rst_n)
        !flush && limit_enable[m] |->
        val_t'(occupancy[m]) <= limit_reservation[m] + limit_cap[m]);

    assert property (@(posedge clk) disable iff (!rst_n)
        decide && limit_enable[m] && grant_in_reservation[m] && (limit_reserved <= limit_total)
        |-> grant_write[m] && !grant_truncate[m]);

    if (m >= Modules) begin : g_unbuilt
      assert property (@(posedge clk) disable iff (!rst_n) occupancy[m] == '0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !flush |-> val_t'(occupancy_sum) <= limit_total);

  assert property (@(posedge clk) disable iff (!rst_n) occupancy_sum <= (OccW + 2)'(CFG.depth));

  assert property (@(posedge clk) disable iff (!rst_n) alloc_req.valid |-> ##AllocLatency alloc_rsp.valid);

  assert property (@(posedge clk) disable iff (!rst_n) alloc_rsp.valid |-> $past(
      alloc_req.valid, AllocLatency
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_rsp.truncate & ~alloc_rsp.write) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) flush |=> occupancy == '0);

  assert property (@(posedge clk) disable iff (!rst_n) buffer_apply |-> flush);

  assert property (@(posedge clk) disable iff (!rst_n) tick.buffer_reset |-> flush);

  // Discards are reported after the last grant before the flush and before the first after it
  assert property (@(posedge clk) disable iff (!rst_n)
      drain.discarded != '0 |-> !decide && alloc_rsp.write == '0);

  // With C >= H and sum(R) + E * H <= T at the lane count in use, no packet is dropped.
  logic config_valid;
  always_comb begin
    config_valid = limit_pool_full >= val_t'(0);
    for (int m = 0; m < MaxModules; m++) begin
      if (limit_enable[m] && limit_cap_full[m] < val_t'(0)) begin
        config_valid = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) decide && config_valid |-> grant_drop == '0);

  // Drains follow the voted module tags, so no row drains more than a module holds
  for (genvar m = 0; m < MaxModules; m++) begin : g_drain_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        drain.valid && !flush |-> OccW'(drain.words[m]) <= occupancy[m]);
  end
`endif

endmodule

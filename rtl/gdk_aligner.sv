// Input aligner: 36 lanes brought to one crossing and handed over with its token.
module gdk_aligner
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type out_t = gdk_aligned_t,
    parameter type status_t = gdk_align_status_t
) (
    input  logic                                clk,
    // verilator lint_off SYNCASYNCNET
    // Only the assertions use rst_n synchronously, in disable iff
    input  logic                                rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Counters and buffer settings in tick and ctrl belong to other units
    input  gdk_tick_t                           tick,
    input  gdk_ctrl_t                           ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [MaxLanes-1:0][WordW-1:0] lane_word,
    input  logic      [MaxLanes-1:0]            lane_valid,
    output out_t                                aligned,
    output status_t                             status
);

  localparam int unsigned Lanes = CFG.modules * CFG.lanes;

  // CROSSING PHASE
  logic                second;
  logic [    XidW-1:0] word_xid;
  logic                latency_load;
  logic [LaneHdrW-1:0] ref_latency;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second   <= 1'b0;
      word_xid <= '0;
    end else begin
      second   <= tick.first;
      word_xid <= tick.xid;
    end
  end

  // The active reference latency appears in the cycle after the link reset, so it is
  // taken one cycle late. The load flag resets to 1 to pick up the value after chip reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_load <= 1'b1;
      ref_latency  <= '0;
    end else begin
      latency_load <= tick.first && tick.link_reset;
      if (latency_load) begin
        ref_latency <= ctrl.ref_latency;
      end
    end
  end

  // LOCK THRESHOLDS
  // Registered so that the offset search starts from flops. A lock_good of 0 acts as 1,
  // and a lock_bad of 0 needs no mapping because a lane only compares it with a nonzero sum.
  logic [LockCountW-1:0] good_before;
  logic [LockCountW-1:0] bad_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_before <= '0;
      bad_need    <= LockCountW'(1);
    end else begin
      good_before <= (ctrl.lock_good == '0) ? '0 : ctrl.lock_good - LockCountW'(1);
      bad_need    <= ctrl.lock_bad;
    end
  end

  // ALIGNED CROSSING COUNTER
  logic [ResetAgeDepth-1:0] counter_reset_age;
  logic [ResetAgeDepth-1:0] below_latency;
  logic                     reset_in_flight;
  logic                     reset_arrives;
  logic [         XidW-1:0] aligned_xid;

  logic [ResetAgeDepth-1:0] at_latency;
  logic                     aligned_restart;
  logic                     first_aligned;  // no crossing aligned since the chip reset

  always_comb begin
    for (int k = 0; k < ResetAgeDepth; k++) begin
      below_latency[k] = (k < int'(ref_latency));
      at_latency[k]    = (k == int'(ref_latency));
    end
  end

  // Crossings sent before a counter reset count up until the first one sent after it leaves
  // the delay line, and that one restarts at 0. Every reset is tracked on its own, so a second
  // reset in flight does not keep the count of the first from restarting.
  assign reset_in_flight = |(counter_reset_age & below_latency);
  assign reset_arrives   = |(counter_reset_age & at_latency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_reset_age <= '0;
      aligned_xid       <= '0;
      aligned_restart   <= 1'b0;
    end else if (tick.first) begin
      counter_reset_age <= {counter_reset_age[ResetAgeDepth-2:0], tick.counter_reset};
      aligned_restart   <= reset_arrives;
      if (reset_arrives) begin
        aligned_xid <= '0;
      end else if (reset_in_flight) begin
        aligned_xid <= aligned_xid + XidW'(1);
      end else begin
        aligned_xid <= word_xid - XidW'(ref_latency);
      end
    end
  end

  // LANES
  logic [MaxLanes-1:0][WordW-1:0] raw_word;
  logic [MaxLanes-1:0][WordW-1:0] lane_out;
  logic [MaxLanes-1:0]            usable;
  logic [MaxLanes-1:0]            mismatch;
  logic [MaxLanes-1:0]            locked;
  logic [MaxLanes-1:0]            gained;
  logic [MaxLanes-1:0]            lost;

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_lane
    if (lane < Lanes) begin : g_used
      gdk_lane_align u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .first            (tick.first),
          .second           (second),
          .link_reset       (tick.link_reset),
          .word_xid         (word_xid[LaneHdrW-1:0]),
          .ref_latency      (ref_latency),
          .good_before      (good_before),
          .bad_need         (bad_need),
          .counter_reset_age(counter_reset_age),
          .expected_header  (aligned_xid[LaneHdrW-1:0]),
          .lane_word        (lane_word[lane]),
          .lane_valid       (lane_valid[lane]),
          .raw_word         (raw_word[lane]),
          .aligned_word     (lane_out[lane]),
          .usable           (usable[lane]),
          .mismatch         (mismatch[lane]),
          .locked           (locked[lane]),
          .gained           (gained[lane]),
          .lost             (lost[lane])
      );
    end else begin : g_absent
      assign raw_word[lane] = '0;
      assign lane_out[lane] = '0;
      assign usable[lane]   = 1'b0;
      assign mismatch[lane] = 1'b0;
      assign locked[lane]   = 1'b0;
      assign gained[lane]   = 1'b0;
      assign lost[lane]     = 1'b0;
    end
  end

  // MODULE ERRORS AND COUNTS
  logic [    MaxModules-1:0]                       module_error;
  logic [    MaxModules-1:0][ModuleLaneCountW-1:0] gained_count;
  logic [    MaxModules-1:0][ModuleLaneCountW-1:0] lost_count;
  logic [ChipLaneCountW-1:0]                       mismatch_count;

  always_comb begin
    module_error = '0;
    gained_count = '0;
    lost_count   = '0;
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      module_error[lane/CFG.lanes] |= !usable[lane];
      gained_count[lane/CFG.lanes] += ModuleLaneCountW'(gained[lane]);
      lost_count[lane/CFG.lanes] += ModuleLaneCountW'(lost[lane]);
    end
  end

  always_comb begin
    mismatch_count = '0;
    for (int lane = 0; lane < MaxLanes; lane++) begin
      mismatch_count += ChipLaneCountW'(mismatch[lane]);
    end
  end

  // OUTPUT REGISTER
  logic [MaxLanes-1:0] usable_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned       <= '0;
      usable_held   <= '0;
      first_aligned <= 1'b1;
    end else begin
      aligned.valid <= second;
      if (second) begin
        first_aligned            <= 1'b0;
        aligned.word             <= lane_out;
        aligned.token.xid        <= aligned_xid;
        aligned.token.restart    <= aligned_restart || first_aligned;
        aligned.token.error      <= module_error;
        aligned.token.mode       <= ctrl.mode;
        aligned.token.mask       <= ctrl.mask;
        aligned.token.bc_count   <= ctrl.bc_count;
        aligned.token.rpt_period <= ctrl.rpt_period;
        aligned.token.ae_select  <= ctrl.ae_select;
        aligned.token.ae_width   <= ctrl.ae_width;
        aligned.token.ae_shift1  <= ctrl.ae_shift1;
        aligned.token.ae_shift2  <= ctrl.ae_shift2;
        usable_held              <= usable;
      end
    end
  end

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status.lane_locked  <= locked;
      status.lock_loss    <= lost_count;
      status.relock       <= gained_count;
      status.xid_mismatch <= tick.first ? mismatch_count : '0;
      status.snap_valid   <= tick.first && tick.snapshot;
      if (tick.first && tick.snapshot) begin
        status.snap_word <= raw_word;
      end
    end
  end

  // ASSERTIONS
  initial begin
    build_fits_ports : assert (Lanes <= MaxLanes && CFG.modules <= MaxModules);
  end

  aligned_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |-> tick.first);

  phases_apart :
  assert property (@(posedge clk) disable iff (!rst_n) tick.first |-> !second);

  aligned_after_second :
  assert property (@(posedge clk) disable iff (!rst_n) second |=> aligned.valid);

  words_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |=> $stable(aligned.word));

  token_holds :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |=> $stable(aligned.token));

  restart_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick.first && reset_arrives |=> aligned_xid == '0);

  snapshot_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) status.snap_valid |=> !status.snap_valid);

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_check
    if (lane < Lanes) begin : g_used
      unused_lane_flags_error :
      assert property (@(posedge clk) disable iff (!rst_n)
          aligned.valid && !usable_held[lane] |-> aligned.token.error[lane/CFG.lanes]);

      unused_lane_codes_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          aligned.valid && !usable_held[lane] |->
          aligned.word[lane][WordW-LaneHdrW-1:0] == '0);

      header_matches_xid :
      assert property (@(posedge clk) disable iff (!rst_n)
          aligned.valid |->
          aligned.word[lane][WordW-1-:LaneHdrW] == aligned.token.xid[LaneHdrW-1:0]);
    end
  end

endmodule

// One input lane: header search, lock, latency measurement and delay line.
module gdk_lane_align
  import gdk_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Only the assertions use rst_n synchronously, in disable iff
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic first,  // first cycle of a crossing
    input logic second,  // second cycle of a crossing
    input logic link_reset,  // with first
    input logic [LaneHdrW-1:0] word_xid,  // crossing of the newest word, mod 16
    input logic [LaneHdrW-1:0] ref_latency,
    input logic [LockCountW-1:0] good_before,  // count an offset needs before its locking header
    input logic [LockCountW-1:0] bad_need,  // bad events that lose lock
    input logic [ResetAgeDepth-1:0] counter_reset_age,  // bit k: reset k crossings before word_xid
    input logic [LaneHdrW-1:0] expected_header,  // aligned crossing mod 16, second cycle
    input logic [WordW-1:0] lane_word,
    input logic lane_valid,
    output logic [WordW-1:0] raw_word,
    output logic [WordW-1:0] aligned_word,  // second cycle
    output logic usable,  // second cycle
    output logic mismatch,  // from the second cycle until the next one
    output logic locked,
    output logic gained,  // second cycle
    output logic lost  // second cycle
);

  localparam int unsigned Offsets = WordW;
  localparam int unsigned OffsetW = $clog2(WordW);
  localparam int unsigned MaxDelay = 7;
  localparam int unsigned DelayW = 3;
  localparam int unsigned RunW = 4;

  typedef enum logic {
    LANE_SEARCH,
    LANE_LOCKED
  } lane_state_e;

  // INPUT REGISTER
  logic [WordW-1:0] word_new;
  logic             seen_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_new <= '0;
      seen_new <= 1'b0;
    end else begin
      if (lane_valid) begin
        word_new <= lane_word;
      end
      seen_new <= first ? lane_valid : (seen_new | lane_valid);
    end
  end

  assign raw_word = word_new;

  // WORD HISTORY
  logic [WordW-1:0] word_mid;
  logic [WordW-1:0] word_old;
  logic             seen_mid;
  logic             seen_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_mid <= '0;
      word_old <= '0;
      seen_mid <= 1'b0;
      seen_old <= 1'b0;
    end else if (first) begin
      word_mid <= word_new;
      word_old <= word_mid;
      seen_mid <= seen_new;
      seen_old <= seen_mid;
    end
  end

  // HEADER SEARCH
  // Offset o takes the low o bits of the older word and the high 32 - o bits of the
  // newer one, so a word that is not slipped is used in the crossing it arrives in.
  logic [ 2*WordW-1:0]               pair_new;
  logic [ 2*WordW-1:0]               pair_old;
  logic [ Offsets-1:0][LaneHdrW-1:0] header_new;
  logic [ Offsets-1:0]               present;
  logic [ Offsets-1:0]               good;
  logic [ Offsets-1:0][    RunW-1:0] count;
  logic [ Offsets-1:0][    RunW-1:0] count_next;
  logic [ Offsets-1:0]               ready;
  logic [ OffsetW-1:0]               lowest;
  logic [LaneHdrW-1:0]               lock_header;
  logic                              any_ready;

  assign pair_new = {word_mid, word_new};
  assign pair_old = {word_old, word_mid};

  // A lock clears every count, so no count passes 15
  always_comb begin
    for (int o = 0; o < Offsets; o++) begin
      header_new[o] = pair_new[WordW-1+o-:LaneHdrW];
      present[o] = seen_new && seen_mid && (o == 0 || seen_old);
      good[o] = present[o] && (header_new[o] == pair_old[WordW-1+o-:LaneHdrW] + LaneHdrW'(1));
      count_next[o] = good[o] ? count[o] + RunW'(1) : '0;
      ready[o] = good[o] && (count[o] >= good_before);
    end
  end

  // The lowest ready offset and its header are found by a tree of 2:1 choices, five levels
  // deep, because a priority loop over 32 offsets can come out of synthesis as one long chain.
  logic [OffsetW:0][Offsets-1:0]               tree_ready;
  logic [OffsetW:0][Offsets-1:0][ OffsetW-1:0] tree_offset;
  logic [OffsetW:0][Offsets-1:0][LaneHdrW-1:0] tree_header;

  always_comb begin
    tree_ready  = '0;
    tree_offset = '0;
    tree_header = '0;
    for (int o = 0; o < Offsets; o++) begin
      tree_ready[0][o]  = ready[o];
      tree_offset[0][o] = OffsetW'(o);
      tree_header[0][o] = header_new[o];
    end
    for (int level = 0; level < OffsetW; level++) begin
      for (int n = 0; n < (Offsets >> (level + 1)); n++) begin
        tree_ready[level+1][n] = tree_ready[level][2*n] || tree_ready[level][2*n+1];
        if (tree_ready[level][2*n]) begin
          tree_offset[level+1][n] = tree_offset[level][2*n];
          tree_header[level+1][n] = tree_header[level][2*n];
        end else begin
          tree_offset[level+1][n] = tree_offset[level][2*n+1];
          tree_header[level+1][n] = tree_header[level][2*n+1];
        end
      end
    end
  end

  assign any_ready   = tree_ready[OffsetW][0];
  assign lowest      = tree_offset[OffsetW][0];
  assign lock_header = tree_header[OffsetW][0];

  // LOCK STATE
  lane_state_e                state;
  lane_state_e                state_next;
  logic        [ OffsetW-1:0] offset;
  logic        [ OffsetW-1:0] offset_next;
  logic        [    RunW-1:0] run;
  logic        [    RunW-1:0] run_next;
  logic        [LaneHdrW-1:0] latency;
  logic        [LaneHdrW-1:0] latency_next;
  logic        [LaneHdrW-1:0] delay;
  logic        [LaneHdrW-1:0] delay_next;
  logic                       in_range;
  logic                       in_range_next;
  logic        [LaneHdrW-1:0] delay_base;
  logic                       restart_step;
  logic                       header_good;
  logic        [         1:0] bad_events;
  logic        [      RunW:0] bad_sum;
  logic                       lock_now;
  logic                       loss_now;
  logic                       reset_recent;
  logic                       counting;

  // The delay is D - (xid - header), summed as (D - xid) + header to keep one adder
  // behind the offset select.
  assign delay_base = ref_latency - word_xid;

  // Accept a header of 0 in the crossing where a counter reset reaches this lane, because
  // the sender restarts its ids there.
  assign restart_step = counter_reset_age[latency] && present[offset] && (header_new[offset] == '0);
  assign header_good = good[offset] || restart_step;
  assign bad_events = {1'b0, !header_good} + {1'b0, mismatch};
  assign bad_sum = {1'b0, run} + {{(RunW - 1) {1'b0}}, bad_events};

  // A searching lane neither counts nor locks while a counter reset is less than 16 crossings
  // old. Words sent before the reset can still arrive then, and a lock on them would measure
  // the latency across the step.
  assign reset_recent = |counter_reset_age;

  always_comb begin
    state_next    = state;
    offset_next   = offset;
    run_next      = run;
    latency_next  = latency;
    delay_next    = delay;
    in_range_next = in_range;
    lock_now      = 1'b0;
    loss_now      = 1'b0;

    unique case (state)
      LANE_SEARCH: begin
        lock_now = any_ready && !reset_recent;
      end
      LANE_LOCKED: begin
        if (bad_events == '0) begin
          run_next = '0;
        end else if (bad_sum >= {1'b0, bad_need}) begin
          state_next = LANE_SEARCH;
          run_next   = '0;
          loss_now   = in_range;
        end else begin
          run_next = bad_sum[RunW-1:0];
        end
      end
    endcase

    // Latency and delay at lock
    if (lock_now) begin
      state_next    = LANE_LOCKED;
      offset_next   = lowest;
      latency_next  = word_xid - lock_header;
      delay_next    = delay_base + lock_header;
      in_range_next = (delay_next <= LaneHdrW'(MaxDelay));
    end

    if (link_reset) begin
      state_next    = LANE_SEARCH;
      offset_next   = '0;
      run_next      = '0;
      latency_next  = '0;
      delay_next    = '0;
      in_range_next = 1'b0;
      lock_now      = 1'b0;
      loss_now      = 1'b0;
    end
  end

  assign counting = (state == LANE_SEARCH) && !lock_now && !link_reset && !reset_recent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= LANE_SEARCH;
      offset   <= '0;
      run      <= '0;
      latency  <= '0;
      delay    <= '0;
      in_range <= 1'b0;
      count    <= '0;
    end else if (first) begin
      state    <= state_next;
      offset   <= offset_next;
      run      <= run_next;
      latency  <= latency_next;
      delay    <= delay_next;
      in_range <= in_range_next;
      count    <= counting ? count_next : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gained <= 1'b0;
      lost   <= 1'b0;
    end else begin
      gained <= first && lock_now && in_range_next;
      lost   <= first && loss_now;
    end
  end

  assign locked = (state == LANE_LOCKED) && in_range;

  // SELECTED WORD
  logic [  WordW-1:0] candidate;
  logic               candidate_good;
  logic               flush_line;

  // Only the lower half of the shifted pair is the candidate
  // verilator lint_off UNUSEDSIGNAL
  logic [2*WordW-1:0] shifted;
  // verilator lint_on UNUSEDSIGNAL
  assign shifted = pair_new >> offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate      <= '0;
      candidate_good <= 1'b0;
      flush_line     <= 1'b0;
    end else if (first) begin
      candidate      <= shifted[WordW-1:0];
      candidate_good <= header_good;
      flush_line     <= lock_now;
    end
  end

  // DELAY LINE
  // Only words cut at the locked offset since the last lock carry a good bit. The stages
  // are cleared as the lane locks, and the words are not reset because the bit masks them.
  logic [MaxDelay-1:0][WordW-1:0] line_word;
  logic [MaxDelay-1:0]            line_good;
  logic [  MaxDelay:0][WordW-1:0] tap_word;
  logic [  MaxDelay:0]            tap_good;
  logic [  DelayW-1:0]            tap;
  logic [   WordW-1:0]            picked_word;
  logic                           picked_good;
  logic                           header_match;
  logic                           mismatch_now;

  always_ff @(posedge clk) begin
    if (second) begin
      line_word <= {line_word[MaxDelay-2:0], candidate};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_good <= '0;
      mismatch  <= 1'b0;
    end else if (second) begin
      line_good <= flush_line ? '0 : {line_good[MaxDelay-2:0], candidate_good};
      mismatch  <= mismatch_now;
    end
  end

  assign tap = delay[DelayW-1:0];

  assign tap_word = {line_word, candidate};
  assign tap_good = {line_good, candidate_good};
  assign picked_word = tap_word[tap];
  assign picked_good = tap_good[tap] && !flush_line;

  // CROSSING CHECK
  assign header_match = (picked_word[WordW-1-:LaneHdrW] == expected_header);
  assign usable = locked && picked_good && header_match;
  assign mismatch_now = locked && picked_good && !header_match;
  assign aligned_word = usable ? picked_word : {expected_header, {(WordW - LaneHdrW) {1'b0}}};

  // ASSERTIONS
  locked_delay_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) locked |-> delay <= LaneHdrW'(MaxDelay));

  phases_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(first && second));

  events_in_second :
  assert property (@(posedge clk) disable iff (!rst_n) (gained || lost) |-> second);

  gain_or_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !(gained && lost));

  locked_offset_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (first && state == LANE_LOCKED && !link_reset) |-> offset_next == offset);

endmodule

// Output formatter: striped rows, status rows and the buffer-reset switch.
module gdk_outfmt
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type rd_req_t = gdk_buf_rd_req_t,
    parameter type rd_rsp_t = gdk_buf_rd_rsp_t,
    parameter type drain_t = gdk_drain_t,
    parameter type status_t = gdk_fmt_status_t
) (
    input logic clk,
    // rst_n also disables the assertions, which counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the crossing strobe and buffer reset of tick, and the lane count of
    // ctrl, are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input gdk_tick_t tick,
    input gdk_ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic config_error,
    input logic overflow,
    input logic unlocked,  // an enabled module has a lane out of lock
    input logic ecc_error,  // sticky uncorrectable status
    output rd_req_t rd_req,
    input rd_rsp_t rd_rsp,
    output logic discard,
    output logic flush,
    output logic buffer_apply,
    output drain_t drain,
    output status_t status,
    output logic [MaxOutLanes-1:0][WordW-1:0] out_word,
    output logic out_strobe
);

  // PACKET LENGTH TABLE
  localparam int unsigned Lanes = CFG.out_lanes;
  localparam int unsigned TruncatedBit = WordW - XidW - 1;  // header truncation flag
  localparam int unsigned CountLsb = WordW - PrefixW;
  localparam int unsigned LengthFieldW = CountW + 1;  // truncation flag and count
  localparam packet_length_table_t LengthTable = packet_length_table();

  function automatic logic [LengthFieldW-1:0] length_field(input logic [WordW-1:0] word);
    return {word[TruncatedBit], word[CountLsb+:CountW]};
  endfunction

  function automatic logic [LenW-1:0] field_length(input logic [LengthFieldW-1:0] field);
    return field[CountW] ? LenW'(1) : LengthTable[field[CountW-1:0]];
  endfunction

  // STATE
  typedef enum logic [1:0] {
    FMT_RUN,
    FMT_FINISH,
    FMT_DISCARD,
    FMT_APPLY
  } fmt_state_e;

  fmt_state_e                            state;
  logic                                  compose;  // cycle after a sample cycle
  logic                                  status_row;
  logic       [$clog2(StatusPeriod)-1:0] row_phase;
  logic       [        StatusIndexW-1:0] status_index;
  logic       [        StatusIndexW-1:0] row_status_index;
  logic                                  sample;
  logic       [          LaneCountW-1:0] lanes;
  logic       [          LaneCountW-1:0] row_lanes;
  logic       [          LaneCountW-1:0] slots;  // lanes left for buffered words

  assign sample = tick.run && tick.first;
  assign buffer_apply = sample && state == FMT_DISCARD && row_phase == '0 && !tick.buffer_reset;
  assign discard = state == FMT_DISCARD || state == FMT_APPLY;
  assign flush = tick.buffer_reset || state != FMT_RUN;

  // The lane count is taken with the row, a cycle before the row is composed.
  // It only changes in the cycle after buffer_apply, and the switch row that
  // would see the old value carries nothing that depends on it.
  always_comb begin
    if (ctrl.out_lanes == '0) begin
      lanes = LaneCountW'(1);
    end else if (int'(ctrl.out_lanes) > Lanes) begin
      lanes = LaneCountW'(Lanes);
    end else begin
      lanes = ctrl.out_lanes;
    end
  end

  // VOTED TAGS AND START BITS
  // The buffer votes the copies before its response register, and the response
  // is zero beyond the visible words, so the take starts from flops and no start
  // is gated by the visible count.
  logic [MaxOutLanes-1:0]              visible;
  logic [MaxOutLanes-1:0]              start;
  logic [MaxOutLanes-1:0][ModuleW-1:0] tag;
  logic [MaxOutLanes-1:0]              outvoted;  // copies not all equal
  logic [MaxOutLanes-1:0]              start_before;  // a visible start at a lower offset

  assign start    = rd_rsp.start;
  assign tag      = rd_rsp.tag;
  assign outvoted = rd_rsp.outvoted;

  always_comb begin
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      visible[offset] = LaneCountW'(offset) < rd_rsp.avail;
    end
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      start_before[offset] = (start & ((MaxOutLanes'(1) << offset) - 1'b1)) != '0;
    end
  end

  // DECODE
  logic [MaxOutLanes-1:0][WordW-1:0] data;
  logic [MaxOutLanes-1:0]            corrected;
  logic [MaxOutLanes-1:0]            uncorrectable;

  for (genvar offset = 0; offset < MaxOutLanes; offset++) begin : g_decode
    gdk_ecc_dec u_decode (
        .data          (rd_rsp.code[offset].data),
        .check         (rd_rsp.code[offset].check),
        .corrected_data(data[offset]),
        .corrected     (corrected[offset]),
        .uncorrectable (uncorrectable[offset])
    );
  end

  // TAKEN WORDS
  // A row takes the head words up to its slots. While a packet is finished
  // it stops before the first voted start, which the buffer reports as the
  // lead of the response, so the take never waits for a count or a syndrome.
  logic [MaxOutLanes-1:0] taken;
  logic [ LaneCountW-1:0] take;
  logic [       LenW-1:0] remaining;  // words left of the packet on the wire, by its count
  logic                   finish_done;

  always_comb begin
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      taken[offset] = LaneCountW'(offset) < slots && visible[offset];
      if (state == FMT_FINISH) begin
        taken[offset] = taken[offset] && !start_before[offset] && !start[offset];
      end else if (state != FMT_RUN) begin
        taken[offset] = 1'b0;
      end
    end

    unique case (state)
      FMT_RUN:    take = (rd_rsp.avail < slots) ? rd_rsp.avail : slots;
      FMT_FINISH: take = (rd_rsp.lead < slots) ? rd_rsp.lead : slots;
      default:    take = '0;
    endcase
  end

  // The finished packet ends at the first voted start within the slots or
  // just after them, or at the last buffered word. The word just after a row
  // that fills every lane of the build lies beyond the response, and the
  // buffer reports its voted start bit apart.
  always_comb begin
    logic start_reached;
    start_reached = 1'b0;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      if (start[offset] && LaneCountW'(offset) <= slots) begin
        start_reached = 1'b1;
      end
    end
    finish_done = start_reached || (rd_rsp.avail <= slots
        && (rd_rsp.avail != LaneCountW'(Lanes) || rd_rsp.after_start));
  end

  // ROW CONTENTS
  logic             [MaxOutLanes-1:0][     WordW-1:0] row_word;
  logic             [ MaxModules-1:0][LaneCountW-1:0] row_drain;
  logic             [ LaneCountW-1:0]                 row_corrected;
  logic             [ LaneCountW-1:0]                 row_uncorrectable;
  logic             [ LaneCountW-1:0]                 start_lane;
  gdk_status_word_t                                   status_word;

  always_comb begin
    start_lane = NoStartLane;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      if (taken[offset] && start[offset] && !start_before[offset]) begin
        start_lane = start_lane | LaneCountW'(offset + 1);
      end
    end

    status_word               = '0;
    status_word.sync          = StatusSync;
    status_word.lanes         = ctrl.out_lanes;
    status_word.overflow      = overflow;
    status_word.config_error  = config_error;
    status_word.unlocked      = unlocked;
    status_word.applied       = state == FMT_APPLY;
    status_word.count         = StatusCount;
    status_word.uncorrectable = ecc_error;
    status_word.start_lane    = start_lane;
    status_word.index         = row_status_index;

    for (int lane = 0; lane < MaxOutLanes; lane++) begin
      row_word[lane] = IdleWord;
      if (lane < Lanes && LaneCountW'(lane) < row_lanes) begin
        if (status_row && lane == 0) begin
          row_word[lane] = status_word;
        end else if (status_row) begin
          if (taken[lane-1]) begin
            row_word[lane] = data[lane-1];
          end
        end else if (taken[lane]) begin
          row_word[lane] = data[lane];
        end
      end
    end

    for (int m = 0; m < MaxModules; m++) begin
      row_drain[m] = '0;
      for (int offset = 0; offset < MaxOutLanes; offset++) begin
        if (taken[offset] && tag[offset] == ModuleW'(m)) begin
          row_drain[m] = row_drain[m] + 1'b1;
        end
      end
    end

    row_corrected     = '0;
    row_uncorrectable = '0;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      if (taken[offset] && uncorrectable[offset]) begin
        row_uncorrectable = row_uncorrectable + 1'b1;
      end
      if (taken[offset] && !uncorrectable[offset] && (corrected[offset] || outvoted[offset])) begin
        row_corrected = row_corrected + 1'b1;
      end
    end
  end

  // PACKET TRACKING
  // The words left of the packet on the wire, by the counts, serve the checks
  // below and the proofs only. No decision reads them, because a double error
  // can corrupt a count.
  logic [        LenW-1:0] track_base;  // words left, less the length of the last start
  logic                    track_start;  // the row took a start
  logic [LengthFieldW-1:0] track_field;  // length field of that start

  logic [ MaxOutLanes-1:0] last_start;
  logic                    next_start;
  logic [        LenW-1:0] next_base;
  logic [LengthFieldW-1:0] next_field;

  always_comb begin
    logic [MaxOutLanes-1:0] starts;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      starts[offset] = taken[offset] && start[offset];
    end
    next_start = starts != '0;
    next_base  = remaining - LenW'(take);
    next_field = '0;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      last_start[offset] = starts[offset] && (starts >> (offset + 1)) == '0;
      if (last_start[offset]) begin
        next_base  = LenW'(offset) - LenW'(take);
        next_field = length_field(data[offset]);
      end
    end
  end

  assign remaining = track_base + (track_start ? field_length(track_field) : LenW'(0));

  // ROW SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= FMT_RUN;
      compose          <= 1'b0;
      status_row       <= 1'b0;
      row_phase        <= '0;
      status_index     <= '0;
      row_status_index <= '0;
      track_base       <= '0;
      track_start      <= 1'b0;
      track_field      <= '0;
      row_lanes        <= LaneCountW'(1);
      slots            <= '0;
    end else begin
      compose <= sample;
      if (sample) begin
        status_row       <= row_phase == '0;
        row_lanes        <= lanes;
        slots            <= (row_phase == '0) ? lanes - 1'b1 : lanes;
        row_phase        <= row_phase + 1'b1;
        row_status_index <= status_index;
        if (row_phase == '0) begin
          status_index <= status_index + 1'b1;
        end
      end

      if (compose) begin
        track_base  <= next_base;
        track_start <= next_start;
        track_field <= next_field;
      end

      unique case (state)
        FMT_RUN: begin
          if (sample && tick.buffer_reset) begin
            state <= FMT_FINISH;
          end
        end
        FMT_FINISH: begin
          if (compose && finish_done) begin
            state <= FMT_DISCARD;
          end
        end
        FMT_DISCARD: begin
          if (buffer_apply) begin
            state <= FMT_APPLY;
          end
        end
        default: begin
          state <= FMT_RUN;
        end
      endcase
    end
  end

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word   <= '0;
      out_strobe <= 1'b0;
      drain      <= '0;
      status     <= '0;
    end else begin
      out_strobe           <= compose;
      drain.valid          <= compose;
      status.applied       <= buffer_apply;
      status.corrected     <= compose ? row_corrected : '0;
      status.uncorrectable <= compose ? row_uncorrectable : '0;
      for (int m = 0; m < MaxModules; m++) begin
        status.discarded[m] <= rd_rsp.dropped[m];
        drain.discarded[m]  <= rd_rsp.dropped[m];
      end
      if (compose) begin
        out_word    <= row_word;
        drain.words <= row_drain;
      end
    end
  end

  assign rd_req.valid = compose && take != '0;
  assign rd_req.count = compose ? take : '0;

  // ASSERTIONS
  // The formal reader takes no implication or sequence, so these checks are left
  // out when FORMAL is defined and serve simulation only.
`ifndef FORMAL
  // A double error can corrupt a count, after which the starts no longer
  // chain by the counts, so the framing checks stop at the first such pop.
  logic ecc_seen;
  logic framed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_seen <= 1'b0;
    end else if (compose && row_uncorrectable != '0) begin
      ecc_seen <= 1'b1;
    end
  end

  assign framed = !ecc_seen && (taken & uncorrectable) == '0;

  // Packet starts the row must show, chained from the words left on the wire
  logic [MaxOutLanes-1:0] expected_sop;
  always_comb begin
    int unsigned chained_start;
    chained_start = int'(remaining);
    expected_sop  = '0;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      if (offset == chained_start) begin
        expected_sop[offset] = 1'b1;
        chained_start = offset + int'(field_length(length_field(data[offset])));
      end
    end
  end

  for (genvar offset = 0; offset < MaxOutLanes; offset++) begin : g_framing
    assert property (@(posedge clk) disable iff (!rst_n)
        compose && framed && taken[offset] |-> start[offset] == expected_sop[offset]);
  end

  // The finish by voted starts agrees with the counts while they hold
  assert property (@(posedge clk) disable iff (!rst_n)
      compose && framed && state == FMT_FINISH |->
          LenW'(take) == ((remaining < LenW'(slots)) ? remaining : LenW'(slots))
          && finish_done == (remaining <= LenW'(slots)));

  assert property (@(posedge clk) disable iff (!rst_n)
      compose && framed && state == FMT_FINISH |-> remaining <= LenW'(rd_rsp.avail)
          || rd_rsp.avail >= slots);

  assert property (@(posedge clk) disable iff (!rst_n) compose |-> take <= rd_rsp.avail);

  // The lead of the response against its voted start bits
  logic [LaneCountW-1:0] first_start;
  always_comb begin
    first_start = rd_rsp.avail;
    for (int offset = MaxOutLanes - 1; offset >= 0; offset--) begin
      if (start[offset]) begin
        first_start = LaneCountW'(offset);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp.lead == first_start);

  assert property (@(posedge clk) disable iff (!rst_n) compose |-> (start & ~visible) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) compose |-> int'(take) == $countones(
      taken
  ) && (taken & (taken + 1'b1)) == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      compose && state == FMT_FINISH |-> (taken & start) == '0);

  // Drained words against the voted tags of the taken words
  logic [MaxModules-1:0][LaneCountW-1:0] tagged_words;
  always_comb begin
    tagged_words = '0;
    for (int offset = 0; offset < int'(take); offset++) begin
      if (int'(rd_rsp.tag[offset]) < MaxModules) begin
        tagged_words[rd_rsp.tag[offset]]++;
      end
    end
  end

  for (genvar m = 0; m < MaxModules; m++) begin : g_drain
    assert property (@(posedge clk) disable iff (!rst_n)
        compose |=> drain.valid && drain.words[m] == $past(
        tagged_words[m]
    ));
  end

  // The start lane is empty or points at the first start of the row
  assert property (@(posedge clk) disable iff (!rst_n)
      compose && status_row |-> start_lane == NoStartLane
          ? (taken & start) == '0
          : start_lane != '0 && start_lane <= take && start[start_lane-1]
              && !start_before[start_lane-1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      compose |=> status.corrected + status.uncorrectable <= $past(
      take
  ));

  assert property (@(posedge clk) disable iff (!rst_n) discard |-> flush && !rd_req.valid);

  assert property (@(posedge clk) disable iff (!rst_n) buffer_apply |-> discard && flush);

  assert property (@(posedge clk) disable iff (!rst_n) buffer_apply |=> discard ##1 !discard);

  assert property (@(posedge clk) disable iff (!rst_n) out_strobe |-> tick.first);

  assert property (@(posedge clk) disable iff (!rst_n) compose |-> !sample);

  assert property (@(posedge clk) disable iff (!rst_n) compose && !$past(
      buffer_apply
  ) |-> lanes == row_lanes);
`endif

endmodule

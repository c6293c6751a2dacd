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
  localparam packet_length_table_t LengthTable = packet_length_table();

  function automatic logic [LenW-1:0] first_word_length(input logic [WordW-1:0] word);
    return word[TruncatedBit] ? LenW'(1) : LengthTable[word[CountLsb+:CountW]];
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
  logic       [                LenW-1:0] remaining;  // words left of the packet on the wire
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

  // ROW CONTENTS
  logic             [ LaneCountW-1:0]                 take;
  logic             [MaxOutLanes-1:0][     WordW-1:0] row_word;
  logic             [ MaxModules-1:0][LaneCountW-1:0] row_drain;
  logic             [       LenW-1:0]                 next_remaining;
  gdk_status_word_t                                   status_word;

  always_comb begin
    status_word              = '0;
    status_word.sync         = StatusSync;
    status_word.lanes        = ctrl.out_lanes;
    status_word.overflow     = overflow;
    status_word.config_error = config_error;
    status_word.unlocked     = unlocked;
    status_word.applied      = state == FMT_APPLY;
    status_word.count        = StatusCount;
    status_word.index        = row_status_index;

    unique case (state)
      FMT_RUN:    take = (rd_rsp.avail < slots) ? rd_rsp.avail : slots;
      FMT_FINISH: take = (remaining < LenW'(slots)) ? LaneCountW'(remaining) : slots;
      default:    take = '0;
    endcase

    for (int lane = 0; lane < MaxOutLanes; lane++) begin
      row_word[lane] = IdleWord;
      if (lane < Lanes && LaneCountW'(lane) < row_lanes) begin
        if (status_row && lane == 0) begin
          row_word[lane] = status_word;
        end else if (status_row) begin
          if (LaneCountW'(lane - 1) < take) begin
            row_word[lane] = rd_rsp.word[lane-1];
          end
        end else if (LaneCountW'(lane) < take) begin
          row_word[lane] = rd_rsp.word[lane];
        end
      end
    end

    for (int m = 0; m < MaxModules; m++) begin
      row_drain[m] = '0;
      for (int offset = 0; offset < MaxOutLanes; offset++) begin
        if (LaneCountW'(offset) < take && rd_rsp.mod[offset] == ModuleW'(m)) begin
          row_drain[m] = row_drain[m] + 1'b1;
        end
      end
    end
  end

  // PACKET TRACKING
  // The remaining words of the packet on the wire come from the length of the
  // last packet that starts within the row, or from the count before it. The
  // last start is found as a one-hot select rather than a priority chain.
  always_comb begin
    logic [MaxOutLanes-1:0] starts;
    logic [MaxOutLanes-1:0] last_start;
    logic [         LenW:0] packet_end;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      starts[offset] = LaneCountW'(offset) < take && rd_rsp.sop[offset];
    end
    packet_end = '0;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      last_start[offset] = starts[offset] && (starts >> (offset + 1)) == '0;
      if (last_start[offset]) begin
        packet_end = packet_end |
            ((LenW + 1)'(offset) + (LenW + 1)'(first_word_length(rd_rsp.word[offset])));
      end
    end
    next_remaining = (starts != '0) ? LenW'(packet_end - (LenW + 1)'(take))
        : remaining - LenW'(take);
  end

  // ROW SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= FMT_RUN;
      compose          <= 1'b0;
      status_row       <= 1'b0;
      row_phase        <= '0;
      status_index     <= '0;
      row_status_index <= '0;
      remaining        <= '0;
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
        remaining <= next_remaining;
      end

      unique case (state)
        FMT_RUN: begin
          if (sample && tick.buffer_reset) begin
            state <= FMT_FINISH;
          end
        end
        FMT_FINISH: begin
          if (compose && remaining <= LenW'(slots)) begin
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
      out_strobe     <= compose;
      drain.valid    <= compose;
      status.applied <= buffer_apply;
      for (int m = 0; m < MaxModules; m++) begin
        status.discarded[m] <= rd_rsp.dropped[m];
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
  // Packet starts the row must show, chained from the words left on the wire
  logic [MaxOutLanes-1:0] expected_sop;
  always_comb begin
    int unsigned next_start;
    next_start   = int'(remaining);
    expected_sop = '0;
    for (int offset = 0; offset < MaxOutLanes; offset++) begin
      if (offset == next_start) begin
        expected_sop[offset] = 1'b1;
        next_start = offset + int'(first_word_length(rd_rsp.word[offset]));
      end
    end
  end

  for (genvar offset = 0; offset < MaxOutLanes; offset++) begin : g_framing
    assert property (@(posedge clk) disable iff (!rst_n)
        compose && LaneCountW'(offset) < take |-> rd_rsp.sop[offset] == expected_sop[offset]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) compose |-> take <= rd_rsp.avail);

  assert property (@(posedge clk) disable iff (!rst_n)
      compose && state == FMT_FINISH |-> remaining <= LenW'(rd_rsp.avail)
          || rd_rsp.avail >= slots);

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

// Buffer path invariants across the allocator, the buffer and the formatter.
module gdk_bufpath_check
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter logic [7:0] PROVE = '1  // properties 1 to 8 the proof asserts
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input gdk_tick_t                             tick,
    input gdk_ctrl_t                             ctrl,           // active settings
    input gdk_alloc_req_t                        alloc_req,
    input gdk_alloc_rsp_t                        alloc_rsp,
    input gdk_buf_wr_t                           buf_wr,
    input gdk_buf_rd_req_t                       rd_req,
    input gdk_buf_rd_rsp_t                       rd_rsp,
    input gdk_drain_t                            drain,
    input logic                                  flush,
    input logic                                  discard,
    input logic            [MaxOutLanes-1:0][WordW-1:0] out_word,
    input logic                                  out_strobe,
    input logic            [ MaxModules-1:0][ OccW-1:0] occupancy,      // o[m] of the allocator
    input logic                                  watch_request,  // free in the proofs
    input logic                                  watch_slot,
    input logic            [       LenW-1:0]            watch_index
);

  localparam int unsigned Modules = CFG.modules;
  localparam int unsigned LaneCodes = 2 ** LaneCountW;
  localparam int unsigned TallyW = $clog2(CFG.depth + 1) + 1;
  localparam int unsigned RowCountW = 8;

  localparam int unsigned WideW = OccW + 2;  // sums of three 9-bit settings

  typedef logic [TallyW-1:0] tally_t;
  typedef logic [WideW-1:0] wide_t;
  typedef logic [LaneCodes-1:0][TallyW-1:0] table_t;

  // LIMITS BY LANE CODE
  function automatic int unsigned lanes_used(input int unsigned code);
    if (code == 0) begin
      return 1;
    end
    return (code > CFG.out_lanes) ? CFG.out_lanes : code;
  endfunction

  function automatic table_t limit_table();
    table_t result;
    for (int unsigned code = 0; code < LaneCodes; code++) begin
      result[code] = TallyW'(occupancy_limit(CFG, lanes_used(code)));
    end
    return result;
  endfunction

  function automatic table_t rows_table();
    table_t result;
    for (int unsigned code = 0; code < LaneCodes; code++) begin
      result[code] = TallyW'(drain_rows(CFG, lanes_used(code)));
    end
    return result;
  endfunction

  function automatic table_t lanes_table();
    table_t result;
    for (int unsigned code = 0; code < LaneCodes; code++) begin
      result[code] = TallyW'(lanes_used(code));
    end
    return result;
  endfunction

  localparam table_t LimitTable = limit_table();
  localparam table_t LanesTable = lanes_table();
  localparam table_t RowsTable = rows_table();

  function automatic table_t headroom_table();
    table_t result;
    for (int unsigned code = 0; code < LaneCodes; code++) begin
      result[code] = TallyW'(headroom(CFG, lanes_used(code)));
    end
    return result;
  endfunction

  localparam table_t HeadroomTable = headroom_table();

  tally_t                  limit;  // T at the active lane count
  tally_t                  drain_bound;  // K at the active lane count
  logic   [MaxModules-1:0] enabled;
  logic                    reserved_fits;  // sum(R[m]) <= T
  logic                    config_valid;

  // Validity as the specification defines it, at the lane count as written
  always_comb begin
    wide_t reserved;
    wide_t room;
    limit        = LimitTable[ctrl.out_lanes];
    drain_bound  = RowsTable[ctrl.out_lanes];
    room         = wide_t'(HeadroomTable[ctrl.out_lanes]);
    reserved     = '0;
    config_valid = ctrl.out_lanes != '0 && int'(ctrl.out_lanes) <= CFG.out_lanes;
    for (int m = 0; m < MaxModules; m++) begin
      enabled[m] = (m < Modules) && ctrl.enable[m];
      if (enabled[m]) begin
        reserved = reserved + wide_t'(ctrl.reservation[m]);
        if (wide_t'(ctrl.cap[m]) < room) begin
          config_valid = 1'b0;
        end
      end
    end
    reserved_fits = reserved <= wide_t'(limit);
    for (int m = 0; m < MaxModules; m++) begin
      if (enabled[m]) begin
        reserved = reserved + room;
      end
    end
    if (reserved > wide_t'(limit)) begin
      config_valid = 1'b0;
    end
  end

  // WORDS IN FLIGHT
  // Words move from a grant to the buffer, from the buffer to a row, and from
  // the row to the drain report that the allocator takes.
  logic   [MaxModules-1:0][LenW-1:0] request_words;  // of the request in stage 2
  logic   [MaxModules-1:0][LenW-1:0] decided_words;  // of the response
  tally_t [MaxModules-1:0]           granted;
  tally_t [MaxModules-1:0]           written;
  tally_t [MaxModules-1:0]           popped;
  tally_t [MaxModules-1:0]           pending;  // granted, not yet written
  tally_t [MaxModules-1:0]           buffered;
  tally_t [MaxModules-1:0]           unreported;  // popped, drain report due
  wide_t                             occupied;
  tally_t                            stored;
  tally_t                            group;
  tally_t                            pop_total;

  always_comb begin
    occupied  = '0;
    stored    = '0;
    group     = '0;
    pop_total = rd_req.valid ? tally_t'(rd_req.count) : '0;
    for (int m = 0; m < MaxModules; m++) begin
      granted[m] = '0;
      if (alloc_rsp.valid && alloc_rsp.write[m]) begin
        granted[m] = alloc_rsp.truncate[m] ? tally_t'(1) : tally_t'(decided_words[m]);
      end
      written[m] = '0;
      for (int slot = 0; slot < 2; slot++) begin
        if (buf_wr.packet[slot].valid && buf_wr.packet[slot].mod == ModuleW'(m)) begin
          written[m] = written[m] + tally_t'(buf_wr.packet[slot].len);
        end
      end
      popped[m] = '0;
      for (int offset = 0; offset < MaxOutLanes; offset++) begin
        if (rd_req.valid && LaneCountW'(offset) < rd_req.count
            && rd_rsp.tag[offset] == ModuleW'(m)) begin
          popped[m] = popped[m] + 1'b1;
        end
      end
      occupied = occupied + wide_t'(occupancy[m]);
      stored   = stored + buffered[m];
      group    = group + written[m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_words <= '0;
      decided_words <= '0;
      pending       <= '0;
      buffered      <= '0;
      unreported    <= '0;
    end else begin
      if (alloc_req.valid) begin
        request_words <= alloc_req.words;
      end
      decided_words <= request_words;
      for (int m = 0; m < MaxModules; m++) begin
        pending[m]    <= pending[m] + granted[m] - written[m];
        buffered[m]   <= discard ? '0 : buffered[m] + written[m] - popped[m];
        unreported[m] <= popped[m];
      end
    end
  end

  // DECISIONS
  // The terms of each module are taken with the request, as stage 1 of the
  // allocator takes them, and checked against the response two cycles later.
  logic [1:0][MaxModules-1:0] request_fits;  // o[m] + w <= R[m]
  logic [1:0][MaxModules-1:0] request_enabled;
  logic [1:0]                 request_reserved_fits;
  logic [1:0]                 request_valid;
  logic                       decision_flushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_fits          <= '0;
      request_enabled       <= '0;
      request_reserved_fits <= '0;
      request_valid         <= '0;
      decision_flushed      <= 1'b0;
    end else begin
      for (int m = 0; m < MaxModules; m++) begin
        request_fits[0][m] <= wide_t'(occupancy[m]) + wide_t'(alloc_req.words[m])
            <= wide_t'(ctrl.reservation[m]);
      end
      request_enabled[0]       <= enabled;
      request_reserved_fits[0] <= reserved_fits;
      request_valid[0]         <= config_valid;
      request_fits[1]          <= request_fits[0];
      request_enabled[1]       <= request_enabled[0];
      request_reserved_fits[1] <= request_reserved_fits[0];
      request_valid[1]         <= request_valid[0];
      decision_flushed         <= flush;
    end
  end

  logic [MaxModules-1:0] kept_full;  // inside its reservation, full packet written
  logic [MaxModules-1:0] not_dropped;

  always_comb begin
    for (int m = 0; m < MaxModules; m++) begin
      kept_full[m] = !(alloc_rsp.valid && !decision_flushed && request_enabled[1][m]
          && request_fits[1][m] && request_reserved_fits[1])
          || (alloc_rsp.write[m] && !alloc_rsp.truncate[m]);
      not_dropped[m] = !(alloc_rsp.valid && !decision_flushed && request_enabled[1][m]
          && request_valid[1]) || alloc_rsp.write[m];
    end
  end

  // PENDING ERROR FLAG
  // A drop leaves the flag owed to the module's next granted packet, which
  // then carries it. That packet is followed to the pop of its first word by
  // the count of words ahead of it, and a discard before that pop, or of its
  // write group, makes the flag owed again.
  logic   [MaxModules-1:0] dropped;
  logic   [MaxModules-1:0] flag_owed;
  logic   [MaxModules-1:0] flag_rearmed;  // owed only for a discarded carrier
  logic   [MaxModules-1:0] flag_live;  // carrier granted, neither started nor discarded
  logic   [MaxModules-1:0] flag_unwritten;  // carrier not yet in a write group
  tally_t [MaxModules-1:0] flag_before;  // words granted ahead of the carrier, not yet written
  tally_t [MaxModules-1:0] flag_ahead;  // buffered words ahead of its first word
  tally_t [MaxModules-1:0] flag_place;  // words ahead of the module's packet in this group
  logic   [MaxModules-1:0] flag_arrives;
  logic   [MaxModules-1:0] flag_taken;
  logic   [MaxModules-1:0] flag_lost;
  logic   [MaxModules-1:0] flag_due;  // owed to a packet granted in this cycle
  logic   [MaxModules-1:0] granting;

  always_comb begin
    for (int m = 0; m < MaxModules; m++) begin
      logic in_group;
      granting[m] = alloc_rsp.valid && alloc_rsp.write[m];
      dropped[m] = alloc_rsp.valid && !decision_flushed && request_enabled[1][m]
          && !alloc_rsp.write[m];

      in_group = 1'b0;
      flag_place[m] = stored - pop_total;
      for (int slot = 0; slot < 2; slot++) begin
        if (buf_wr.packet[slot].valid && buf_wr.packet[slot].mod == ModuleW'(m)) begin
          in_group = 1'b1;
        end else if (buf_wr.packet[slot].valid && !in_group) begin
          flag_place[m] = flag_place[m] + tally_t'(buf_wr.packet[slot].len);
        end
      end

      flag_arrives[m] = flag_live[m] && flag_unwritten[m] && in_group && flag_before[m] == '0;
      flag_taken[m] = flag_live[m] && !flag_unwritten[m] && rd_req.valid
          && flag_ahead[m] < tally_t'(rd_req.count);
      flag_lost[m] = discard && (flag_arrives[m]
          || (flag_live[m] && !flag_unwritten[m] && !flag_taken[m]));
      flag_due[m] = flag_owed[m] || flag_lost[m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_owed      <= '0;
      flag_rearmed   <= '0;
      flag_live      <= '0;
      flag_unwritten <= '0;
      flag_before    <= '0;
      flag_ahead     <= '0;
    end else begin
      for (int m = 0; m < MaxModules; m++) begin
        flag_owed[m]    <= dropped[m] || (flag_due[m] && !granting[m]);
        flag_rearmed[m] <= !granting[m] && !dropped[m]
            && (flag_rearmed[m] || (flag_lost[m] && !flag_owed[m]));
        if (granting[m] && flag_due[m]) begin
          flag_live[m]      <= 1'b1;
          flag_unwritten[m] <= 1'b1;
          flag_before[m]    <= pending[m] - written[m];
        end else if (flag_lost[m] || flag_taken[m]) begin
          flag_live[m] <= 1'b0;
        end else if (flag_arrives[m]) begin
          flag_unwritten[m] <= 1'b0;
          flag_ahead[m]     <= flag_place[m];
        end else if (flag_unwritten[m]) begin
          flag_before[m] <= flag_before[m] - written[m];
        end else if (rd_req.valid) begin
          flag_ahead[m] <= flag_ahead[m] - tally_t'(rd_req.count);
        end
      end
    end
  end

  // ROWS
  logic [2:0] row_phase;
  logic       sample;
  logic       compose;
  logic       status_row;  // of the row being composed
  tally_t     row_slots;  // lanes left for buffered words in that row

  assign sample = tick.run && tick.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_phase  <= '0;
      compose    <= 1'b0;
      status_row <= 1'b0;
      row_slots  <= '0;
    end else begin
      compose <= sample;
      if (sample) begin
        row_phase  <= row_phase + 1'b1;
        status_row <= row_phase == '0;
        row_slots  <= LanesTable[ctrl.out_lanes] - tally_t'(row_phase == '0);
      end
    end
  end

  // WATCHED WORD
  // One written word, chosen by the watch inputs, is followed to its pop and
  // to the output row. Its place is the count of words ahead of it.
  logic                          watching;
  logic                          on_output;  // popped, shown in this cycle's row
  logic                          timed;  // no buffer reset since its write
  logic     [     WordW-1:0]     watch_word;
  logic     [   ModuleW-1:0]     watch_module;
  logic                          watch_start;
  tally_t                        ahead;
  logic     [ RowCountW-1:0]     rows_waited;  // rows sampled since the write
  logic     [LaneCountW-1:0]     watch_lane;
  logic                          arm;
  logic                          take_now;
  tally_t                        arm_ahead;
  gdk_packet_t                   arm_packet;

  always_comb begin
    arm_packet = buf_wr.packet[watch_slot];
    arm = watch_request && !watching && !discard && arm_packet.valid
        && watch_index < arm_packet.len;
    arm_ahead = stored - pop_total + tally_t'(watch_index);
    if (watch_slot && buf_wr.packet[0].valid) begin
      arm_ahead = arm_ahead + tally_t'(buf_wr.packet[0].len);
    end
    take_now = watching && !on_output && rd_req.valid && ahead < tally_t'(rd_req.count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching     <= 1'b0;
      on_output    <= 1'b0;
      timed        <= 1'b0;
      watch_word   <= '0;
      watch_module <= '0;
      watch_start  <= 1'b0;
      ahead        <= '0;
      rows_waited  <= '0;
      watch_lane   <= '0;
    end else if (arm) begin
      watching     <= 1'b1;
      on_output    <= 1'b0;
      timed        <= !flush;
      watch_word   <= arm_packet.word[watch_index];
      watch_module <= arm_packet.mod;
      watch_start  <= watch_index == '0;
      ahead        <= arm_ahead;
      rows_waited  <= '0;
    end else if (watching) begin
      if (on_output || (discard && !take_now)) begin
        watching <= 1'b0;
      end else if (take_now) begin
        on_output  <= 1'b1;
        watch_lane <= LaneCountW'(ahead) + LaneCountW'(status_row);
      end else if (rd_req.valid) begin
        ahead <= ahead - tally_t'(rd_req.count);
      end
      if (flush) begin
        timed <= 1'b0;
      end
      if (sample && rows_waited != '1) begin
        rows_waited <= rows_waited + 1'b1;
      end
    end
  end

  // Data of the watched word as the formatter sends it
  // The proof harness flips only copies of tags and start bits, so the proof
  // compares the stored data and keeps the decoder out of the checker.
  gdk_buf_code_t watch_entry;
  logic [ModuleW-1:0] watch_tag;  // voted by the buffer
  logic watch_sop;
  logic [WordW-1:0] watch_read;
  logic watch_readable;  // no uncorrectable syndrome at its pop
  logic watch_damaged;  // taken with an uncorrectable syndrome
  logic [WordW-1:0] watch_stored;  // its data as stored, sent in that case

  assign watch_entry = rd_rsp.code[ahead];
  assign watch_tag   = rd_rsp.tag[ahead];
  assign watch_sop   = rd_rsp.start[ahead];

`ifdef FORMAL
  assign watch_read = watch_entry.data;
  assign watch_readable = 1'b1;
`else
  always_comb begin
    logic [CheckW-1:0] syndrome;
    syndrome = ecc_check_bits(watch_entry.data) ^ watch_entry.check;
    watch_read = watch_entry.data;
    watch_readable = syndrome == '0 || $countones(syndrome) == 1;
    for (int bit_index = 0; bit_index < WordW; bit_index++) begin
      if (syndrome == EccColumns[bit_index]) begin
        watch_read[bit_index] = !watch_entry.data[bit_index];
        watch_readable = 1'b1;
      end
    end
  end
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_damaged <= 1'b0;
      watch_stored  <= '0;
    end else if (take_now) begin
      watch_damaged <= !watch_readable;
      watch_stored  <= watch_entry.data;
    end
  end

  // Rows with the word waiting past K rows from its visibility row
  logic late;
  logic gap;

  assign late = watching && !on_output && timed && compose && !take_now
      && tally_t'(rows_waited) >= drain_bound;
  assign gap = watching && !on_output && !watch_start && ahead == '0 && compose && !discard
      && row_slots != '0 && !take_now;

  // ASSERTIONS
  // Each property is written twice, as the single expression the proof reads
  // and as the implication the simulator checks.
`ifdef FORMAL
  // 1. buffered words within the depth and T
  if (PROVE[0]) begin : g_limit
    a_depth :
    assert property (@(posedge clk) disable iff (!rst_n) discard || stored + group <= CFG.depth);
    a_limit_buffered :
    assert property (@(posedge clk) disable iff (!rst_n) stored <= limit);
    a_limit_decided :
    assert property (@(posedge clk) disable iff (!rst_n) flush || occupied <= wide_t'(limit));
  end

  for (genvar m = 0; m < MaxModules; m++) begin : g_module
    // 2. reservation plus cap
    if (PROVE[1]) begin : g_cap
      a_cap_decided :
      assert property (@(posedge clk) disable iff (!rst_n)
          flush || !enabled[m] || wide_t'(occupancy[m])
          <= wide_t'(ctrl.reservation[m]) + wide_t'(ctrl.cap[m]));
      a_cap_buffered :
      assert property (@(posedge clk) disable iff (!rst_n)
          !enabled[m] || wide_t'(buffered[m]) <= wide_t'(ctrl.reservation[m]) + wide_t'(ctrl.cap[m]));
    end

    // 3. exact occupancy
    if (PROVE[2]) begin : g_exact
      a_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          flush || wide_t'(occupancy[m]) == wide_t'(buffered[m] + pending[m] + granted[m] + unreported[m]));
      a_drain_report :
      assert property (@(posedge clk) disable iff (!rst_n)
          (drain.valid ? tally_t'(drain.words[m]) : '0) == unreported[m]);
    end

    // 4. isolation
    if (PROVE[3]) begin : g_isolation
      a_isolation :
      assert property (@(posedge clk) disable iff (!rst_n) kept_full[m]);
    end

    // 7. no drop under a valid configuration
    if (PROVE[6]) begin : g_no_drop
      a_no_drop :
      assert property (@(posedge clk) disable iff (!rst_n) not_dropped[m]);
    end

    // 8. error flag after a drop, again after a discard of its carrier
    if (PROVE[7]) begin : g_flag
      a_flag_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          !granting[m] || alloc_rsp.error[m] == flag_due[m]);
    end
  end

  // 5. order and integrity of the watched word
  if (PROVE[4]) begin : g_order
    a_watch_popped :
    assert property (@(posedge clk) disable iff (!rst_n)
        !take_now || (watch_read == watch_word && watch_tag == watch_module
            && watch_sop == watch_start));
    a_watch_output :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(watching && on_output) || (out_strobe && out_word[watch_lane] == watch_word));
    a_watch_no_gap :
    assert property (@(posedge clk) disable iff (!rst_n) !gap);
  end

  // 6. progress within K rows of the visibility row
  if (PROVE[5]) begin : g_progress
    a_watch_progress :
    assert property (@(posedge clk) disable iff (!rst_n) !late);
  end
`else
  for (genvar m = 0; m < MaxModules; m++) begin : g_module
    a_cap_decided :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flush && enabled[m] |->
        wide_t'(occupancy[m]) <= wide_t'(ctrl.reservation[m]) + wide_t'(ctrl.cap[m]));
    a_cap_buffered :
    assert property (@(posedge clk) disable iff (!rst_n)
        enabled[m] |-> wide_t'(buffered[m]) <= wide_t'(ctrl.reservation[m]) + wide_t'(ctrl.cap[m]));
    a_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flush |-> wide_t'(occupancy[m]) == wide_t'(buffered[m] + pending[m] + granted[m] + unreported[m]));
    a_drain_report :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain.valid |-> tally_t'(drain.words[m]) == unreported[m]);
    a_drain_silent :
    assert property (@(posedge clk) disable iff (!rst_n) !drain.valid |-> unreported[m] == '0);
    a_isolation :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_rsp.valid && !decision_flushed && request_enabled[1][m] && request_fits[1][m]
        && request_reserved_fits[1] |-> alloc_rsp.write[m] && !alloc_rsp.truncate[m]);
    a_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_rsp.valid && !decision_flushed && request_enabled[1][m] && request_valid[1]
        |-> alloc_rsp.write[m]);
    a_flag_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        granting[m] |-> alloc_rsp.error[m] == flag_due[m]);
  end

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) !discard |-> stored + group <= CFG.depth);
  a_limit_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= limit);
  a_limit_decided :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |-> occupied <= wide_t'(limit));
  a_watch_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_now |-> (!watch_readable || watch_read == watch_word)
      && watch_tag == watch_module && watch_sop == watch_start);
  a_watch_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_now |=> out_strobe
      && out_word[watch_lane] == (watch_damaged ? watch_stored : watch_word));
  a_watch_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) watching && !watch_start && ahead == '0
      && compose && !discard && !on_output && row_slots != '0 |-> take_now);
  a_watch_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      watching && !on_output && timed && compose && tally_t'(rows_waited) >= drain_bound
      |-> take_now);
`endif

  // COVER
  c_limit_reached :
  cover property (@(posedge clk) disable iff (!rst_n) !flush && occupied == wide_t'(limit));
  c_cap_reached :
  cover property (@(posedge clk) disable iff (!rst_n)
      !flush && enabled[0] && occupancy[0] != '0
      && wide_t'(occupancy[0]) == wide_t'(ctrl.reservation[0]) + wide_t'(ctrl.cap[0]));
  c_all_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      !flush && granted[0] != '0 && unreported[0] != '0 && buffered[0] != '0);
  c_isolation :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc_rsp.valid && !decision_flushed && request_enabled[1][0] && request_fits[1][0]
      && request_reserved_fits[1] && alloc_rsp.truncate[1]);
  c_valid_truncated :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc_rsp.valid && !decision_flushed && request_enabled[1][1] && request_valid[1]
      && alloc_rsp.truncate[1]);
  c_watch_behind_status :
  cover property (@(posedge clk) disable iff (!rst_n) take_now && status_row && !watch_start);
  c_watch_last_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_now && timed && tally_t'(rows_waited) + 1 >= drain_bound);
  c_flag_invalid_drop :
  cover property (@(posedge clk) disable iff (!rst_n) dropped[0] && !request_valid[1]);
  c_flag_lost :
  cover property (@(posedge clk) disable iff (!rst_n) flag_lost[0]);
  c_flag_rearmed :
  cover property (@(posedge clk) disable iff (!rst_n)
      granting[0] && alloc_rsp.error[0] && (flag_rearmed[0] || (flag_lost[0] && !flag_owed[0])));

endmodule

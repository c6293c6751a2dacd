// Proof harness of the allocator, buffer and formatter in the proof build.
module gdk_bufpath_formal
  import gdk_pkg::*;
#(
    parameter logic [7:0] PROVE = '1,
    parameter bit STRENGTHEN = 1'b1,  // assert the invariants that make induction close
    parameter bit INJECT = 1'b1,  // flip one copy of a tag or start bit in chosen words
    parameter bit FREE_DATA = 1'b1  // packet words other than the framing bits free, else zero
) (
    input logic                                         clk,
    input logic                                         buffer_reset,   // sent in this crossing
    input logic                                         request,        // a crossing reaches allocation
    input logic [MaxModules-1:0][               3:0]    count,          // kept cells of each module
    input logic [MaxModules-1:0]                        enable,         // staged settings
    input logic [LaneCountW-1:0]                        out_lanes,
    input logic [MaxModules-1:0][          OccW-1:0]    reservation,
    input logic [MaxModules-1:0][          OccW-1:0]    cap,
    input logic [           1:0][               5:0][WordW-1:0] data,
    input logic                                         config_error,
    input logic                                         overflow,
    input logic                                         unlocked,
    input logic                                         ecc_error,
    input logic                                         inject_arm,
    input logic [GroupWordW-1:0]                        inject_index,
    input logic [ EntryBitW-1:0]                        inject_bit,
    input logic                                         watch_request,
    input logic                                         watch_slot,
    input logic [      LenW-1:0]                        watch_index
);

  localparam gdk_cfg_t CFG = GDK_CFG_PROOF;
  localparam int unsigned TruncatedBit = WordW - 6;
  localparam int unsigned CountLsb = WordW - PrefixW;
  localparam int unsigned Counts = 16;

  // Packet lengths from a table, which keeps the multiply and divide of
  // packet_words out of the solver's problem.
  typedef logic [Counts-1:0][LenW-1:0] length_table_t;

  localparam packet_length_table_t PacketLengths = packet_length_table();
  localparam length_table_t LengthTable = PacketLengths[Counts-1:0];

  // RESET AND CROSSINGS
  // The phase flop starts from either value, so a crossing may begin in the
  // first cycle after reset or in the one after it.
  logic rst_n = 1'b0;
  logic phase;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    phase <= !phase;
  end

  gdk_tick_t tick;

  always_comb begin
    tick              = '0;
    tick.run          = rst_n;
    tick.first        = phase;
    tick.buffer_reset = rst_n && phase && buffer_reset;
  end

  // SETTINGS
  // The active settings change only at the switch, as the register file applies them.
  gdk_ctrl_t staged;
  gdk_ctrl_t ctrl;
  logic      buffer_apply;

  always_comb begin
    staged             = '0;
    staged.enable      = enable;
    staged.out_lanes   = out_lanes;
    staged.reservation = reservation;
    staged.cap         = cap;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || buffer_apply) begin
      ctrl <= staged;
    end
  end

  // INJECTION
  // The register stand-in arms one single-bit flip at a time and clears it
  // when the buffer reports it done. An entry thus takes at most one flip, in
  // a copy of its tag or start bit, which the voting must absorb.
  gdk_inject_t inject;
  logic        inject_done;

  always_ff @(posedge clk) begin
    if (!rst_n || !INJECT) begin
      inject <= '0;
    end else if (inject_done) begin
      inject.armed <= 1'b0;
    end else if (!inject.armed && inject_arm) begin
      inject.armed <= 1'b1;
      inject.two   <= 1'b0;
      inject.index <= inject_index;
      inject.first <= inject_bit;
    end
  end

  // PACKER
  // One request in the first cycle of a crossing, the response two cycles
  // later, and the packets of modules 0 and 1 written in the cycle after it.
  gdk_alloc_req_t                              alloc_req;
  gdk_alloc_rsp_t                              alloc_rsp;
  gdk_alloc_status_t                           alloc_status;
  gdk_buf_wr_t                                 buf_wr;
  logic           [MaxModules-1:0][       3:0] request_count;
  logic           [           1:0]             write_valid;
  logic           [           1:0]             write_truncate;
  logic           [           1:0][       3:0] write_count;

  always_comb begin
    alloc_req       = '0;
    alloc_req.valid = rst_n && phase && request;
    for (int m = 0; m < MaxModules; m++) begin
      alloc_req.words[m] = LengthTable[count[m]];
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_req.valid) begin
      request_count <= count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        write_valid[slot]    <= alloc_rsp.valid && alloc_rsp.write[slot];
        write_truncate[slot] <= alloc_rsp.truncate[slot];
        write_count[slot]    <= request_count[slot];
      end
    end
  end

  always_comb begin
    buf_wr = '0;
    for (int slot = 0; slot < 2; slot++) begin
      buf_wr.packet[slot].valid = write_valid[slot];
      buf_wr.packet[slot].mod   = ModuleW'(slot);
      buf_wr.packet[slot].len   = write_truncate[slot] ? LenW'(1) : LengthTable[write_count[slot]];
      for (int index = 0; index < CFG.max_words; index++) begin
        buf_wr.packet[slot].word[index] = FREE_DATA ? data[slot][index] : '0;
      end
      buf_wr.packet[slot].word[0][TruncatedBit] = write_truncate[slot];
      buf_wr.packet[slot].word[0][CountLsb+:CountW] = CountW'(write_count[slot]);
    end
  end

  // DESIGN
  gdk_buf_rd_req_t                             rd_req;
  gdk_buf_rd_rsp_t                             rd_rsp;
  gdk_drain_t                                  drain;
  gdk_fmt_status_t                             fmt_status;
  logic                                        discard;
  logic                                        flush;
  logic            [MaxOutLanes-1:0][WordW-1:0] out_word;
  logic                                        out_strobe;

  gdk_bufpath_wrap #(
      .CFG(CFG)
  ) u_bufpath (
      .clk         (clk),
      .rst_n       (rst_n),
      .tick        (tick),
      .ctrl        (ctrl),
      .config_error(config_error),
      .overflow    (overflow),
      .unlocked    (unlocked),
      .ecc_error   (ecc_error),
      .inject      (inject),
      .inject_done (inject_done),
      .alloc_req   (alloc_req),
      .alloc_rsp   (alloc_rsp),
      .alloc_status(alloc_status),
      .buf_wr      (buf_wr),
      .rd_req      (rd_req),
      .rd_rsp      (rd_rsp),
      .drain       (drain),
      .discard     (discard),
      .flush       (flush),
      .buffer_apply(buffer_apply),
      .fmt_status  (fmt_status),
      .out_word    (out_word),
      .out_strobe  (out_strobe)
  );

  gdk_bufpath_check #(
      .CFG  (CFG),
      .PROVE(PROVE)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick         (tick),
      .ctrl         (ctrl),
      .alloc_req    (alloc_req),
      .alloc_rsp    (alloc_rsp),
      .buf_wr       (buf_wr),
      .rd_req       (rd_req),
      .rd_rsp       (rd_rsp),
      .drain        (drain),
      .flush        (flush),
      .discard      (discard),
      .out_word     (out_word),
      .out_strobe   (out_strobe),
      .occupancy    (u_bufpath.u_alloc.occupancy),
      .watch_request(watch_request),
      .watch_slot   (watch_slot),
      .watch_index  (watch_index)
  );


  // STRENGTHENING INVARIANTS
  // Induction starts from any state that meets every assertion, so these tie
  // the checker's counts to the design's pipeline, pointers and buffer words.
  localparam int unsigned Banks = CFG.banks;
  localparam int unsigned Rows = CFG.depth / CFG.banks;
  localparam int unsigned AddressW = $clog2(CFG.depth);
  localparam int unsigned StoredW = $clog2(CFG.depth + 1);
  localparam int unsigned TallyW = StoredW + 1;  // as in the checker

  // Only the truncation flag and count of a word steer the formatter, so the
  // proofs that follow no data compare only those bits.
  localparam bit FollowData = PROVE[4] || PROVE[5];
  localparam logic [WordW-1:0] FramingBits = (WordW'(1) << TruncatedBit)
      | (WordW'((1 << CountW) - 1) << CountLsb);
  localparam logic [WordW-1:0] WordMask = FollowData ? '1 : FramingBits;

  typedef logic [AddressW-1:0] address_t;
  typedef logic [StoredW-1:0] stored_t;
  typedef logic signed [11:0] val_t;

  logic rst_q = 1'b0;
  logic apply_q;
  logic [1:0] request_q;

  always_ff @(posedge clk) begin
    rst_q     <= rst_n;
    apply_q   <= buffer_apply;
    request_q <= rst_n ? {request_q[0], alloc_req.valid} : '0;
  end

  gdk_buf_entry_t [CFG.depth-1:0] slot_word;  // buffer entry by address
  address_t head_address;
  address_t tail_address;
  stored_t stored;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_cell_bank
    for (genvar row = 0; row < Rows; row++) begin : g_cell_row
      assign slot_word[row*Banks+bank] = u_bufpath.u_buffer.g_bank[bank].u_bank.entry[row];
    end
  end

  assign head_address = address_t'(u_bufpath.u_buffer.head_row * Banks
      + u_bufpath.u_buffer.head_bank);
  assign tail_address = address_t'(u_bufpath.u_buffer.tail_row * Banks
      + u_bufpath.u_buffer.tail_bank);
  assign stored = u_bufpath.u_buffer.stored;

  // Words of each module in the buffer, and the packet chain from the head
  logic [MaxModules-1:0][StoredW-1:0] tag_count;
  logic chain_ok;
  logic window_ok;
  logic watch_ok;
  logic progress_ok;
  val_t pool_used;  // U
  val_t pool_size;  // P
  logic [7:0] rows_done;
  logic [2:0] last_phase;
  logic [7:0] status_rows;
  logic [11:0] carried;

  // Each start is checked against its own length, so no chain runs through
  // the whole buffer. The packet at the head has remaining words left.
  logic [CFG.depth-1:0] start_ok;
  logic [CFG.depth-1:0][MaxModules-1:0] tag_hit;

  for (genvar address = 0; address < CFG.depth; address++) begin : g_chain
    stored_t position;
    stored_t length;
    logic [CFG.max_words-1:0] inner_start;
    gdk_buf_entry_t entry;
    gdk_buf_entry_t after;

    assign entry = slot_word[address];
    assign position = stored_t'(address_t'(address_t'(address) - head_address));
    assign length = entry.data[TruncatedBit] ? stored_t'(1)
        : stored_t'(LengthTable[entry.data[CountLsb+:4]]);
    assign after = slot_word[address_t'(address_t'(address) + address_t'(length))];

    for (genvar step = 1; step < CFG.max_words; step++) begin : g_inner
      assign inner_start[step] = stored_t'(step) < length
          && vote_sop(slot_word[address_t'(address + step)]);
    end
    assign inner_start[0] = 1'b0;

    assign start_ok[address] = position >= stored || !vote_sop(entry)
        || ((entry.data[TruncatedBit] || entry.data[CountLsb+:CountW] <= CountW'(CFG.cells))
            && position + length <= stored && inner_start == '0
            && (position + length == stored || vote_sop(after)));

    for (genvar m = 0; m < MaxModules; m++) begin : g_tag
      assign tag_hit[address][m] = position < stored && vote_module(entry) == ModuleW'(m);
    end
  end

  always_comb begin
    tag_count = '0;
    for (int address = 0; address < CFG.depth; address++) begin
      for (int m = 0; m < MaxModules; m++) begin
        tag_count[m] = tag_count[m] + stored_t'(tag_hit[address][m]);
      end
    end
    chain_ok = start_ok == '1;
    if (stored_t'(u_bufpath.u_outfmt.remaining) > stored
        || u_bufpath.u_outfmt.remaining >= LenW'(CFG.max_words)) begin
      chain_ok = 1'b0;
    end
    for (int step = 0; step < CFG.max_words; step++) begin
      if (LenW'(step) < u_bufpath.u_outfmt.remaining
          && vote_sop(slot_word[address_t'(head_address + address_t'(step))])) begin
        chain_ok = 1'b0;
      end
    end
    if (stored_t'(u_bufpath.u_outfmt.remaining) < stored
        && !vote_sop(slot_word[address_t'(head_address
            + address_t'(u_bufpath.u_outfmt.remaining))])) begin
      chain_ok = 1'b0;
    end
  end

  always_comb begin
    pool_used = '0;
    for (int m = 0; m < CFG.modules; m++) begin
      if (ctrl.enable[m]) begin
        pool_used = pool_used + u_bufpath.u_alloc.pool_now[m];
      end
    end
    pool_size = val_t'(u_check.limit) - u_bufpath.u_alloc.reserved_sum;

    // the registered response shows the words at the head
    window_ok = rd_rsp.avail == ((stored >= stored_t'(CFG.out_lanes)) ?
        LaneCountW'(CFG.out_lanes) : LaneCountW'(stored));
    for (int offset = 0; offset < CFG.out_lanes; offset++) begin
      gdk_buf_entry_t entry;
      entry = slot_word[address_t'(head_address + address_t'(offset))];
      if (offset < int'(rd_rsp.avail) && (rd_rsp.start[offset] != vote_sop(entry)
          || rd_rsp.tag[offset] != vote_module(entry)
          || rd_rsp.outvoted[offset] != copies_differ(entry)
          || rd_rsp.code[offset].check != entry.check
          || (rd_rsp.code[offset].data & WordMask) != (entry.data & WordMask))) begin
        window_ok = 1'b0;
      end
    end

    // the watched word sits at its place
    watch_ok = u_check.ahead < TallyW'(stored)
        && vote_sop(slot_word[address_t'(head_address + address_t'(u_check.ahead))])
            == u_check.watch_start
        && vote_module(slot_word[address_t'(head_address + address_t'(u_check.ahead))])
            == u_check.watch_module
        && slot_word[address_t'(head_address + address_t'(u_check.ahead))].data
            == u_check.watch_word;

    // Rows taken in full since the write carried n * L words less one per
    // status row among them, counted back from the phase of the last one.
    if (u_check.compose) begin
      rows_done  = u_check.rows_waited - 1'b1;
      last_phase = u_check.row_phase - 3'd2;
    end else begin
      rows_done  = u_check.rows_waited;
      last_phase = u_check.row_phase - 3'd1;
    end
    status_rows = (rows_done > 8'(last_phase)) ? ((rows_done - 8'd1 - 8'(last_phase)) >> 3) + 8'd1 : '0;
    carried = 12'(rows_done) * 12'(u_bufpath.u_alloc.lanes) - 12'(status_rows);
    progress_ok = 12'(u_check.ahead) + carried < 12'(u_check.limit);
  end


  if (STRENGTHEN) begin : g_strengthen
    // pipeline of the request, response and write
    s_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_bufpath.u_alloc.stage_valid == request_q[0] && alloc_rsp.valid == request_q[1]
        && (!request_q[0] || !phase) && (!request_q[1] || phase)
        && (!write_valid[0] || !phase) && (!write_valid[1] || !phase));
    s_stage :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!u_bufpath.u_alloc.stage_valid || (u_bufpath.u_alloc.stage_words == u_check.request_words
            && u_bufpath.u_alloc.stage_words[0] == LengthTable[request_count[0]]
            && u_bufpath.u_alloc.stage_words[1] == LengthTable[request_count[1]]))
        && (!alloc_rsp.valid || (u_check.decided_words == u_bufpath.u_alloc.stage_words
            && u_bufpath.u_alloc.stage_words[0] == LengthTable[request_count[0]]
            && u_bufpath.u_alloc.stage_words[1] == LengthTable[request_count[1]])));
    s_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!(u_bufpath.u_alloc.stage_valid || alloc_rsp.valid)
            || (request_count[0] <= 4'(CFG.cells) && request_count[1] <= 4'(CFG.cells)))
        && (!write_valid[0] || write_count[0] <= 4'(CFG.cells))
        && (!write_valid[1] || write_count[1] <= 4'(CFG.cells)));
    s_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_check.pending[0] == (write_valid[0] ? TallyW'(buf_wr.packet[0].len) : '0)
        && u_check.pending[1] == (write_valid[1] ? TallyW'(buf_wr.packet[1].len) : '0)
        && u_check.pending[2] == '0 && u_check.buffered[2] == '0 && u_check.unreported[2] == '0
        && u_bufpath.u_alloc.occupancy[2] == '0
        && u_bufpath.u_alloc.grant_start < ModuleW'(CFG.modules));

    // active limits follow the settings
    s_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rst_q || apply_q || (u_bufpath.u_alloc.limit_total == val_t'(u_check.limit)
            && u_bufpath.u_alloc.limit_reserved == u_bufpath.u_alloc.reserved_sum
            && u_bufpath.u_alloc.limit_pool
                == val_t'(u_check.limit) - u_bufpath.u_alloc.reserved_sum
            && u_bufpath.u_alloc.limit_pool_full
                == val_t'(u_check.limit) - u_bufpath.u_alloc.reserved_sum
                - u_bufpath.u_alloc.pool_room
            && u_bufpath.u_alloc.limit_enable == u_check.enabled
            && u_bufpath.u_alloc.limit_cap[0] == val_t'(ctrl.cap[0])
            && u_bufpath.u_alloc.limit_cap[1] == val_t'(ctrl.cap[1])
            && u_bufpath.u_alloc.limit_cap_full[0] == val_t'(ctrl.cap[0]) - u_bufpath.u_alloc.room
            && u_bufpath.u_alloc.limit_cap_full[1] == val_t'(ctrl.cap[1]) - u_bufpath.u_alloc.room
            && u_bufpath.u_alloc.limit_reservation[0] == val_t'(ctrl.reservation[0])
            && u_bufpath.u_alloc.limit_reservation[1] == val_t'(ctrl.reservation[1])));

    // rows and formatter
    s_rows :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_bufpath.u_outfmt.row_phase == u_check.row_phase
        && u_bufpath.u_outfmt.compose == u_check.compose
        && u_bufpath.u_outfmt.status_row == u_check.status_row
        && u_check.compose == (rst_q && !phase)
        && u_check.status_row == (u_check.row_phase == 3'd1)
        && (!u_check.compose || u_bufpath.u_outfmt.state == 2'd3
            || (u_bufpath.u_outfmt.row_lanes == u_bufpath.u_alloc.lanes
                && u_bufpath.u_outfmt.slots
                    == u_bufpath.u_outfmt.row_lanes - LaneCountW'(u_bufpath.u_outfmt.status_row)))
        && (u_bufpath.u_outfmt.state == 2'd0 || u_bufpath.u_outfmt.state == 2'd1
            || u_bufpath.u_outfmt.remaining == '0)
        && (u_bufpath.u_outfmt.state == 2'd0
            || (u_bufpath.u_alloc.occupancy == '0 && u_bufpath.u_alloc.grant_start == '0))
        && (!u_check.compose || u_check.row_slots == u_bufpath.u_outfmt.slots));

    // buffer pointers, words and response
    s_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        stored <= stored_t'(CFG.depth) && address_t'(tail_address - head_address) == address_t'(stored)
        && TallyW'(stored) == u_check.stored);
    s_tags :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_count[0] == stored_t'(u_check.buffered[0]) && tag_count[1] == stored_t'(u_check.buffered[1]));
    s_chain :
    assert property (@(posedge clk) disable iff (!rst_n) chain_ok);
    s_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_check.compose || u_bufpath.u_outfmt.state == 2'd2 || u_bufpath.u_outfmt.state == 2'd3
        || window_ok);

    // pool use of the enabled modules within the pool
    s_pool :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush || pool_used <= ((pool_size > 0) ? pool_size : val_t'(0)));

    // a disabled module holds nothing
    s_disabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush || ((u_check.enabled[0] || (u_bufpath.u_alloc.occupancy[0] == '0
            && u_check.buffered[0] == '0 && u_check.pending[0] == '0
            && u_check.unreported[0] == '0))
        && (u_check.enabled[1] || (u_bufpath.u_alloc.occupancy[1] == '0
            && u_check.buffered[1] == '0 && u_check.pending[1] == '0
            && u_check.unreported[1] == '0))));

    // totals in flight
    s_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_check.stored + u_check.pending[0] + u_check.pending[1] + u_check.granted[0]
        + u_check.granted[1] + u_check.unreported[0] + u_check.unreported[1] <= u_check.limit);

    for (genvar m = 0; m < CFG.modules; m++) begin : g_in_flight
      s_module_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n)
          !u_check.enabled[m] || 11'(u_check.buffered[m] + u_check.pending[m] + u_check.granted[m]
          + u_check.unreported[m]) <= 11'(ctrl.reservation[m]) + 11'(ctrl.cap[m]));
    end

    // watched word
    if (FollowData) begin : g_watch
      s_watch :
      assert property (@(posedge clk) disable iff (!rst_n)
          !u_check.watching || u_check.on_output || (watch_ok && (!u_check.timed || progress_ok)));
    end
  end

  // ASSUMPTIONS
  // Packets stay within the format of the build, and a task that proves a
  // property of valid configurations keeps the active settings valid.
  for (genvar m = 0; m < MaxModules; m++) begin : g_count
    m_count :
    assume property (@(posedge clk) count[m] <= 4'(CFG.cells));
  end

  m_inject_copy :
  assume property (@(posedge clk)
      !inject_arm || (int'(inject_bit) >= CodeBits && int'(inject_bit) < EntryBits));

`ifdef VALID_CONFIG
  m_valid :
  assume property (@(posedge clk) !rst_n || u_check.config_valid);
`endif

endmodule

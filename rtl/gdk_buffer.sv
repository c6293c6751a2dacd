// Shared packet buffer, a circular word FIFO interleaved over banks.
module gdk_buffer
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type wr_t = gdk_buf_wr_t,
    parameter type rd_req_t = gdk_buf_rd_req_t,
    parameter type rd_rsp_t = gdk_buf_rd_rsp_t
) (
    input  logic    clk,
    // rst_n also disables the assertions, which counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  wr_t     buf_wr,
    input  rd_req_t rd_req,
    output rd_rsp_t rd_rsp,
    input  logic    discard  // drop every word from the head up to the tail
);

  // GEOMETRY
  localparam int unsigned Banks = CFG.banks;
  localparam int unsigned Rows = CFG.depth / CFG.banks;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PacketWords = CFG.max_words;
  localparam int unsigned GroupWords = 2 * PacketWords;
  localparam int unsigned Ports = (GroupWords + Banks - 1) / Banks;
  localparam int unsigned ReadWords = CFG.out_lanes;
  localparam int unsigned GroupW = $clog2(GroupWords + 1);
  localparam int unsigned StoredW = $clog2(CFG.depth + 1);
  localparam int unsigned EntryW = 1 + ModuleW + WordW;

  typedef struct packed {
    logic               sop;
    logic [ModuleW-1:0] mod;
    logic [WordW-1:0]   word;
  } entry_t;

  // POINTERS
  logic [     BankW-1:0]           head_bank;
  logic [      RowW-1:0]           head_row;
  logic [     BankW-1:0]           tail_bank;
  logic [      RowW-1:0]           tail_row;
  logic [   StoredW-1:0]           stored;
  logic [MaxModules-1:0][OccW-1:0] packets;  // stored packets not yet started

  // WRITE GROUP
  // Packet 1 follows packet 0 directly, so it is moved up by the length of
  // packet 0 in a log shifter and merged by OR.
  localparam int unsigned ShiftLevels = $clog2(PacketWords + 1);

  logic   [    GroupW-1:0] first_len;
  logic   [    GroupW-1:0] second_len;
  logic   [    GroupW-1:0] group_len;
  entry_t [GroupWords-1:0] first_entry;
  entry_t [GroupWords-1:0] second_entry;
  entry_t [GroupWords-1:0] group;

  always_comb begin
    first_len  = buf_wr.packet[0].valid ? GroupW'(buf_wr.packet[0].len) : '0;
    second_len = buf_wr.packet[1].valid ? GroupW'(buf_wr.packet[1].len) : '0;
    group_len  = first_len + second_len;

    for (int index = 0; index < GroupWords; index++) begin
      first_entry[index]  = '0;
      second_entry[index] = '0;
      if (index < PacketWords && GroupW'(index) < first_len) begin
        first_entry[index].sop  = (index == 0);
        first_entry[index].mod  = buf_wr.packet[0].mod;
        first_entry[index].word = buf_wr.packet[0].word[index];
      end
      if (index < PacketWords && GroupW'(index) < second_len) begin
        second_entry[index].sop  = (index == 0);
        second_entry[index].mod  = buf_wr.packet[1].mod;
        second_entry[index].word = buf_wr.packet[1].word[index];
      end
    end

    for (int level = 0; level < ShiftLevels; level++) begin
      if (first_len[level]) begin
        for (int index = GroupWords - 1; index >= 0; index--) begin
          second_entry[index] = (index >= (1 << level)) ? second_entry[index-(1<<level)] : '0;
        end
      end
    end

    group = first_entry | second_entry;
  end

  // BANK WRITE PORTS
  // Group word j goes to address tail + j, so port p of every bank takes
  // group words p * Banks to p * Banks + Banks - 1 rotated by tail_bank, and
  // lands one row further in the banks below tail_bank. The rotation is done
  // modulo Banks in log levels.
  typedef struct packed {
    logic   valid;
    entry_t entry;
  } slot_t;

  logic  [Banks-1:0][Ports-1:0]             write_en;
  logic  [Banks-1:0][Ports-1:0][  RowW-1:0] write_row;
  logic  [Banks-1:0][Ports-1:0][EntryW-1:0] write_data;
  slot_t [Ports-1:0][Banks-1:0]             port_slot;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        int unsigned index;
        index = port * Banks + bank;
        port_slot[port][bank] = '0;
        if (index < GroupWords) begin
          port_slot[port][bank].valid = GroupW'(index) < group_len;
          port_slot[port][bank].entry = group[index];
        end
      end

      for (int level = 0; level < BankW; level++) begin
        slot_t [Banks-1:0] rotated;
        for (int bank = 0; bank < Banks; bank++) begin
          int unsigned distance;
          int unsigned from;
          distance = (1 << level) % Banks;
          from = (bank >= distance) ? bank - distance : bank + Banks - distance;
          rotated[bank] = port_slot[port][from];
        end
        if (tail_bank[level]) begin
          port_slot[port] = rotated;
        end
      end
    end

    for (int bank = 0; bank < Banks; bank++) begin
      for (int port = 0; port < Ports; port++) begin
        int unsigned row;
        row = int'(tail_row) + port + ((bank < int'(tail_bank)) ? 1 : 0);
        write_row[bank][port] = RowW'((row >= Rows) ? row - Rows : row);
        write_en[bank][port] = !discard && port_slot[port][bank].valid;
        write_data[bank][port] = port_slot[port][bank].entry;
      end
    end
  end

  // BANKS
  logic [Banks-1:0][  RowW-1:0] read_row;
  logic [Banks-1:0][EntryW-1:0] read_data;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign read_row[bank] = (int'(head_bank) <= bank) ? head_row :
        ((head_row == RowW'(Rows - 1)) ? '0 : head_row + 1'b1);

    gdk_buffer_bank #(
        .ROWS (Rows),
        .WIDTH(EntryW),
        .PORTS(Ports)
    ) u_bank (
        .clk    (clk),
        .wr_en  (write_en[bank]),
        .wr_row (write_row[bank]),
        .wr_data(write_data[bank]),
        .rd_row (read_row[bank]),
        .rd_data(read_data[bank])
    );
  end

  // READ RESPONSE
  // Offset k of the response comes from bank head_bank + k, a rotation
  // modulo Banks done in log levels like the write side.
  entry_t [     Banks-1:0] head_ring;
  entry_t [ ReadWords-1:0] head_entry;
  logic   [LaneCountW-1:0] head_avail;

  always_comb begin
    head_avail = (stored >= StoredW'(ReadWords)) ? LaneCountW'(ReadWords) : LaneCountW'(stored);

    head_ring  = read_data;
    for (int level = 0; level < BankW; level++) begin
      entry_t [Banks-1:0] rotated;
      for (int offset = 0; offset < Banks; offset++) begin
        int unsigned distance;
        int unsigned from;
        distance = (1 << level) % Banks;
        from = (offset + distance >= Banks) ? offset + distance - Banks : offset + distance;
        rotated[offset] = head_ring[from];
      end
      if (head_bank[level]) begin
        head_ring = rotated;
      end
    end

    for (int offset = 0; offset < ReadWords; offset++) begin
      head_entry[offset] = (LaneCountW'(offset) < head_avail) ? head_ring[offset] : '0;
    end
  end

  // POP AND DISCARD COUNTS
  // The packet starts of each module below every offset of the response are
  // counted from the registered response, so the pop count that arrives late
  // from the formatter only selects one of them.
  logic [LaneCountW-1:0]                                pop_count;
  logic [MaxModules-1:0][MaxOutLanes:0][LaneCountW-1:0] starts_below;
  logic [MaxModules-1:0][     OccW-1:0]                 popped_packets;
  logic [MaxModules-1:0][     OccW-1:0]                 written_packets;
  logic [MaxModules-1:0][     OccW-1:0]                 kept_packets;  // before the pop

  always_comb begin
    pop_count = rd_req.valid ? rd_req.count : '0;
    for (int m = 0; m < MaxModules; m++) begin
      logic [MaxOutLanes-1:0] module_starts;
      for (int offset = 0; offset < MaxOutLanes; offset++) begin
        module_starts[offset] = rd_rsp.sop[offset] && rd_rsp.mod[offset] == ModuleW'(m);
      end
      for (int limit = 0; limit <= MaxOutLanes; limit++) begin
        starts_below[m][limit] = '0;
        for (int offset = 0; offset < limit; offset++) begin
          starts_below[m][limit] = starts_below[m][limit] + LaneCountW'(module_starts[offset]);
        end
      end

      popped_packets[m] = OccW'(starts_below[m][MaxOutLanes]);
      for (int limit = 0; limit < MaxOutLanes; limit++) begin
        if (pop_count == LaneCountW'(limit)) begin
          popped_packets[m] = OccW'(starts_below[m][limit]);
        end
      end

      written_packets[m] = '0;
      for (int slot = 0; slot < 2; slot++) begin
        if (buf_wr.packet[slot].valid && buf_wr.packet[slot].mod == ModuleW'(m)) begin
          written_packets[m] = written_packets[m] + 1'b1;
        end
      end
      kept_packets[m] = packets[m] + written_packets[m];
    end
  end

  // TAIL ADVANCE
  logic [BankW-1:0] next_tail_bank;
  logic [ RowW-1:0] next_tail_row;

  always_comb begin
    int unsigned position;
    int unsigned rows_on;
    position = int'(tail_bank) + int'(group_len);
    rows_on  = 0;
    for (int step = 0; step <= Ports; step++) begin
      if (position >= Banks) begin
        position = position - Banks;
        rows_on  = rows_on + 1;
      end
    end
    rows_on        = int'(tail_row) + rows_on;
    next_tail_bank = BankW'(position);
    next_tail_row  = RowW'((rows_on >= Rows) ? rows_on - Rows : rows_on);
  end

  // HEAD ADVANCE
  logic [BankW-1:0] next_head_bank;
  logic [ RowW-1:0] next_head_row;

  always_comb begin
    int unsigned position;
    position = int'(head_bank) + int'(pop_count);
    if (position >= Banks) begin
      next_head_bank = BankW'(position - Banks);
      next_head_row  = (head_row == RowW'(Rows - 1)) ? '0 : head_row + 1'b1;
    end else begin
      next_head_bank = BankW'(position);
      next_head_row  = head_row;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_bank <= '0;
      head_row  <= '0;
      tail_bank <= '0;
      tail_row  <= '0;
      stored    <= '0;
      packets   <= '0;
    end else if (discard) begin
      head_bank <= tail_bank;
      head_row  <= tail_row;
      stored    <= '0;
      packets   <= '0;
    end else begin
      head_bank <= next_head_bank;
      head_row  <= next_head_row;
      tail_bank <= next_tail_bank;
      tail_row  <= next_tail_row;
      stored    <= stored + StoredW'(group_len) - StoredW'(pop_count);
      for (int m = 0; m < MaxModules; m++) begin
        packets[m] <= kept_packets[m] - popped_packets[m];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp <= '0;
    end else begin
      rd_rsp.avail <= head_avail;
      for (int offset = 0; offset < MaxOutLanes; offset++) begin
        if (offset < ReadWords) begin
          rd_rsp.word[offset] <= head_entry[offset].word;
          rd_rsp.mod[offset]  <= head_entry[offset].mod;
          rd_rsp.sop[offset]  <= head_entry[offset].sop;
        end else begin
          rd_rsp.word[offset] <= '0;
          rd_rsp.mod[offset]  <= '0;
          rd_rsp.sop[offset]  <= 1'b0;
        end
      end
      for (int m = 0; m < MaxModules; m++) begin
        rd_rsp.dropped[m] <= discard ? kept_packets[m] - popped_packets[m] : '0;
      end
    end
  end

  // ASSERTIONS
  if (Rows * Banks != CFG.depth || ReadWords > Banks || Rows < Ports) begin : g_geometry
    $error("buffer geometry: depth, banks and output lanes do not fit");
  end

  // The formal reader takes no implication or sequence, so these checks are left
  // out when FORMAL is defined and serve simulation only.
`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n)
      !discard |-> int'(stored) + int'(group_len) - int'(pop_count) <= CFG.depth);

  assert property (@(posedge clk) disable iff (!rst_n) int'(group_len) <= GroupWords);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid |-> rd_req.count <= rd_rsp.avail && !$past(
      rd_req.valid
  ) && !$past(
      discard
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid |-> StoredW'(rd_req.count) <= stored);

  for (genvar m = 0; m < MaxModules; m++) begin : g_packet_checks
    assert property (@(posedge clk) disable iff (!rst_n) popped_packets[m] <= packets[m]);
  end

  int unsigned head_address;
  int unsigned tail_address;
  assign head_address = int'(head_row) * Banks + int'(head_bank);
  assign tail_address = int'(tail_row) * Banks + int'(tail_bank);

  assert property (@(posedge clk) disable iff (!rst_n)
      (tail_address + CFG.depth - head_address) % CFG.depth == int'(stored) % CFG.depth);

  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr.packet[0].valid |-> buf_wr.packet[0].len != '0
          && int'(buf_wr.packet[0].len) <= PacketWords && int'(buf_wr.packet[0].mod) < CFG.modules);

  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr.packet[1].valid |-> buf_wr.packet[1].len != '0
          && int'(buf_wr.packet[1].len) <= PacketWords && int'(buf_wr.packet[1].mod) < CFG.modules);
`endif

endmodule

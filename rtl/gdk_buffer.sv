// Shared packet buffer, a circular word FIFO interleaved over banks.
module gdk_buffer
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type wr_t = gdk_buf_wr_t,
    parameter type rd_req_t = gdk_buf_rd_req_t,
    parameter type rd_rsp_t = gdk_buf_rd_rsp_t,
    parameter type inject_t = gdk_inject_t
) (
    input  logic    clk,
    // rst_n also disables the assertions, which counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  wr_t     buf_wr,
    input  rd_req_t rd_req,
    output rd_rsp_t rd_rsp,
    input  logic    discard,     // drop every word from the head up to the tail
    input  inject_t inject,      // voted register value
    output logic    inject_done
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

  // POINTERS
  logic [     BankW-1:0]           head_bank;
  logic [      RowW-1:0]           head_row;
  logic [     BankW-1:0]           tail_bank;
  logic [      RowW-1:0]           tail_row;
  logic [   StoredW-1:0]           stored;
  logic [   StoredW-1:0]           room;  // depth - stored, kept apart for the write enables
  logic [MaxModules-1:0][OccW-1:0] packets;  // stored packets not yet started

  // WRITE GROUP
  // Group word j goes to address tail + j, so port p of bank b takes group word
  // k + p * Banks with k = (b - tail_bank) mod Banks, and lands one row further
  // in the banks below tail_bank. Packet 0 fills the first ports of a bank and
  // packet 1 the ports after them. Each packet is therefore rotated by
  // tail_bank on its own, and packet 1 is then turned by the length of packet 0
  // modulo Banks, so the late lengths only select among words that are ready.
  localparam int unsigned BankWords = (PacketWords + Banks - 1) / Banks;  // of one packet

  // Group word of every port
  localparam int unsigned PortWordW = $clog2(Ports * Banks);

  typedef logic [Banks-1:0][Ports-1:0][PortWordW-1:0] port_word_t;

  function automatic port_word_t port_words(input logic [BankW-1:0] tail);
    port_word_t result;
    for (int bank = 0; bank < Banks; bank++) begin
      int unsigned offset;
      offset = (bank >= int'(tail)) ? bank - int'(tail) : bank + Banks - int'(tail);
      for (int port = 0; port < Ports; port++) begin
        result[bank][port] = PortWordW'(offset + port * Banks);
      end
    end
    return result;
  endfunction

  port_word_t port_word;  // registered with the tail

  logic [GroupW-1:0] first_len;
  logic [GroupW-1:0] second_len;
  logic [GroupW-1:0] group_len;

  assign first_len  = buf_wr.packet[0].valid ? GroupW'(buf_wr.packet[0].len) : '0;
  assign second_len = buf_wr.packet[1].valid ? GroupW'(buf_wr.packet[1].len) : '0;
  assign group_len  = first_len + second_len;

  // ENCODING AND ROTATION BY THE TAIL
  // Every word of both packets is encoded before the rotation, so the check bits
  // are ready when the late lengths select among the words.
  typedef struct packed {
    gdk_buf_entry_t first;   // word of packet 0
    gdk_buf_entry_t second;  // word of packet 1
  } slot_t;

  slot_t [Ports-1:0][Banks-1:0] port_slot;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        int unsigned    index;
        gdk_buf_entry_t first;
        gdk_buf_entry_t second;
        index  = port * Banks + bank;
        first  = '0;
        second = '0;
        if (index < PacketWords) begin
          first  = encode_entry(buf_wr.packet[0].word[index], buf_wr.packet[0].mod, index == 0);
          second = encode_entry(buf_wr.packet[1].word[index], buf_wr.packet[1].mod, index == 0);
        end
        port_slot[port][bank].first  = first;
        port_slot[port][bank].second = second;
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
  end

  // PACKET 1 BEHIND PACKET 0
  // The words of packet 0 in each bank are counted against the registered
  // port_word, which keeps the wide tail_bank selects off this path.
  logic [Banks-1:0] second_turn;  // one-hot, first_len mod Banks
  logic [Banks-1:0][BankWords:0] first_count;  // one-hot, packet 0 words per bank
  gdk_buf_entry_t [Banks-1:0][BankWords-1:0] second_word;

  always_comb begin
    second_turn = '0;
    for (int len = 0; len <= PacketWords; len++) begin
      if (first_len == GroupW'(len)) begin
        second_turn[len%Banks] = 1'b1;
      end
    end

    for (int bank = 0; bank < Banks; bank++) begin
      logic [BankWords-1:0] holds_first;
      for (int port = 0; port < BankWords; port++) begin
        holds_first[port] = int'(port_word[bank][port]) < int'(first_len);
      end
      for (int count = 0; count <= BankWords; count++) begin
        first_count[bank][count] = (count == 0 || holds_first[count-1])
            && (count == BankWords || !holds_first[count]);
      end

      for (int word = 0; word < BankWords; word++) begin
        second_word[bank][word] = '0;
        for (int turn = 0; turn < Banks; turn++) begin
          if (second_turn[turn]) begin
            second_word[bank][word] = second_word[bank][word]
                | port_slot[word][(bank+Banks-turn)%Banks].second;
          end
        end
      end
    end
  end

  // INJECTION
  // The flipped bits and the port come from registers. Only the report waits
  // for the group length, because a port past the group writes a free word that
  // is never read and may take the flips as well.
  logic                            inject_armed;
  logic [EntryBits-1:0]            inject_flip;
  logic [    Banks-1:0][Ports-1:0] inject_port;

  always_comb begin
    inject_armed = inject.armed && !discard;
    inject_flip  = inject_mask(inject);
    for (int bank = 0; bank < Banks; bank++) begin
      for (int port = 0; port < Ports; port++) begin
        inject_port[bank][port] = inject_armed && int'(port_word[bank][port]) == int'(inject.index);
      end
    end
  end

  assign inject_done = inject_armed && int'(inject.index) < int'(group_len);

  // BANK WRITE PORTS
  // A port is enabled when its word is free at the start of the cycle, not by
  // the group length, so the row enables come from registers. Free words past
  // the group take don't-care data, which the reader never shows because it
  // stops at the stored words.
  logic           [Banks-1:0][Ports-1:0]           write_en;
  logic           [Banks-1:0][Ports-1:0][RowW-1:0] write_row;
  gdk_buf_entry_t [Banks-1:0][Ports-1:0]           write_data;

  logic           [Banks-1:0]                      below_tail;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      below_tail[bank] = int'(port_word[bank][0]) > bank;

      for (int port = 0; port < Ports; port++) begin
        int unsigned row;
        row = int'(tail_row) + port + (below_tail[bank] ? 1 : 0);
        write_row[bank][port] = RowW'((row >= Rows) ? row - Rows : row);
        write_en[bank][port] = int'(port_word[bank][port]) < int'(room);

        write_data[bank][port] = '0;
        for (int count = 0; count <= BankWords; count++) begin
          if (first_count[bank][count]) begin
            if (port < count) begin
              write_data[bank][port] = write_data[bank][port] | port_slot[port][bank].first;
            end else if (port - count < BankWords) begin
              write_data[bank][port] = write_data[bank][port] | second_word[bank][port-count];
            end
          end
        end
        if (inject_port[bank][port]) begin
          write_data[bank][port] = write_data[bank][port] ^ inject_flip;
        end
      end
    end
  end

  // BANKS
  // The peek port reads the row after the head's in every bank, so the entry
  // just past a read window that spans every bank is at hand.
  logic [Banks-1:0][RowW-1:0] read_row;
  logic [Banks-1:0][EntryBits-1:0] read_data;
  logic [RowW-1:0] peek_row;
  logic [Banks-1:0][EntryBits-1:0] peek_data;

  assign peek_row = (head_row == RowW'(Rows - 1)) ? '0 : head_row + 1'b1;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign read_row[bank] = (int'(head_bank) <= bank) ? head_row :
        ((head_row == RowW'(Rows - 1)) ? '0 : head_row + 1'b1);

    gdk_buffer_bank #(
        .ROWS (Rows),
        .WIDTH(EntryBits),
        .PORTS(Ports)
    ) u_bank (
        .clk      (clk),
        .wr_en    (write_en[bank]),
        .wr_row   (write_row[bank]),
        .wr_data  (write_data[bank]),
        .rd_row   (read_row[bank]),
        .rd_data  (read_data[bank]),
        .peek_row (peek_row),
        .peek_data(peek_data[bank])
    );
  end

  // READ RESPONSE
  // Offset k of the response comes from bank head_bank + k, a rotation
  // modulo Banks done in log levels like the write side.
  gdk_buf_entry_t [     Banks-1:0] head_ring;
  gdk_buf_entry_t [ ReadWords-1:0] head_entry;
  logic           [LaneCountW-1:0] head_avail;

  always_comb begin
    head_avail = (stored >= StoredW'(ReadWords)) ? LaneCountW'(ReadWords) : LaneCountW'(stored);

    head_ring  = read_data;
    for (int level = 0; level < BankW; level++) begin
      gdk_buf_entry_t [Banks-1:0] rotated;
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

  // WORD AFTER THE WINDOW
  // The formatter ends a finished packet at a voted start, and a window that
  // fills every lane needs the start bit of the word after it.
  gdk_buf_entry_t after_entry;
  logic           after_start;

  if (ReadWords < Banks) begin : g_after_in_ring
    assign after_entry = head_ring[ReadWords];
  end else begin : g_after_peeked
    always_comb begin
      after_entry = '0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (head_bank == BankW'(bank)) begin
          after_entry = peek_data[bank];
        end
      end
    end
  end

  assign after_start = (int'(stored) > ReadWords) ? vote_sop(after_entry) : 1'b1;

  // Visible words ahead of the first voted start, all of them if none starts
  logic [LaneCountW-1:0] head_lead;

  always_comb begin
    head_lead = head_avail;
    for (int offset = ReadWords - 1; offset >= 0; offset--) begin
      if (vote_sop(head_entry[offset])) begin
        head_lead = LaneCountW'(offset);
      end
    end
  end

  // POP AND DISCARD COUNTS
  // The packets of each module left after every possible pop are formed from
  // the voted tags and start bits of the registered response, so the pop count
  // that arrives late from the formatter only selects one of them.
  logic [LaneCountW-1:0]                                pop_count;
  logic [MaxModules-1:0][MaxOutLanes:0][LaneCountW-1:0] starts_below;
  logic [MaxModules-1:0][MaxOutLanes:0][     OccW-1:0] packets_left;  // by the pop count
  logic [MaxModules-1:0][     OccW-1:0]                 written_packets;
  logic [MaxModules-1:0][     OccW-1:0]                 kept_packets;  // before the pop
  logic [MaxModules-1:0][     OccW-1:0]                 next_packets;

  always_comb begin
    pop_count = rd_req.valid ? rd_req.count : '0;
    for (int m = 0; m < MaxModules; m++) begin
      logic [MaxOutLanes-1:0] module_starts;
      for (int offset = 0; offset < MaxOutLanes; offset++) begin
        module_starts[offset] = rd_rsp.start[offset] && rd_rsp.tag[offset] == ModuleW'(m);
      end

      written_packets[m] = '0;
      for (int slot = 0; slot < 2; slot++) begin
        if (buf_wr.packet[slot].valid && buf_wr.packet[slot].mod == ModuleW'(m)) begin
          written_packets[m] = written_packets[m] + 1'b1;
        end
      end
      kept_packets[m] = packets[m] + written_packets[m];

      for (int limit = 0; limit <= MaxOutLanes; limit++) begin
        starts_below[m][limit] = '0;
        for (int offset = 0; offset < limit; offset++) begin
          starts_below[m][limit] = starts_below[m][limit] + LaneCountW'(module_starts[offset]);
        end
        packets_left[m][limit] = kept_packets[m] - OccW'(starts_below[m][limit]);
      end

      next_packets[m] = packets_left[m][MaxOutLanes];
      for (int limit = 0; limit < MaxOutLanes; limit++) begin
        if (pop_count == LaneCountW'(limit)) begin
          next_packets[m] = packets_left[m][limit];
        end
      end
    end
  end

  // TAIL ADVANCE
  // The bank and row step of every tail position come from a table, which
  // keeps a chain of compares and subtractions off the late group length.
  localparam int unsigned PositionW = $clog2(Banks + GroupWords);
  localparam int unsigned Positions = 1 << PositionW;  // the unreachable ones left at zero
  localparam int unsigned StepW = $clog2(Ports + 1);

  typedef struct packed {
    logic [BankW-1:0] bank;
    logic [StepW-1:0] rows;
  } step_t;

  typedef step_t [Positions-1:0] step_table_t;

  function automatic step_table_t step_table();
    step_table_t result;
    int unsigned bank;
    int unsigned rows;
    result = '0;
    bank   = 0;
    rows   = 0;
    for (int unsigned position = 0; position < Banks + GroupWords; position++) begin
      result[position].bank = BankW'(bank);
      result[position].rows = StepW'(rows);
      if (bank == Banks - 1) begin
        bank = 0;
        rows = rows + 1;
      end else begin
        bank = bank + 1;
      end
    end
    return result;
  endfunction

  localparam step_table_t StepTable = step_table();

  logic  [PositionW-1:0] tail_position;
  step_t                 tail_step;
  logic  [    BankW-1:0] next_tail_bank;
  logic  [     RowW-1:0] next_tail_row;

  always_comb begin
    int unsigned row;
    tail_position  = PositionW'(tail_bank) + PositionW'(group_len);
    tail_step      = StepTable[tail_position];
    row            = int'(tail_row) + int'(tail_step.rows);
    next_tail_bank = tail_step.bank;
    next_tail_row  = RowW'((row >= Rows) ? row - Rows : row);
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
      port_word <= port_words('0);
      tail_row  <= '0;
      stored    <= '0;
      room      <= StoredW'(CFG.depth);
      packets   <= '0;
    end else if (discard) begin
      head_bank <= tail_bank;
      head_row  <= tail_row;
      stored    <= '0;
      room      <= StoredW'(CFG.depth);
      packets   <= '0;
    end else begin
      head_bank <= next_head_bank;
      head_row  <= next_head_row;
      tail_bank <= next_tail_bank;
      port_word <= port_words(next_tail_bank);
      tail_row  <= next_tail_row;
      stored    <= stored + StoredW'(group_len) - StoredW'(pop_count);
      room      <= room - StoredW'(group_len) + StoredW'(pop_count);
      packets <= next_packets;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp <= '0;
    end else begin
      rd_rsp.avail <= head_avail;
      rd_rsp.after_start <= after_start;
      rd_rsp.lead <= head_lead;
      for (int offset = 0; offset < MaxOutLanes; offset++) begin
        if (offset < ReadWords) begin
          rd_rsp.start[offset]      <= vote_sop(head_entry[offset]);
          rd_rsp.tag[offset]        <= vote_module(head_entry[offset]);
          rd_rsp.outvoted[offset]   <= copies_differ(head_entry[offset]);
          rd_rsp.code[offset].check <= head_entry[offset].check;
          rd_rsp.code[offset].data  <= head_entry[offset].data;
        end else begin
          rd_rsp.start[offset]    <= 1'b0;
          rd_rsp.tag[offset]      <= '0;
          rd_rsp.outvoted[offset] <= 1'b0;
          rd_rsp.code[offset]     <= '0;
        end
      end
      for (int m = 0; m < MaxModules; m++) begin
        rd_rsp.dropped[m] <= discard ? kept_packets[m] : '0;
      end
    end
  end

  // ASSERTIONS
  if (Rows * Banks != CFG.depth || ReadWords > Banks || Rows < Ports) begin : g_geometry
    $error("buffer geometry: depth, banks and output lanes do not fit");
  end

  room_matches_stored :
  assert property (@(posedge clk) disable iff (!rst_n) int'(room) + int'(stored) == CFG.depth);

  port_word_matches_tail :
  assert property (@(posedge clk) disable iff (!rst_n) port_word == port_words(tail_bank));

  // The formal reader has no $onehot, so the one-hot checks are spelled out.
  second_turn_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_turn != '0 && (second_turn & (second_turn - 1'b1)) == '0);

  inject_done_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !inject_done || (inject.armed && !discard));

  for (genvar bank = 0; bank < Banks; bank++) begin : g_count_checks
    first_count_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_count[bank] != '0 && (first_count[bank] & (first_count[bank] - 1'b1)) == '0);
  end

  // The formal reader takes no implication or sequence, so these checks are left
  // out when FORMAL is defined and serve simulation only.
`ifndef FORMAL
  // The ports write only the words free at the start of the cycle, so a group
  // may not count on the words popped in the same cycle.
  group_fits_free_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      !discard |-> int'(stored) + int'(group_len) <= CFG.depth);

  assert property (@(posedge clk) disable iff (!rst_n) int'(group_len) <= GroupWords);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid |-> rd_req.count <= rd_rsp.avail && !$past(
      rd_req.valid
  ) && !$past(
      discard
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid |-> StoredW'(rd_req.count) <= stored);

  // A discard reports the kept packets, because no word is popped meanwhile
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !rd_req.valid);

  for (genvar m = 0; m < MaxModules; m++) begin : g_packet_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        OccW'(starts_below[m][pop_count]) <= packets[m]);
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

  // Injected word against its own encoding
  logic           injected_enable;
  gdk_buf_entry_t injected_entry;
  gdk_buf_entry_t expected_entry;  // encoded and flipped

  always_comb begin
    int unsigned index;
    injected_enable = 1'b0;
    injected_entry  = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int port = 0; port < Ports; port++) begin
        if (int'(port_word[bank][port]) == int'(inject.index)) begin
          injected_enable = write_en[bank][port];
          injected_entry  = write_data[bank][port];
        end
      end
    end

    index = int'(inject.index);
    expected_entry = '0;
    if (index < int'(first_len)) begin
      expected_entry = encode_entry(buf_wr.packet[0].word[index], buf_wr.packet[0].mod, index == 0);
    end else if (index < int'(group_len)) begin
      index = index - int'(first_len);
      expected_entry = encode_entry(buf_wr.packet[1].word[index], buf_wr.packet[1].mod, index == 0);
    end
    expected_entry = expected_entry ^ inject_mask(inject);
  end

  injected_entry_flipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_done |-> injected_enable && injected_entry == expected_entry);
`endif

endmodule

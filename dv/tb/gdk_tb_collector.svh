class gdk_tb_status;
  int unsigned row;
  longint unsigned cycle;
  bit [3:0] lanes;
  bit overflow;
  bit config_error;
  bit unlocked;
  bit applied;
  bit uncorrectable;
  bit [3:0] start_lane;
  bit [4:0] index;
endclass

class gdk_tb_collector;

  virtual gdk_conc_if vif;

  int unsigned row;
  int unsigned lanes;
  gdk_tb_framer framer;
  gdk_tb_packet current;
  longint unsigned last_strobe;
  bit strobe_seen;

  gdk_tb_packet packets[$];  // in stream order, re-framing marks among them
  gdk_tb_status status[$];
  int unsigned switch_rows[$];
  longint unsigned row_cycle[int unsigned];
  int unsigned checks;
  int unsigned errors;
  int unsigned idle_slots;
  int unsigned data_slots;
  int unsigned rows_in_reset;
  int record;  // file of +RECORD, 0 when off
  int unsigned reframes;

  function new(virtual gdk_conc_if vif);
    this.vif = vif;
    framer = new();
  endfunction

  function void reset();
    row = 0;
    lanes = 0;
    framer = new();
    strobe_seen = 1'b0;
    packets.delete();
    status.delete();
    switch_rows.delete();
    row_cycle.delete();
  endfunction

  function void fail(string text);
    errors++;
    $error("collector row %0d: %s", row, text);
  endfunction

  // STATUS WORD
  function gdk_tb_status take_status(bit [31:0] word, longint unsigned cycle);
    gdk_tb_status entry = new();
    entry.row = row;
    entry.cycle = cycle;
    entry.lanes = word[23:20];
    entry.overflow = word[19];
    entry.config_error = word[18];
    entry.unlocked = word[17];
    entry.applied = word[16];
    entry.uncorrectable = word[9];
    entry.start_lane = word[8:5];
    entry.index = word[4:0];
    checks++;
    if (word[31:24] != 8'hBC || word[15:10] != 6'd62) begin
      fail($sformatf("status word %08h has no sync or count 62", word));
    end

    if (entry.index != 5'(row / 8)) begin
      fail($sformatf("status index %0d, expected %0d", entry.index, 5'(row / 8)));
    end
    // Lane counts out of range are carried as written and used as the nearest built one.
    if (entry.lanes == 0) lanes = 1;
    else lanes = (entry.lanes > 12) ? 12 : entry.lanes;
    if (entry.start_lane != 0 && entry.start_lane >= lanes) begin
      fail($sformatf("status start lane %0d outside the %0d lanes", entry.start_lane, lanes));
    end
    status.push_back(entry);
    gdk_tb_cover::hit($sformatf("lane_count_%0d", entry.lanes));
    if (entry.applied) gdk_tb_cover::hit("switch_row_applied");
    if (entry.applied) switch_rows.push_back(row);
    return entry;
  endfunction

  // RE-FRAMING
  // The words ahead of the start lane go with the packet being assembled, which is dropped.
  function void reframe(bit [31:0] words[$], int unsigned first_lane, int unsigned start_lane,
                        longint unsigned cycle);
    gdk_tb_packet dropped = current;
    if (!framer.in_packet) begin
      dropped = new();
      dropped.first_cycle = cycle;
    end
    dropped.reframe = 1'b1;
    for (int k = first_lane; k < start_lane; k++) begin
      dropped.word.push_back(words[k-first_lane]);
      dropped.word_row.push_back(row);
    end
    dropped.first_lane = start_lane;
    dropped.first_row = row;
    packets.push_back(dropped);
    framer.in_packet = 1'b0;
    framer.remaining = 0;
    reframes++;
    gdk_tb_cover::hit("receiver_reframed");
  endfunction

  // DATA SLOT
  function void take_word(bit [31:0] word, int unsigned lane, longint unsigned cycle);
    bit done;
    bit skipped;
    if (framer.take(word, done, skipped)) begin
      current = new();
      current.parse_first(word);
      current.first_cycle = cycle;
      current.first_row = row;
      current.first_lane = lane;
      if (word[15:10] > 6'd48) current.odd_start = $sformatf("count %0d", word[15:10]);
      if (word[24]) current.odd_start = "spare bit set";
    end
    if (skipped) begin
      idle_slots++;
      if (idle_slots % 256 == 1) gdk_tb_cover::hit("idle_at_packet_start");
      return;
    end
    data_slots++;
    current.word.push_back(word);
    current.word_row.push_back(row);
    if (done) packets.push_back(current);
  endfunction

  // ONE CYCLE
  function void sample (longint unsigned cycle);
    int unsigned first_slot;
    gdk_tb_status entry;
    if (!vif.rst_n) begin
      if (vif.out_strobe) rows_in_reset++;
      return;
    end
    if (!vif.out_strobe) return;

    // One row every second cycle
    if (strobe_seen && cycle - last_strobe != 2) begin
      fail($sformatf("output rows %0d cycles apart", cycle - last_strobe));
    end
    strobe_seen = 1'b1;
    last_strobe = cycle;
    row_cycle[row] = cycle;
    if (row_cycle.exists(row - 4096)) row_cycle.delete(row - 4096);

    first_slot = 0;
    if (row % 8 == 0) begin
      if (framer.in_packet) gdk_tb_cover::hit("status_row_inside_packet");
      if (framer.in_packet && current.count == 48)
        gdk_tb_cover::hit("status_row_inside_21_word_packet");
      entry = take_status(vif.out_word[0], cycle);
      first_slot = 1;
    end
    if (lanes != 0) begin
      int unsigned start_lane = 0;
      bit [31:0] words[$];
      for (int k = first_slot; k < lanes; k++) words.push_back(vif.out_word[k]);
      if (entry != null && entry.start_lane != 0 && entry.start_lane < lanes &&
          framer.first_start(words, first_slot) != entry.start_lane) begin
        start_lane = entry.start_lane;
        reframe(words, first_slot, start_lane, cycle);
      end
      for (int k = first_slot; k < lanes; k++) begin
        if (k >= start_lane) take_word(vif.out_word[k], k, cycle);
      end
      for (int k = lanes; k < 12; k++) begin
        if (vif.out_word[k] != 32'h0000FC00) begin
          fail($sformatf("lane %0d above the lane count carries %08h", k, vif.out_word[k]));
        end
      end
      checks++;
    end

    if (record != 0) begin
      $fwrite(record, "row %0d cycle %0d", row, cycle);
      for (int k = 0; k < 12; k++) $fwrite(record, " %h", vif.out_word[k]);
      $fwrite(record, "\n");
    end
    row++;
  endfunction

endclass

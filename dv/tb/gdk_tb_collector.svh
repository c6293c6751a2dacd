class gdk_tb_status;
  int unsigned row;
  longint unsigned cycle;
  bit [3:0] lanes;
  bit overflow;
  bit config_error;
  bit unlocked;
  bit applied;
  bit [9:0] index;
endclass

class gdk_tb_collector;

  virtual gdk_conc_if vif;

  int unsigned row;
  int unsigned lanes;
  bit in_packet;
  gdk_tb_packet current;
  int unsigned remaining;
  longint unsigned last_strobe;
  bit strobe_seen;

  gdk_tb_packet packets[$];
  gdk_tb_status status[$];
  int unsigned switch_rows[$];
  int unsigned checks;
  int unsigned errors;
  int unsigned idle_slots;
  int unsigned data_slots;
  int unsigned rows_in_reset;
  int record;  // file of +RECORD, 0 when off

  function new(virtual gdk_conc_if vif);
    this.vif = vif;
  endfunction

  function void reset();
    row = 0;
    lanes = 0;
    in_packet = 1'b0;
    strobe_seen = 1'b0;
    packets.delete();
    status.delete();
    switch_rows.delete();
  endfunction

  function void fail(string text);
    errors++;
    $error("collector row %0d: %s", row, text);
  endfunction

  // STATUS WORD
  function void take_status(bit [31:0] word, longint unsigned cycle);
    gdk_tb_status entry = new();
    entry.row = row;
    entry.cycle = cycle;
    entry.lanes = word[23:20];
    entry.overflow = word[19];
    entry.config_error = word[18];
    entry.unlocked = word[17];
    entry.applied = word[16];
    entry.index = word[9:0];
    checks++;
    if (word[31:24] != 8'hBC || word[15:10] != 6'd62) begin
      fail($sformatf("status word %08h has no sync or count 62", word));
    end

    if (word[9:0] != 10'(row / 8)) begin
      fail($sformatf("status index %0d, expected %0d", word[9:0], 10'(row / 8)));
    end
    // Lane counts out of range are carried as written and used as the nearest built one.
    if (entry.lanes == 0) lanes = 1;
    else lanes = (entry.lanes > 12) ? 12 : entry.lanes;
    status.push_back(entry);
    gdk_tb_cover::hit($sformatf("lane_count_%0d", entry.lanes));
    if (entry.applied) gdk_tb_cover::hit("switch_row_applied");
    if (entry.applied) switch_rows.push_back(row);
  endfunction

  // DATA SLOT
  function void take_word(bit [31:0] word, longint unsigned cycle);
    if (!in_packet) begin
      if (word == 32'h0000FC00) begin
        idle_slots++;
        if (idle_slots % 256 == 1) gdk_tb_cover::hit("idle_at_packet_start");
        return;
      end
      current = new();
      current.parse_first(word);
      current.first_cycle = cycle;
      current.first_row   = row;
      if (word[15:10] > 6'd48)
        fail($sformatf("packet start %08h has count %0d", word, word[15:10]));
      if (word[24]) fail($sformatf("packet start %08h has the spare bit set", word));
      remaining = current.length();
      in_packet = 1'b1;
    end
    data_slots++;
    current.word.push_back(word);
    current.word_row.push_back(row);
    remaining--;
    if (remaining == 0) begin
      in_packet = 1'b0;
      packets.push_back(current);
    end
  endfunction

  // ONE CYCLE
  function void sample (longint unsigned cycle);
    int unsigned first_slot;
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

    first_slot  = 0;
    if (row % 8 == 0) begin
      if (in_packet) gdk_tb_cover::hit("status_row_inside_packet");
      if (in_packet && current.count == 48) gdk_tb_cover::hit("status_row_inside_21_word_packet");
      take_status(vif.out_word[0], cycle);
      first_slot = 1;
    end
    if (lanes != 0) begin
      for (int k = first_slot; k < lanes; k++) take_word(vif.out_word[k], cycle);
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

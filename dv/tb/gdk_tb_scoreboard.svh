class gdk_tb_scoreboard;

  gdk_tb_collector collector;
  gdk_tb_allocator model;

  // Content settings by sender crossing
  gdk_tb_config settings;  // from the start of traffic
  gdk_tb_config change_old[$];
  gdk_tb_config change_new[$];
  int unsigned change_from[$];
  int unsigned change_to[$];
  int unsigned unknown_from[$];  // settings rewritten under traffic
  int unsigned unknown_to[$];
  int unsigned loose_from[$];
  int unsigned loose_to[$];
  bit [2:0] loose_modules[$];

  gdk_tb_crossing history[int];
  gdk_tb_crossing aligned[int unsigned];  // by row, as the aligner hands them on
  int unsigned latency_row[$];  // D by first row, from the link resets
  int unsigned latency_value[$];
  int unsigned seen_switches[$];
  int unsigned last_switch;
  bit switch_known;
  int unsigned reanchored;  // switch rows taken from the output

  // Comparison
  bit armed;
  bit synced;
  int unsigned sync_crossing;
  int last_number;

  // Results
  int unsigned checks;
  int unsigned errors;
  int unsigned matched;
  int unsigned presync;
  int unsigned presync_truncated;
  int unsigned full_packets[3];
  int unsigned truncated_packets[3];
  int unsigned loose_packets;
  int unsigned decisions;
  int unsigned drops_seen[3];
  int unsigned switches_checked;
  int unsigned edge_hits[3];  // full packets that bring their module exactly to its reservation
  longint unsigned latency_max;
  longint unsigned latency_min;
  bit [2:0] never_truncate;
  bit drops_allowed;  // invalid settings, packets may be dropped
  int unsigned peak_total;
  bit keep_log;  // keep every compared packet with its row and mode
  gdk_tb_packet log_packet[$];
  int unsigned log_row[$];
  bit [1:0] log_mode[$];

  function new(gdk_tb_collector collector, gdk_tb_config settings);
    this.collector = collector;
    this.settings = settings.copy();
    latency_min = '1;
    chip_reset();
  endfunction

  function void fail(string text);
    errors++;
    $error("scoreboard: %s", text);
    if (errors >= 20) $fatal(1, "scoreboard: stopped after %0d errors", errors);
  endfunction

  // RESETS AND SETTINGS
  // Register values after a chip reset, D of 4 until the first link reset
  function void chip_reset();
    gdk_tb_config reset_values = new();
    reset_values.depth = settings.depth;
    reset_values.lane_limit = settings.lane_limit;
    model = new(reset_values);
    history.delete();
    aligned.delete();
    latency_row = '{0};
    latency_value = '{4};
    seen_switches.delete();
    switch_known = 1'b0;
    disarm();
  endfunction

  function void traffic_settings(gdk_tb_config chip);
    settings = chip.copy();
    change_old.delete();
    change_new.delete();
    change_from.delete();
    change_to.delete();
  endfunction

  // Content settings change somewhere inside the window
  function void change(gdk_tb_config next, int unsigned from, int unsigned to);
    change_old.push_back((change_new.size() > 0) ? change_new[$] : settings);
    change_new.push_back(next.copy());
    change_from.push_back(from);
    change_to.push_back(to);
  endfunction

  function void unsettle(int unsigned from, int unsigned to);
    unknown_from.push_back(from);
    unknown_to.push_back(to);
  endfunction

  function void buffer_reset(int unsigned crossing, gdk_tb_config staged);
    model.buffer_reset(crossing, staged);
  endfunction

  // A link reset sent in crossing c acts in c + 1, and the crossing aligned in c + 3 is the first
  // with the new D. Its row is c + 7.
  function void link_reset(int unsigned crossing, int unsigned latency);
    latency_row.push_back(crossing + 7);
    latency_value.push_back(latency);
  endfunction

  function void start(int unsigned number);
    armed = 1'b1;
    synced = 1'b0;
    sync_crossing = number;
    last_number = -1;
  endfunction

  function void disarm();
    armed  = 1'b0;
    synced = 1'b0;
    loose_from.delete();
    loose_to.delete();
    loose_modules.delete();
  endfunction

  // Crossings checked by framing and crossing id only
  function void loosen(bit [2:0] modules, int unsigned from, int unsigned to);
    loose_from.push_back(from);
    loose_to.push_back(to);
    loose_modules.push_back(modules);
  endfunction

  function void add(gdk_tb_crossing data);
    history[data.number] = data;
    if (history.exists(int'(data.number) - 4000)) history.delete(int'(data.number) - 4000);
  endfunction

  function void align(int unsigned row, gdk_tb_crossing data);
    aligned[row] = data;
    if (aligned.exists(row - 4000)) aligned.delete(row - 4000);
  endfunction

  function void switch_row(int unsigned row);
    seen_switches.push_back(row);
    last_switch  = row;
    switch_known = 1'b1;
  endfunction

  // Status rows are not compared while a buffer reset is under way.
  function bit settling();
    return model.waits_for_switch();
  endfunction

  // MODEL INPUT
  function int sender(int unsigned row);
    int unsigned latency = latency_value[0];
    if (aligned.exists(row)) return aligned[row].number;
    foreach (latency_row[i]) if (row >= latency_row[i]) latency = latency_value[i];
    return int'(row) - 6 - int'(latency);
  endfunction

  function void content(int number, output gdk_tb_config primary, output gdk_tb_config alternate);
    primary   = settings;
    alternate = null;
    foreach (change_new[i]) begin
      if (number > int'(change_to[i])) begin
        primary   = change_new[i];
        alternate = null;
      end else if (number >= int'(change_from[i])) begin
        primary   = change_new[i];
        alternate = change_old[i];
      end
    end
  endfunction

  function bit [2:0] loose_at(int number);
    bit [2:0] modules = '0;
    foreach (loose_from[i]) begin
      if (number >= int'(loose_from[i]) && number <= int'(loose_to[i])) modules |= loose_modules[i];
    end
    return modules;
  endfunction

  function bit unknown_at(int number);
    foreach (unknown_from[i]) begin
      if (number >= int'(unknown_from[i]) && number <= int'(unknown_to[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit comparing(int number);
    return armed && number >= int'(sync_crossing);
  endfunction

  function gdk_tb_crossing data_of(int number);
    gdk_tb_crossing zero;
    if (history.exists(number)) return history[number];
    zero = new();
    zero.number = number;
    return zero;
  endfunction

  function gdk_tb_crossing data_at(int unsigned row, int number);
    if (aligned.exists(row)) return aligned[row];
    return data_of(number);
  endfunction

  // A length is known ahead when it cannot depend on lane lock, a settings change or a lane event.
  function bit decide_next();
    int unsigned row = model.next_decision;
    int number = sender(row);
    gdk_tb_crossing data = data_at(row, number);
    gdk_tb_crossing zero = new();
    gdk_tb_config primary;
    gdk_tb_config alternate;
    int unsigned words[3];
    bit [2:0] known;
    bit [2:0] loose = loose_at(number);
    content(number, primary, alternate);
    zero.number = number;
    for (int m = 0; m < 3; m++) begin
      words[m] = gdk_tb_model::packet(data, primary, m).length();
      known[m] = !loose[m] && !unknown_at(number);
      if (alternate != null && gdk_tb_model::packet(data, alternate, m).length() != words[m])
        known[m] = 1'b0;
      if (!comparing(number) && gdk_tb_model::packet(zero, primary, m).length() != words[m])
        known[m] = 1'b0;
    end
    return model.decide(row, number, words, known);
  endfunction

  // The model parts from the design at its first mismatch, so nothing after it is compared.
  function void model_problems();
    if (model.problems.size() > 0) begin
      fail(model.problems[0]);
      $fatal(1, "scoreboard: stopped at the first mismatch with the allocator model");
    end
    while (model.switch_rows.size() > 0 && seen_switches.size() > 0) begin
      int unsigned expected = model.switch_rows.pop_front();
      int unsigned seen = seen_switches.pop_front();
      checks++;
      switches_checked++;
      if (seen != expected) fail($sformatf("switch row %0d, model gives %0d", seen, expected));
    end
    peak_total = model.peak_total;
    for (int m = 0; m < 3; m++) begin
      while (drops_seen[m] < model.drops[m]) begin
        drops_seen[m]++;
        gdk_tb_cover::hit($sformatf("module_%0d_dropped", m));
        if (!drops_allowed) fail($sformatf("the rule drops a packet of module %0d under valid settings", m));
      end
    end
  endfunction

  // The model follows every packet from the chip reset. A packet that starts at or after a reset
  // row comes after the switch, so the model must have passed the switch first.
  function gdk_tb_slot place(gdk_tb_packet seen);
    for (int guard = 0; guard < 100000; guard++) begin
      bit behind = model.reset_rows.size() > 0 && seen.first_row >= model.reset_rows[0] ||
          model.flushing && seen.first_row >= model.reset_row || model.switch_found.size() > 0;
      if (model.order.size() > 0 && !behind) break;
      if (!decide_next()) begin
        int unsigned reset = (model.reset_rows.size() > 0) ? model.reset_rows[0] : model.reset_row;
        if (!behind || !switch_known || last_switch <= reset || seen.first_row <= last_switch) break;
        model.reanchor(last_switch);
        model.switch_rows.delete();
        seen_switches.delete();
        reanchored++;
      end
    end
    return model.take(seen);
  endfunction

  // OBSERVED PACKETS
  function void observe(gdk_tb_packet seen);
    gdk_tb_slot slot;
    gdk_tb_crossing data;
    gdk_tb_config primary;
    gdk_tb_config alternate;
    gdk_tb_packet wanted[$];
    gdk_tb_fate_e seen_fate = seen.truncated ? FATE_TRUNCATED : FATE_FULL;
    bit first;

    slot = place(seen);
    model_problems();
    if (slot == null) begin
      fail($sformatf("packet in row %0d with no crossing behind it: %s", seen.first_row, seen.describe()));
      return;
    end
    seen.module_index = slot.module_index;
    seen.crossing = slot.number;
    if (collector.record != 0)
      $fwrite(collector.record, "packet row %0d module %0d crossing %0d %s\n", seen.first_row,
              slot.module_index, slot.number, seen_fate.name());

    // Decision, also before the comparison starts
    checks++;
    decisions++;
    if (slot.fate != FATE_OPEN && slot.fate != seen_fate) begin
      fail($sformatf("allocator decision %s, rule gives %s: %s", seen_fate.name(),
                     slot.fate.name(), model.describe(slot)));
      $fatal(1, "scoreboard: stopped at the first mismatch with the allocator model");
    end

    if (!comparing(slot.number)) begin
      presync++;
      if (seen.truncated) presync_truncated++;
      return;
    end
    synced = 1'b1;
    data = data_at(slot.row, slot.number);
    if (keep_log) begin
      log_packet.push_back(seen);
      log_row.push_back(slot.row);
      log_mode.push_back(gdk_tb_model::mode_used(data, slot.module_index));
    end
    first = slot.number != last_number;
    last_number = slot.number;
    checks++;

    if (seen.xid != data.xid) begin
      fail($sformatf("crossing order broken, expected xid %0d of crossing %0d module %0d row %0d, seen %s",
                     data.xid, slot.number, slot.module_index, slot.row, seen.describe()));
      return;
    end
    if (first) measure_latency(data, seen);

    if (loose_at(slot.number) & (3'b001 << slot.module_index)) begin
      loose_packets++;
      if (seen.truncated) truncated_packets[slot.module_index]++;
      return;
    end

    content(slot.number, primary, alternate);
    wanted.push_back(gdk_tb_model::packet(data, primary, slot.module_index));
    if (alternate != null) wanted.push_back(gdk_tb_model::packet(data, alternate, slot.module_index));
    foreach (wanted[i]) begin
      if (seen.truncated) wanted[i] = wanted[i].as_truncated();
      if (slot.error_owed) begin
        wanted[i].error = 1'b1;
        wanted[i].build();
      end
    end
    if (!fits(seen, wanted)) begin
      fail($sformatf("packet differs\n  seen     %s\n  expected %s", seen.describe(),
                     wanted[0].describe()));
      return;
    end

    matched++;
    // Each name is written out, because a choice between two string literals is as wide as the
    // longer one and Verilator prints the padding as spaces.
    if (seen.truncated) gdk_tb_cover::hit($sformatf("module_%0d_truncated", slot.module_index));
    else gdk_tb_cover::hit($sformatf("module_%0d_full", slot.module_index));
    if (seen.error && slot.error_owed) gdk_tb_cover::hit("error_flag_after_drop");
    if (slot.at_edge) begin
      edge_hits[slot.module_index]++;
      gdk_tb_cover::hit($sformatf("module_%0d_reservation_edge", slot.module_index));
    end
    if (seen.truncated) begin
      gdk_tb_cover::hit($sformatf("truncation_grant_start_%0d", slot.grant_start));
      truncated_packets[slot.module_index]++;
      if (never_truncate[slot.module_index])
        fail($sformatf("module %0d inside its reservation was truncated in crossing %0d",
                       slot.module_index, slot.number));
    end else begin
      full_packets[slot.module_index]++;
    end
  endfunction

  function bit fits(gdk_tb_packet seen, gdk_tb_packet wanted[$]);
    foreach (wanted[i]) begin
      bit same = seen.word.size() == wanted[i].word.size();
      foreach (seen.word[w]) if (same && seen.word[w] != wanted[i].word[w]) same = 1'b0;
      if (same) return 1'b1;
    end
    return 1'b0;
  endfunction

  // From the last input word of the crossing to its first output word
  function void measure_latency(gdk_tb_crossing data, gdk_tb_packet seen);
    longint unsigned latency;
    if (seen.first_cycle <= data.last_word_cycle) begin
      fail($sformatf("packet of crossing %0d left before its last input word", data.number));
      return;
    end
    latency = seen.first_cycle - data.last_word_cycle;
    if (latency > latency_max) latency_max = latency;
    if (latency < latency_min) latency_min = latency;
  endfunction

  function void poll();
    while (collector.packets.size() > 0) observe(collector.packets.pop_front());
    model_problems();
  endfunction

  // End of run, every packet decided for a row sent long ago must have come out.
  function void finish(int unsigned margin);
    while (model.next_decision < collector.row && decide_next());
    model_problems();
    checks++;
    if (!synced) fail("no packet of the checked crossings came out");
    if (model.order.size() > 0 && model.order[0].visible_row() + margin < collector.row) begin
      fail($sformatf("packet of crossing %0d module %0d never came out, last row %0d",
                     model.order[0].number, model.order[0].module_index, collector.row));
    end
  endfunction

endclass

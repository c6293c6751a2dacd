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
  bit log_autoencoder[$];

  // Buffer ECC
  gdk_tb_stimulus stimulus;  // crossing cycles and register commits
  longint unsigned now;  // cycle of the last clock edge
  int unsigned horizon;  // last row a command still to come cannot change
  bit eager;  // decide every crossing up to the horizon
  bit [31:0] inject;  // EccInject as the register holds it
  longint unsigned inject_changed;  // last cycle the register took a new value
  gdk_tb_commit inject_commits[$];
  longint unsigned status_clears[$];  // commit cycles of writes of 1 to Status bit 5
  int unsigned write_address;
  bit addresses_lost;
  int unsigned account_row;
  longint unsigned corrected_pops[$];  // strobe cycles of the rows that popped the words
  longint unsigned uncorrectable_pops[$];
  gdk_tb_status pending_status[$];
  int unsigned injections;
  int unsigned same_cycle_writes;
  int unsigned flipped_words_checked;
  int unsigned status_rows_checked;
  int unsigned status_bits_unknown;
  gdk_tb_slot injected_slots[$];  // every slot an injection hit, for the tests
  int unsigned act_rows[$];  // r(n) of the groups the injections hit
  longint unsigned last_inject_commit;
  int unsigned last_word_hits;  // last word of a 21-word packet

  // Receiver framing after a corrupted count
  gdk_tb_slot misframed;
  gdk_tb_packet held[$];
  int unsigned lost_packets;
  int unsigned resyncs;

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
    inject = '0;
    inject_changed = 0;
    inject_commits.delete();
    status_clears.delete();
    write_address = 0;
    addresses_lost = 1'b0;
    account_row = 0;
    corrected_pops.delete();
    uncorrectable_pops.delete();
    pending_status.delete();
    injected_slots.delete();
    misframed = null;
    held.delete();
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
          model.flushing && seen.first_row >= model.reset_row ||
          model.switch_found.size() > 0 && seen.first_row > model.switch_found[0];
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

    // From a corrupted count on, the receiver's packets wait for the model's framing.
    if (corrupts_framing(slot)) begin
      misframed = slot;
      held.push_back(seen);
      gdk_tb_cover::hit("ecc_count_corrupted");
      return;
    end
    if (seen.reframe) begin
      fail($sformatf("receiver re-framed at row %0d lane %0d, the model has no corrupted count",
                     seen.first_row, seen.first_lane));
      return;
    end
    if (seen.odd_start != "" && !slot.flips.exists(0)) begin
      fail($sformatf("packet start in row %0d with %s: %s", seen.first_row, seen.odd_start,
                     seen.describe()));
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
      log_autoencoder.push_back(gdk_tb_model::autoencoder_used(data, slot.module_index));
    end
    first = slot.number != last_number;
    last_number = slot.number;
    checks++;

    if (seen.xid != data.xid && !slot.flips.exists(0)) begin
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

    if (gdk_tb_model::autoencoder_used(data, slot.module_index) && !data.ae_weights_known) begin
      fail($sformatf("crossing %0d module %0d left before its autoencoder weights were known",
                     slot.number, slot.module_index));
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
      apply_flips(wanted[i], slot);
    end
    if (!fits(seen, wanted)) begin
      fail($sformatf("packet differs\n  seen     %s\n  expected %s", seen.describe(),
                     wanted[0].describe()));
      return;
    end

    matched++;
    if (slot.flips.size() > 0) begin
      flipped_words_checked += slot.flips.size();
      gdk_tb_cover::hit("ecc_flipped_packet_checked");
    end
    // Each name is written out, because a choice between two string literals is as wide as the
    // longer one and Verilator prints the padding as spaces.
    if (seen.truncated) gdk_tb_cover::hit($sformatf("module_%0d_truncated", slot.module_index));
    else gdk_tb_cover::hit($sformatf("module_%0d_full", slot.module_index));
    if (seen.truncated && gdk_tb_model::autoencoder_used(data, slot.module_index))
      gdk_tb_cover::hit("truncated_autoencoder");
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
    if (eager) begin
      while (model.next_decision <= horizon && model.open.size() == 0 && decide_next());
    end
    take_commits();
    take_groups();
    account();
    check_status_rows();
    while (collector.packets.size() > 0) begin
      if (misframed != null) held.push_back(collector.packets.pop_front());
      else observe(collector.packets.pop_front());
      if (misframed != null) resolve_misframe();
    end
    model_problems();
  endfunction

  // End of run, every packet decided for a row sent long ago must have come out.
  function void finish(int unsigned margin);
    while (model.next_decision < collector.row && decide_next());
    model_problems();
    take_commits();
    take_groups();
    account();
    check_status_rows();
    if (misframed != null) resolve_misframe();
    if (misframed != null) begin
      fail($sformatf("the receiver never regained the framing after the corrupted count of crossing %0d module %0d",
                     misframed.number, misframed.module_index));
    end
    checks++;
    if (!synced) fail("no packet of the checked crossings came out");
    if (model.order.size() > 0 && model.order[0].visible_row() + margin < collector.row) begin
      fail($sformatf("packet of crossing %0d module %0d never came out, last row %0d",
                     model.order[0].number, model.order[0].module_index, collector.row));
    end
  endfunction

  // BUFFER ECC
  // Packet as the output must carry it, every stored flip decoded
  function void apply_flips(gdk_tb_packet packet, gdk_tb_slot slot);
    foreach (slot.flips[w]) begin
      bit [31:0] data;
      bit [1:0] module_index;
      bit start;
      bit [47:0] entry;
      if (w >= packet.word.size()) continue;
      entry = gdk_tb_ecc::encode(packet.word[w], 2'(slot.module_index), w == 0) ^ slot.flips[w];
      void'(gdk_tb_ecc::decode(entry, data, module_index, start));
      if (module_index != slot.module_index || start != (w == 0)) begin
        fail($sformatf("flips %012h outvote a copy of word %0d of crossing %0d module %0d",
                       slot.flips[w], w, slot.number, slot.module_index));
      end
      packet.word[w] = data;
    end
  endfunction

  function gdk_tb_packet expected_packet(gdk_tb_slot slot);
    gdk_tb_crossing data = data_at(slot.row, slot.number);
    gdk_tb_config primary;
    gdk_tb_config alternate;
    gdk_tb_packet packet;
    content(slot.number, primary, alternate);
    packet = gdk_tb_model::packet(data, primary, slot.module_index);
    if (slot.fate == FATE_TRUNCATED || slot.seen_fate == FATE_TRUNCATED && slot.fate == FATE_OPEN) begin
      packet = packet.as_truncated();
    end
    if (slot.error_owed) begin
      packet.error = 1'b1;
      packet.build();
    end
    apply_flips(packet, slot);
    return packet;
  endfunction

  function bit corrupts_framing(gdk_tb_slot slot);
    if (!slot.flips.exists(0)) return 1'b0;
    return gdk_tb_framer::length_of(expected_packet(slot).word[0]) != slot.length;
  endfunction

  // Event of one popped word
  function gdk_tb_ecc_e word_event(gdk_tb_slot slot, int unsigned w);
    bit [31:0] data;
    bit [1:0] module_index;
    bit start;
    if (!slot.flips.exists(w)) return ECC_CLEAN;
    return gdk_tb_ecc::decode(slot.flips[w], data, module_index, start);
  endfunction

  // Register commits, EccInject kept for the write groups
  function void take_commits();
    while (stimulus != null && stimulus.ecc_commits.size() > 0) begin
      gdk_tb_commit entry = stimulus.ecc_commits.pop_front();
      if (entry.address == gdk_pkg::RegStatus) begin
        if (entry.value[5]) status_clears.push_back(entry.cycle);
      end else begin
        inject_commits.push_back(entry);
        last_inject_commit = entry.cycle;
      end
    end
  endfunction

  function void commit_inject(longint unsigned last);
    while (inject_commits.size() > 0 && inject_commits[0].cycle <= last) begin
      gdk_tb_commit entry = inject_commits.pop_front();
      inject = entry.whole;
      inject_changed = entry.cycle;
    end
  endfunction

  // Write groups in write order, each once the commits up to its cycle are known
  function void take_groups();
    if (stimulus == null) return;
    while (model.groups.size() > 0) begin
      gdk_tb_group group = model.groups[0];
      longint unsigned cycle = stimulus.cycle_of(group.row - 4) + group.delay;
      int unsigned size = 0;
      bit dropped;
      if (cycle + 2 > now) break;
      if (!discard_known(cycle, dropped)) return;

      // Dropped with the buffered words, so not written
      if (dropped) begin
        foreach (group.slot[i]) begin
          if (!group.slot[i].discarded)
            fail($sformatf("group of row %0d dropped in cycle %0d, but the model keeps crossing %0d module %0d",
                           group.row, cycle, group.slot[i].number, group.slot[i].module_index));
        end
        void'(model.groups.pop_front());
        continue;
      end

      // A packet of unknown length that a reset discarded leaves the later addresses unknown.
      foreach (group.slot[i]) begin
        if (group.slot[i].fate == FATE_OPEN && group.slot[i].seen == null) begin
          if (!group.slot[i].discarded) return;
          addresses_lost = 1'b1;
        end
        size += group.slot[i].length;
      end
      commit_inject(cycle - 1);
      if (inject[24] && addresses_lost) fail("an injection is armed behind a packet of unknown length");
      if (inject[24] && int'(inject[5:0]) < size) act(group, cycle);
      foreach (group.slot[i]) begin
        group.slot[i].address = write_address;
        group.slot[i].written = 1'b1;
        write_address = (write_address + group.slot[i].length) % 384;
      end
      void'(model.groups.pop_front());
    end
    if (now >= 2) commit_inject(now - 2);
  endfunction

  // The buffer discards from the out_strobe of row F to the cycle before that of row S. Returns 0
  // while a reset that can still cover the cycle has no F or S yet.
  function bit discard_known(longint unsigned cycle, output bit dropped);
    dropped = 1'b0;
    while (model.discard_to.size() > 0 && cycle >= stimulus.cycle_of(model.discard_to[0] + 2)) begin
      void'(model.discard_from.pop_front());
      void'(model.discard_to.pop_front());
    end
    if (model.reset_rows.size() > 0 && cycle >= stimulus.cycle_of(model.reset_rows[0] + 2)) return 1'b0;
    if (model.discard_from.size() == 0)
      return !model.flushing || cycle < stimulus.cycle_of(model.flush_start + 2);
    if (cycle < stimulus.cycle_of(model.discard_from[0] + 2)) return 1'b1;
    dropped = 1'b1;
    return model.discard_to.size() > 0 || cycle < stimulus.cycle_of(model.next_row + 2);
  endfunction

  function void act(gdk_tb_group group, longint unsigned cycle);
    int unsigned index = inject[5:0];
    bit [47:0] mask = gdk_tb_ecc::inject_mask(inject);
    foreach (group.slot[i]) begin
      gdk_tb_slot slot = group.slot[i];
      if (index < slot.length) begin
        if (slot.flips.exists(index)) slot.flips[index] ^= mask;
        else slot.flips[index] = mask;
        injected_slots.push_back(slot);
        gdk_tb_cover::hit($sformatf("inject_%s", gdk_tb_ecc::field_name(mask)));
        gdk_tb_cover::hit($sformatf("inject_module_%0d", slot.module_index));
        if (!model.active.enable[0]) gdk_tb_cover::hit("inject_module_0_disabled");
        if (index == slot.length - 1 && slot.length == 21) begin
          last_word_hits++;
          gdk_tb_cover::hit("inject_last_word_of_21");
        end
        $display("injection %08h acts in cycle %0d on word %0d of crossing %0d module %0d (%0d words, %s)",
                 inject, cycle, index, slot.number, slot.module_index, slot.length, slot.fate.name());
        break;
      end
      index -= slot.length;
    end
    injections++;
    act_rows.push_back(group.row);
    inject[24] = 1'b0;
    inject_changed = cycle;

    // A write of byte 3 committed in the same cycle wins.
    if (inject_commits.size() > 0 && inject_commits[0].cycle == cycle) begin
      gdk_tb_commit entry = inject_commits.pop_front();
      inject = entry.whole;
      same_cycle_writes++;
      gdk_tb_cover::hit("inject_clear_and_write_same_cycle");
    end
  endfunction

  function void catch_up();
    while (model.next_decision < collector.row && model.open.size() == 0 && decide_next());
    take_commits();
    take_groups();
    account();
    check_status_rows();
  endfunction

  // Rows in which a buffered slot will start and end, from the words decided ahead of it
  function bit predict_rows(gdk_tb_slot target, output int unsigned start_row,
                            output int unsigned end_row);
    int unsigned left[$];
    int unsigned i = 0;
    if (model.waits_for_switch()) return 1'b0;
    if (target.start_row >= 0) start_row = target.start_row;
    foreach (model.buffer[k]) left.push_back(model.buffer[k].left);
    for (int unsigned row = model.next_row; row < model.next_row + 2000; row++) begin
      int unsigned free = model.row_lanes - ((row % 8 == 0) ? 1 : 0);
      while (free > 0 && i < model.buffer.size()) begin
        gdk_tb_slot slot = model.buffer[i];
        int unsigned taken;
        if (slot.start_row < 0 && left[i] == slot.length) begin
          if (slot.visible_row() > row) break;
          if (slot == target) start_row = row;
        end
        taken = (left[i] < free) ? left[i] : free;
        left[i] -= taken;
        free -= taken;
        if (left[i] == 0) begin
          if (slot == target) begin
            end_row = row;
            return 1'b1;
          end
          i++;
        end
      end
    end
    return 1'b0;
  endfunction

  // A written word that stays in the buffer for at least the given rows, and beyond the twelve
  // words the formatter reads ahead
  function gdk_tb_slot flip_target(int unsigned rows_ahead, output int unsigned w);
    int unsigned ahead = 0;
    gdk_tb_slot chosen = null;
    if (model.waits_for_switch()) return null;
    foreach (model.buffer[i]) begin
      gdk_tb_slot slot = model.buffer[i];
      if (slot.written && slot.start_row < 0 && ahead >= rows_ahead * model.row_lanes &&
          ahead >= 24)
        chosen = slot;
      ahead += slot.left;
    end
    if (chosen != null) w = $urandom_range(chosen.length - 1, 0);
    return chosen;
  endfunction

  // Popped words by the strobe cycle of their row
  function void account();
    if (account_row < model.modeled_from) account_row = model.modeled_from;
    while (account_row < model.next_row) begin
      int unsigned row = account_row;
      longint unsigned strobe;
      if (model.row_slot.exists(row)) begin
        foreach (model.row_slot[row][k]) if (!model.row_slot[row][k].written) return;
      end
      if (!collector.row_cycle.exists(row)) begin
        if (row >= collector.row) return;
        account_row++;
        continue;
      end
      strobe = collector.row_cycle[row];
      if (model.row_slot.exists(row)) begin
        foreach (model.row_slot[row][k]) begin
          gdk_tb_slot slot = model.row_slot[row][k];
          int unsigned w = model.row_word[row][k];
          gdk_tb_ecc_e outcome = word_event(slot, w);
          if (outcome == ECC_CORRECTED) corrected_pops.push_back(strobe);
          if (outcome == ECC_UNCORRECTABLE) uncorrectable_pops.push_back(strobe);
          if (slot.flip_cycle.exists(w) && slot.flip_cycle[w] + 8 > strobe) begin
            fail($sformatf("word %0d of crossing %0d module %0d was flipped in cycle %0d, too close to its row %0d",
                           w, slot.number, slot.module_index, slot.flip_cycle[w], row));
          end
        end
      end
      account_row++;
    end
    if (misframed == null && account_row > 256) model.forget_rows(account_row - 256);
  endfunction

  // Words counted by a read in cycle x are those of rows sent before x. The event of a row may
  // come up to 8 cycles ahead of its strobe, so a read close to a row is not predicted.
  function bit counter_at(bit uncorrectable, longint unsigned first, longint unsigned last,
                          output int unsigned value);
    int unsigned surely = 0;
    int unsigned possibly = 0;
    longint unsigned pops[$] = uncorrectable ? uncorrectable_pops : corrected_pops;
    foreach (pops[i]) begin
      if (pops[i] + 1 <= first) surely++;
      if (pops[i] <= last + 7) possibly++;
    end
    value = surely;
    return surely == possibly && rows_accounted(last + 16);
  endfunction

  function bit rows_accounted(longint unsigned cycle);
    return account_row > 0 && collector.row_cycle.exists(account_row - 1) &&
        collector.row_cycle[account_row-1] >= cycle;
  endfunction

  // Sticky Status bit 5 in cycle x with every event the given number of cycles before its strobe
  function bit status_bit(longint unsigned x, int unsigned ahead);
    longint unsigned latest = 0;
    bit found = 1'b0;
    foreach (uncorrectable_pops[i]) begin
      longint unsigned event_cycle = uncorrectable_pops[i] - ahead;
      if (event_cycle + 1 <= x && (!found || event_cycle > latest)) begin
        latest = event_cycle;
        found  = 1'b1;
      end
    end
    if (!found) return 1'b0;
    foreach (status_clears[i]) if (status_clears[i] > latest && status_clears[i] + 1 <= x) return 1'b0;
    return 1'b1;
  endfunction

  function bit status_bit_at(longint unsigned first, longint unsigned last, output bit value);
    value = status_bit(first, 0);
    return status_bit(first, 8) == value && status_bit(last, 0) == value && status_bit(last, 8) == value
        && rows_accounted(last + 16);
  endfunction

  function bit inject_at(longint unsigned first, longint unsigned last, output bit [31:0] value);
    value = inject;
    return inject_changed + 1 < first && inject_commits.size() == 0 && now > last + 2 &&
        (!inject[24] || model.groups.size() == 0 || stimulus.cycle_of(model.groups[0].row - 4) > last);
  endfunction

  // Start lane and uncorrectable bit of the status rows, once the model has their rows
  function void check_status_rows();
    while (pending_status.size() > 0) begin
      gdk_tb_status entry = pending_status[0];
      bit value;
      if (entry.row >= model.next_row || account_row < entry.row) return;
      void'(pending_status.pop_front());
      if (entry.row < model.modeled_from) continue;
      checks++;
      status_rows_checked++;
      if (entry.start_lane != model.start_lane_of(entry.row)) begin
        fail($sformatf("status row %0d: start lane %0d, model gives %0d", entry.row,
                       entry.start_lane, model.start_lane_of(entry.row)));
      end
      if (entry.start_lane != 0) gdk_tb_cover::hit("status_start_lane_set");
      value = status_bit(entry.cycle - 1, 0);
      if (status_bit(entry.cycle - 1, 8) != value) begin
        status_bits_unknown++;
      end else if (entry.uncorrectable != value) begin
        fail($sformatf("status row %0d: uncorrectable bit %0b, model gives %0b", entry.row,
                       entry.uncorrectable, value));
      end else if (value) begin
        gdk_tb_cover::hit("status_word_uncorrectable");
      end
    end
  endfunction

  // RECEIVER FRAMING
  // The receiver runs over the model's rows from the corrupted first word until it frames on
  // from a status row's start lane, or until its framing meets a real packet start.
  function bit predict_framing(gdk_tb_slot slot, output gdk_tb_packet framed[$],
                               output int unsigned resume_row, output int unsigned resume_lane);
    gdk_tb_framer framer = new();
    gdk_tb_packet current;
    framed.delete();
    for (int unsigned row = slot.start_row; row < slot.start_row + 400; row++) begin
      int unsigned first = (row % 8 == 0) ? 1 : 0;
      int unsigned begin_lane = (row == slot.start_row) ? slot.start_lane : first;
      bit [31:0] words[$];
      while (row >= model.next_row && model.next_decision <= horizon && model.open.size() == 0 &&
             decide_next());
      if (row >= model.next_row) return 1'b0;
      for (int unsigned k = first; k < model.row_lane_count[row]; k++) begin
        int unsigned position = k - first;
        if (model.row_slot.exists(row) && position < model.row_slot[row].size()) begin
          gdk_tb_packet packet = expected_packet(model.row_slot[row][position]);
          words.push_back(packet.word[model.row_word[row][position]]);
        end else begin
          words.push_back(32'h0000FC00);
        end
      end

      if (row != slot.start_row && row % 8 == 0) begin
        int unsigned start = model.start_lane_of(row);
        if (start != 0 && framer.first_start(words, first) != start) begin
          gdk_tb_packet dropped = current;
          if (!framer.in_packet) dropped = new();
          dropped.reframe = 1'b1;
          for (int unsigned k = first; k < start; k++) dropped.word.push_back(words[k-first]);
          dropped.first_row = row;
          dropped.first_lane = start;
          framed.push_back(dropped);
          resume_row  = row;
          resume_lane = start;
          return 1'b1;
        end
      end

      for (int unsigned k = begin_lane; k < first + words.size(); k++) begin
        bit done;
        bit skipped;
        bit [31:0] word = words[k-first];
        if (framer.take(word, done, skipped)) begin
          if ((row != slot.start_row || k != slot.start_lane) && model.row_word[row][k-first] == 0) begin
            resume_row  = row;
            resume_lane = k;
            return 1'b1;
          end
          current = new();
          current.first_row = row;
          current.first_lane = k;
        end
        if (skipped) continue;
        current.word.push_back(word);
        if (done) framed.push_back(current);
      end
    end
    fail($sformatf("no re-framing within 400 rows of the corrupted count in row %0d", slot.start_row));
    resume_row  = '1;
    resume_lane = 0;
    return 1'b1;
  endfunction

  // A lost packet still counts in the module counters by its decision.
  function void count_lost(gdk_tb_slot slot);
    if (slot.fate == FATE_TRUNCATED || slot.fate == FATE_OPEN && slot.seen_fate == FATE_TRUNCATED)
      truncated_packets[slot.module_index]++;
    else full_packets[slot.module_index]++;
  endfunction

  // The receiver's packets up to the model's re-framing point must be the model's, and the
  // packets that start before that point are lost.
  function void resolve_misframe();
    gdk_tb_packet framed[$];
    gdk_tb_packet rest[$];
    int unsigned resume_row;
    int unsigned resume_lane;
    if (!predict_framing(misframed, framed, resume_row, resume_lane)) return;
    if (held.size() < framed.size()) return;
    for (int i = 0; i < framed.size(); i++) begin
      gdk_tb_packet seen = held[i];
      bit same = seen.reframe == framed[i].reframe && seen.word.size() == framed[i].word.size();
      foreach (seen.word[w]) if (same && seen.word[w] != framed[i].word[w]) same = 1'b0;
      if (framed[i].reframe) same &= seen.first_row == framed[i].first_row && seen.first_lane == framed[i].first_lane;
      checks++;
      if (!same) begin
        fail($sformatf("receiver after the corrupted count of crossing %0d module %0d:\n  seen     %s%s\n  expected %s%s",
                       misframed.number, misframed.module_index,
                       seen.reframe ? $sformatf("re-framed at row %0d lane %0d, dropped ", seen.first_row, seen.first_lane) : "",
                       seen.describe(),
                       framed[i].reframe ? $sformatf("re-framed at row %0d lane %0d, dropped ", framed[i].first_row, framed[i].first_lane) : "",
                       framed[i].describe()));
      end
    end
    if (framed.size() > 0 && framed[$].reframe) resyncs++;
    lost_packets++;
    count_lost(misframed);
    while (model.order.size() > 0 && model.order[0].start_row >= 0 &&
           (model.order[0].start_row < int'(resume_row) ||
            model.order[0].start_row == int'(resume_row) && model.order[0].start_lane < resume_lane)) begin
      gdk_tb_slot slot = model.order.pop_front();
      slot.lost = 1'b1;
      lost_packets++;
      count_lost(slot);
    end
    gdk_tb_cover::hit("receiver_packets_lost");
    $display("corrupted count of crossing %0d module %0d in row %0d: receiver resumes at row %0d lane %0d, %0d packets lost",
             misframed.number, misframed.module_index, misframed.start_row, resume_row, resume_lane,
             lost_packets);
    for (int i = framed.size(); i < held.size(); i++) rest.push_back(held[i]);
    held.delete();
    misframed = null;
    foreach (rest[i]) begin
      if (misframed != null) held.push_back(rest[i]);
      else observe(rest[i]);
    end
  endfunction

endclass

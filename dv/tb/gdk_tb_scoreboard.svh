class gdk_tb_expected;
  gdk_tb_crossing data;
  int unsigned module_index;
  gdk_tb_packet candidate[$];
  bit loose;
  bit first;  // first packet of its crossing
endclass

typedef enum int {
  FATE_FULL,
  FATE_TRUNCATED,
  FATE_DROPPED
} gdk_tb_fate_e;

class gdk_tb_scoreboard;

  gdk_tb_collector collector;
  gdk_tb_config settings;  // content settings in force
  gdk_tb_config previous;  // accepted as well inside the change window
  gdk_tb_config active;  // allocator settings in force
  gdk_tb_config upcoming;  // staged allocator settings, in force from the switch row
  int unsigned change_from;
  int unsigned change_to;

  gdk_tb_crossing crossings[$];
  int unsigned loose_from[$];
  int unsigned loose_to[$];
  bit [2:0] loose_modules[$];
  int unsigned switch_seen;
  bit switch_known;
  gdk_tb_expected pending[$];
  bit armed;
  bit sync_known;
  bit [4:0] sync_xid;
  bit sync_error;
  bit synced;
  int unsigned sync_crossing;
  longint unsigned sync_cycle;
  bit resync;
  int unsigned resync_from;

  // Allocator tracking
  int row_offset;  // r(n) = n + row_offset
  bit row_offset_known;
  bit decisions_checked;
  bit [2:0] phase_alive;
  int unsigned phase_base;
  gdk_tb_fate_e fate[3][3];  // by grant phase and module
  int unsigned occupancy[3];
  gdk_tb_packet recent[$];
  bit [2:0] drop_flag;  // error flag owed to the next written packet
  int unsigned decision_errors;
  int unsigned decisions;

  // Results
  int unsigned checks;
  int unsigned errors;
  int unsigned matched;
  int unsigned presync;
  int unsigned presync_truncated;
  int unsigned full_packets[3];
  int unsigned truncated_packets[3];
  int unsigned discarded[3];
  int unsigned loose_packets;
  longint unsigned latency_max;
  longint unsigned latency_min;
  bit [2:0] never_truncate;
  bit drops_allowed;  // invalid settings, packets may be dropped
  int unsigned drops_seen[3];
  int unsigned newest_crossing;
  int unsigned peak_total;

  function new(gdk_tb_collector collector, gdk_tb_config settings);
    this.collector = collector;
    this.settings = settings.copy();
    this.previous = settings.copy();
    this.active = settings.copy();
    latency_min = '1;
  endfunction

  function void fail(string text);
    errors++;
    $error("scoreboard: %s", text);
  endfunction

  // SETTINGS
  // Content settings change
  function void change(gdk_tb_config next, int unsigned from, int unsigned to);
    previous = settings;
    settings = next.copy();
    change_from = from;
    change_to = to;
  endfunction

  function void start(int unsigned number, longint unsigned cycle);
    armed = 1'b1;
    sync_known = 1'b0;
    synced = 1'b0;
    sync_crossing = number;
    sync_cycle = cycle;
    while (crossings.size() > 0 && crossings[0].number < number) void'(crossings.pop_front());
    pending.delete();
    recent.delete();
    row_offset_known = 1'b0;
    decisions_checked = 1'b0;
    phase_alive = 3'b111;
    phase_base = number;
  endfunction

  function void disarm();
    armed = 1'b0;
    sync_known = 1'b0;
    synced = 1'b0;
    resync = 1'b0;
    crossings.delete();
    pending.delete();
    recent.delete();
    loose_from.delete();
    loose_to.delete();
    loose_modules.delete();
  endfunction

  // Buffer reset
  function void expect_discard(int unsigned from, gdk_tb_config next);
    resync = 1'b1;
    switch_known = 1'b0;
    decisions_checked = 1'b0;
    resync_from = from;
    upcoming = next.copy();
  endfunction

  // Switch row, grant order from module 0
  function void switch_row(int unsigned row);
    switch_seen  = row;
    switch_known = 1'b1;
    if (!row_offset_known) return;
    phase_base  = row + 3 - row_offset;
    phase_alive = 3'b001;
    recent.delete();
  endfunction

  // Crossings checked by framing and crossing id only
  function void loosen(bit [2:0] modules, int unsigned from, int unsigned to);
    loose_from.push_back(from);
    loose_to.push_back(to);
    loose_modules.push_back(modules);
    foreach (crossings[i]) begin
      if (crossings[i].number >= from && crossings[i].number <= to) crossings[i].loose |= modules;
    end
    foreach (pending[i]) begin
      if (pending[i].data.number >= from && pending[i].data.number <= to && modules[pending[i].module_index]) begin
        pending[i].loose = 1'b1;
      end
    end
  endfunction

  function void add(gdk_tb_crossing data);
    if (!armed || data.number < sync_crossing) return;
    if (data.number == sync_crossing) begin
      sync_known = 1'b1;
      sync_xid   = data.xid;
      sync_error = 1'b0;
      for (int m = 2; m >= 0; m--) begin
        if (active.enable[m]) sync_error = |settings.dead_lanes[12*m+:12];
      end
    end
    foreach (loose_from[i]) begin
      if (data.number >= loose_from[i] && data.number <= loose_to[i])
        data.loose |= loose_modules[i];
    end
    crossings.push_back(data);
    newest_crossing = data.number;
  endfunction

  // ALLOCATOR RULE
  function void measure_occupancy(int unsigned number);
    int drained_row = int'(number) + row_offset - 4;
    occupancy = '{0, 0, 0};
    while (recent.size() > 0 && int'(recent[0].word_row[recent[0].word_row.size()-1]) <= drained_row) begin
      void'(recent.pop_front());
    end
    foreach (recent[i]) begin
      foreach (recent[i].word_row[w]) begin
        if (int'(recent[i].word_row[w]) > drained_row) occupancy[recent[i].module_index]++;
      end
    end
  endfunction

  function void predict(gdk_tb_crossing data, int unsigned words[3]);
    gdk_tb_allocator model = new();
    int unsigned total;
    measure_occupancy(data.number);
    total = occupancy[0] + occupancy[1] + occupancy[2];
    if (total > peak_total) peak_total = total;

    // Limits hold whatever the traffic
    checks++;
    if (total > active.limit())
      fail($sformatf("buffer holds %0d words, limit %0d", total, active.limit()));
    for (int m = 0; m < 3; m++) begin
      if (active.enable[m] && occupancy[m] > active.reservation[m] + active.cap[m]) begin
        fail($sformatf("module %0d holds %0d words over R+C", m, occupancy[m]));
      end
    end

    for (int phase = 0; phase < 3; phase++) begin
      int unsigned start = (data.number - phase_base + phase) % 3;
      model.occupancy = occupancy;
      for (int step = 0; step < 3; step++) begin
        int unsigned m = (start + step) % 3;
        fate[phase][m] = FATE_FULL;
        if (!active.enable[m]) continue;
        if (model.fits_full(active, m, words[m])) begin
          model.occupancy[m] += words[m];
        end else if (model.fits_truncated(active, m)) begin
          fate[phase][m] = FATE_TRUNCATED;
          model.occupancy[m] += 1;
        end else begin
          fate[phase][m] = FATE_DROPPED;
        end
      end
    end
  endfunction

  function bit all_dropped(int unsigned m);
    for (int phase = 0; phase < 3; phase++) begin
      if (phase_alive[phase] && fate[phase][m] != FATE_DROPPED) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void check_fate(gdk_tb_expected entry, gdk_tb_packet seen);
    gdk_tb_fate_e observed = seen.truncated ? FATE_TRUNCATED : FATE_FULL;
    bit [2:0] alive_before = phase_alive;
    if (!decisions_checked) return;
    decisions++;
    checks++;
    for (int phase = 0; phase < 3; phase++) begin
      if (fate[phase][entry.module_index] != observed) phase_alive[phase] = 1'b0;
    end
    if (phase_alive == 0) begin
      decision_errors++;
      fail($sformatf(
           "allocator decision for crossing %0d module %0d: seen %s, rule gives %s with occupancy %0d/%0d/%0d (%s)",
           entry.data.number,
           entry.module_index,
           observed.name(),
           fate[0][entry.module_index].name(),
           occupancy[0],
           occupancy[1],
           occupancy[2],
           active.describe()
           ));
      decisions_checked = 1'b0;
      phase_alive = alive_before;
    end
  endfunction

  // EXPECTED PACKETS
  function void expand();
    gdk_tb_crossing data;
    int unsigned words[3];
    bit first = 1'b1;
    if (pending.size() > 0 || crossings.size() == 0) return;
    data = crossings.pop_front();

    for (int m = 0; m < 3; m++) begin
      gdk_tb_packet packet = gdk_tb_model::packet(data, settings, m);
      words[m] = packet.length();
    end
    if (!decisions_checked && row_offset_known && !resync && decision_errors == 0) begin
      decisions_checked = 1'b1;
    end
    if (decisions_checked) predict(data, words);

    for (int m = 0; m < 3; m++) begin
      bit dropped = decisions_checked && all_dropped(m);
      bit owed = drop_flag[m];
      if (dropped) drop_flag[m] = 1'b1;
      else if (active.enable[m]) drop_flag[m] = 1'b0;
      if (active.enable[m] && !dropped) begin
        gdk_tb_expected entry = new();
        entry.data = data;
        entry.module_index = m;
        entry.loose = data.loose[m];
        entry.first = first;
        entry.candidate.push_back(gdk_tb_model::packet(data, settings, m));
        if (owed) owe_error(entry.candidate[0]);
        if (data.number >= change_from && data.number <= change_to) begin
          entry.candidate.push_back(gdk_tb_model::packet(data, previous, m));
          if (entry.candidate[1].length() != entry.candidate[0].length()) decisions_checked = 1'b0;
        end
        pending.push_back(entry);
        first = 1'b0;
      end
    end
  endfunction

  // From the last input word of the crossing to its first output word
  function void measure_latency(gdk_tb_expected entry, gdk_tb_packet seen);
    longint unsigned latency;
    if (seen.first_cycle <= entry.data.last_word_cycle) begin
      fail($sformatf("packet of crossing %0d left before its last input word", entry.data.number));
      return;
    end
    latency = seen.first_cycle - entry.data.last_word_cycle;
    if (latency > latency_max) latency_max = latency;
    if (latency < latency_min) latency_min = latency;
  endfunction

  function gdk_tb_packet with_error(gdk_tb_packet packet);
    gdk_tb_packet flagged = new();
    flagged.xid = packet.xid;
    flagged.truncated = packet.truncated;
    flagged.error = 1'b1;
    flagged.sum_code = packet.sum_code;
    flagged.count = packet.count;
    flagged.address = packet.address;
    flagged.code = packet.code;
    flagged.build();
    return flagged;
  endfunction

  function void owe_error(gdk_tb_packet packet);
    packet.error = 1'b1;
    packet.build();
  endfunction

  // Expected packets of one more crossing behind those already pending
  function void expand_more();
    gdk_tb_expected held[$] = pending;
    pending.delete();
    expand();
    pending = {held, pending};
  endfunction

  function bit same(gdk_tb_packet seen, gdk_tb_packet wanted);
    if (seen.word.size() != wanted.word.size()) return 1'b0;
    foreach (seen.word[w]) if (seen.word[w] != wanted.word[w]) return 1'b0;
    return 1'b1;
  endfunction

  function bit fits_candidate(gdk_tb_expected entry, gdk_tb_packet seen);
    foreach (entry.candidate[i]) begin
      gdk_tb_packet wanted = seen.truncated ? entry.candidate[i].as_truncated() : entry.candidate[i];
      if (drops_allowed && seen.error && !wanted.error) wanted = with_error(wanted);
      if (same(seen, wanted)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // OBSERVED PACKETS
  function void observe(gdk_tb_packet seen);
    gdk_tb_expected entry;
    int earliest;

    if (!synced) begin
      if (!sync_known || seen.xid != sync_xid || seen.error != sync_error || seen.first_cycle <= sync_cycle) begin
        presync++;
        if (seen.truncated) presync_truncated++;
        return;
      end
      synced = 1'b1;
    end

    // Crossings decided before the switch row never leave, the first one after it starts the grant order.
    // Those ahead of it were decided with the old settings, so only the survivors take the new ones.
    if (resync && switch_known && seen.first_row > switch_seen) begin
      int unsigned survivor = switch_seen + 3 - row_offset;
      forever begin
        if (pending.size() == 0) begin
          if (crossings.size() == 0 || crossings[0].number >= survivor) break;
          expand();
          continue;
        end
        if (pending[0].data.number >= survivor) break;
        discarded[pending[0].module_index]++;
        void'(pending.pop_front());
      end
      active = upcoming.copy();
      resync = 1'b0;
      drop_flag = '0;
    end

    expand();
    if (pending.size() == 0) begin
      fail($sformatf("packet with no crossing behind it: %s", seen.describe()));
      return;
    end
    // Under invalid settings a missing packet is taken as dropped.
    if (drops_allowed && !fits_candidate(pending[0], seen)) begin
      int unsigned ahead = 0;
      for (int i = 1; i < 6 && ahead == 0; i++) begin
        while (pending.size() <= i && crossings.size() > 0) expand_more();
        if (pending.size() > i && fits_candidate(pending[i], seen)) ahead = i;
      end
      repeat (ahead) begin
        drops_seen[pending[0].module_index]++;
        gdk_tb_cover::hit($sformatf("module_%0d_dropped", pending[0].module_index));
        void'(pending.pop_front());
      end
    end
    entry = pending.pop_front();
    seen.module_index = entry.module_index;
    seen.crossing = entry.data.number;
    recent.push_back(seen);
    checks++;

    if (seen.xid != entry.candidate[0].xid) begin
      fail($sformatf(
           "crossing order broken, expected xid %0d of crossing %0d module %0d, seen %s",
           entry.candidate[0].xid,
           entry.data.number,
           entry.module_index,
           seen.describe()
           ));
      return;
    end

    // A packet that follows a row with an idle slot was not visible before its own row, so it left at r(n).
    earliest = int'(seen.first_row) - int'(entry.data.number) - ((entry.module_index == 2) ? 1 : 0);
    if (seen.first_row > 0 && collector.idle_row.exists(seen.first_row - 1)) begin
      if (!row_offset_known) begin
        row_offset = earliest;
        row_offset_known = 1'b1;
      end else if (earliest != row_offset) begin
        fail($sformatf(
             "packet of crossing %0d module %0d left in row %0d behind an idle slot, first possible row is %0d",
             entry.data.number,
             entry.module_index,
             seen.first_row,
             int'(entry.data.number) + row_offset + ((entry.module_index == 2) ? 1 : 0)
             ));
      end
    end else if (row_offset_known && earliest < row_offset) begin
      fail($sformatf(
           "packet of crossing %0d module %0d left in row %0d, before its first possible row",
           entry.data.number,
           entry.module_index,
           seen.first_row
           ));
    end

    if (entry.first) measure_latency(entry, seen);

    if (entry.loose) begin
      loose_packets++;
      if (seen.truncated) truncated_packets[entry.module_index]++;
      return;
    end
    if (!fits_candidate(entry, seen)) begin
      fail($sformatf(
           "packet differs\n  seen     %s\n  expected %s",
           seen.describe(),
           entry.candidate[0].describe()
           ));
      return;
    end
    check_fate(entry, seen);
    matched++;
    gdk_tb_cover::hit($sformatf(
                      "module_%0d_%s", entry.module_index, seen.truncated ? "truncated" : "full"));
    if (seen.truncated && decisions_checked && $onehot(phase_alive)) begin
      for (int phase = 0; phase < 3; phase++) begin
        if (phase_alive[phase]) begin
          gdk_tb_cover::hit(
              $sformatf("truncation_grant_start_%0d", (entry.data.number - phase_base + phase) % 3
              ));
        end
      end
    end
    if (seen.error) gdk_tb_cover::hit("error_flag_after_drop");
    if (seen.truncated) begin
      truncated_packets[entry.module_index]++;
      if (never_truncate[entry.module_index]) begin
        fail($sformatf(
             "module %0d inside its reservation was truncated in crossing %0d",
             entry.module_index,
             entry.data.number
             ));
      end
    end else begin
      full_packets[entry.module_index]++;
    end
  endfunction

  function void poll();
    while (collector.packets.size() > 0) observe(collector.packets.pop_front());
  endfunction

  // End of run
  function void finish(int unsigned margin);
    int unsigned oldest = newest_crossing;
    if (pending.size() > 0) oldest = pending[0].data.number;
    else if (crossings.size() > 0) oldest = crossings[0].number;
    checks++;
    if (!synced) fail("no packet of the first checked crossing came out");
    if (newest_crossing - oldest > margin) begin
      fail($sformatf("crossing %0d never came out, last sent %0d", oldest, newest_crossing));
    end
  endfunction

endclass

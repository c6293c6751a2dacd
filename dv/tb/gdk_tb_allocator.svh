typedef enum int {
  FATE_FULL,
  FATE_TRUNCATED,
  FATE_DROPPED,
  FATE_OPEN  // decided once the output shows the packet's length
} gdk_tb_fate_e;

// One packet of one aligned crossing
class gdk_tb_slot;
  int unsigned row;  // r(n) of its crossing
  int number;  // sender crossing
  int unsigned module_index;
  int unsigned words;  // full packet
  gdk_tb_fate_e fate;
  gdk_tb_fate_e seen_fate;
  int unsigned grant_start;
  int occupancy[3];  // seen by the decision
  int unsigned length;  // words written
  int unsigned left;  // words not yet sent
  bit error_owed;
  bit discarded;
  bit at_edge;  // accepted in full with o[m] + w == R[m]
  int start_row = -1;
  int unsigned start_lane;
  gdk_tb_packet seen;

  // Buffer entries
  bit written;  // its write group has been taken in write order
  int unsigned address;  // buffer address of word 0
  bit [47:0] flips[int unsigned];  // entry bits stored inverted, by word
  longint unsigned flip_cycle[int unsigned];  // last forced flip, by word
  bit lost;  // dropped by the receiver after a corrupted count

  function int unsigned visible_row();
    return (module_index == 2) ? row + 1 : row;
  endfunction
endclass

// Packets of one write group, in module order
class gdk_tb_group;
  int unsigned row;  // r(n) of its crossing
  int unsigned delay;  // cycles from the aligned cycle
  gdk_tb_slot slot[$];
endclass

// Allocator decisions and output rows from chip reset on
class gdk_tb_allocator;

  gdk_tb_config active;  // settings of the decisions
  int unsigned row_lanes;  // lane count of the rows
  int occupancy[3];
  int unsigned grant;  // grant start of the next decided crossing
  bit [2:0] owed;  // error flag owed after a drop

  // Progress
  int unsigned next_decision = 6;  // by r(n), the crossing aligned in crossing 2 first
  int unsigned next_row;  // next output row to model
  int unsigned drains_applied;  // rows whose drained words have left the occupancy
  int unsigned drained[3][int unsigned];
  gdk_tb_slot buffer[$];  // written and not yet sent in full
  gdk_tb_slot order[$];  // written and not yet seen at the output
  gdk_tb_slot open[$];  // crossing that waits for its lengths

  // Buffer reset
  int unsigned reset_rows[$];  // B of every reset sent, not yet reached
  gdk_tb_config reset_settings[$];
  bit flushing;
  int unsigned flush_start;  // first B of the reset under way
  int unsigned reset_row;
  gdk_tb_config incoming;
  gdk_tb_slot finishing;
  int unsigned flush_from[$];
  int unsigned flush_to[$];
  int unsigned switch_rows[$];  // S, to compare with the output
  gdk_tb_config switch_settings[$];
  int unsigned switch_found[$];
  int unsigned discard_from[$];  // F, the row in which the finish ends
  int unsigned discard_to[$];  // S
  string resets;  // reset and switch rows, for the log

  // Rows as sent, word by word, and write groups in write order
  gdk_tb_slot row_slot[int unsigned][$];
  int unsigned row_word[int unsigned][$];
  int unsigned row_lane_count[int unsigned];
  gdk_tb_group groups[$];
  int unsigned modeled_from;  // first row modeled since the chip reset or a re-anchor

  // Results
  string problems[$];
  int unsigned drops[3];
  int unsigned discards[3];
  int unsigned rearmed[3];  // flags pending again after a reset discarded their packet
  int unsigned peak_total;

  function new(gdk_tb_config settings);
    active = settings.copy();
    row_lanes = active.lanes_used();
  endfunction

  // DECISION RULE
  function int unsigned total();
    return occupancy[0] + occupancy[1] + occupancy[2];
  endfunction

  function int pool_use(gdk_tb_config settings, int unsigned m, int unsigned extra);
    int used = occupancy[m] + int'(extra) - int'(settings.reservation[m]);
    return (used > 0) ? used : 0;
  endfunction

  function int pool_total(gdk_tb_config settings, int unsigned m, int unsigned extra);
    int used = 0;
    for (int i = 0; i < 3; i++) begin
      if (settings.enable[i]) used += pool_use(settings, i, (i == m) ? extra : 0);
    end
    return used;
  endfunction

  function bit fits_full(gdk_tb_config settings, int unsigned m, int unsigned words);
    int headroom = int'(settings.headroom());
    if (total() + words > settings.limit()) return 1'b0;
    if (occupancy[m] + int'(words) <= int'(settings.reservation[m])) return 1'b1;
    return pool_use(
        settings, m, words
    ) <= int'(settings.cap[m]) - headroom && pool_total(
        settings, m, words
    ) <= settings.pool() - int'(settings.modules_enabled()) * headroom;
  endfunction

  function bit fits_truncated(gdk_tb_config settings, int unsigned m);
    if (total() + 1 > settings.limit()) return 1'b0;
    if (occupancy[m] + 1 <= int'(settings.reservation[m])) return 1'b1;
    return pool_use(
        settings, m, 1
    ) <= int'(settings.cap[m]) && pool_total(
        settings, m, 1
    ) <= settings.pool();
  endfunction

  function gdk_tb_fate_e rule(int unsigned m, int unsigned words);
    if (fits_full(active, m, words)) return FATE_FULL;
    if (fits_truncated(active, m)) return FATE_TRUNCATED;
    return FATE_DROPPED;
  endfunction

  function string limits();
    return $sformatf("T=%0d P=%0d E=%0d H=%0d R=%0d/%0d/%0d C=%0d/%0d/%0d", active.limit(),
                     active.pool(), active.modules_enabled(), active.headroom(),
                     active.reservation[0], active.reservation[1], active.reservation[2],
                     active.cap[0], active.cap[1], active.cap[2]);
  endfunction

  function string describe(gdk_tb_slot slot);
    return $sformatf(
        "crossing %0d (row %0d) module %0d, %0d words, grant start %0d, occupancy %0d/%0d/%0d, %s",
        slot.number, slot.row, slot.module_index, slot.words, slot.grant_start,
        slot.occupancy[0], slot.occupancy[1], slot.occupancy[2], limits());
  endfunction

  // Accepted words count from the decision, drained words from the rows up to r(n) - 4.
  function void accept(gdk_tb_slot slot, gdk_tb_fate_e fate);
    int unsigned m = slot.module_index;
    slot.fate = fate;
    if (fate == FATE_DROPPED) begin
      drops[m]++;
      owed[m] = 1'b1;
      return;
    end
    slot.at_edge = fate == FATE_FULL && occupancy[m] + int'(slot.words) == int'(active.reservation[m]);
    slot.length = (fate == FATE_FULL) ? slot.words : 1;
    slot.left = slot.length;
    occupancy[m] += slot.length;
    slot.error_owed = owed[m];
    owed[m] = 1'b0;
  endfunction

  function void check_limits();
    if (total() > peak_total) peak_total = total();
    if (total() > active.limit())
      problems.push_back($sformatf("model holds %0d words over T, %s", total(), limits()));
    for (int m = 0; m < 3; m++) begin
      if (active.enable[m] && occupancy[m] > int'(active.reservation[m] + active.cap[m]))
        problems.push_back($sformatf("model holds %0d words of module %0d over R + C", occupancy[m], m));
    end
  endfunction

  // CROSSINGS
  // Returns 0 while the crossing cannot be decided yet.
  function bit decide(int unsigned row, int number, int unsigned words[3], bit [2:0] known);
    gdk_tb_slot slots[3];

    if (open.size() > 0) return 1'b0;
    while (next_row + 3 < row) if (!model_row()) return 1'b0;

    // A crossing at or after B + 2 waits for the switch row.
    while (flushing || (reset_rows.size() > 0 && reset_rows[0] + 2 <= row)) begin
      if (!model_row()) return 1'b0;
    end
    foreach (flush_from[i]) begin
      if (row >= flush_from[i] && row <= flush_to[i]) begin
        for (int m = 0; m < 3; m++) if (active.enable[m]) discards[m]++;
        next_decision = row + 1;
        return 1'b1;
      end
    end
    while (switch_found.size() > 0 && row >= switch_found[0] + 3) begin
      active = switch_settings.pop_front();
      occupancy = '{0, 0, 0};
      grant = 0;
      if (drains_applied < switch_found[0] + 1) drains_applied = switch_found[0] + 1;
      void'(switch_found.pop_front());
    end

    // Occupancy seen by the decision
    while (drains_applied + 3 < row) begin
      for (int m = 0; m < 3; m++) begin
        if (drained[m].exists(drains_applied)) begin
          occupancy[m] -= drained[m][drains_applied];
          drained[m].delete(drains_applied);
        end
      end
      drains_applied++;
    end

    for (int m = 0; m < 3; m++) begin
      if (!active.enable[m]) continue;
      slots[m] = new();
      slots[m].row = row;
      slots[m].number = number;
      slots[m].module_index = m;
      slots[m].words = words[m];
      slots[m].grant_start = grant;
      slots[m].fate = FATE_OPEN;
    end
    if (&(known | ~active.enable)) begin
      for (int step = 0; step < 3; step++) begin
        int unsigned m = (grant + step) % 3;
        if (slots[m] == null) continue;
        slots[m].occupancy = occupancy;
        accept(slots[m], rule(m, words[m]));
      end
      check_limits();
    end
    for (int m = 0; m < 3; m++) begin
      if (slots[m] == null || slots[m].fate == FATE_DROPPED) continue;
      if (m != 1 || groups.size() == 0 || groups[$].row != row || groups[$].delay != 9) begin
        gdk_tb_group group = new();
        group.row = row;
        group.delay = (m == 2) ? 10 : 9;
        groups.push_back(group);
      end
      groups[$].slot.push_back(slots[m]);
      if (slots[m].fate == FATE_OPEN) begin
        slots[m].error_owed = owed[m];
        owed[m] = 1'b0;
        open.push_back(slots[m]);
      end
      buffer.push_back(slots[m]);
      order.push_back(slots[m]);
    end
    grant = (grant + 1) % 3;
    next_decision = row + 1;
    return 1'b1;
  endfunction

  // A crossing of unknown lengths is decided with the lengths the output shows, in grant order.
  function void resolve();
    int unsigned start = open[0].grant_start;
    for (int step = 0; step < 3; step++) begin
      foreach (open[i]) begin
        gdk_tb_slot slot = open[i];
        int unsigned m = slot.module_index;
        gdk_tb_fate_e fate;
        if (m != (start + step) % 3) continue;
        slot.occupancy = occupancy;
        fate = rule(m, slot.words);
        if (fate != slot.seen_fate)
          problems.push_back($sformatf("decision %s, rule gives %s: %s", slot.seen_fate.name(),
                                       fate.name(), describe(slot)));
        slot.at_edge = fate == FATE_FULL && occupancy[m] + int'(slot.words) == int'(active.reservation[m]);
        slot.fate = slot.seen_fate;
        occupancy[m] += slot.length;
      end
    end
    check_limits();
    open.delete();
  endfunction

  // OUTPUT
  function void buffer_reset(int unsigned row, gdk_tb_config settings);
    reset_rows.push_back(row);
    reset_settings.push_back(settings.copy());
  endfunction

  function bit waits_for_switch();
    return flushing || reset_rows.size() > 0 || switch_found.size() > 0;
  endfunction

  function void start_reset(int unsigned row);
    gdk_tb_slot kept[$];
    if (!flushing) begin
      flush_start = row;
      finishing = null;
      if (buffer.size() > 0 && buffer[0].start_row >= 0) finishing = buffer[0];
      if (finishing == null) discard_from.push_back(row);
      foreach (buffer[i]) begin
        if (buffer[i] == finishing) continue;
        buffer[i].discarded = 1'b1;
        discards[buffer[i].module_index]++;
        if (buffer[i].error_owed) begin
          owed[buffer[i].module_index] = 1'b1;
          rearmed[buffer[i].module_index]++;
        end
      end
      foreach (order[i]) if (!order[i].discarded) kept.push_back(order[i]);
      order = kept;
      buffer.delete();
      if (finishing != null) buffer.push_back(finishing);
    end
    flushing = 1'b1;
    reset_row = row;
    incoming = reset_settings.pop_front();
  endfunction

  // Returns 0 when a packet of unknown length is due in the row.
  function bit model_row();
    int unsigned row = next_row;
    int unsigned room = row_lanes - ((row % 8 == 0) ? 1 : 0);
    int unsigned free = room;
    int unsigned first_lane = (row % 8 == 0) ? 1 : 0;

    while (reset_rows.size() > 0 && reset_rows[0] <= row) begin
      if (reset_rows[0] < row)
        problems.push_back($sformatf("buffer reset of row %0d reported after the model passed it", reset_rows[0]));
      void'(reset_rows.pop_front());
      start_reset(row);
    end

    if (flushing) begin
      if (finishing == null && row % 8 == 0 && row > reset_row) begin
        flushing = 1'b0;
        flush_from.push_back(flush_start + 2);
        flush_to.push_back(row + 2);
        resets = {resets, $sformatf(" B=%0d", flush_start),
                  (reset_row != flush_start) ? $sformatf(" moved to %0d", reset_row) : "",
                  $sformatf(" S=%0d", row)};
        switch_rows.push_back(row);
        switch_found.push_back(row);
        discard_to.push_back(row);
        switch_settings.push_back(incoming);
        row_lanes = incoming.lanes_used();
        buffer.delete();
        row_lane_count[row] = row_lanes;
      end else if (finishing != null) begin
        if (finishing.fate == FATE_OPEN && finishing.seen == null) return 1'b0;
        drain(finishing, (finishing.left < free) ? finishing.left : free, row);
        if (finishing.left == 0) begin
          finishing = null;
          discard_from.push_back(row);
        end
      end
      if (!row_lane_count.exists(row)) row_lane_count[row] = row_lanes;
      next_row++;
      return 1'b1;
    end

    // Every packet due in the row must have its length.
    foreach (buffer[i]) begin
      if (free == 0) break;
      if (buffer[i].start_row < 0 && buffer[i].visible_row() > row) break;
      if (buffer[i].fate == FATE_OPEN && buffer[i].seen == null) return 1'b0;
      free -= (buffer[i].left < free) ? buffer[i].left : free;
    end

    free = room;
    while (free > 0 && buffer.size() > 0) begin
      gdk_tb_slot slot = buffer[0];
      int unsigned taken;
      if (slot.start_row < 0) begin
        if (slot.visible_row() > row) break;
        slot.start_row = row;
        slot.start_lane = first_lane + room - free;
        if (slot.seen != null && !slot.seen.reframe && slot.seen.first_row != row) report_row(slot);
      end
      taken = (slot.left < free) ? slot.left : free;
      drain(slot, taken, row);
      free -= taken;
      if (slot.left == 0) void'(buffer.pop_front());
    end
    row_lane_count[row] = row_lanes;
    next_row++;
    return 1'b1;
  endfunction

  function void drain(gdk_tb_slot slot, int unsigned words, int unsigned row);
    int unsigned m = slot.module_index;
    for (int unsigned k = 0; k < words; k++) begin
      row_slot[row].push_back(slot);
      row_word[row].push_back(slot.length - slot.left + k);
    end
    slot.left -= words;
    if (drained[m].exists(row)) drained[m][row] += words;
    else drained[m][row] = words;
  endfunction

  function void report_row(gdk_tb_slot slot);
    problems.push_back($sformatf("packet of crossing %0d module %0d starts in row %0d, model row %0d",
                                 slot.number, slot.module_index, slot.seen.first_row, slot.start_row));
  endfunction

  // The packet the output shows next, in buffer order
  function gdk_tb_slot take(gdk_tb_packet seen);
    gdk_tb_slot slot;
    if (order.size() == 0) return null;
    slot = order.pop_front();
    slot.seen = seen;
    if (slot.start_row >= 0 && !seen.reframe && seen.first_row != slot.start_row) report_row(slot);
    if (slot.fate == FATE_OPEN) begin
      slot.seen_fate = seen.truncated ? FATE_TRUNCATED : FATE_FULL;
      slot.words = seen.truncated ? gdk_tb_format::packet_words(seen.count) : seen.length();
      slot.length = seen.length();
      slot.left = slot.length;
      foreach (open[i]) if (open[i].seen == null) return slot;
      resolve();
    end
    return slot;
  endfunction

  // LOOKAHEAD
  // Rows past the last decided crossing are modelled only while decided words fill them.
  function void look_ahead(int unsigned last_row);
    while (next_row <= last_row && !waits_for_switch()) begin
      int unsigned words = 0;
      foreach (buffer[i]) words += buffer[i].left;
      if (next_row >= next_decision && words < row_lanes - ((next_row % 8 == 0) ? 1 : 0)) break;
      if (!model_row()) break;
    end
  endfunction

  // Occupancy of module m that the decision of row r will see, once the rows up to r - 4 are modelled
  function int projected(int unsigned m, int unsigned row);
    int value = occupancy[m];
    for (int unsigned x = drains_applied; x + 3 < row; x++) value -= drained_in(m, x);
    return value;
  endfunction

  function int unsigned drained_in(int unsigned m, int unsigned row);
    return drained[m].exists(row) ? drained[m][row] : 0;
  endfunction

  // The output's own switch row after a reset whose earlier packets the model could not follow
  function void reanchor(int unsigned row);
    gdk_tb_config settings = incoming;
    while (reset_settings.size() > 0) settings = reset_settings.pop_front();
    reset_rows.delete();
    buffer.delete();
    order.delete();
    open.delete();
    foreach (drained[m]) drained[m].delete();
    flush_from.delete();
    flush_to.delete();
    switch_found.delete();
    switch_settings.delete();
    discard_from.delete();
    discard_to.delete();
    flushing = 1'b0;
    finishing = null;
    active = settings.copy();
    row_lanes = active.lanes_used();
    occupancy = '{0, 0, 0};
    grant = 0;
    next_row = row + 1;
    next_decision = row + 3;
    drains_applied = row + 1;
    modeled_from = row + 1;
    groups.delete();
  endfunction

  // Lane of the first packet start in a modeled row, 0 for none
  function int unsigned start_lane_of(int unsigned row);
    if (!row_word.exists(row)) return 0;
    foreach (row_word[row][k]) begin
      if (row_word[row][k] == 0) return ((row % 8 == 0) ? 1 : 0) + k;
    end
    return 0;
  endfunction

  function void forget_rows(int unsigned limit);
    int unsigned row;
    while (row_lane_count.first(row) && row < limit) begin
      row_lane_count.delete(row);
      if (row_slot.exists(row)) row_slot.delete(row);
      if (row_word.exists(row)) row_word.delete(row);
    end
  endfunction

endclass

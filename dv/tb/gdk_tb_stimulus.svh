class gdk_tb_lane;

  int unsigned latency;  // crossings
  bit phase;
  int unsigned slip;  // bits
  bit [3:0] corrupt[int unsigned];  // header flips by sender crossing
  bit missing[int unsigned];  // local crossings without a valid word

endclass

// Register byte written over I2C, with the cycle in which the target released SDA after its ACK
class gdk_tb_commit;
  longint unsigned cycle;
  bit [15:0] address;
  bit [7:0] value;
  bit [31:0] whole;  // EccInject as committed with its byte 3
endclass

class gdk_tb_stimulus;

  virtual gdk_conc_if vif;
  gdk_tb_generator generator;
  gdk_tb_lane lane[36];

  longint unsigned cycle;
  bit running;
  bit phase;
  int unsigned crossing;  // local crossing at the pins
  int unsigned zero_crossing;  // sender crossing that has id 0
  int unsigned snapshot_crossing;
  bit [31:0] snapshot_word[36];  // lane words of the crossing that took the snapshot command
  gdk_tb_crossing history[int unsigned];
  gdk_tb_crossing generated[$];  // handed to the scoreboard

  bit [3:0] command[int unsigned];  // by crossing
  bit [7:0] raw_word[int unsigned];  // invalid words by crossing
  bit missing[int unsigned];
  bit [7:0] off_phase[int unsigned];
  int unsigned missing_sent;
  int unsigned off_phase_sent;
  int unsigned invalid_sent;

  // Mode settings as the aligned crossings take them
  virtual gdk_i2c_if i2c_vif;
  bit sda_low_before;
  int unsigned releases;  // SDA releases by the target since time zero
  gdk_tb_commit awaited[int unsigned];  // by release
  gdk_tb_commit commits[$];
  gdk_tb_commit ecc_commits[$];  // EccInject and Status, for the scoreboard
  gdk_tb_commit last_commit;  // of any register whose commit is timed
  longint unsigned crossing_cycle[int unsigned];  // first cycle of each crossing
  bit [3:0] built;
  bit [1:0] mode[3];
  bit [4:0] bc_count;
  bit [7:0] rpt_period;
  bit [2:0] ae_select;
  bit [3:0] ae_width;  // as written
  bit [3:0] ae_shift1;
  bit [4:0] ae_shift2;
  gdk_tb_ae_weights_t ae_weights;  // after every weight commit seen so far
  longint unsigned weight_cycle[$];  // commit cycles, each with the set it left
  gdk_tb_ae_weights_t weight_set[$];
  gdk_tb_ae_weights_t weight_base;  // reset values
  gdk_tb_crossing ae_waiting[$];  // aligned in the mode, weights still to come
  bit [3:0] ref_latency_written;
  int unsigned reference_latency;  // D of the lanes, from the crossing of the link reset
  int unsigned aligned_latency;  // D of the aligned crossings, two crossings later
  int unsigned latency_from[int unsigned];  // D of the aligned crossings by first crossing
  int unsigned link_reset_crossing;
  bit link_reset_due;
  int unsigned repeat_count;
  bit restart[int unsigned];  // crossings in which a counter reset acted

  // Aligned crossings, one view each for the scoreboard, by row
  gdk_tb_crossing aligned_view[$];
  int unsigned aligned_row[$];

  // ALIGNER MODEL
  // Lock, loss of lock, crossing-id checks and the aligned crossing counter, taken from the
  // specification. Tests that need them switch them on.
  bit aligner_model;
  int unsigned lock_good = 4;
  int unsigned lock_bad = 4;
  bit lane_locked[36];
  int unsigned lane_count[36];  // good headers while searching, bad events while locked
  int unsigned lane_latency[36];  // taken at the last lock
  int unsigned lane_delay[36];
  int unsigned lane_up_from[36];  // first aligned crossing that may use the lane
  bit [31:0] word_seen[36][32];  // by local crossing mod 32
  int unsigned offset_count[36][32];  // good headers by offset while searching
  int unsigned lane_offset[36];
  bit [3:0] header_seen[36][32];  // at the lane's offset, by local crossing mod 32
  bit header_kept[36][32];  // header judged good by the locked lane
  bit [4:0] local_id[int unsigned];  // by local crossing
  bit [4:0] aligned_counter;
  int unsigned mismatches;  // lane words with a crossing-id mismatch
  int unsigned losses[3];  // lanes that lost lock, by module

  function new(virtual gdk_conc_if vif, gdk_tb_generator generator);
    this.vif = vif;
    this.generator = generator;
    foreach (lane[i]) lane[i] = new();
    built = {
      1'(gdk_pkg::GDK_CFG_BUILD.autoencoder),
      1'(gdk_pkg::GDK_CFG_BUILD.repeater),
      1'(gdk_pkg::GDK_CFG_BUILD.super_cell),
      1'(gdk_pkg::GDK_CFG_BUILD.best_choice)
    };
    reset_modes();
  endfunction

  // Register reset values
  function void reset_modes();
    mode = '{0, 0, 0};
    bc_count = 16;
    rpt_period = 1;
    ae_select = '0;
    ae_width = gdk_pkg::AeWidthReset;
    ae_shift1 = '0;
    ae_shift2 = '0;
    ae_weights = weight_base;
    weight_cycle.delete();
    weight_set.delete();
    ae_waiting.delete();
    ref_latency_written = 4;
    reference_latency = 4;
    aligned_latency = 4;
    latency_from.delete();
    link_reset_due = 1'b0;
    repeat_count = 0;
    awaited.delete();
    commits.delete();
    ecc_commits.delete();
    restart.delete();
    aligned_view.delete();
    aligned_row.delete();
    local_id.delete();
    drop_lanes();
    word_seen = '{default: '0};
    header_seen = '{default: '0};
    header_kept = '{default: '0};
    aligned_counter = '0;
    mismatches = 0;
    losses = '{0, 0, 0};
  endfunction

  function void reset();
    running = 1'b0;
    phase = 1'b0;
    crossing = 0;
    zero_crossing = 0;
    history.delete();
    crossing_cycle.delete();
    command.delete();
    raw_word.delete();
    missing.delete();
    off_phase.delete();
    foreach (lane[i]) begin
      lane[i].corrupt.delete();
      lane[i].missing.delete();
    end
    reset_modes();
  endfunction

  // LANE WORDS
  function bit [31:0] sender_word(int unsigned lane_index, int number);
    bit [31:0] value;
    int unsigned m = lane_index / 12;
    int unsigned base = 4 * (lane_index % 12);
    if (number < 0 || !history.exists(number)) begin
      value = {4'((number - int'(zero_crossing)) & 15), 28'd0};
    end else begin
      gdk_tb_crossing data = history[number];
      value = {
        data.xid[3:0],
        data.code[m][base],
        data.code[m][base+1],
        data.code[m][base+2],
        data.code[m][base+3]
      };
    end
    if (number >= 0 && lane[lane_index].corrupt.exists(number)) begin
      gdk_tb_cover::hit("header_corrupted");
      value[31:28] ^= lane[lane_index].corrupt[number];
    end
    return value;
  endfunction

  function bit [31:0] lane_output(int unsigned lane_index);
    int number = int'(crossing) - int'(lane[lane_index].latency);
    bit [63:0] pair = {sender_word(lane_index, number - 1), sender_word(lane_index, number)};
    return 32'(pair >> lane[lane_index].slip);
  endfunction

  // MODE SETTINGS
  // Step runs just after the clock edge and reads the pin as it stood in the cycle before.
  function void watch_i2c();
    bit low;
    if (i2c_vif == null) return;
    low = i2c_vif.target_sda_low;
    if (sda_low_before && !low) begin
      releases++;
      if (awaited.exists(releases)) begin
        awaited[releases].cycle = cycle - 1;
        last_commit = awaited[releases];
        if (awaited[releases].address inside {gdk_pkg::RegEccInject + 16'd3, gdk_pkg::RegStatus})
          ecc_commits.push_back(awaited[releases]);
        else if (gdk_tb_ae::weight_register(awaited[releases].address) ||
                 gdk_tb_ae::bias_commit(awaited[releases].address))
          take_weight(awaited[releases]);
        else if (awaited[releases].address != gdk_pkg::RegOutLanes)
          commits.push_back(awaited[releases]);
        awaited.delete(releases);
      end
    end
    sda_low_before = low;
  endfunction

  // AUTOENCODER WEIGHTS
  // Commits come in cycle order, so the sets form one history.
  function void take_weight(gdk_tb_commit entry);
    bit [15:0] value = gdk_tb_ae::bias_commit(entry.address) ? entry.whole[15:0] : 16'(entry.value);
    gdk_tb_ae::commit(ae_weights, entry.address & ~16'(gdk_tb_ae::bias_commit(entry.address)), value);
    weight_cycle.push_back(entry.cycle);
    weight_set.push_back(ae_weights);
    gdk_tb_cover::hit("ae_weight_commit");
  endfunction

  function gdk_tb_ae_weights_t weights_at(longint unsigned last);
    gdk_tb_ae_weights_t result = weight_base;
    foreach (weight_cycle[i]) if (weight_cycle[i] <= last) result = weight_set[i];
    return result;
  endfunction

  // The convolution takes every commit with a >= t - 1 and the dense layer every one with
  // a >= t - 3, so a crossing is settled once the commits up to a + 3 are seen.
  function void settle_weights();
    while (ae_waiting.size() > 0 && ae_waiting[0].aligned_cycle + 4 <= cycle) begin
      gdk_tb_crossing view = ae_waiting.pop_front();
      view.ae_weights = gdk_tb_ae::layers(weights_at(view.aligned_cycle + 1),
                                          weights_at(view.aligned_cycle + 3));
      view.ae_weights_known = 1'b1;
    end
  endfunction

  // Mode, BcCount, RptPeriod and the autoencoder settings apply from the aligned cycle two after
  // the commit, and RefLatency at a link reset in a later crossing.
  function void take_commits();
    gdk_tb_commit waiting[$];
    foreach (commits[i]) begin
      gdk_tb_commit entry = commits[i];
      if (entry.address == gdk_pkg::RegRefLatency && entry.cycle < cycle) begin
        ref_latency_written = entry.value[3:0];
      end else if (entry.address != gdk_pkg::RegRefLatency && entry.cycle + 2 <= cycle) begin
        case (entry.address)
          gdk_pkg::RegMode: mode = '{entry.value[1:0], entry.value[3:2], entry.value[5:4]};
          gdk_pkg::RegBcCount: bc_count = entry.value[4:0];
          gdk_pkg::RegRptPeriod: rpt_period = entry.value;
          gdk_pkg::RegAeSelect: begin
            if (running && ae_select != entry.value[2:0]) gdk_tb_cover::hit("ae_select_switched");
            ae_select = entry.value[2:0];
          end
          gdk_pkg::RegAeWidth: ae_width = entry.value[3:0];
          gdk_pkg::RegAeShift1: ae_shift1 = entry.value[3:0];
          gdk_pkg::RegAeShift2: ae_shift2 = entry.value[4:0];
          default: $error("stimulus: commit to register %04h has no apply rule", entry.address);
        endcase
      end else begin
        waiting.push_back(entry);
      end
    end
    commits = waiting;
  endfunction

  // Rules 1 to 3 of the aligned crossing counter, with the D of the crossing aligned now
  function bit restarts(int unsigned latency);
    return crossing >= latency + 2 && restart.exists(crossing - latency - 2);
  endfunction

  // The count is passed in, because Verilator 5.052 writes the result into aligned_counter before
  // an early return reads it when the caller assigns the result to that member.
  function bit [4:0] next_counter(int unsigned latency, bit [4:0] counter);
    if (restarts(latency)) return '0;
    for (int unsigned back = 2; back <= latency + 1; back++) begin
      if (crossing >= back && restart.exists(crossing - back)) return counter + 5'd1;
    end
    if (crossing < 2 || !local_id.exists(crossing - 2)) return counter + 5'd1;
    return local_id[crossing-2] - 5'(latency);
  endfunction

  function void drop_lanes();
    foreach (lane[i]) begin
      lane_locked[i] = 1'b0;
      lane_count[i] = 0;
      lane_up_from[i] = '1;
      lane_offset[i] = 0;
      foreach (offset_count[i][o]) offset_count[i][o] = 0;
    end
  endfunction

  function bit [31:0] candidate(int unsigned lane_index, int unsigned number, int unsigned offset);
    bit [63:0] pair = {word_seen[lane_index][(number+31)%32], word_seen[lane_index][number%32]};
    return 32'(pair >> offset);
  endfunction

  // Lane words of this crossing, every lane word arriving whole
  function void record_headers();
    foreach (lane[i]) begin
      word_seen[i][crossing%32] = sender_word(i, int'(crossing) - int'(lane[i].latency));
      header_seen[i][crossing%32] = candidate(i, crossing, lane_offset[i]) >> 28;
      header_kept[i][crossing%32] = 1'b0;
    end
  endfunction

  // Check of the crossing aligned now. The loss of lock decided on the words of the crossing
  // before comes after it, so a lane that loses lock there is still checked here.
  function bit [35:0] check_lanes(output bit [35:0] mismatch);
    bit [35:0] unused = '0;
    mismatch = '0;
    foreach (lane[i]) begin
      int unsigned source = (crossing - 2 - lane_delay[i]) % 32;
      if (crossing < lane_up_from[i] || !header_kept[i][source]) begin
        unused[i] = 1'b1;
      end else if (header_seen[i][source] != aligned_counter[3:0]) begin
        unused[i] = 1'b1;
        mismatch[i] = 1'b1;
        mismatches++;
      end
    end
    return unused;
  endfunction

  // The words of the crossing before, judged at the start of this one. A locked lane takes a
  // header of 0 as good in the words of y + latency after a counter reset in y, and its mismatch
  // in the crossing aligned now is a bad event of these words. A lane that locks on the words of
  // x is used from the crossing aligned in x + 3 + d, the first whose words it judged itself.
  function void judge_lanes(bit [35:0] mismatch);
    int unsigned good_needed = (lock_good == 0) ? 1 : lock_good;
    int unsigned bad_needed = (lock_bad == 0) ? 1 : lock_bad;
    int unsigned words = crossing - 1;
    if (crossing == 0) return;
    foreach (lane[i]) begin
      bit [3:0] header = header_seen[i][words%32];
      bit stepped = header == header_seen[i][(words-1)%32] + 4'd1;
      if (lane_locked[i]) begin
        bit good = stepped || (header == 0 && words >= lane_latency[i] &&
                               restart.exists(words - lane_latency[i]));
        int unsigned events = int'(!good) + int'(mismatch[i]);
        header_kept[i][words%32] = good;
        lane_count[i] = (events == 0) ? 0 : lane_count[i] + events;
        if (lane_count[i] >= bad_needed) begin
          if (lane_delay[i] <= 7) losses[i/12]++;
          lane_locked[i] = 1'b0;
          lane_count[i] = 0;
          lane_up_from[i] = '1;
          foreach (offset_count[i][o]) offset_count[i][o] = 0;
        end
      end else begin
        int found = -1;
        bit held = 1'b0;

        // Every offset is searched, and the lowest that reaches LockGood wins. Nothing is counted
        // on the words of the 16 crossings from a counter reset on.
        for (int age = 0; age < 16; age++) begin
          if (words >= age && restart.exists(words - age)) held = 1'b1;
        end
        for (int o = 0; o < 32; o++) begin
          bit [3:0] latest = candidate(i, words, o) >> 28;
          bit [3:0] previous = candidate(i, words - 1, o) >> 28;
          offset_count[i][o] = (latest == previous + 4'd1 && !held) ? offset_count[i][o] + 1 : 0;
          if (found < 0 && offset_count[i][o] >= good_needed) found = o;
        end
        if (found >= 0 && local_id.exists(words)) begin
          lane_offset[i] = found;
          header_seen[i][words%32] = candidate(i, words, found) >> 28;
          header_seen[i][crossing%32] = candidate(i, crossing, found) >> 28;
          header = header_seen[i][words%32];
          foreach (offset_count[i][o]) offset_count[i][o] = 0;
          lane_latency[i] = 4'(local_id[words] - 5'(header));
          lane_delay[i] = (reference_latency - lane_latency[i]) & 15;
          lane_locked[i] = 1'b1;
          lane_count[i] = 0;
          lane_up_from[i] = (lane_delay[i] > 7) ? '1 : words + 3 + lane_delay[i];
        end
      end
    end
  endfunction

  // The crossing aligned in this crossing takes the settings and the repeater count. A sender
  // crossing aligned twice, after a link reset that raises D, gets a view of its own. A link
  // reset acting now drops the lanes after the check of this crossing, and its D reaches the
  // aligned crossings two crossings later.
  function void align();
    int number;
    int unsigned period = (rpt_period == 0) ? 1 : rpt_period;
    gdk_tb_crossing data = null;
    bit [35:0] unused = '0;
    bit [35:0] mismatch = '0;
    bit link_reset_now = link_reset_due && link_reset_crossing == crossing;
    if (latency_from.exists(crossing)) begin
      aligned_latency = latency_from[crossing];
      latency_from.delete(crossing);
    end
    number = int'(crossing) - int'(aligned_latency) - 2;
    if (crossing == 2 || restarts(aligned_latency)) begin
      repeat_count = 0;
    end else begin
      if (repeat_count + 1 > period) gdk_tb_cover::hit("repeater_period_below_count");
      repeat_count = (repeat_count + 1 >= period) ? 0 : repeat_count + 1;
    end
    if (number >= 0 && history.exists(number)) data = history[number];
    if (aligner_model) begin
      aligned_counter = next_counter(aligned_latency, aligned_counter);
      record_headers();
      unused = check_lanes(mismatch);
      if (!link_reset_now) judge_lanes(mismatch);
    end
    if (data != null) begin
      gdk_tb_crossing view = data;
      bit [35:0] moved = '0;  // used lanes whose cells are not those of the sender crossing
      if (aligner_model) begin
        foreach (lane[i]) begin
          moved[i] = !unused[i] && (lane_offset[i] != 0 ||
                     int'(crossing) - 2 - int'(lane_delay[i] + lane[i].latency) != number);
        end
      end
      if (data.aligned || unused != 0 || moved != 0 ||
          (aligner_model && aligned_counter != data.xid)) begin
        view = data.copy();
      end

      // A lane locked at another offset, or with a latency its words no longer have, can pass
      // the check with words of another sender crossing, and its cells come from those words.
      foreach (lane[i]) begin
        if (moved[i]) begin
          bit [31:0] word = candidate(i, crossing - 2 - lane_delay[i], lane_offset[i]);
          for (int c = 0; c < 4; c++) view.code[i/12][4*(i%12)+c] = word[27-7*c-:7];
        end
      end
      view.aligned = 1'b1;
      view.mode = mode;
      view.built = built;
      view.bc_count = bc_count;
      view.rpt_period = rpt_period;
      view.repeat_count = repeat_count;
      view.unused_lanes = unused;
      view.ae_select = ae_select;
      view.ae_width = gdk_pkg::ae_width_used(ae_width);
      view.ae_shift1 = ae_shift1;
      view.ae_shift2 = ae_shift2;
      view.aligned_cycle = cycle;
      view.ae_weights_known = 1'b0;
      if (ae_select != 0) ae_waiting.push_back(view);
      if (aligner_model) view.xid = aligned_counter;
      aligned_view.push_back(view);
      aligned_row.push_back(crossing + 4);
    end
    if (link_reset_now) begin
      reference_latency = ref_latency_written;
      latency_from[crossing+2] = ref_latency_written;
      link_reset_due = 1'b0;
      drop_lanes();
    end
  endfunction

  // ONE CYCLE
  function void step();
    cycle++;
    watch_i2c();
    settle_weights();
    if (!running) begin
      vif.fc_strobe <= 1'b0;
      vif.fc_word <= 8'h0F;
      vif.lane_valid <= '0;
      return;
    end

    if (phase == 1'b0) begin
      gdk_tb_crossing data = generator.next(crossing, 5'(crossing - zero_crossing));
      history[crossing] = data;
      crossing_cycle[crossing] = cycle;
      if (crossing_cycle.exists(crossing - 4096)) crossing_cycle.delete(crossing - 4096);
      local_id[crossing] = 5'(crossing - zero_crossing);
      if (local_id.exists(crossing - 24)) local_id.delete(crossing - 24);
      generated.push_back(data);
      if (history.exists(crossing - 24)) history.delete(crossing - 24);
      take_commits();
      align();

      // Fast command in phase 0
      if (missing.exists(crossing)) begin
        vif.fc_strobe <= 1'b0;
        missing_sent++;
        gdk_tb_cover::hit("strobe_missing");
      end else begin
        bit [3:0] code = command.exists(crossing) ? command[crossing] : 4'h0;
        vif.fc_strobe <= 1'b1;
        if (raw_word.exists(crossing)) begin
          vif.fc_word <= raw_word[crossing];
          invalid_sent++;
          gdk_tb_cover::hit("command_invalid");
        end else begin
          vif.fc_word <= {code, ~code};
          if (code != 0) gdk_tb_cover::hit($sformatf("command_%0d", code));
          if (code == 4'h1) begin
            zero_crossing = crossing + 1;
            restart[crossing+1] = 1'b1;
          end
          if (code == 4'h3) begin
            link_reset_crossing = crossing + 1;
            link_reset_due = 1'b1;
          end
          if (code == 4'h5) snapshot_crossing = crossing;
        end
      end
    end else begin
      if (off_phase.exists(crossing)) begin
        vif.fc_strobe <= 1'b1;
        vif.fc_word   <= off_phase[crossing];
        off_phase_sent++;
        gdk_tb_cover::hit("strobe_off_phase");
      end else begin
        vif.fc_strobe <= 1'b0;
        vif.fc_word   <= 8'h0F;
      end
    end

    // Lanes in their own phase
    for (int i = 0; i < 36; i++) begin
      if (lane[i].phase == phase && !lane[i].missing.exists(crossing)) begin
        int number = int'(crossing) - int'(lane[i].latency);
        vif.lane_word[i] <= lane_output(i);
        if (snapshot_crossing == crossing) snapshot_word[i] = lane_output(i);
        vif.lane_valid[i] <= 1'b1;
        if (crossing % 64 == 0) begin
          gdk_tb_cover::hit($sformatf("lane_latency_%0d_phase_%0d", lane[i].latency, phase));
        end
        if (lane[i].slip != 0 && crossing % 64 == 0) gdk_tb_cover::hit("lane_bit_slip");
        if (number >= 0 && history.exists(number) && history[number].last_word_cycle < cycle) begin
          history[number].last_word_cycle = cycle;
        end
      end else begin
        vif.lane_word[i]  <= $urandom();
        vif.lane_valid[i] <= 1'b0;
      end
    end

    if (phase == 1'b1) crossing++;
    phase = ~phase;
  endfunction

  // First cycle of a crossing, also one still to come
  function longint unsigned cycle_of(int unsigned number);
    if (crossing_cycle.exists(number)) return crossing_cycle[number];
    return (phase ? cycle : cycle + 1) + 2 * (longint'(number) - longint'(crossing));
  endfunction

  // REQUESTS FROM THE TEST
  function void send(bit [3:0] code, int unsigned ahead = 1);
    command[crossing+ahead] = code;
  endfunction

  // Repeating the current word delays the lane by one whole word from here on.
  function void repeat_word(int unsigned lane_index);
    gdk_tb_cover::hit("lane_word_repeated");
    lane[lane_index].latency++;
  endfunction

endclass

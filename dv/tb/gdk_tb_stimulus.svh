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
  bit [2:0] built;
  bit [1:0] mode[3];
  bit [4:0] bc_count;
  bit [7:0] rpt_period;
  bit [3:0] ref_latency_written;
  int unsigned reference_latency;  // D
  int unsigned link_reset_crossing;
  bit link_reset_due;
  int unsigned repeat_count;
  bit restart[int unsigned];  // first sender crossings after a counter reset

  // Aligned crossings, one view each for the scoreboard, by row
  gdk_tb_crossing aligned_view[$];
  int unsigned aligned_row[$];

  // ALIGNER MODEL
  // Relock after a link reset or a loss of lock, crossing-id mismatches and the aligned crossing
  // counter, taken from the specification. Tests that need them switch them on.
  bit aligner_model;
  int unsigned lock_good = 4;
  int unsigned lock_bad = 4;
  int unsigned lane_down_from[36];  // first aligned crossing without the lane
  int unsigned lane_up_from[36];  // first aligned crossing with the lane again
  int unsigned lane_open_at[36];  // aligned crossing that may or may not use the lane
  int unsigned lane_bad[36];  // consecutive bad events
  int unsigned lane_lock_at[36];  // local crossing of the last lock
  int unsigned lane_delay[36];  // delay taken at that lock
  bit [3:0] header_seen[36][32];  // header at the lane's offset, by local crossing mod 32
  bit header_good[36][32];
  bit [35:0] mismatch_before;
  bit [4:0] local_id[int unsigned];  // by local crossing
  bit [4:0] aligned_counter;
  int unsigned count_up_left;
  int unsigned reset_free_at;  // first crossing whose counter reset the counter follows again
  int unsigned mismatches;  // lane words with a crossing-id mismatch
  int unsigned mismatches_open;  // the same in a crossing that may have lost the lane first
  int unsigned losses[3];  // lanes that lost lock, by module

  function new(virtual gdk_conc_if vif, gdk_tb_generator generator);
    this.vif = vif;
    this.generator = generator;
    foreach (lane[i]) lane[i] = new();
    built = {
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
    ref_latency_written = 4;
    reference_latency = 4;
    link_reset_due = 1'b0;
    repeat_count = 0;
    awaited.delete();
    commits.delete();
    restart.delete();
    aligned_view.delete();
    aligned_row.delete();
    local_id.delete();
    foreach (lane_down_from[i]) begin
      lane_down_from[i] = 0;
      lane_up_from[i] = '1;
      lane_open_at[i] = 0;
      lane_bad[i] = 0;
      lane_lock_at[i] = '1;
      lane_delay[i] = 0;
    end
    mismatch_before = '0;
    aligned_counter = '0;
    count_up_left = 0;
    reset_free_at = 0;
    mismatches = 0;
    mismatches_open = 0;
    losses = '{0, 0, 0};
  endfunction

  function void reset();
    running = 1'b0;
    phase = 1'b0;
    crossing = 0;
    zero_crossing = 0;
    history.delete();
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
        commits.push_back(awaited[releases]);
        awaited.delete(releases);
      end
    end
    sda_low_before = low;
  endfunction

  // Mode, BcCount and RptPeriod apply from the aligned cycle two after the commit, and RefLatency
  // at a link reset in a later crossing.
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
          default: rpt_period = entry.value;
        endcase
      end else begin
        waiting.push_back(entry);
      end
    end
    commits = waiting;
  endfunction

  // A counter reset acting in crossing y makes the counter count up in the D crossings aligned
  // from y + 2 on. A second reset less than D + 2 crossings later is not followed.
  function bit [4:0] next_counter();
    int unsigned earlier = crossing - 2;
    if (crossing >= 2 && restart.exists(earlier) && crossing >= reset_free_at) begin
      count_up_left = reference_latency;
      reset_free_at = crossing + reference_latency + 2;
    end
    if (count_up_left > 0) begin
      count_up_left--;
      return aligned_counter + 1;
    end
    if (crossing < 2 || !local_id.exists(earlier)) return aligned_counter + 1;
    return local_id[earlier] - 5'(reference_latency);
  endfunction

  // A lane drops at a link reset and relocks on the words of crossing y + LockGood - 1. Each
  // crossing it is locked adds a bad event for a header that does not step and one for a mismatch
  // in the crossing before, and the lane loses lock when they reach LockBad in a row. It then
  // relocks after LockGood crossings with the latency it has by then. The specification does not
  // say whether the crossing aligned in the crossing of the loss still uses the lane, so that
  // crossing is left open.
  function bit [35:0] lanes_unused(gdk_tb_crossing data, output bit [35:0] open_lanes);
    bit [35:0] unused = '0;
    bit [35:0] mismatch = '0;
    int unsigned good = (lock_good == 0) ? 1 : lock_good;
    int unsigned bad = (lock_bad == 0) ? 1 : lock_bad;
    open_lanes = '0;
    foreach (lane[i]) begin
      int unsigned delay = (reference_latency - lane[i].latency) & 15;
      int unsigned source = (crossing - 2 - lane_delay[i]) % 32;
      bit locked = crossing > lane_lock_at[i];
      bit [31:0] word = sender_word(i, int'(crossing) - int'(lane[i].latency));
      bit [3:0] header = word[31:28];
      int unsigned events;

      // Raw header, where a locked lane takes a step to 0 as good
      header_seen[i][crossing%32] = header;
      header_good[i][crossing%32] = header == header_seen[i][(crossing-1)%32] + 4'd1 || header == 0;
      events = int'(locked && !header_good[i][crossing%32]) + int'(mismatch_before[i]);
      lane_bad[i] = (events == 0) ? 0 : lane_bad[i] + events;
      if (locked && lane_bad[i] >= bad) begin
        lane_open_at[i] = crossing;
        lane_down_from[i] = crossing + 1;
        lane_up_from[i] = (delay > 7) ? '1 : crossing + good + 3 + delay;
        lane_lock_at[i] = crossing + good;
        lane_bad[i] = 0;
        if (lane_delay[i] <= 7) losses[i/12]++;
      end

      // Delayed word of this aligned crossing
      open_lanes[i] = lane_open_at[i] == crossing && crossing != 0;
      unused[i] = crossing >= lane_down_from[i] && crossing < lane_up_from[i];
      if (!unused[i] && !header_good[i][source]) begin
        unused[i] = 1'b1;
      end else if (data != null && !unused[i] && header_seen[i][source] != aligned_counter[3:0]) begin
        if (open_lanes[i]) begin
          unused[i] = 1'b1;
          mismatches_open++;
        end else begin
          mismatch[i] = 1'b1;
          mismatches++;
        end
      end
      if (lane_open_at[i] == crossing) lane_delay[i] = delay;
    end
    mismatch_before = mismatch;
    return unused | mismatch;
  endfunction

  function void link_reset_lanes();
    int unsigned good = (lock_good == 0) ? 1 : lock_good;
    foreach (lane[i]) begin
      int unsigned delay = (reference_latency - lane[i].latency) & 15;
      lane_down_from[i] = link_reset_crossing + 1;
      lane_up_from[i] = (delay > 7) ? '1 : link_reset_crossing + good + 2 + delay;
      lane_lock_at[i] = link_reset_crossing + good - 1;
      lane_delay[i] = delay;
      lane_open_at[i] = 0;
      lane_bad[i] = 0;
    end
    mismatch_before = '0;
  endfunction

  // The crossing aligned in this crossing takes the settings and the repeater count. A sender
  // crossing aligned twice, after a link reset that raises D, gets a view of its own.
  function void align();
    int number = int'(crossing) - int'(reference_latency) - 2;
    int unsigned period = (rpt_period == 0) ? 1 : rpt_period;
    gdk_tb_crossing data = null;
    bit [35:0] unused = '0;
    bit [35:0] open_lanes = '0;
    if (crossing == 2 || (number >= 0 && restart.exists(number))) begin
      repeat_count = 0;
    end else begin
      if (repeat_count + 1 > period) gdk_tb_cover::hit("repeater_period_below_count");
      repeat_count = (repeat_count + 1 >= period) ? 0 : repeat_count + 1;
    end
    if (number >= 0 && history.exists(number)) data = history[number];
    if (aligner_model) begin
      aligned_counter = next_counter();
      unused = lanes_unused(data, open_lanes);
    end
    if (data != null) begin
      gdk_tb_crossing view = data;
      if (data.aligned || unused != 0 || open_lanes != 0 ||
          (aligner_model && aligned_counter != data.xid)) begin
        view = data.copy();
      end
      view.aligned = 1'b1;
      view.mode = mode;
      view.built = built;
      view.bc_count = bc_count;
      view.rpt_period = rpt_period;
      view.repeat_count = repeat_count;
      view.unused_lanes = unused;
      if (aligner_model) view.xid = aligned_counter;
      if (open_lanes & ~unused) begin
        view.alternate = view.copy();
        view.alternate.unused_lanes = unused | open_lanes;
      end
      aligned_view.push_back(view);
      aligned_row.push_back(crossing + 4);
    end
    if (link_reset_due && link_reset_crossing == crossing) begin
      reference_latency = ref_latency_written;
      link_reset_due = 1'b0;
      link_reset_lanes();
    end
  endfunction

  // ONE CYCLE
  function void step();
    cycle++;
    watch_i2c();
    if (!running) begin
      vif.fc_strobe <= 1'b0;
      vif.fc_word <= 8'h0F;
      vif.lane_valid <= '0;
      return;
    end

    if (phase == 1'b0) begin
      gdk_tb_crossing data = generator.next(crossing, 5'(crossing - zero_crossing));
      history[crossing] = data;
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

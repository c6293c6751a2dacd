class gdk_tb_release_tests;

  localparam int StepToZero = 1000;  // a counter reset among the crossing-id steps

  gdk_tb_tests tests;
  gdk_tb_env env;

  function new(gdk_tb_tests tests);
    this.tests = tests;
    this.env = tests.env;
  endfunction

  // SETUP
  // Pin latencies 0 to widest - 1 in both phases
  function void spread_lanes(int unsigned widest);
    foreach (env.stimulus.lane[i]) begin
      env.stimulus.lane[i].latency = i % widest;
      env.stimulus.lane[i].phase = (i / widest) % 2;
    end
  endfunction

  function void model_aligner(gdk_tb_config settings);
    env.lanes_clean = 1'b0;
    env.stimulus.aligner_model = 1'b1;
    env.stimulus.lock_good = settings.lock_good;
    env.stimulus.lock_bad = settings.lock_bad;
    env.scoreboard.keep_log = 1'b1;
  endfunction

  // RefLatency committed well before the link reset that applies it
  task new_latency(int unsigned latency);
    env.registers.write(gdk_pkg::RegRefLatency, latency, 1);
    env.chip.ref_latency = latency;
    env.stimulus.send(4'h3);
    env.crossings(2);
  endtask

  // Every row from the first logged one carries exactly one packet of each enabled module.
  function void check_log_complete();
    int unsigned expected_row;
    int unsigned in_row = 0;
    if (env.scoreboard.log_row.size() == 0) begin
      env.check(1'b0, "no packet was logged");
      return;
    end
    expected_row = env.scoreboard.log_row[0];
    foreach (env.scoreboard.log_row[i]) begin
      int unsigned row = env.scoreboard.log_row[i];
      if (row != expected_row) begin
        env.check(in_row == 3 && row == expected_row + 1, $sformatf(
                  "row %0d has %0d packets and is followed by row %0d", expected_row, in_row, row));
        expected_row = row;
        in_row = 0;
      end
      env.check(env.scoreboard.log_packet[i].module_index == in_row, $sformatf(
                "row %0d: packet of module %0d in place %0d", row,
                env.scoreboard.log_packet[i].module_index, in_row));
      in_row++;
    end
  endfunction

  task read_counter(bit [15:0] address, output longint unsigned value);
    env.registers.read(address, 2, value);
  endtask

  function bit [15:0] module_counter(int unsigned m, int unsigned offset);
    return gdk_pkg::RegModuleCounters + 16'(gdk_pkg::ModCntStride * m) + 16'(offset);
  endfunction

  // REPEATER ACROSS A CHANGE OF D
  // D goes from 4 to 6, 2 and 7 by link resets while modules 0 and 2 repeat, then a counter reset
  // restarts the count. The repeater count runs on over the aligned crossings, so after each
  // change the sending crossings move by the change of D against the sender crossings.
  task repeater_link();
    int unsigned period = tests.plusarg("K", 3);
    int unsigned latency[3] = '{6, 2, 7};
    int unsigned latency_now;
    int unsigned restart_aligned[$];  // aligned crossings whose count is 0 by a counter reset
    int unsigned restart_sender[$];  // first sender crossing after each counter reset
    int step_expected[$];  // crossing-id steps other than one, in order
    int unsigned sending[3];
    int unsigned idle[3];
    int unsigned shifted = 0;
    int unsigned previous_xid;
    bit started = 1'b0;
    gdk_tb_config settings = tests.standard();

    spread_lanes(3);
    model_aligner(settings);
    tests.modes.start(tests.modes.with_modes(settings, 3, 0, 3, 16, 8'(period)));
    restart_sender.push_back(env.stimulus.zero_crossing);
    restart_aligned.push_back(env.stimulus.zero_crossing + 4 + 2);
    latency_now = settings.ref_latency;

    env.generator.mean = '{6.0, 3.0, 6.0};
    env.generator.set_profile(PROFILE_POISSON);
    env.crossings(30);
    foreach (latency[i]) begin
      step_expected.push_back(1 + int'(latency_now) - int'(latency[i]));
      new_latency(latency[i]);
      latency_now = latency[i];
      env.generator.set_profile((i == 1) ? PROFILE_SATURATED : PROFILE_POISSON);
      env.crossings(50);
    end

    // A long period must come round once after the changes.
    while (env.stimulus.crossing < restart_aligned[0] + period + 12) env.crossings(1);

    restart_sender.push_back(env.stimulus.crossing + 2);
    restart_aligned.push_back(env.stimulus.crossing + 2 + latency_now + 2);
    step_expected.push_back(StepToZero);
    env.stimulus.send(4'h1);
    env.crossings(40);
    tests.modes.stop();
    env.crossings(40);

    // Count of every repeater packet by the specification's rule
    foreach (env.scoreboard.log_packet[i]) begin
      gdk_tb_packet seen = env.scoreboard.log_packet[i];
      int unsigned aligned_crossing = env.scoreboard.log_row[i] - 4;
      int unsigned origin = 0;
      int unsigned zero = 0;
      bit due;
      if (env.scoreboard.log_mode[i] != 2'd3) continue;
      foreach (restart_aligned[r]) if (restart_aligned[r] <= aligned_crossing) origin = restart_aligned[r];
      foreach (restart_sender[r]) if (restart_sender[r] <= seen.crossing) zero = restart_sender[r];
      due = (aligned_crossing - origin) % period == 0;
      env.check(origin != 0 && seen.count == (due ? 26 : 0), $sformatf(
                "crossing aligned in %0d, %0d after the count restarted: %s",
                aligned_crossing, aligned_crossing - origin, seen.describe()));
      if (due) begin
        sending[seen.module_index]++;
        if ((seen.crossing - zero) % period != 0) shifted++;
      end else begin
        idle[seen.module_index]++;
      end
    end
    $display("repeater k=%0d: sending %0d/%0d, count zero %0d/%0d, sending crossings moved %0d",
             period, sending[0], sending[2], idle[0], idle[2], shifted);
    env.check(sending[0] > 0 && sending[2] > 0, "no repeater packet was due to send");
    env.check(period == 1 || (idle[0] > 0 && idle[2] > 0), "every repeater packet was due to send");
    env.check(period == 1 || shifted > 0, "no sending crossing moved with D");

    // A raised D packs sender crossings again, a lowered one skips them.
    foreach (env.scoreboard.log_packet[i]) begin
      gdk_tb_packet seen = env.scoreboard.log_packet[i];
      int unsigned step;
      if (seen.module_index != 0) continue;
      step = (seen.xid - previous_xid) & 31;
      if (seen.crossing == restart_sender[$] && step_expected.size() > 0 &&
          step_expected[0] == StepToZero) begin
        void'(step_expected.pop_front());
        env.check(seen.xid == 0, $sformatf("crossing id %0d after the counter reset", seen.xid));
      end else if (started && step != 1) begin
        int expected = (step_expected.size() > 0) ? step_expected.pop_front() : 1;
        env.check(expected != StepToZero && step == (expected & 31), $sformatf(
                  "crossing id steps from %0d to %0d, the change of D gives a step of %0d",
                  previous_xid, seen.xid, expected));
      end
      previous_xid = seen.xid;
      started = 1'b1;
    end
    env.check(step_expected.size() == 0, $sformatf(
              "%0d changes of D or counter resets left no step in the crossing ids",
              step_expected.size()));
    check_log_complete();
  endtask

  // TWO COUNTER RESETS CLOSER THAN D + 2
  // Each spacing from 1 to D + 1 is sent under Poisson and under saturated traffic. Every reset is
  // followed on its own, so every crossing keeps the id of its sender crossing, the first sender
  // crossing after each reset has id 0, and no lane mismatches or loses lock.
  task counter_pair();
    gdk_tb_config settings = tests.standard();
    int unsigned latency;
    int unsigned first[$];
    int unsigned second[$];
    int unsigned resets[$];  // every counter reset since the start of traffic, in order
    int unsigned around_pairs = 0;
    int unsigned around_expected = 0;
    int unsigned zero_ids = 0;
    longint unsigned value;
    longint unsigned mismatch_start;
    longint unsigned loss_start[3];
    longint unsigned relock_start[3];
    int unsigned model_mismatches;
    int unsigned model_losses[3];

    settings.ref_latency = tests.plusarg("REFLAT", 4);
    settings.lock_bad = tests.plusarg("LOCKBAD", 4);
    latency = settings.ref_latency;
    spread_lanes(4);
    model_aligner(settings);
    tests.bring_up(settings);
    env.generator.mean = '{4.0, 4.0, 4.0};
    resets.push_back(env.stimulus.zero_crossing);

    read_counter(gdk_pkg::RegXidMismatch, mismatch_start);
    model_mismatches = env.stimulus.mismatches;
    for (int m = 0; m < 3; m++) begin
      read_counter(module_counter(m, gdk_pkg::ModCntLockLoss), loss_start[m]);
      read_counter(module_counter(m, gdk_pkg::ModCntRelock), relock_start[m]);
      model_losses[m] = env.stimulus.losses[m];
    end

    for (int spacing = 1; spacing <= latency + 1; spacing++) begin
      for (int round = 0; round < 2; round++) begin
        env.generator.set_profile(round ? PROFILE_SATURATED : PROFILE_POISSON);
        env.crossings(8);
        first.push_back(env.stimulus.crossing + 2);
        env.stimulus.send(4'h1);
        env.crossings(spacing);
        second.push_back(env.stimulus.crossing + 2);
        env.stimulus.send(4'h1);
        $display("counter resets act in crossings %0d and %0d", first[$], second[$]);
        resets.push_back(first[$]);
        resets.push_back(second[$]);
        env.crossings(32);
      end
    end
    env.generator.set_profile(PROFILE_QUIET);
    env.crossings(60);

    // Lane counters against the aligner model, which must find no mismatch and no loss
    read_counter(gdk_pkg::RegXidMismatch, value);
    model_mismatches = env.stimulus.mismatches - model_mismatches;
    env.check(model_mismatches == 0, $sformatf(
              "the aligner model has %0d lane mismatches around close counter resets",
              model_mismatches));
    env.check(value - mismatch_start == model_mismatches, $sformatf(
              "XidMismatch grew by %0d, expected %0d", value - mismatch_start, model_mismatches));
    for (int m = 0; m < 3; m++) begin
      model_losses[m] = env.stimulus.losses[m] - model_losses[m];
      env.check(model_losses[m] == 0, $sformatf(
                "the aligner model has %0d losses of lock in module %0d", model_losses[m], m));
      read_counter(module_counter(m, gdk_pkg::ModCntLockLoss), value);
      env.check(value - loss_start[m] == model_losses[m], $sformatf(
                "module %0d LockLoss grew by %0d, expected %0d", m, value - loss_start[m],
                model_losses[m]));
      read_counter(module_counter(m, gdk_pkg::ModCntRelock), value);
      env.check(value - relock_start[m] == model_losses[m], $sformatf(
                "module %0d Relock grew by %0d, expected %0d", m, value - relock_start[m],
                model_losses[m]));
    end
    $display("counter reset pairs: D=%0d LockBad=%0d, %0d lane mismatches, %0d/%0d/%0d lanes lost lock",
             latency, settings.lock_bad, model_mismatches, model_losses[0], model_losses[1],
             model_losses[2]);

    // Every packet carries the id of its sender crossing, counted from the last counter reset at
    // or before it, and no error flag. The scoreboard has compared its cells.
    foreach (env.scoreboard.log_packet[i]) begin
      gdk_tb_packet seen = env.scoreboard.log_packet[i];
      int unsigned aligned_crossing = env.scoreboard.log_row[i] - 4;
      int unsigned last_reset = resets[0];
      foreach (resets[r]) if (resets[r] <= seen.crossing) last_reset = resets[r];
      env.check(seen.xid == 5'(seen.crossing - last_reset) && !seen.error, $sformatf(
                "crossing aligned in %0d, sender crossing %0d after the counter reset in %0d: %s",
                aligned_crossing, seen.crossing, last_reset, seen.describe()));
      foreach (first[p]) begin
        if (aligned_crossing >= first[p] + 2 && aligned_crossing <= second[p] + latency + 2)
          around_pairs++;
      end
      for (int r = 1; r < resets.size(); r++) if (seen.crossing == resets[r]) zero_ids++;
    end
    foreach (first[p]) around_expected += 3 * (second[p] + latency + 1 - first[p]);
    $display("counter reset pairs: %0d packets aligned around the pairs, %0d with id 0",
             around_pairs, zero_ids);
    env.check(around_pairs == around_expected, $sformatf(
              "%0d packets aligned around the pairs of counter resets, expected %0d", around_pairs,
              around_expected));
    env.check(zero_ids == 3 * (resets.size() - 1), $sformatf(
              "%0d packets of the first sender crossings after the counter resets, expected %0d",
              zero_ids, 3 * (resets.size() - 1)));
    check_log_complete();
  endtask

  // LANE RELOCK IN A BURST
  // Lane 5 repeats a word in the middle of a burst, so its words arrive one crossing late. It
  // mismatches until it loses lock after LockBad crossings, and it relocks with its new latency.
  // Every packet is compared, those of the relock included.
  task relock_exact();
    gdk_tb_config settings = tests.standard();
    longint unsigned loss_start;
    longint unsigned relock_start;
    longint unsigned value;
    int unsigned losses;
    settings.lock_bad = 2;
    model_aligner(settings);
    tests.bring_up(settings);
    read_counter(module_counter(0, gdk_pkg::ModCntLockLoss), loss_start);
    read_counter(module_counter(0, gdk_pkg::ModCntRelock), relock_start);
    losses = env.stimulus.losses[0];

    env.generator.burst_length = 60;
    env.generator.burst_gap = 40;
    tests.traffic(PROFILE_BURST, 120);
    while (env.stimulus.crossing % 100 < 20) env.crossings(1);
    env.stimulus.repeat_word(5);
    env.crossings(100);
    tests.traffic(PROFILE_QUIET, 20);

    losses = env.stimulus.losses[0] - losses;
    env.check(losses == 1, $sformatf("the model has %0d losses of lock for one repeated word", losses));
    read_counter(module_counter(0, gdk_pkg::ModCntLockLoss), value);
    env.check(value - loss_start == losses, $sformatf("LockLoss grew by %0d, expected %0d",
                                                      value - loss_start, losses));
    read_counter(module_counter(0, gdk_pkg::ModCntRelock), value);
    env.check(value - relock_start == losses, $sformatf("Relock grew by %0d, expected %0d",
                                                        value - relock_start, losses));
    check_log_complete();
  endtask

  // LaneLock against the lanes the aligner model has locked in range
  task check_lane_lock(string when);
    longint unsigned value;
    bit [35:0] expected = '0;
    string lanes = "";
    foreach (env.stimulus.lane[i]) begin
      expected[i] = env.stimulus.lane_locked[i] && env.stimulus.lane_delay[i] <= 7;
      lanes = {lanes, $sformatf(" %0d:%0s%0d/%0d", i, env.stimulus.lane_locked[i] ? "" : "-",
                                env.stimulus.lane_latency[i], env.stimulus.lane_delay[i])};
    end
    env.registers.read(gdk_pkg::RegLaneLock, 5, value);
    env.check(36'(value) == expected, $sformatf(
              "LaneLock %09h %s, the aligner model has %09h, lane:latency/delay%s", 36'(value),
              when, expected, lanes));
  endtask

  // LINK RESET WHILE THE COUNTER COUNTS UP
  // D moves between +LOW and +HIGH by link resets that act in the first, a middle and the last
  // crossing of the count-up after a counter reset. The aligned crossings are compared against
  // both models, and the crossing ids are checked once more by the rule for this case.
  task count_link();
    gdk_tb_config settings = tests.standard();
    int unsigned low = tests.plusarg("LOW", 3);
    int unsigned high = tests.plusarg("HIGH", 7);
    int unsigned widest = tests.plusarg("WIDEST", 4);
    int unsigned latency_now;
    int unsigned counter_at[$];  // crossing of each counter reset in a case
    int unsigned link_at[$];
    int unsigned old_latency[$];
    int unsigned new_latency_of[$];
    bit [4:0] xid_at[int unsigned];  // module 0 by aligned crossing
    int unsigned sender_at[int unsigned];
    longint unsigned value;
    longint unsigned mismatch_start;
    longint unsigned loss_start[3];
    int unsigned model_mismatches;
    int unsigned model_losses[3];

    settings.ref_latency = low;
    settings.lock_good = tests.plusarg("LOCKGOOD", 4);
    settings.lock_bad = tests.plusarg("LOCKBAD", 4);
    foreach (env.stimulus.lane[i]) begin
      env.stimulus.lane[i].latency = low + 1 - widest + i % widest;
      env.stimulus.lane[i].phase = (i / widest) % 2;
    end
    model_aligner(settings);
    tests.bring_up(settings);
    latency_now = low;

    read_counter(gdk_pkg::RegXidMismatch, mismatch_start);
    model_mismatches = env.stimulus.mismatches;
    for (int m = 0; m < 3; m++) begin
      read_counter(module_counter(m, gdk_pkg::ModCntLockLoss), loss_start[m]);
      model_losses[m] = env.stimulus.losses[m];
    end

    if ($test$plusargs("BURST")) begin
      env.generator.burst_length = 30;
      env.generator.burst_gap = 20;
      env.generator.set_profile(PROFILE_BURST);
    end else begin
      env.generator.mean = '{5.0, 3.0, 8.0};
      env.generator.set_profile(PROFILE_POISSON);
    end
    env.crossings(20);

    // Raise, then lower, at each place in the count-up
    for (int place = 0; place < 3; place++) begin
      for (int raise = 1; raise >= 0; raise--) begin
        int unsigned next = raise ? high : low;
        int unsigned offset = (place == 0) ? 1 : (place == 1) ? (latency_now + 1) / 2 : latency_now;
        env.registers.write(gdk_pkg::RegRefLatency, next, 1);
        env.chip.ref_latency = next;
        env.crossings(2);
        counter_at.push_back(env.stimulus.crossing + 2);
        link_at.push_back(env.stimulus.crossing + 2 + offset);
        old_latency.push_back(latency_now);
        new_latency_of.push_back(next);
        env.stimulus.send(4'h1);
        env.stimulus.send(4'h3, 1 + offset);
        $display("counter reset in crossing %0d, link reset in %0d changes D from %0d to %0d",
                 counter_at[$], link_at[$], latency_now, next);
        latency_now = next;
        env.crossings(60);
        check_lane_lock($sformatf("in crossing %0d after the link reset in %0d",
                                  env.stimulus.crossing, link_at[$]));
      end
    end
    env.generator.set_profile(PROFILE_QUIET);
    env.crossings(60);

    // Lane counters against the aligner model
    read_counter(gdk_pkg::RegXidMismatch, value);
    model_mismatches = env.stimulus.mismatches - model_mismatches;
    env.check(value - mismatch_start == model_mismatches, $sformatf(
              "XidMismatch grew by %0d, expected %0d", value - mismatch_start, model_mismatches));
    for (int m = 0; m < 3; m++) begin
      model_losses[m] = env.stimulus.losses[m] - model_losses[m];
      read_counter(module_counter(m, gdk_pkg::ModCntLockLoss), value);
      env.check(value - loss_start[m] == model_losses[m], $sformatf(
                "module %0d LockLoss grew by %0d, expected %0d", m, value - loss_start[m],
                model_losses[m]));
    end
    $display("count-up link resets: D %0d and %0d, LockGood=%0d LockBad=%0d, %0d lane mismatches, %0d/%0d/%0d lanes lost lock",
             low, high, settings.lock_good, settings.lock_bad, model_mismatches, model_losses[0],
             model_losses[1], model_losses[2]);

    foreach (env.scoreboard.log_packet[i]) begin
      gdk_tb_packet seen = env.scoreboard.log_packet[i];
      if (seen.module_index != 0) continue;
      xid_at[env.scoreboard.log_row[i] - 4] = seen.xid;
      sender_at[env.scoreboard.log_row[i] - 4] = seen.crossing;
    end

    // Each case by the rule for a link reset in the count-up. The old D holds up to the crossing
    // aligned in z + 1. The counter counts up from y + 2 to the restart in y + D_new + 2 if that is
    // z + 2 or later, and the ids are those of the sender crossings from there, or from z + 2.
    foreach (counter_at[c]) begin
      int unsigned y = counter_at[c];
      int unsigned z = link_at[c];
      int unsigned restart = y + new_latency_of[c] + 2;
      bit restarts = restart >= z + 2;
      int unsigned exact = restarts ? restart : z + 2;
      int unsigned checked = 0;
      for (int unsigned a = y + 1; a < exact + 20; a++) begin
        int unsigned latency = (a <= z + 1) ? old_latency[c] : new_latency_of[c];
        if (!xid_at.exists(a) || !xid_at.exists(a - 1)) begin
          env.check(1'b0, $sformatf("case %0d: no packet of module 0 aligned in %0d", c, a));
          continue;
        end
        checked++;
        env.check(sender_at[a] == a - latency - 2, $sformatf(
                  "case %0d: crossing aligned in %0d carries sender crossing %0d, D of %0d gives %0d",
                  c, a, sender_at[a], latency, a - latency - 2));
        if (a >= y + 2 && a < exact) begin
          env.check(xid_at[a] == xid_at[a-1] + 5'd1, $sformatf(
                    "case %0d: crossing id %0d aligned in %0d after %0d, expected a count-up",
                    c, xid_at[a], a, xid_at[a-1]));
        end else if (a >= exact) begin
          env.check(xid_at[a] == 5'(sender_at[a] - y), $sformatf(
                    "case %0d: crossing id %0d aligned in %0d, sender crossing %0d after the counter reset in %0d",
                    c, xid_at[a], a, sender_at[a], y));
        end
      end
      $display("case %0d: counter reset %0d, link reset %0d, D %0d to %0d, %s in %0d, %0d crossings checked",
               c, y, z, old_latency[c], new_latency_of[c], restarts ? "restart" : "sender ids",
               exact, checked);
      if (restarts) env.check(xid_at.exists(restart) && xid_at[restart] == 0, $sformatf(
                              "case %0d: no crossing id 0 aligned in %0d", c, restart));
    end
    check_log_complete();
  endtask

  task run(string name);
    case (name)
      "repeater_link": repeater_link();
      "counter_pair": counter_pair();
      "relock_exact": relock_exact();
      "count_link": count_link();
      default: $fatal(1, "unknown release test %s", name);
    endcase
  endtask

endclass

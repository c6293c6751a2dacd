class gdk_tb_ecc_tests;

  localparam int unsigned CountLow = 10;  // entry bits of the count field
  localparam int unsigned CountHigh = 15;

  gdk_tb_tests tests;
  gdk_tb_env env;
  gdk_tb_scoreboard board;
  longint unsigned commit_delay;  // call of a four-byte write to its commit cycle
  longint unsigned lanes_delay;  // the same for a one-byte write
  bit calibrated;

  function new(gdk_tb_tests tests);
    this.tests = tests;
    this.env = tests.env;
  endfunction

  // SETUP
  function gdk_tb_config lane_settings();
    gdk_tb_config settings = tests.standard(tests.plusarg("LANES", 12));
    settings.enable = 3'(tests.plusarg("ENABLE", 7));
    if (settings.config_error()) begin
      env.overflow_allowed = 1'b1;
      env.scoreboard.drops_allowed = 1'b1;
    end
    return settings;
  endfunction

  task bring_up(gdk_tb_config settings);
    board = env.scoreboard;
    env.chip_reset();
    board = env.scoreboard;
    board.eager = 1'b1;
    env.configure(settings);
    env.start_traffic();
  endtask

  function gdk_tb_profile_e profile_arg();
    return tests.plusarg("SATURATED", 0) ? PROFILE_SATURATED : PROFILE_POISSON;
  endfunction

  // INJECTION
  task arm(bit [31:0] value);
    env.registers.write(gdk_pkg::RegEccInject, value, 4);
  endtask

  // The injection must act within the given crossings, as the model predicts it.
  task wait_injection(int unsigned acted, int unsigned limit);
    int unsigned waited = 0;
    while (board.injections == acted && waited < limit) begin
      env.crossings(1);
      waited++;
    end
    env.check(board.injections > acted, $sformatf(
              "the model has no write group for the injection after %0d crossings", limit));
  endtask

  // EccInject read back against the register the model holds
  task check_inject_register(string what);
    longint unsigned first = env.stimulus.cycle;
    longint unsigned last;
    longint unsigned value;
    bit [31:0] expected;
    bit known;
    env.registers.read(gdk_pkg::RegEccInject, 4, value);
    last = env.stimulus.cycle;
    env.cycles(8);
    known = board.inject_at(first, last, expected);
    env.check(known && value == expected, $sformatf(
              "%s: EccInject reads %08h, model %08h%s", what, value, expected,
              known ? "" : " (changing during the read)"));
    if (value[24]) gdk_tb_cover::hit("inject_armed_read_back");
  endtask

  // Counters and Status bit 5 against the model, read where no popped word is near
  task check_ecc_counters();
    longint unsigned first;
    longint unsigned last;
    longint unsigned corrected;
    longint unsigned uncorrectable;
    longint unsigned status;
    int unsigned expected_corrected;
    int unsigned expected_uncorrectable;
    bit expected_status;
    bit known;
    board = env.scoreboard;
    board.catch_up();
    first = env.stimulus.cycle;
    env.registers.read(gdk_pkg::RegEccCorrected, 2, corrected);
    env.registers.read(gdk_pkg::RegEccUncorrectable, 2, uncorrectable);
    env.registers.read(gdk_pkg::RegStatus, 1, status);
    last = env.stimulus.cycle;
    for (int i = 0; i < 40 && !board.rows_accounted(last + 16); i++) begin
      env.crossings(1);
      board.catch_up();
    end
    known = board.counter_at(1'b0, first, last, expected_corrected);
    env.check(known && corrected == 16'(expected_corrected), $sformatf(
              "EccCorrected reads %0d, model %0d%s", corrected, expected_corrected,
              known ? "" : " (a word pops during the read)"));
    known = board.counter_at(1'b1, first, last, expected_uncorrectable);
    env.check(known && uncorrectable == 16'(expected_uncorrectable), $sformatf(
              "EccUncorrectable reads %0d, model %0d%s", uncorrectable, expected_uncorrectable,
              known ? "" : " (a word pops during the read)"));
    known = board.status_bit_at(first, last, expected_status);
    env.check(known && status[5] == expected_status, $sformatf(
              "Status bit 5 reads %0b, model %0b%s", status[5], expected_status,
              known ? "" : " (an uncorrectable word pops during the read)"));
    if (corrected != 0) gdk_tb_cover::hit("ecc_corrected_counter_nonzero");
    if (uncorrectable != 0) gdk_tb_cover::hit("ecc_uncorrectable_counter_nonzero");
    if (status[5]) gdk_tb_cover::hit("status_uncorrectable_set");
    $display("ECC counters: corrected %0d uncorrectable %0d status %02h, %0d injections, %0d lost packets",
             corrected, uncorrectable, status, board.injections, board.lost_packets);
    $display("ECC status rows: %0d checked, uncorrectable flag left open in %0d",
             board.status_rows_checked, board.status_bits_unknown);
  endtask

  // The model takes the clear from its commit cycle, and the read after it must follow.
  task clear_status_bit();
    longint unsigned before_clear;
    longint unsigned after_clear;
    env.registers.read(gdk_pkg::RegStatus, 1, before_clear);
    env.registers.write(gdk_pkg::RegStatus, 8'h20, 1);
    env.crossings(20);
    check_ecc_counters();
    env.registers.read(gdk_pkg::RegStatus, 1, after_clear);
    if (before_clear[5] && !after_clear[5]) gdk_tb_cover::hit("status_uncorrectable_cleared");
  endtask

  // The commit cycle of a four-byte write of EccInject, measured once with the injection off
  task calibrate();
    longint unsigned start;
    if (calibrated) return;
    env.cycles(1);
    start = env.stimulus.cycle;
    arm(32'd0);
    env.cycles(4);
    env.check(env.stimulus.last_commit != null, "no commit cycle seen for EccInject");
    if (env.stimulus.last_commit != null) commit_delay = env.stimulus.last_commit.cycle - start;
    calibrated = 1'b1;
  endtask

  // The staged lane count written again as it stands
  task calibrate_lanes();
    longint unsigned start;
    env.cycles(1);
    start = env.stimulus.cycle;
    env.registers.write(gdk_pkg::RegOutLanes, env.chip.out_lanes, 1);
    env.cycles(4);
    env.check(env.stimulus.last_commit != null, "no commit cycle seen for OutLanes");
    if (env.stimulus.last_commit != null) lanes_delay = env.stimulus.last_commit.cycle - start;
  endtask

  task timed_write_lanes(int unsigned lanes, longint unsigned commit_cycle);
    env.check(env.stimulus.cycle + 1 + lanes_delay <= commit_cycle, $sformatf(
              "commit cycle %0d is too close for a write", commit_cycle));
    env.cycles(1);
    while (env.stimulus.cycle + lanes_delay < commit_cycle) env.cycles(1);
    env.status_checked = 1'b0;
    env.registers.write(gdk_pkg::RegOutLanes, lanes, 1);
    env.cycles(4);
    env.status_checked = 1'b1;
    $display("OutLanes write aimed at cycle %0d committed in cycle %0d", commit_cycle,
             env.stimulus.last_commit.cycle);
  endtask

  // Write EccInject so that its commit falls in the given cycle
  task timed_arm(bit [31:0] value, longint unsigned commit_cycle);
    env.check(env.stimulus.cycle + 1 + commit_delay <= commit_cycle, $sformatf(
              "commit cycle %0d is too close for a write", commit_cycle));
    env.cycles(1);
    while (env.stimulus.cycle + commit_delay < commit_cycle) env.cycles(1);
    arm(value);
    env.cycles(4);
    $display("EccInject write aimed at cycle %0d committed in cycle %0d", commit_cycle,
             env.stimulus.last_commit.cycle);
  endtask

  // One entry bit of every field, the tag and start copies one by one
  function int unsigned field_bit(int unsigned kind);
    case (kind)
      0: return $urandom_range(31, 0);
      1: return $urandom_range(38, 32);
      default: return 37 + kind;  // 39 to 47
    endcase
  endfunction

  // At one lane the buffer stays full, and nearly every packet written is a truncated one.
  function int unsigned index_limit();
    if (env.chip.out_lanes == 1) return 0;
    return (profile_arg() == PROFILE_SATURATED) ? 20 : 1;
  endfunction

  // Two code bits of a first word that keep its length: fields, sum code, crossing id, check bits
  function void length_safe_pair(output int unsigned first, output int unsigned second);
    int unsigned safe[$];
    for (int b = 0; b < 39; b++) if (!(b inside {[10:15], 24, 26})) safe.push_back(b);
    first = safe[$urandom_range(safe.size() - 1, 0)];
    second = first;
    while (second == first) second = safe[$urandom_range(safe.size() - 1, 0)];
  endfunction

  // TESTS
  // A single flipped bit in each field is corrected or outvoted and counted once.
  task ecc_single();
    bring_up(lane_settings());
    tests.traffic(profile_arg(), 60);
    for (int kind = 0; kind < 11; kind++) begin
      int unsigned acted = board.injections;
      arm(gdk_tb_ecc::inject_value($urandom_range(index_limit(), 0), field_bit(kind)));
      wait_injection(acted, 400);
      env.crossings(20);
      check_inject_register("after the injection");
    end
    tests.traffic(profile_arg(), 100);
    check_ecc_counters();
    env.check(board.corrected_pops.size() == 11 && board.uncorrectable_pops.size() == 0, $sformatf(
              "the model pops %0d corrected and %0d uncorrectable words for 11 single flips",
              board.corrected_pops.size(), board.uncorrectable_pops.size()));
  endtask

  // Two count bits of a header under saturated traffic, the receiver re-frames at a status row.
  // Bits 0 to 3 of a full count of 48 give 22 to 25 words, so the receiver often still sits in
  // the packet at the next status row. The arming cycle moves, so both groups of a crossing are hit.
  task ecc_header();
    int unsigned corrupted = 0;
    bring_up(lane_settings());
    tests.traffic(PROFILE_SATURATED, 80);
    for (int round = 0; round < 40 && (corrupted < 3 || board.resyncs == 0); round++) begin
      int unsigned acted = board.injections;
      int unsigned first = $urandom_range(CountLow + 3, CountLow);
      int unsigned second = $urandom_range(CountLow + 3, CountLow);
      gdk_tb_slot slot;
      while (second == first) second = $urandom_range(CountLow + 3, CountLow);
      env.cycles($urandom_range(3, 0));
      arm(gdk_tb_ecc::inject_value((round % 3 == 2) ? 1 : 0, first, second, 1'b1));
      wait_injection(acted, 200);
      if (board.injected_slots.size() == 0) continue;
      slot = board.injected_slots[$];
      if (board.corrupts_framing(slot)) corrupted++;
      env.crossings(40);
      env.check(board.misframed == null, "the receiver has not regained the framing 40 crossings on");
    end
    env.check(corrupted > 0 && board.lost_packets > 0, $sformatf(
              "no injection corrupted a count, %0d packets lost", board.lost_packets));
    aimed_header();
    env.check(board.resyncs > 0, "no re-framing at a status row");
    tests.traffic(PROFILE_SATURATED, 100);
    check_ecc_counters();
    clear_status_bit();
  endtask

  // A count hit at random ends in a status row about once in eight, so the rounds above re-frame
  // only by chance. Here one full crossing goes into the drained buffer, and module 1 of it gets
  // two count bits flipped. Its 21 words then end in the status row that starts module 2, and the
  // longer count keeps the receiver past that start. Index 21 acts only on a group of 42 words,
  // which no quiet crossing writes. Each further attempt moves the crossing by one row.
  task aimed_header();
    int unsigned resyncs = board.resyncs;
    int unsigned row_offset = env.chip.ref_latency + 6;
    if (board.injected_slots.size() > 0) begin
      row_offset = board.injected_slots[$].row - board.injected_slots[$].number;
    end
    for (int attempt = 0; attempt < 8 && board.resyncs == resyncs; attempt++) begin
      int unsigned acted = board.injections;
      int unsigned first = $urandom_range(CountLow + 3, CountLow);
      int unsigned second = $urandom_range(CountLow + 3, CountLow);
      int unsigned number;
      gdk_tb_slot slot;
      while (second == first) second = $urandom_range(CountLow + 3, CountLow);
      tests.traffic(PROFILE_QUIET, 60);
      arm(gdk_tb_ecc::inject_value(21, first, second, 1'b1));

      number = env.stimulus.crossing + 8;
      while ((number + row_offset) % 8 != (5 + attempt) % 8) number++;
      env.generator.saturate_at[number] = 3'b111;
      wait_injection(acted, 200);
      if (board.injected_slots.size() == 0) continue;
      slot = board.injected_slots[$];
      env.check(slot.number == number && slot.module_index == 1 && board.corrupts_framing(slot),
                $sformatf("aimed injection hit module %0d of crossing %0d, aimed at module 1 of %0d",
                          slot.module_index, slot.number, number));
      env.crossings(40);
      env.check(board.misframed == null, "the receiver has not regained the framing 40 crossings on");
      $display("aimed count in crossing %0d, row %0d: %0d re-framings", number, slot.row,
               board.resyncs - resyncs);
    end
    env.check(board.resyncs > resyncs, "no re-framing after a count aimed at a status row");
  endtask

  // Two flipped bits in a field word and in the last word of a 21-word packet leave as stored.
  task ecc_field();
    bring_up(lane_settings());
    env.generator.mean = '{3.0, 3.0, 3.0};
    tests.traffic(PROFILE_POISSON, 60);
    for (int round = 0; round < 9; round++) begin
      int unsigned acted = board.injections;
      int unsigned index = (round % 3 == 0) ? 5 : (round % 3 == 1) ? 20 : 41;
      arm(gdk_tb_ecc::inject_value(index, $urandom_range(38, 0), $urandom_range(38, 0), 1'b1));
      for (int k = 2; k < 5; k++) env.generator.saturate_at[env.stimulus.crossing+k] = 3'b011;
      wait_injection(acted, 200);
      env.crossings(30);
    end
    env.check(board.last_word_hits > 0, "no injection hit the last word of a 21-word packet");
    env.check(board.uncorrectable_pops.size() > 0, "no double error reached the output");
    tests.traffic(PROFILE_POISSON, 60);
    check_ecc_counters();
  endtask

  // Armed before the strobes start, and armed while no module is enabled
  task ecc_armed_idle();
    gdk_tb_config settings = tests.standard();
    gdk_tb_config staged;
    int unsigned acted;
    int unsigned first;
    int unsigned second;
    tests.counters_exact = 1'b0;
    board = env.scoreboard;
    env.chip_reset();
    board = env.scoreboard;
    board.eager = 1'b1;
    env.configure(settings);
    arm(gdk_tb_ecc::inject_value(0, $urandom_range(31, 0)));
    env.cycles(100);
    check_inject_register("armed before the first strobe");
    env.start_traffic();
    env.check(board.injections == 1, $sformatf(
              "%0d injections acted on the first groups after the start", board.injections));
    if (board.injections == 1) gdk_tb_cover::hit("inject_armed_without_traffic");
    check_inject_register("after the first group");
    tests.traffic(PROFILE_POISSON, 60);

    staged = env.chip.copy();
    staged.enable = 3'b000;
    env.stage(staged);
    env.apply_staged();
    env.crossings(60);
    acted = board.injections;
    length_safe_pair(first, second);
    arm(gdk_tb_ecc::inject_value(0, first, second, 1'b1));
    env.crossings(60);
    check_inject_register("armed with every module disabled");
    env.check(board.injections == acted, "the model acts with no module enabled");
    staged.enable = 3'b111;
    env.stage(staged);
    env.apply_staged();
    wait_injection(acted, 100);
    env.crossings(20);
    check_inject_register("after the modules came back");
    tests.traffic(PROFILE_POISSON, 100);
    check_ecc_counters();
  endtask

  // A hit group discarded by a buffer reset, an injection armed during the flush, and one armed
  // before a group that the discard drops as it arrives
  task ecc_reset_armed();
    int unsigned acted;
    int unsigned reset_row;
    int unsigned switch_row;
    int unsigned first;
    int unsigned second;
    tests.counters_exact = 1'b0;
    bring_up(lane_settings());
    calibrate();
    tests.traffic(PROFILE_SATURATED, 80);

    // The double error sits in a packet that the reset discards.
    acted = board.injections;
    arm(gdk_tb_ecc::inject_value(0, 3, 17, 1'b1));
    wait_injection(acted, 50);
    env.apply_staged();
    env.crossings(60);
    board.catch_up();
    env.check(board.injected_slots.size() > 0 && board.injected_slots[$].discarded,
              "the reset did not discard the packet the injection hit");
    check_ecc_counters();

    // The write of EccInject commits while the flushed crossings would write.
    acted = board.injections;
    reset_row = env.stimulus.crossing + commit_delay / 2 + 20;
    while (reset_row % 8 != 1) reset_row++;
    env.stimulus.send(4'h4, reset_row - env.stimulus.crossing);
    length_safe_pair(first, second);
    timed_arm(gdk_tb_ecc::inject_value(0, first, second, 1'b1),
              env.stimulus.cycle_of(reset_row + 2) + 1);
    wait_injection(acted, 100);
    switch_row = env.scoreboard.last_switch;
    if (board.act_rows.size() > 0 && board.act_rows[$] == switch_row + 3 && switch_row > reset_row) begin
      gdk_tb_cover::hit("inject_armed_during_flush");
    end else begin
      env.check(1'b0, $sformatf(
                "injection armed in the flush of reset row %0d acted on row %0d, switch row %0d",
                reset_row, (board.act_rows.size() > 0) ? board.act_rows[$] : 0, switch_row));
    end
    env.crossings(20);
    check_inject_register("after the switch");
    tests.traffic(PROFILE_POISSON, 100);
    check_ecc_counters();

    if (env.chip.enable[2] && env.chip.out_lanes == 12 && !env.chip.config_error()) dropped_group();
  endtask

  // Module 2 writes its group of row B + 1 in the out_strobe cycle of row B. With no packet left
  // to finish, the discard starts in that cycle, so the group is not written, keeps the write
  // address and takes no injection. Quiet packets have no word 5, so the injection waits for the
  // long packet aimed at after the switch. Double flips forced after it then show a wrong address
  // as an uncorrectable word in another packet.
  task dropped_group();
    int unsigned latency = env.chip.ref_latency;
    int unsigned acted;
    int unsigned reset_row;
    int unsigned target_row;
    int unsigned flipped = 0;
    gdk_tb_slot dropped = null;
    tests.traffic(PROFILE_QUIET, 40);
    acted = board.injections;
    arm(gdk_tb_ecc::inject_value(5, $urandom_range(31, 0), $urandom_range(38, 32), 1'b1));

    // Reset row B, switch row B + 7, target S + 11
    reset_row = env.stimulus.crossing + 24;
    while (reset_row % 8 != 1) reset_row++;
    target_row = reset_row + 18;
    env.generator.saturate_at[reset_row + 1 - 6 - latency] = 3'b100;
    env.generator.saturate_at[target_row - 6 - latency] = 3'b100;
    env.stimulus.send(4'h4, reset_row - env.stimulus.crossing);
    while (env.stimulus.crossing <= reset_row) env.crossings(1);
    foreach (board.model.groups[i]) begin
      if (board.model.groups[i].row == reset_row + 1 && board.model.groups[i].delay == 10)
        dropped = board.model.groups[i].slot[0];
    end
    wait_injection(acted, 60);
    env.check(dropped != null && dropped.length == 21 && dropped.discarded && !dropped.written,
              $sformatf("the model did not drop the group of module 2 in row %0d as it arrived",
                        reset_row + 1));
    env.check(env.scoreboard.last_switch == reset_row + 7, $sformatf(
              "switch row %0d after reset row %0d with nothing to finish",
              env.scoreboard.last_switch, reset_row));
    env.check(board.act_rows.size() > 0 && board.act_rows[$] == target_row, $sformatf(
              "the injection armed before the dropped group acted on row %0d, not row %0d",
              (board.act_rows.size() > 0) ? board.act_rows[$] : 0, target_row));

    // Two code bits of one word, at the address the model keeps
    tests.traffic(PROFILE_SATURATED, 40);
    for (int round = 0; round < 20 && flipped < 2; round++) begin
      int unsigned w;
      gdk_tb_slot slot = board.flip_target(8, w);
      if (slot != null) begin
        int unsigned first;
        int unsigned second;
        length_safe_pair(first, second);
        // The upset request must fall for a cycle, or the second flip shows no edge
        env.flip_entry(slot, w, first);
        env.cycles(1);
        env.flip_entry(slot, w, second);
        flipped++;
      end
      env.crossings(7);
    end
    env.check(flipped == 2, $sformatf("only %0d buffered words could be flipped", flipped));
    tests.traffic(PROFILE_POISSON, 60);
    check_ecc_counters();
  endtask

  // Module 0 disabled, so the packet of module 1 starts the group at 0
  task ecc_disabled();
    gdk_tb_config settings = tests.standard(12);
    settings.enable = 3'b110;
    bring_up(settings);
    tests.traffic(PROFILE_POISSON, 60);
    for (int round = 0; round < 6; round++) begin
      int unsigned acted = board.injections;
      env.cycles($urandom_range(3, 0));
      if (round >= 4) begin
        int unsigned first;
        int unsigned second;
        length_safe_pair(first, second);
        arm(gdk_tb_ecc::inject_value(round % 2, first, second, 1'b1));
      end else begin
        arm(gdk_tb_ecc::inject_value(round % 2, field_bit(round)));
      end
      wait_injection(acted, 200);
      env.check(board.injected_slots[$].module_index != 0, "module 0 disabled, yet the group holds it");
      env.crossings(20);
      check_inject_register("with module 0 disabled");
    end
    tests.traffic(PROFILE_SATURATED, 60);
    check_ecc_counters();
  endtask

  // A write of byte 3 committed in the cycle the injection acts wins.
  task ecc_same_cycle();
    bring_up(tests.standard(12));
    calibrate();
    tests.traffic(PROFILE_QUIET, 40);
    for (int attempt = 0; attempt < 3 && board.same_cycle_writes == 0; attempt++) begin
      int unsigned acted = board.injections;
      int unsigned number;
      longint unsigned group_cycle;
      arm(gdk_tb_ecc::inject_value(41, $urandom_range(31, 0)));
      number = env.stimulus.crossing + commit_delay / 2 + 60;
      env.generator.saturate_at[number] = 3'b011;
      group_cycle = env.stimulus.cycle_of(number + env.chip.ref_latency + 2) + 9;
      timed_arm(gdk_tb_ecc::inject_value(0, $urandom_range(38, 32)), group_cycle);
      wait_injection(acted, 100);
      env.crossings(20);
      check_inject_register("after the write in the cycle of the clear");
    end
    env.check(board.same_cycle_writes > 0, "no write committed in the cycle of an injection");
    tests.traffic(PROFILE_POISSON, 60);
    check_ecc_counters();
  endtask

  // Buffer reset while the finishing packet has a corrupted count. The injection waits while no
  // module is enabled and hits the first packet after a switch, which finds the buffer empty and
  // is written in full. At one lane a write of OutLanes committed after that switch brings twelve
  // lanes at the next, as a status row needs a data lane for its start lane.
  task ecc_reset_count();
    gdk_tb_config settings = tests.standard(12);
    gdk_tb_config staged;
    int unsigned lanes = tests.plusarg("LANES", 12);
    int unsigned first_reset;
    int unsigned first_switch;
    int unsigned number;
    int unsigned second_reset;
    int unsigned acted;
    tests.counters_exact = 1'b0;
    settings.enable = 3'b000;
    bring_up(settings);
    calibrate();
    calibrate_lanes();
    staged = env.chip.copy();
    staged.enable = 3'b001;
    staged.out_lanes = lanes;
    if (staged.config_error()) begin
      env.overflow_allowed = 1'b1;
      board.drops_allowed = 1'b1;
    end
    env.stage(staged);
    acted = board.injections;
    arm(gdk_tb_ecc::inject_value(0, CountHigh, CountLow + 1, 1'b1));

    // The first switch has no packet to finish, so it is the status row after the reset row.
    first_reset = env.stimulus.crossing + lanes_delay / 2 + 40;
    while (first_reset % 8 != 1) first_reset++;
    first_switch = first_reset + 7;
    number = first_switch + 3 - 6 - env.chip.ref_latency;
    // At one lane the 21 words end in row first_switch + 26, and the OutLanes write ends late.
    second_reset = first_switch + 3 + ((lanes == 1) ? 20 : 1);
    env.generator.saturate_at[number] = 3'b001;
    env.stimulus.send(4'h4, first_reset - env.stimulus.crossing);
    if (lanes != 12) begin
      timed_write_lanes(12, env.stimulus.cycle_of(first_switch + 2));
      env.chip.out_lanes = 12;
    end
    while (env.stimulus.crossing + 1 < second_reset) env.crossings(1);
    env.check(env.stimulus.crossing < second_reset, $sformatf(
              "crossing %0d is past the reset row %0d", env.stimulus.crossing, second_reset));
    env.stimulus.send(4'h4, second_reset - env.stimulus.crossing);
    $display("second buffer reset for row %0d sent from crossing %0d", second_reset,
             env.stimulus.crossing);
    env.crossings(2);
    env.check(board.injections == acted + 1 && board.act_rows[$] == first_switch + 3,
              $sformatf("the injection did not hit the first packet after the switch in row %0d",
                        first_switch));
    if (board.injected_slots.size() > 0) begin
      gdk_tb_slot slot = board.injected_slots[$];
      env.check(slot.length == 21 && board.corrupts_framing(slot), $sformatf(
                "the injection hit a packet of %0d words whose count %s the framing", slot.length,
                board.corrupts_framing(slot) ? "breaks" : "keeps"));
      gdk_tb_cover::hit("buffer_reset_corrupted_count");
    end
    env.crossings(120);
    env.check(env.scoreboard.last_switch > second_reset, "no switch row after the second reset");
    env.check(board.misframed == null, "the receiver has not regained the framing");
    env.check(env.collector.lanes == 12, $sformatf("%0d lanes after the second switch",
                                                   env.collector.lanes));
    tests.traffic(PROFILE_POISSON, 100);
    check_ecc_counters();
  endtask

  // Forced flips of buffered words that have not left
  task ecc_flip();
    int unsigned flipped = 0;
    bring_up(lane_settings());
    tests.traffic(PROFILE_SATURATED, 80);
    for (int round = 0; round < 40 && flipped < 22; round++) begin
      int unsigned w;
      gdk_tb_slot slot = board.flip_target(8, w);
      if (slot != null) begin
        env.flip_entry(slot, w, field_bit(flipped % 11));
        flipped++;
      end
      env.crossings(7);
    end
    env.check(flipped >= 11, $sformatf("only %0d buffered words could be flipped", flipped));
    tests.traffic(PROFILE_SATURATED, 60);
    tests.traffic(PROFILE_POISSON, 60);
    check_ecc_counters();
  endtask

  // Counters at one lane, where a word waits at the head of the read window for many rows
  task ecc_counters();
    bring_up(lane_settings());
    env.generator.mean = '{6.0, 6.0, 6.0};
    tests.traffic(PROFILE_POISSON, 60);
    for (int round = 0; round < 12; round++) begin
      int unsigned acted = board.injections;
      int unsigned first;
      int unsigned second;
      if (round % 3 == 2) begin
        length_safe_pair(first, second);
        arm(gdk_tb_ecc::inject_value(0, first, second, 1'b1));
      end else begin
        arm(gdk_tb_ecc::inject_value(0, field_bit(round % 11)));
      end
      wait_injection(acted, 400);
      env.crossings(10);
      if (round % 4 == 3) begin
        tests.traffic(PROFILE_QUIET, 60);
        check_ecc_counters();
        if (round == 7) clear_status_bit();
        env.generator.set_profile(PROFILE_POISSON);
      end
    end
    check_inject_register("after the last injection");
    tests.traffic(PROFILE_POISSON, 100);
    check_ecc_counters();
  endtask

  task run(string name);
    case (name)
      "ecc_single": ecc_single();
      "ecc_header": ecc_header();
      "ecc_field": ecc_field();
      "ecc_armed_idle": ecc_armed_idle();
      "ecc_reset_armed": ecc_reset_armed();
      "ecc_disabled": ecc_disabled();
      "ecc_same_cycle": ecc_same_cycle();
      "ecc_reset_count": ecc_reset_count();
      "ecc_flip": ecc_flip();
      "ecc_counters": ecc_counters();
      default: $fatal(1, "unknown ECC test %s", name);
    endcase
  endtask

endclass

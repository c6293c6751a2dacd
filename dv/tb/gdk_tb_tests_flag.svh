class gdk_tb_flag_tests;

  localparam int unsigned KeptCells = 24;

  gdk_tb_tests tests;
  gdk_tb_env env;
  gdk_tb_scoreboard board;
  int last_drop[3] = '{-1, -1, -1};  // row of the latest drop the test saw decided
  int unsigned rounds;
  int unsigned discarded;  // flagged packets discarded by a reset
  int unsigned carried;  // flags seen on the first packet after the switch
  int unsigned not_written;  // flagged groups dropped as they arrived

  function new(gdk_tb_tests tests);
    this.tests = tests;
    this.env = tests.env;
  endfunction

  // SETUP
  function gdk_tb_config flag_settings();
    gdk_tb_config settings = tests.standard(tests.plusarg("LANES", 12));
    bit [1:0] mode = 2'(tests.plusarg("MODE", 0));
    bit [2:0] limited = 3'(tests.plusarg("LIMIT", 7));
    settings.enable = 3'(tests.plusarg("ENABLE", 7));
    for (int m = 0; m < 3; m++) begin
      if (!limited[m] || !settings.enable[m]) continue;
      settings.reservation[m] = tests.plusarg("RESERVE", settings.reservation[m]);
      settings.cap[m] = tests.plusarg("CAP", settings.cap[m]);
    end
    settings.set_modes(mode, mode, mode);

    // Only the first cells of a module in threshold mode get a threshold that keeps them. Every
    // threshold byte costs an I2C byte at the start, and 24 cells still give 11-word packets.
    foreach (settings.threshold[m, c]) begin
      if (!settings.enable[m] || mode != 0 || c >= KeptCells) settings.threshold[m][c] = 22'h3F_FFFF;
    end
    env.check(settings.config_error(), $sformatf(
              "settings %s make no drops, the test needs an invalid configuration",
              settings.describe()));
    env.overflow_allowed = 1'b1;
    env.scoreboard.drops_allowed = 1'b1;
    return settings;
  endfunction

  // Only the staged registers that change are written, because every I2C byte under traffic costs
  // crossings of simulation.
  task stage(gdk_tb_config settings);
    env.status_checked = 1'b0;
    if (settings.out_lanes != env.chip.out_lanes)
      env.registers.write(gdk_pkg::RegOutLanes, settings.out_lanes, 1);
    for (int m = 0; m < 3; m++) begin
      if (settings.reservation[m] != env.chip.reservation[m])
        env.registers.write(gdk_pkg::RegReservation + 2 * m, settings.reservation[m], 2);
      if (settings.cap[m] != env.chip.cap[m])
        env.registers.write(gdk_pkg::RegCap + 2 * m, settings.cap[m], 2);
    end
    env.chip.out_lanes = settings.out_lanes;
    env.chip.reservation = settings.reservation;
    env.chip.cap = settings.cap;
    env.cycles(16);
    env.status_checked = 1'b1;
  endtask

  // DECISIONS AHEAD
  // A buffer reset sent from the next crossing on flushes rows from the one after that, so the
  // model may decide one row beyond the scoreboard's horizon.
  function void decide_to(int unsigned row);
    gdk_tb_allocator model = board.model;
    while (model.next_decision <= row && model.open.size() == 0) begin
      int unsigned decided = model.next_decision;
      int unsigned counted[3] = model.drops;
      if (!board.decide_next()) break;
      for (int m = 0; m < 3; m++) if (model.drops[m] != counted[m]) last_drop[m] = decided;
    end
  endfunction

  // Packet of the given row that carries the flag of a drop in the row before it
  function gdk_tb_slot flagged(int unsigned row);
    gdk_tb_slot found[$];
    foreach (board.model.order[i]) begin
      gdk_tb_slot slot = board.model.order[i];
      if (slot.row == row && slot.error_owed && last_drop[slot.module_index] == int'(row) - 1)
        found.push_back(slot);
    end
    if (found.size() == 0) return null;
    return found[$urandom_range(found.size() - 1, 0)];
  endfunction

  // First packet of the module decided for a row from the given one on
  function gdk_tb_slot first_after(int unsigned m, int unsigned row);
    foreach (board.model.order[i]) begin
      gdk_tb_slot slot = board.model.order[i];
      if (slot.module_index == m && slot.row >= row) return slot;
    end
    return null;
  endfunction

  // ONE ROUND
  // The reset row B is the given number of rows after the drop, so with 0 the flagged packet is
  // the last one decided before the flush and its group is written in the crossing of row B + 1.
  task reset_round(int unsigned after);
    gdk_tb_allocator model = board.model;
    gdk_tb_slot slot = null;
    gdk_tb_slot next = null;
    int unsigned m;
    int unsigned reset_row;
    int unsigned switch_row;
    int unsigned rearmed;
    int unsigned waited = 0;

    // Drop, then the flagged packet
    while (slot == null && waited < 400) begin
      env.crossings(1);
      decide_to(env.stimulus.crossing + 2);
      slot = flagged(env.stimulus.crossing + 2);
      waited++;
    end
    rounds++;
    if (slot == null) begin
      env.check(1'b0, $sformatf("round %0d: no flagged packet after a drop in %0d crossings",
                                rounds, waited));
      return;
    end
    m = slot.module_index;
    rearmed = model.rearmed[m];
    reset_row = slot.row - 1 + after;
    env.stimulus.send(4'h4, reset_row - env.stimulus.crossing);

    // Switch
    waited = 0;
    while (!(board.switch_known && board.last_switch > reset_row) && waited < 200) begin
      env.crossings(1);
      waited++;
    end
    if (!(board.switch_known && board.last_switch > reset_row)) begin
      env.check(1'b0, $sformatf("round %0d: no switch row after reset row %0d", rounds, reset_row));
      return;
    end
    switch_row = board.last_switch;
    $display("round %0d: drop of module %0d in row %0d, flagged packet of crossing %0d in row %0d, reset row %0d, switch row %0d",
             rounds, m, slot.row - 1, slot.number, slot.row, reset_row, switch_row);

    // Discard of the flagged packet
    env.check(slot.discarded, $sformatf(
              "round %0d: flagged packet of crossing %0d module %0d (row %0d) not discarded by reset row %0d, start row %0d",
              rounds, slot.number, m, slot.row, reset_row, slot.start_row));
    if (!slot.discarded) return;
    discarded++;
    env.check(model.rearmed[m] > rearmed, $sformatf(
              "round %0d: the model discarded the flagged packet of module %0d and left no flag pending",
              rounds, m));
    gdk_tb_cover::hit("error_flag_rearmed_by_discard");
    if (!slot.written && slot.start_row < 0) begin
      not_written++;
      gdk_tb_cover::hit("error_flag_rearmed_group_not_written");
    end

    // First packet of the module after the switch
    waited = 0;
    while (waited < 200) begin
      if (next == null) begin
        decide_to(env.stimulus.crossing + 1);
        next = first_after(m, switch_row + 3);
      end
      if (next != null && next.seen != null) break;
      env.crossings(1);
      waited++;
    end
    if (next == null || next.seen == null) begin
      env.check(1'b0, $sformatf(
                "round %0d: no packet of module %0d came out after switch row %0d", rounds, m,
                switch_row));
      return;
    end
    env.check(next.error_owed, $sformatf(
              "round %0d: the model owes no flag to crossing %0d module %0d after the discard",
              rounds, next.number, m));
    env.check(next.seen.error, $sformatf(
              "round %0d: first packet of module %0d after switch row %0d (crossing %0d, row %0d) has the error flag clear, its flagged packet of crossing %0d was discarded",
              rounds, m, switch_row, next.number, next.row, slot.number));
    if (next.error_owed && next.seen.error) carried++;
  endtask

  // A drop, the flagged packet after it, and a buffer reset that discards that packet
  task flag_reset();
    int unsigned after = tests.plusarg("AFTER", 0);
    int unsigned count = tests.plusarg("ROUNDS", 4);
    gdk_tb_config settings = flag_settings();
    gdk_tb_config start = tests.standard(12);
    tests.counters_exact = 1'b0;
    board = env.scoreboard;

    // The model cannot follow a drop in a crossing whose packet lengths it learns from the output,
    // as in the first crossings after the start. The dropping settings are therefore staged and
    // applied once traffic runs.
    start.enable = settings.enable;
    start.mode = settings.mode;
    start.threshold = settings.threshold;
    tests.bring_up(start);
    board.eager = 1'b1;
    tests.traffic(PROFILE_SATURATED, 10);
    stage(settings);
    env.apply_staged();
    tests.traffic(PROFILE_SATURATED, 20);
    repeat (count) begin
      reset_round(after);
      tests.traffic(PROFILE_SATURATED, 10);
    end
    $display("flag rounds: %0d, flagged packets discarded %0d, flags carried after the switch %0d, groups not written %0d",
             rounds, discarded, carried, not_written);
    env.check(discarded == count && carried == count, $sformatf(
              "%0d of %0d rounds discarded a flagged packet and %0d carried the flag on",
              discarded, count, carried));
  endtask

  task run(string name);
    case (name)
      "flag_reset": flag_reset();
      default: $fatal(1, "unknown flag test %s", name);
    endcase
  endtask

endclass

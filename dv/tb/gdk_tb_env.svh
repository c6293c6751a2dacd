class gdk_tb_env;

  virtual gdk_conc_if vif;
  virtual gdk_upset_if upset_vif;
  gdk_i2c_bfm i2c;
  gdk_tb_registers registers;
  gdk_tb_config chip;  // register values the chip holds
  gdk_tb_generator generator;
  gdk_tb_stimulus stimulus;
  gdk_tb_collector collector;
  gdk_tb_scoreboard scoreboard;
  int unsigned checks;
  int unsigned errors;
  int unsigned lock_crossings = 24;  // link reset to the first exact crossing
  bit overflow_allowed;
  bit lanes_clean = 1'b1;  // no lane event after the start of the comparison
  bit status_checked = 1'b1;
  int unsigned status_seen;
  int edge_module = -1;  // module whose traffic is shaped to its reservation edge

  function new(virtual gdk_conc_if vif, virtual gdk_i2c_if i2c_vif, virtual gdk_upset_if upset_vif);
    this.vif = vif;
    this.upset_vif = upset_vif;
    i2c = new(i2c_vif);

    // Bulk configuration runs the bus faster than any standard rate, still inside the pin timing
    // of the target, to keep runs short.
    i2c.low_cycles = 16;
    i2c.high_cycles = 8;
    i2c.setup_cycles = 4;
    i2c.valid_cycles = 12;
    registers = new(i2c, vif.i2c_addr);
    chip = new();
    generator = new();
    stimulus = new(vif, generator);
    collector = new(vif);
    scoreboard = new(collector, chip);
    scoreboard.stimulus = stimulus;
    generator.learn(chip);
  endfunction

  function void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  // CLOCK LOOP
  task run();
    forever begin
      @(posedge vif.clk);
      collector.sample(stimulus.cycle);
      while (collector.switch_rows.size() > 0)
        scoreboard.switch_row(collector.switch_rows.pop_front());
      while (status_seen < collector.status.size()) begin
        check_status(collector.status[status_seen]);
        status_seen++;
      end
      if (stimulus.running && !stimulus.phase) command_sent(stimulus.crossing);
      stimulus.step();
      if (edge_module >= 0 && stimulus.generated.size() > 0) shape(stimulus.generated[$]);
      while (stimulus.generated.size() > 0) scoreboard.add(stimulus.generated.pop_front());
      while (stimulus.aligned_view.size() > 0)
        scoreboard.align(stimulus.aligned_row.pop_front(), stimulus.aligned_view.pop_front());
      scoreboard.now = stimulus.cycle;
      scoreboard.horizon = stimulus.running ? stimulus.crossing + 1 : 0;
      scoreboard.poll();
    end
  endtask

  // Buffer and link resets as the strobe carries them
  function void command_sent(int unsigned crossing);
    if (!stimulus.command.exists(crossing) || stimulus.missing.exists(crossing) ||
        stimulus.raw_word.exists(crossing))
      return;
    case (stimulus.command[crossing])
      4'h3: scoreboard.link_reset(crossing, chip.ref_latency);
      4'h4: scoreboard.buffer_reset(crossing, chip);
      default: ;
    endcase
  endfunction

  // The edged module's packet is the longest that keeps the module inside its reservation at this
  // decision and, with one-word packets after it, at every later decision whose drains the model
  // can already see. Its lanes must send one crossing late, so its codes can be set after the
  // crossing is generated.
  function void shape(gdk_tb_crossing data);
    gdk_tb_allocator model = scoreboard.model;
    int unsigned m = edge_module;
    int unsigned row = data.number + chip.ref_latency + 6;
    int unsigned words = 1;
    int unsigned count;
    int peak = 0;
    int level = 0;

    while (model.next_decision < row && scoreboard.decide_next());
    if (model.next_decision == row) model.look_ahead(row + 48);
    if (model.next_decision == row && model.next_row + 3 >= row) begin
      for (int unsigned x = row - 3; x < model.next_row; x++) begin
        level += 1 - int'(model.drained_in(m, x));
        if (level > peak) peak = level;
      end
      level = int'(model.active.reservation[m]) - model.projected(m, row) - peak;
      if (level > 21) words = 21;
      else if (level > 1) words = level;
    end

    count = (32 * words - 22) / 13;
    if (count > 48) count = 48;
    for (int c = 0; c < 48; c++) begin
      data.code[m][c] = (c < count) ? generator.kept_code(m, c) : generator.dropped_code(m, c);
    end
  endfunction

  // Status row checks
  function void check_status(gdk_tb_status entry);
    scoreboard.pending_status.push_back(entry);
    if (!status_checked || !scoreboard.synced || scoreboard.settling()) return;
    check(entry.config_error == chip.config_error(), $sformatf(
          "row %0d: config error %0b, expected %0b for the staged %s",
          entry.row,
          entry.config_error,
          chip.config_error(),
          chip.describe()
          ));
    check(entry.lanes == 4'(scoreboard.model.active.out_lanes), $sformatf(
          "row %0d: status lane count %0d, expected the active OutLanes value %0d",
          entry.row,
          entry.lanes,
          scoreboard.model.active.out_lanes
          ));
    if (!overflow_allowed)
      check(!entry.overflow, $sformatf("row %0d: overflow status set", entry.row));
    if (lanes_clean)
      check(!entry.unlocked, $sformatf("row %0d: a lane is reported unlocked", entry.row));
  endfunction

  task cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  task crossings(int unsigned count);
    int unsigned target = stimulus.crossing + count;
    while (stimulus.crossing < target) @(posedge vif.clk);
  endtask

  // CHIP RESET
  task chip_reset(int unsigned low_cycles = 4, int unsigned settle_cycles = 4);
    vif.rst_n <= 1'b0;
    stimulus.reset();
    collector.reset();
    scoreboard.chip_reset();
    status_seen = 0;
    cycles(low_cycles);
    vif.rst_n <= 1'b1;
    cycles(settle_cycles);
  endtask

  // Nothing answers on I2C and no row leaves while the reset is held.
  task chip_reset_quiet_ports();
    vif.rst_n <= 1'b0;
    stimulus.reset();
    collector.reset();
    scoreboard.chip_reset();
    status_seen = 0;
    collector.rows_in_reset = 0;
    i2c.check_ack = 1'b0;
    registers.read(gdk_pkg::RegChipId, 1, registers.last_value);
    check(!i2c.last_acked, "the I2C target acknowledged while the chip was in reset");
    check(collector.rows_in_reset == 0, $sformatf("%0d rows sent in reset", collector.rows_in_reset
          ));
    i2c.check_ack = 1'b1;
    vif.rst_n <= 1'b1;
    cycles(2);
  endtask

  // REGISTER ACCESS
  // Packets of crossings around a configuration under traffic have no known length.
  // With sparse set, only the registers that differ from what the chip holds are written.
  task configure(gdk_tb_config settings, bit sparse = 1'b0);
    int unsigned from = stimulus.crossing;
    status_checked = 1'b0;
    if (sparse) begin
      registers.write_changes(settings, chip);
    end else begin
      registers.write_staged(settings);
      registers.write_link(settings);
      registers.write_masks(settings);
      registers.write_modes(settings);
      registers.write_cells(settings, chip);
      registers.write_autoencoder(settings, chip);
      registers.write_weights(settings, chip);
    end
    chip = settings.copy();
    if (stimulus.running) scoreboard.unsettle((from > 12) ? from - 12 : 0, stimulus.crossing + 12);
    status_checked = 1'b1;
  endtask

  // The configuration error follows the staged settings, and is not checked while they are written.
  task stage(gdk_tb_config settings);
    status_checked = 1'b0;
    registers.write_staged(settings);
    chip.enable = settings.enable;
    chip.out_lanes = settings.out_lanes;
    chip.reservation = settings.reservation;
    chip.cap = settings.cap;
    cycles(16);
    status_checked = 1'b1;
  endtask

  // A mode change under traffic applies from some crossing inside the window.
  task set_modes(gdk_tb_config settings);
    int unsigned from = stimulus.crossing;
    status_checked = 1'b0;
    registers.write_modes(settings);
    chip.mode = settings.mode;
    chip.bc_count = settings.bc_count;
    chip.rpt_period = settings.rpt_period;
    if (stimulus.running) content_changed(from);
    cycles(16);
    status_checked = 1'b1;
  endtask

  // The stimulus times every commit of the autoencoder settings and weights, and each crossing
  // takes them by the apply rules, so no window of unknown content is needed.
  task set_autoencoder(gdk_tb_config settings);
    status_checked = 1'b0;
    registers.write_autoencoder(settings, chip);
    registers.write_weights(settings, chip);
    chip.ae_select = settings.ae_select;
    chip.ae_width = settings.ae_width;
    chip.ae_shift1 = settings.ae_shift1;
    chip.ae_shift2 = settings.ae_shift2;
    chip.ae_weights = settings.ae_weights;
    cycles(16);
    status_checked = 1'b1;
  endtask

  task apply_staged();
    stimulus.send(4'h4);
    crossings(2);
  endtask

  // Forced upset
  task upset(int unsigned target, int unsigned copy_index, int unsigned bit_index);
    int unsigned previous = upset_vif.done;
    upset_vif.target = target;
    upset_vif.copy_index = copy_index;
    upset_vif.bit_index = bit_index;
    upset_vif.request = 1'b1;
    while (upset_vif.done == previous) @(posedge vif.clk);
    upset_vif.request = 1'b0;
  endtask

  // Forced flip of one bit of a buffer entry, at the address of word w of a written slot
  task flip_entry(gdk_tb_slot slot, int unsigned w, int unsigned bit_index);
    int unsigned previous = upset_vif.done;
    int unsigned address = (slot.address + w) % 384;
    upset_vif.target = 4;
    upset_vif.copy_index = address % 12;
    upset_vif.entry_row = address / 12;
    upset_vif.bit_index = bit_index;
    upset_vif.request = 1'b1;
    while (upset_vif.done == previous) @(posedge vif.clk);
    upset_vif.request = 1'b0;
    if (slot.flips.exists(w)) slot.flips[w][bit_index] ^= 1'b1;
    else slot.flips[w] = 48'd1 << bit_index;
    slot.flip_cycle[w] = stimulus.cycle;
    gdk_tb_cover::hit($sformatf("flip_%s", gdk_tb_ecc::field_name(48'd1 << bit_index)));
  endtask

  // Traffic start
  task start_traffic();
    generator.learn(chip);
    scoreboard.traffic_settings(chip);
    stimulus.running = 1'b1;
    crossings(2);
    stimulus.send(4'h1);
    crossings(2);
    stimulus.send(4'h4);
    crossings(2);
    stimulus.send(4'h3);
    crossings(2);
    sync(lock_crossings);
  endtask

  // Quiet crossings first, so the first rows show the pipeline with an empty buffer
  task sync(int unsigned wait_crossings);
    gdk_tb_profile_e saved[3] = generator.profile;
    generator.set_profile(PROFILE_QUIET);
    crossings(wait_crossings);
    scoreboard.start(stimulus.crossing + 1);
    crossings(20);
    generator.profile = saved;
  endtask

  // A gain or threshold written under traffic applies from some crossing inside the window.
  function void content_changed(int unsigned from, int unsigned margin = 12);
    scoreboard.change(chip, (from > margin) ? from - margin : 0, stimulus.crossing + margin);
    generator.learn(chip);
  endfunction

  // END OF TEST
  task drain(int unsigned quiet_crossings = 80);
    generator.set_profile(PROFILE_QUIET);
    crossings(quiet_crossings);
    scoreboard.finish(quiet_crossings - 8);
  endtask

  function int unsigned total_checks();
    return checks + collector.checks + scoreboard.checks;
  endfunction

  function int unsigned total_errors();
    return errors + collector.errors + scoreboard.errors;
  endfunction

  function void report(string name);
    gdk_tb_cover::report();
    $display(
        "rows=%0d status=%0d data slots=%0d idle slots=%0d before sync=%0d matched=%0d loose=%0d",
        collector.row, collector.status.size(), collector.data_slots, collector.idle_slots,
        scoreboard.presync, scoreboard.matched, scoreboard.loose_packets);
    $display("switch rows checked=%0d taken from the output=%0d, packets discarded %0d/%0d/%0d",
             scoreboard.switches_checked, scoreboard.reanchored, scoreboard.model.discards[0],
             scoreboard.model.discards[1], scoreboard.model.discards[2]);
    if (scoreboard.model.resets != "") $display("buffer resets:%s", scoreboard.model.resets);
    $display("I2C bytes through the register layer=%0d", registers.bus_bytes);
    $display("decisions checked=%0d dropped=%0d/%0d/%0d", scoreboard.decisions,
             scoreboard.drops_seen[0], scoreboard.drops_seen[1], scoreboard.drops_seen[2]);
    $display("full=%0d/%0d/%0d truncated=%0d/%0d/%0d latency=%0d..%0d cycles",
             scoreboard.full_packets[0], scoreboard.full_packets[1], scoreboard.full_packets[2],
             scoreboard.truncated_packets[0], scoreboard.truncated_packets[1],
             scoreboard.truncated_packets[2], scoreboard.latency_min, scoreboard.latency_max);
    if (total_errors() != 0 || total_checks() == 0) begin
      $fatal(1, "TEST FAILED: %s errors=%0d checks=%0d", name, total_errors(), total_checks());
    end
    $display("TEST PASSED: %s checks=%0d", name, total_checks());
  endfunction

endclass

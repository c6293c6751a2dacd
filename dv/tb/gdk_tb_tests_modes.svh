class gdk_tb_mode_tests;

  gdk_tb_tests tests;
  gdk_tb_env env;

  function new(gdk_tb_tests tests);
    this.tests = tests;
    this.env = tests.env;
  endfunction

  // SETTINGS
  function gdk_tb_config with_modes(gdk_tb_config settings, bit [1:0] module0, bit [1:0] module1,
                                    bit [1:0] module2, bit [4:0] bc_count, bit [7:0] rpt_period);
    gdk_tb_config next = settings.copy();
    next.set_modes(module0, module1, module2);
    next.bc_count = bc_count;
    next.rpt_period = rpt_period;
    return next;
  endfunction

  // Mode, BcCount and RptPeriod written under traffic. The bus runs an even number of cycles
  // per bit, so a random start cycle is needed to put commits into both cycles of a crossing.
  task change(bit [1:0] module0, bit [1:0] module1, bit [1:0] module2, bit [4:0] bc_count,
              bit [7:0] rpt_period);
    env.cycles($urandom_range(1, 0));
    env.set_modes(with_modes(env.chip, module0, module1, module2, bc_count, rpt_period));
  endtask

  // Fixed-length packets do not shrink with quiet traffic, so the modes start after the comparison
  // and end before the drain. The truncation counter then stays exact.
  task start(gdk_tb_config settings);
    tests.bring_up(with_modes(settings, 0, 0, 0, settings.bc_count, settings.rpt_period));
    change(settings.mode[0], settings.mode[1], settings.mode[2], settings.bc_count,
           settings.rpt_period);
  endtask

  task stop();
    change(0, 0, 0, env.chip.bc_count, env.chip.rpt_period);
  endtask

  task check_build();
    longint unsigned value;
    env.registers.read(gdk_pkg::RegBuild, 1, value);
    env.check(value == 64'(env.stimulus.built), $sformatf(
              "build register %02h, the build has %04b", value, env.stimulus.built));
  endtask

  task check_config_error();
    longint unsigned value;
    env.registers.read(gdk_pkg::RegConfigError, 1, value);
    tests.check_error_bits(8'(value), env.chip, 1'b0);
  endtask

  // Lane 5 sits out of delay range, so module 0 gets zero codes there and the error flag.
  function void dead_lane(gdk_tb_config settings);
    env.lanes_clean = 1'b0;
    settings.ref_latency = 9;
    settings.dead_lanes[5] = 1'b1;
    foreach (env.stimulus.lane[i]) env.stimulus.lane[i].latency = (i == 5) ? 0 : 3;
  endfunction

  task check_dead_lane(gdk_tb_config settings);
    longint unsigned value;
    if (settings.dead_lanes == 0) return;
    env.registers.read(gdk_pkg::RegLaneLock, 5, value);
    env.check(value == (36'hF_FFFF_FFFF & ~36'h20), $sformatf("lane lock register %09h", value));
  endtask

  function int unsigned cover_hits(string name);
    return gdk_tb_cover::hits.exists(name) ? gdk_tb_cover::hits[name] : 0;
  endfunction

  // EVERY MODE ON EVERY MODULE
  // Each module steps through all four modes, and the first round has three different
  // non-threshold modes in one crossing. In the first half of each of the first three rounds, one
  // module is also in the autoencoder mode, so each module takes the mode once and sits next to
  // every other mode. The weight set is sparse and written at bring-up, because every I2C byte
  // costs crossings.
  task each_module();
    bit [1:0] order[4] = '{2'd1, 2'd2, 2'd3, 2'd0};
    gdk_tb_config settings = with_modes(tests.standard(), 1, 2, 3, 6, 3);
    gdk_tb_ae_tests autoencoder = new(tests);
    autoencoder.random_weights(settings, 2, 4);
    settings.ae_width = 4'($urandom_range(8, 1));
    if (tests.plusarg("DEAD", 0)) dead_lane(settings);
    start(settings);
    check_build();
    env.generator.mean = '{8.0, 8.0, 8.0};
    env.generator.set_profile(PROFILE_POISSON);
    for (int round = 0; round < 4; round++) begin
      if (round > 0) begin
        change(order[round], order[(round+1)%4], order[(round+2)%4], 5'(4 + 3 * round), 3);
      end
      if (round < 3) begin
        autoencoder.select(3'(1 << ((round + 1) % 3)));
        env.crossings(tests.length / 8);
        autoencoder.select(0);
        env.crossings(tests.length / 8);
      end else begin
        env.crossings(tests.length / 4);
      end
    end
    for (int m = 0; m < 3; m++) begin
      foreach (gdk_tb_model::mode_name[mode]) begin
        string name = $sformatf("mode_%s_module_%0d", gdk_tb_model::mode_name[mode], m);
        env.check(cover_hits(name) > 0, $sformatf("no packet expected for %s", name));
      end
    end
    autoencoder.check_mode_seen(3'b111);
    foreach (gdk_tb_model::mode_name[mode]) begin
      string name = $sformatf("ae_next_to_%s", gdk_tb_model::mode_name[mode]);
      env.check(cover_hits(name) > 0, $sformatf(
                "no autoencoder packet next to %s", gdk_tb_model::mode_name[mode]));
    end
    check_dead_lane(settings);
  endtask

  // Best choice and threshold side by side in one crossing
  task mixed();
    gdk_tb_config settings = with_modes(tests.standard(), 1, 0, 1, 4, 2);
    settings.mask[2] = 48'h0000_F0F0_0FF0;
    start(settings);
    env.generator.mean = '{12.0, 12.0, 12.0};
    tests.traffic(PROFILE_POISSON, tests.length / 3);
    tests.traffic(PROFILE_SATURATED, tests.length / 3);
    change(2, 0, 3, 4, 2);
    tests.traffic(PROFILE_POISSON, tests.length / 3);
    change(0, 1, 0, 11, 2);
    tests.traffic(PROFILE_BURST, tests.length / 3);
  endtask

  // BEST CHOICE
  // Module 0 sees ties at unity gain, many of them at 0x7F in the top profile. Module 1 has five
  // unmasked cells and random gains, and module 2 is masked whole, so all its fields are empty.
  task best_choice();
    gdk_tb_config settings = with_modes(tests.standard(), 1, 1, 1, 5'(tests.plusarg("N", 16)), 1);
    settings.mask[1] = ~48'h8020_0040_0408;
    settings.mask[2] = 48'hFFFF_FFFF_FFFF;
    for (int c = 0; c < 48; c++) settings.gain[1][c] = 12'($urandom_range(12'hFFF, 12'h200));
    start(settings);
    check_config_error();
    env.generator.mean = '{10.0, 10.0, 10.0};
    tests.traffic(PROFILE_TIES, tests.length / 4);
    tests.traffic(PROFILE_TOP, tests.length / 4);
    tests.traffic(PROFILE_POISSON, tests.length / 4);
    tests.traffic(PROFILE_SATURATED, tests.length / 4);
    env.check(cover_hits("best_choice_empty_field") > 0, "no best-choice field was empty");
    if (gdk_tb_model::best_choice_count(settings.bc_count) < 16) begin
      env.check(cover_hits("best_choice_tie_at_n") > 0, "no tie at the last best-choice place");
    end
  endtask

  // SUPER TRIGGER CELL
  // Full-scale gains and top codes drive the group sums to 20 bits on module 0. Module 1 has
  // random gains and masks, and module 2 one group masked whole.
  task super_cell();
    gdk_tb_config settings = with_modes(tests.standard(), 2, 2, 2, 16, 1);
    foreach (settings.gain[m, c]) begin
      case (m)
        0: settings.gain[m][c] = (c % 8 == 7) ? 12'h000 : 12'hFFF;
        1: settings.gain[m][c] = 12'($urandom());
        default: settings.gain[m][c] = 12'h800;
      endcase
    end
    settings.mask[1] = {$urandom(), $urandom()};
    settings.mask[2] = 48'h0000_0100_00F0;
    start(settings);
    env.generator.mean = '{16.0, 16.0, 16.0};
    tests.traffic(PROFILE_TOP, tests.length / 3);
    tests.traffic(PROFILE_SATURATED, tests.length / 3);
    tests.traffic(PROFILE_POISSON, tests.length / 3);
    env.check(cover_hits("super_cell_sum_5bit_exponent") > 0,
              "no group sum needed a 5-bit exponent");
  endtask

  // REPEATER
  // Modules 0 and 2 repeat, the counter restarts at a counter reset in mid-run, then all three
  // repeat. With +DEAD=1 a lane of module 0 is out of delay range.
  task repeater();
    int unsigned period = tests.plusarg("K", 2);
    gdk_tb_config settings = with_modes(tests.standard(), 3, 0, 3, 16, 8'(period));
    if (tests.plusarg("DEAD", 0)) dead_lane(settings);
    start(settings);
    check_config_error();
    env.generator.mean = '{6.0, 6.0, 6.0};
    tests.traffic(PROFILE_POISSON, tests.length / 3);
    env.stimulus.send(4'h1);
    tests.traffic(PROFILE_POISSON, tests.length / 3);
    change(3, 3, 3, 16, 8'(period));
    tests.traffic(PROFILE_SATURATED, tests.length / 3);
    env.check(cover_hits("repeater_sending") > 0, "no repeater packet was due to send");
    if (period > 1) begin
      env.check(cover_hits("repeater_not_sending") > 0, "every repeater packet was due to send");
    end
    check_dead_lane(settings);
  endtask

  // Pin latencies 0 to 7 with D = 7, so the mode travels through every delay
  task spread();
    gdk_tb_config settings = with_modes(tests.standard(), 1, 2, 3, 11, 3);
    settings.ref_latency = 7;
    foreach (env.stimulus.lane[i]) begin
      env.stimulus.lane[i].latency = (i * 5) % 8;
      env.stimulus.lane[i].phase = i % 3 == 0;
    end
    start(settings);
    env.generator.mean = '{8.0, 8.0, 8.0};
    tests.traffic(PROFILE_POISSON, tests.length / 2);
    change(2, 3, 1, 16, 2);
    tests.traffic(PROFILE_SATURATED, tests.length / 2);
  endtask

  // Gains and masks rewritten under traffic in best-choice and super-trigger-cell mode. Each
  // crossing near a write may match the old or the new value.
  task cell_write();
    start(with_modes(tests.standard(), 1, 2, 3, 9, 2));
    env.generator.mean = '{10.0, 10.0, 10.0};
    env.generator.set_profile(PROFILE_POISSON);
    env.crossings(50);
    for (int i = 0; i < 18; i++) begin
      int unsigned m = $urandom_range(1, 0);
      int unsigned c = $urandom_range(47, 0);
      int unsigned from = env.stimulus.crossing;
      gdk_tb_config next = env.chip.copy();
      if (i % 3 == 2) begin
        next.mask[m][c] = ~next.mask[m][c];
        env.registers.write(gdk_pkg::RegMask + 16'(8 * m), next.mask[m], 6);
      end else begin
        next.gain[m][c] = 12'($urandom());
        env.registers.write_cells(next, env.chip);
      end
      env.chip = next;
      env.content_changed(from);
      env.crossings(30);
    end
    env.crossings(tests.length / 2);
  endtask

  // MODE CHANGES UNDER SATURATION
  // The collector frames every packet by its count alone through each change. The period of
  // 200 lets the count climb well past the 3 that follows it.
  task change_saturated();
    bit [1:0] modes[7][3] = '{
        '{1, 1, 1}, '{2, 1, 3}, '{1, 3, 2}, '{3, 2, 3}, '{3, 3, 3}, '{0, 2, 1}, '{0, 0, 0}
    };
    bit [4:0] counts[7] = '{16, 3, 9, 1, 20, 0, 16};
    bit [7:0] periods[7] = '{1, 2, 9, 200, 3, 250, 2};
    tests.bring_up(tests.standard());
    tests.traffic(PROFILE_SATURATED, 40);
    for (int step = 0; step < 7; step++) begin
      change(modes[step][0], modes[step][1], modes[step][2], counts[step], periods[step]);
      check_config_error();
      env.crossings(tests.length / 8);
    end
    env.check(env.scoreboard.decisions > 0, "no allocator decision was checked");
    env.check(cover_hits("repeater_period_below_count") > 0,
              "the period was never lowered below the running count");
  endtask

  // TRUNCATION IN EVERY MODE
  // Counted from 20 crossings after each change, so the packets of the old mode are out.
  task truncation();
    bit [1:0] modes[4][3] = '{'{1, 1, 1}, '{2, 2, 2}, '{3, 3, 3}, '{1, 2, 3}};
    tests.bring_up(tests.standard(tests.plusarg("LANES", 12)));
    env.generator.set_profile(PROFILE_SATURATED);
    for (int step = 0; step < 4; step++) begin
      int unsigned earlier[3];
      change(modes[step][0], modes[step][1], modes[step][2], 16, 1);
      env.crossings(20);
      earlier = env.scoreboard.truncated_packets;
      env.crossings(tests.length / 4);
      for (int m = 0; m < 3; m++) begin
        string name = gdk_tb_model::mode_name[modes[step][m]];
        int unsigned count = env.scoreboard.truncated_packets[m] - earlier[m];
        env.check(count > 0, $sformatf("module %0d in mode %s was never truncated", m, name));
        repeat (count) gdk_tb_cover::hit($sformatf("truncated_%s", name));
      end
    end
    env.check(env.scoreboard.decisions > 0, "no allocator decision was checked");
  endtask

  // Buffer resets while 8-, 12- and 6-word packets are on 4 lanes
  task buffer_reset();
    tests.counters_exact = 1'b0;
    start(with_modes(tests.standard(4), 1, 3, 2, 16, 2));
    for (int round = 0; round < 4; round++) begin
      tests.traffic(PROFILE_SATURATED, 50 + round * 7);
      env.cycles(round % 2);
      env.apply_staged();
      tests.read_after_reset(gdk_pkg::RegStatus, 1, env.registers.last_value);
      if (round == 1) change(3, 2, 1, 9, 3);
    end
    tests.traffic(PROFILE_POISSON, tests.length);
  endtask

  // Reservations of 128 each with fixed-length packets, so packets are dropped and the next one
  // of the module carries the error flag
  task invalid();
    longint unsigned total_drops = 0;
    gdk_tb_config settings = with_modes(tests.standard(), 1, 2, 3, 16, 1);
    settings.set_equal_limits(128, 96);
    env.overflow_allowed = 1'b1;
    env.scoreboard.drops_allowed = 1'b1;
    start(settings);
    tests.traffic(PROFILE_SATURATED, tests.length);

    // Counters once the buffer has drained, so no drop can still be under way
    stop();
    tests.traffic(PROFILE_QUIET, 100);
    for (int m = 0; m < 3; m++) begin
      longint unsigned drops;
      env.registers.read(gdk_pkg::RegModuleCounters + 16'(gdk_pkg::ModCntStride * m) +
                             16'(gdk_pkg::ModCntDrops), 2, drops);
      env.check(drops == env.scoreboard.drops_seen[m], $sformatf(
                "module %0d drop counter %0d, %0d drops seen", m, drops,
                env.scoreboard.drops_seen[m]));
      total_drops += drops;
    end
    env.check(total_drops > 0, "no packet was dropped");
    env.registers.read(gdk_pkg::RegStatus, 1, env.registers.last_value);
    env.check(env.registers.last_value[1], "overflow status clear after drops");
  endtask

  // MINIMAL BUILD
  // A mode that is not built packs as threshold mode and raises ConfigError bit 2.
  task minimal();
    longint unsigned value;
    gdk_tb_config settings = with_modes(tests.standard(), 1, 2, 3, 16, 1);
    env.chip_reset();
    check_build();
    settings.built = env.stimulus.built;
    settings.modes_built = env.stimulus.built != 0;
    env.configure(settings);
    env.start_traffic();
    check_config_error();
    env.check(settings.error_bits()[2] == (env.stimulus.built[2:0] != 3'b111),
              "a mode that is not built must raise ConfigError bit 2");
    env.registers.read(gdk_pkg::RegStatus, 1, value);
    env.check(value[0] == settings.config_error(), $sformatf("status register %02h", value));
    env.generator.mean = '{8.0, 8.0, 8.0};
    tests.traffic(PROFILE_POISSON, tests.length / 2);
    env.check(env.collector.status.size() > 0 &&
                  env.collector.status[$].config_error == settings.config_error(),
              "status word configuration error flag");
    change(0, 3, 0, 16, 1);
    check_config_error();
    tests.traffic(PROFILE_SATURATED, tests.length / 2);
    change(0, 0, 0, 16, 1);
    check_config_error();
  endtask

  // LATENCY TARGETS
  // The empty-buffer run puts module 0 alone in the mode with short packets on modules 1 and 2.
  // In repeater mode every second crossing sends, and the buffer is empty before each of them.
  task target_latency();
    bit [1:0] mode = 2'(tests.plusarg("MODE", 1));
    string name = gdk_tb_model::mode_name[mode];
    gdk_tb_config settings = with_modes(tests.standard(), mode, 0, 0, 16, 2);
    settings.ref_latency = 2;
    foreach (env.stimulus.lane[i]) begin
      env.stimulus.lane[i].latency = 2;
      env.stimulus.lane[i].phase   = i % 2;
    end
    start(settings);
    env.generator.mean = '{1.0, 1.0, 1.0};
    env.generator.set_profile(PROFILE_POISSON);
    env.scoreboard.latency_max = 0;
    env.crossings(200);
    tests.target($sformatf("latency_%s_empty_cycles", name), env.scoreboard.latency_max, 16,
                 env.scoreboard.latency_max <= 16);
    if (mode == 3) begin
      env.check(cover_hits("repeater_sending") > 0, "no repeater packet was due to send");
    end

    // Every module in the mode, with a period of 1 every crossing sends
    change(mode, mode, mode, 16, 1);
    env.generator.set_profile(PROFILE_SATURATED);
    env.crossings(40);
    env.scoreboard.latency_max = 0;
    env.scoreboard.peak_total = 0;
    env.crossings(tests.length);
    tests.target($sformatf("latency_%s_full_cycles", name), env.scoreboard.latency_max, 80,
                 env.scoreboard.latency_max <= 80);
    env.check(env.scoreboard.peak_total + 3 * settings.headroom() + 21 >= settings.limit(),
              $sformatf("the buffer never filled, %0d words at most", env.scoreboard.peak_total));
  endtask

  task run(string name);
    case (name)
      "mode_each": each_module();
      "mode_mixed": mixed();
      "mode_best_choice": best_choice();
      "mode_super_cell": super_cell();
      "mode_repeater": repeater();
      "mode_change": change_saturated();
      "mode_truncation": truncation();
      "mode_buffer_reset": buffer_reset();
      "mode_spread": spread();
      "mode_cell_write": cell_write();
      "mode_invalid": invalid();
      "mode_minimal": minimal();
      "target_latency_modes": target_latency();
      default: $fatal(1, "unknown mode test %s", name);
    endcase
    stop();
  endtask

endclass

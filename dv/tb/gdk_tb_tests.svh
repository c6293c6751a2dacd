class gdk_tb_tests;

  localparam bit [21:0] KeepThreshold = 22'd16384;  // unity gain keeps codes 0x40 and up

  gdk_tb_env env;
  string name;
  int unsigned length;  // crossings of the main traffic phase
  bit counters_exact = 1'b1;  // no packet left the comparison since the chip reset
  gdk_tb_mode_tests modes;
  gdk_tb_release_tests release_tests;
  gdk_tb_ecc_tests ecc_tests;

  function new(gdk_tb_env env, string name);
    this.env = env;
    this.name = name;
    modes = new(this);
    release_tests = new(this);
    ecc_tests = new(this);
    env.registers.track(env.stimulus);
    if (!$value$plusargs("CROSSINGS=%d", length)) length = 600;
  endfunction

  // SETTINGS
  function gdk_tb_config standard(int unsigned lanes = 12);
    gdk_tb_config settings = new();
    settings.out_lanes = lanes;
    settings.set_threshold_all(KeepThreshold);
    if (settings.config_error() && !settings.lanes_invalid() && settings.limit() >= 3 * settings.headroom()) begin
      settings.set_equal_limits((settings.limit() - 3 * settings.headroom()) / 3,
                                settings.headroom());
    end
    return settings;
  endfunction

  // Largest valid equal reservations, caps at the headroom
  function void largest_equal(gdk_tb_config settings);
    settings.set_equal_limits((settings.limit() - 3 * settings.headroom()) / 3,
                              settings.headroom());
  endfunction

  // Fewest lanes that leave three modules a reservation
  function int unsigned smallest_lanes();
    gdk_tb_config settings = new();
    for (int unsigned lanes = 1; lanes < settings.lane_limit; lanes++) begin
      settings.out_lanes = lanes;
      if (settings.limit() > 3 * settings.headroom()) return lanes;
    end
    return settings.lane_limit;
  endfunction

  function int unsigned plusarg(string key, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({key, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task bring_up(gdk_tb_config settings);
    env.chip_reset();
    env.configure(settings);
    env.start_traffic();
  endtask

  task traffic(gdk_tb_profile_e profile, int unsigned count);
    env.generator.set_profile(profile);
    env.crossings(count);
  endtask

  function void target(string target_name, real value, real limit, bit pass);
    $display("TARGET %s value=%0g limit=%0g %s", target_name, value, limit, pass ? "PASS" : "FAIL");
    env.check(pass, $sformatf("target %s missed: %0g against %0g", target_name, value, limit));
  endfunction

  // Access after a reset
  task read_after_reset(bit [15:0] address, int unsigned bytes, output longint unsigned value);
    env.registers.read(address, bytes, value);
    env.check(env.i2c.last_acked, $sformatf(
              "no acknowledge for register %04h after a reset", address));
  endtask

  // CONFIGURATION AND PROFILES
  task identity();
    longint unsigned value;
    env.i2c.set_rate(I2C_FAST_PLUS);
    env.chip_reset();
    env.registers.read(gdk_pkg::RegChipId, 1, value);
    env.check(value == gdk_pkg::ChipIdValue, $sformatf("chip id %02h", value));
    env.registers.read(gdk_pkg::RegRevision, 1, value);
    env.check(value == gdk_pkg::RevisionValue, $sformatf("revision %02h", value));
    env.registers.write(gdk_pkg::RegReservation + 2, 16'h0123, 2);
    env.registers.read(gdk_pkg::RegReservation + 2, 2, value);
    env.check(value == 16'h0123, $sformatf("reservation read back %04h", value));
    env.registers.write(gdk_pkg::RegThreshold + 4 * 77, 32'h0012_3456, 4);
    env.registers.read(gdk_pkg::RegThreshold + 4 * 77, 4, value);
    env.check(value == 32'h0012_3456, $sformatf("threshold read back %08h", value));
    env.registers.write(16'h3FFE, 16'hA55A, 2);
    env.check(env.i2c.last_acked, "write to an unmapped address not acknowledged");
    env.registers.read(16'h3FFE, 2, value);
    env.check(value == 0 && env.i2c.last_acked, $sformatf("unmapped address read %04h", value));
    env.chip.reservation[1]   = 16'h0123;
    env.chip.threshold[1][29] = 22'h12_3456;
    env.start_traffic();
    traffic(PROFILE_QUIET, 100);
  endtask

  task profiles();
    bring_up(standard());
    env.generator.mean = '{4.0, 2.0, 6.0};
    traffic(PROFILE_QUIET, length / 5);
    traffic(PROFILE_POISSON, length / 5);
    traffic(PROFILE_BURST, length / 5);
    traffic(PROFILE_HOT, length / 5);
    traffic(PROFILE_SATURATED, length / 5);
  endtask

  task lanes();
    gdk_tb_config settings = standard(plusarg("LANES", 12));
    if (settings.config_error()) begin
      env.overflow_allowed = 1'b1;
      env.scoreboard.drops_allowed = 1'b1;
    end
    bring_up(settings);
    env.generator.mean = '{2.0, 1.0, 3.0};
    traffic(PROFILE_POISSON, length / 2);
    traffic(PROFILE_BURST, length / 2);
  endtask

  task threshold_edge();
    gdk_tb_config settings = standard();
    foreach (settings.threshold[m, c]) begin
      settings.gain[m][c] = 12'($urandom_range(12'hFFF, 12'h400));
      settings.threshold[m][c] =
          22'(gdk_tb_format::calibrate(7'($urandom_range(127, 1)), settings.gain[m][c]));
    end
    bring_up(settings);
    traffic(PROFILE_EDGE, length);
  endtask

  task gain_extremes();
    gdk_tb_config settings = standard();
    foreach (settings.gain[m, c]) begin
      case ((c + m) % 4)
        0: settings.gain[m][c] = 12'h000;
        1: settings.gain[m][c] = 12'hFFF;
        2: settings.gain[m][c] = 12'h800;
        default: settings.gain[m][c] = 12'($urandom());
      endcase
      if (c % 24 == 0) settings.threshold[m][c] = '0;
      if (c % 24 == 1) settings.threshold[m][c] = 22'h3F_FFFF;
    end
    bring_up(settings);
    env.generator.mean = '{8.0, 8.0, 8.0};
    traffic(PROFILE_POISSON, length / 2);
    traffic(PROFILE_SATURATED, length / 2);
  endtask

  task masks();
    gdk_tb_config settings = standard();
    settings.mask[0] = {$urandom(), $urandom()};
    settings.mask[1] = 48'hFFFF_0000_FFFF;
    settings.mask[2] = 48'h8000_0000_0001;
    bring_up(settings);
    env.generator.mean = '{12.0, 12.0, 12.0};
    traffic(PROFILE_POISSON, length / 2);
    traffic(PROFILE_SATURATED, length / 2);
  endtask

  // A module at 48 cells while another flips between 0 and 48
  task flip();
    bring_up(standard());
    env.generator.profile = '{PROFILE_SATURATED, PROFILE_FLIP, PROFILE_POISSON};
    env.crossings(length);
  endtask

  // Cell settings under traffic
  task cell_write();
    bring_up(standard());
    env.generator.mean = '{10.0, 10.0, 10.0};
    env.generator.set_profile(PROFILE_POISSON);
    env.crossings(50);
    for (int i = 0; i < 16; i++) begin
      int unsigned  m = $urandom_range(2, 0);
      int unsigned  c = $urandom_range(47, 0);
      int unsigned  from = env.stimulus.crossing;
      gdk_tb_config next = env.chip.copy();
      if (i % 2 == 0) next.gain[m][c] = 12'($urandom());
      else
        next.threshold[m][c] = 22'(gdk_tb_format::calibrate(
            7'($urandom_range(127, 0)), next.gain[m][c]
        ));
      env.registers.write_cells(next, env.chip);
      env.chip = next;
      env.content_changed(from);
      env.crossings(30);
    end
    env.crossings(length);
  endtask

  // LANE EVENTS
  task relock_burst();
    gdk_tb_config settings = standard();
    int unsigned  event_crossing;
    settings.lock_bad = 2;
    env.lanes_clean   = 1'b0;
    bring_up(settings);
    env.generator.burst_length = 60;
    env.generator.burst_gap = 40;
    traffic(PROFILE_BURST, 120);
    while (env.stimulus.crossing % 100 < 20) env.crossings(1);
    event_crossing = env.stimulus.crossing;
    env.scoreboard.loosen(3'b001, event_crossing - 2, event_crossing + 40);
    env.stimulus.repeat_word(5);
    env.crossings(length);
  endtask

  task slip_word();
    int unsigned event_crossing;
    env.lanes_clean = 1'b0;
    bring_up(standard());
    traffic(PROFILE_POISSON, 100);
    event_crossing = env.stimulus.crossing;
    env.scoreboard.loosen(3'b010, event_crossing - 2, event_crossing + 40);
    env.stimulus.repeat_word(17);
    env.crossings(120);
    event_crossing = env.stimulus.crossing;
    env.scoreboard.loosen(3'b100, event_crossing - 2, event_crossing + 40);
    env.stimulus.lane[30].slip = 7;
    env.crossings(120);
    event_crossing = env.stimulus.crossing;
    env.scoreboard.loosen(3'b001, event_crossing - 2, event_crossing + 40);
    env.stimulus.lane[3].corrupt[event_crossing+3] = 4'h5;
    env.crossings(120);
    event_crossing = env.stimulus.crossing;
    env.scoreboard.loosen(3'b010, event_crossing - 2, event_crossing + 40);
    env.stimulus.lane[20].missing[event_crossing+3] = 1'b1;
    env.crossings(length);
  endtask

  // Whole delay range
  task latency_spread();
    gdk_tb_config settings = standard();
    settings.ref_latency = plusarg("REFLAT", 7);
    foreach (env.stimulus.lane[i]) begin
      env.stimulus.lane[i].latency = plusarg("SPREAD", 8) ? (i * 5) % plusarg("SPREAD", 8) :
          plusarg("LATENCY", 0);
      env.stimulus.lane[i].phase = plusarg("PHASES", 1) ? i % 3 == 0 : 0;
    end
    bring_up(settings);
    traffic(PROFILE_POISSON, length);
  endtask

  // A lane out of delay range gives zero cells and the error flag on every packet of its module.
  task lane_range();
    gdk_tb_config settings = standard();
    longint unsigned value;
    env.lanes_clean = 1'b0;
    settings.ref_latency = 9;
    settings.dead_lanes[5] = 1'b1;
    foreach (env.stimulus.lane[i]) env.stimulus.lane[i].latency = (i == 5) ? 0 : 3;
    bring_up(settings);
    env.generator.mean = '{12.0, 12.0, 12.0};
    traffic(PROFILE_POISSON, length);
    env.registers.read(gdk_pkg::RegLaneLock, 5, value);
    env.check(value == (36'hF_FFFF_FFFF & ~36'h20), $sformatf("lane lock register %09h", value));
    env.check(env.collector.status.size() > 0 && env.collector.status[$].unlocked,
              "status word does not show the lane out of range");
  endtask

  // RESETS UNDER TRAFFIC
  task reset_counter();
    longint unsigned value;
    bring_up(standard());
    traffic(PROFILE_SATURATED, 100);
    env.stimulus.send(4'h1);
    env.crossings(1);
    env.cycles(2);
    read_after_reset(gdk_pkg::RegXid, 1, value);
    env.check(value < 32, $sformatf("crossing id register %0d", value));
    traffic(PROFILE_POISSON, length);
  endtask

  task reset_link();
    longint unsigned value;
    int unsigned event_crossing;
    env.lanes_clean = 1'b0;
    bring_up(standard());
    traffic(PROFILE_POISSON, 100);
    event_crossing = env.stimulus.crossing;
    env.scoreboard.loosen(3'b111, event_crossing - 8, event_crossing + 30);
    env.stimulus.send(4'h3);
    env.crossings(1);
    env.cycles(2);
    read_after_reset(gdk_pkg::RegLaneLock, 1, value);
    traffic(PROFILE_POISSON, length);
  endtask

  task reset_buffer();
    longint unsigned value;
    counters_exact = 1'b0;
    env.lock_crossings = 24;
    bring_up(standard(4));
    traffic(PROFILE_SATURATED, 100);
    env.apply_staged();
    env.cycles(1);
    read_after_reset(gdk_pkg::RegStatus, 1, value);
    traffic(PROFILE_POISSON, length);
  endtask

  // The block leaves reset two cycles after rst_n rises, and the strobe, the lanes and I2C start there.
  task reset_chip();
    longint unsigned value;
    counters_exact  = 1'b0;
    env.lanes_clean = 1'b0;
    bring_up(standard());
    traffic(PROFILE_SATURATED, 60);
    env.chip_reset_quiet_ports();
    env.stimulus.running = 1'b1;
    read_after_reset(gdk_pkg::RegChipId, 1, value);
    env.check(value == gdk_pkg::ChipIdValue, $sformatf(
              "chip id %02h right after a chip reset", value));
    read_after_reset(gdk_pkg::RegThreshold, 4, value);
    env.check(value == 32'h3F_FFFF, $sformatf("threshold after chip reset %08h", value));
    env.registers.read(gdk_pkg::RegPhaseErrors, 2, value);
    env.check(value == 0, $sformatf(
              "%0d phase errors with the first strobe right after reset", value));
    env.chip = new();
    env.configure(standard());
    env.start_traffic();
    traffic(PROFILE_POISSON, length);
  endtask

  // Snapshot and orbit reset under traffic
  task snapshot();
    longint unsigned value;
    bring_up(standard());
    traffic(PROFILE_POISSON, 3600);
    env.stimulus.send(4'h2);
    env.crossings(2);
    env.registers.read(gdk_pkg::RegOrbit, 4, value);
    env.check(value == 0, $sformatf("orbit counter %0d after an orbit reset", value));
    for (int round = 0; round < 3; round++) begin
      int unsigned taken;
      env.stimulus.send(4'h5, 3);
      env.crossings(5);
      taken = env.stimulus.snapshot_crossing;
      for (int k = 0; k < 4; k++) begin
        int unsigned lane = (11 * round + 9 * k + 4) % 36;
        env.registers.read(gdk_pkg::RegSnapWord + 16'(4 * lane), 4, value);
        env.check(value == env.stimulus.snapshot_word[lane], $sformatf(
                  "snapshot lane %0d holds %08h, lane sent %08h",
                  lane,
                  value,
                  env.stimulus.snapshot_word[lane]
                  ));
      end
      env.registers.read(gdk_pkg::RegSnapXid, 1, value);
      env.check(value == 5'(taken + 1 - env.stimulus.zero_crossing), $sformatf(
                "snapshot crossing id %0d, expected %0d",
                value,
                5'(taken + 1 - env.stimulus.zero_crossing)
                ));
      env.registers.read(gdk_pkg::RegSnapBunch, 2, value);
      env.check(
          value == (taken + 1 - env.stimulus.zero_crossing) % 3564, $sformatf(
          "snapshot bunch %0d, expected %0d", value, (taken + 1 - env.stimulus.zero_crossing) % 3564
          ));
      traffic(PROFILE_POISSON, 50);
    end
    traffic(PROFILE_POISSON, length);
  endtask

  // Every cause of the configuration error, one at a time, with traffic running
  task config_errors();
    longint unsigned value;
    gdk_tb_config step;
    bring_up(standard());
    env.registers.read(gdk_pkg::RegBuild, 1, value);
    env.chip.modes_built = value != 0;
    env.check(value == (env.chip.modes_built ? 8'h0F : 8'h00), $sformatf(
              "build register %02h", value));
    traffic(PROFILE_POISSON, 20);
    for (int cause = 0; cause < 10; cause++) begin
      step = env.chip.copy();
      case (cause)
        0: step.cap[1] = 10;
        1: step.set_equal_limits(128, 96);
        2: step.out_lanes = 0;
        3: step.out_lanes = 13;
        4: step.bc_count = 0;
        5: step.bc_count = 17;
        6: step.rpt_period = 0;
        7: step.mode = '{0, 1, 2};
        8: step.ae_width = 0;
        default: step.ae_width = 9;
      endcase
      if (cause == 7 && env.chip.modes_built) continue;
      if (cause < 4) env.stage(step);
      else if (cause < 8) env.set_modes(step);
      else env.set_autoencoder(step);
      env.registers.read(gdk_pkg::RegConfigError, 1, value);
      check_error_bits(value, step, cause == 2 || cause == 3);
      traffic(PROFILE_POISSON, 40);
      step = standard();
      if (cause < 4) env.stage(step);
      else if (cause < 8) env.set_modes(step);
      else env.set_autoencoder(step);
      env.registers.read(gdk_pkg::RegConfigError, 1, value);
      check_error_bits(value, env.chip, 1'b0);
    end
    traffic(PROFILE_POISSON, length);
  endtask

  // Bits 0 and 1 are left to the design for a lane count out of range.
  function void check_error_bits(bit [7:0] value, gdk_tb_config settings, bit lanes_only);
    bit [6:0] wanted = settings.error_bits();
    bit [6:0] mask = lanes_only ? 7'b1111100 : 7'b1111111;
    env.check((value[6:0] & mask) == (wanted & mask) && value[7] == 0, $sformatf(
              "configuration error causes %07b, expected %07b", value[6:0], wanted));
  endfunction

  // DESIGN REVIEW CASES
  task dr1_invalid();
    gdk_tb_config settings = standard();
    settings.set_equal_limits(128, 96);
    env.overflow_allowed = 1'b1;
    env.scoreboard.drops_allowed = 1'b1;
    bring_up(settings);
    env.check(settings.config_error(), "reservations 128/128/128 must be invalid");
    traffic(PROFILE_SATURATED, length);
  endtask

  task dr1_valid();
    gdk_tb_config settings = standard();
    largest_equal(settings);
    bring_up(settings);
    env.check(!settings.config_error(), $sformatf("%s must be valid", settings.describe()));
    traffic(PROFILE_SATURATED, length);
    env.check(env.scoreboard.decisions > 0, "no allocator decision was checked");
  endtask

  task dr2();
    gdk_tb_config settings = standard(plusarg("LANES", 4));
    settings.enable = 3'(plusarg("ENABLE", 7));
    if (settings.config_error()) begin
      env.overflow_allowed = 1'b1;
      env.scoreboard.drops_allowed = 1'b1;
    end
    bring_up(settings);
    traffic(PROFILE_SATURATED, length);
    env.check(env.scoreboard.latency_max <= 80 || settings.config_error(), $sformatf(
              "latency %0d cycles over the full-buffer bound", env.scoreboard.latency_max));
  endtask

  // Buffer reset while long packets are on a narrow output
  task dr4();
    counters_exact = 1'b0;
    bring_up(standard(4));
    for (int round = 0; round < 4; round++) begin
      traffic(PROFILE_SATURATED, 50 + round * 7);
      env.cycles(round % 2);
      env.apply_staged();
      read_after_reset(gdk_pkg::RegStatus, 1, env.registers.last_value);
    end
    traffic(PROFILE_POISSON, length);
  endtask

  // Staged limits written under traffic apply only at the switch
  task dr5();
    gdk_tb_config staged;
    counters_exact = 1'b0;
    bring_up(standard());
    env.generator.profile = '{PROFILE_SATURATED, PROFILE_SATURATED, PROFILE_POISSON};
    env.crossings(100);
    staged = env.chip.copy();
    staged.enable = 3'b011;
    staged.out_lanes = 8;
    staged.reservation = '{100, 60, 0};
    staged.cap = '{64, 100, 32};
    env.stage(staged);
    env.crossings(100);
    env.apply_staged();
    env.crossings(length);
    staged = env.chip.copy();
    staged.enable = 3'b111;
    staged.out_lanes = 12;
    staged.set_equal_limits(40, 80);
    env.stage(staged);
    env.crossings(50);
    env.apply_staged();
    env.crossings(length);
  endtask

  // Reference latency change
  task dr8();
    longint unsigned earlier;
    env.lanes_clean = 1'b0;
    bring_up(standard());
    traffic(PROFILE_POISSON, 200);
    env.registers.write(gdk_pkg::RegRefLatency, 5, 1);
    env.chip.ref_latency = 5;
    traffic(PROFILE_POISSON, 200);
    earlier = env.scoreboard.latency_max;
    env.crossings(40);
    env.scoreboard.disarm();
    env.stimulus.send(4'h3);
    env.crossings(2);
    env.sync(2 * env.lock_crossings);
    traffic(PROFILE_QUIET, 100);
    env.check(env.scoreboard.latency_max == earlier + 2, $sformatf(
              "latency %0d cycles after raising the reference latency, %0d before",
              env.scoreboard.latency_max,
              earlier
              ));
  endtask

  // Strobe and command errors
  task dr10();
    longint unsigned value;
    bring_up(standard());
    traffic(PROFILE_POISSON, 50);
    for (int i = 0; i < 8; i++) begin
      env.stimulus.off_phase[env.stimulus.crossing+5+9*i] = (i % 2) ? 8'h4B : 8'h1E;
      env.stimulus.missing[env.stimulus.crossing+9+9*i]   = 1'b1;
      env.stimulus.raw_word[env.stimulus.crossing+7+9*i]  = 8'h4C;
    end
    traffic(PROFILE_POISSON, 120);
    env.registers.read(gdk_pkg::RegPhaseErrors, 2, value);
    env.check(value == env.stimulus.off_phase_sent + env.stimulus.missing_sent, $sformatf(
              "phase errors counted %0d, sent %0d",
              value,
              env.stimulus.off_phase_sent + env.stimulus.missing_sent
              ));
    env.registers.read(gdk_pkg::RegFcErrors, 2, value);
    env.check(value == env.stimulus.invalid_sent, $sformatf(
              "fast-command errors counted %0d, sent %0d", value, env.stimulus.invalid_sent));
    traffic(PROFILE_POISSON, length);
  endtask

  // Buffer resets whose reset row is a status row, with an empty buffer and behind long packets
  task reset_status_row();
    counters_exact = 1'b0;
    bring_up(standard(plusarg("LANES", 12)));
    for (int round = 0; round < 4; round++) begin
      traffic((round % 2) ? PROFILE_SATURATED : PROFILE_QUIET, 40);
      while ((env.stimulus.crossing + 1) % 8 != 0) env.crossings(1);
      env.apply_staged();
      env.crossings(30);
    end
    traffic(PROFILE_POISSON, length);
  endtask

  // New lane count at the switch row, status rows keep their places
  task buffer_switch();
    gdk_tb_config staged;
    counters_exact = 1'b0;
    bring_up(standard());
    traffic(PROFILE_BURST, 150);
    staged = standard(7);
    env.stage(staged);
    env.apply_staged();
    traffic(PROFILE_POISSON, 200);
    env.check(env.collector.switch_rows.size() == 0 && env.scoreboard.switch_known,
              "no switch row was seen");
    env.check(env.collector.lanes == 7, $sformatf(
              "lane count %0d after the switch", env.collector.lanes));
    traffic(PROFILE_SATURATED, length);
  endtask

  // TARGETS
  task target_truncation();
    real rate;
    int unsigned truncated;
    int unsigned packets;
    bring_up(standard());
    env.generator.mean = '{4.0, 4.0, 4.0};
    traffic(PROFILE_POISSON, length);
    for (int m = 0; m < 3; m++) begin
      truncated += env.scoreboard.truncated_packets[m];
      packets += env.scoreboard.truncated_packets[m] + env.scoreboard.full_packets[m];
    end
    rate = 100.0 * truncated / packets;
    target("truncation_percent", rate, 0.1, rate < 0.1);
  endtask

  task target_fairness();
    gdk_tb_config settings = standard();
    int unsigned most;
    int unsigned least;
    real spread;
    largest_equal(settings);
    bring_up(settings);
    traffic(PROFILE_SATURATED, length);
    most  = env.scoreboard.full_packets[0];
    least = most;
    for (int m = 1; m < 3; m++) begin
      if (env.scoreboard.full_packets[m] > most) most = env.scoreboard.full_packets[m];
      if (env.scoreboard.full_packets[m] < least) least = env.scoreboard.full_packets[m];
    end
    spread = (most == 0) ? 100.0 : 100.0 * real'(most - least) / real'(most);
    target("fairness_percent", spread, 2.0, most > 0 && spread <= 2.0);
  endtask

  task target_isolation();
    gdk_tb_config settings = standard();
    int unsigned  shared = (settings.limit() - 3 * settings.headroom() - 120) / 2;
    settings.reservation = '{shared, shared, 120};
    settings.cap = '{64, 64, settings.headroom()};
    bring_up(settings);
    env.check(!settings.config_error(), $sformatf("%s must be valid", settings.describe()));
    env.scoreboard.never_truncate = 3'b100;
    env.generator.mean = '{0.0, 0.0, 1.0};
    env.generator.profile = '{PROFILE_SATURATED, PROFILE_SATURATED, PROFILE_HOT};
    env.crossings(length);
    target("isolation_truncations", env.scoreboard.truncated_packets[2], 0,
           env.scoreboard.truncated_packets[2] == 0 && env.scoreboard.truncated_packets[0] > 0);
  endtask

  // Module 2 brings its buffered words, the new packet included, exactly to its reservation while
  // modules 0 and 1 saturate with caps as large as the pool. Modules 0 and 1 keep the reservation
  // that one-word packets need, the three crossings decided ahead of a drain and the new one.
  task target_isolation_edge();
    gdk_tb_config settings = standard(
        plusarg("SMALLEST", 0) ? smallest_lanes() : plusarg("LANES", 12)
    );
    int unsigned room = settings.limit() - 3 * settings.headroom();
    int unsigned reserve = (room < 72) ? room - 8 : 64;
    settings.reservation = '{(room - reserve) / 2, (room - reserve) / 2, reserve};
    settings.cap = '{settings.pool(), settings.pool(), settings.headroom()};
    foreach (env.stimulus.lane[i]) env.stimulus.lane[i].latency = 1;
    bring_up(settings);
    env.check(!settings.config_error(), $sformatf("%s must be valid", settings.describe()));

    env.scoreboard.never_truncate = 3'b100;
    env.generator.profile[0] = PROFILE_SATURATED;
    env.generator.profile[1] = PROFILE_SATURATED;
    env.edge_module = 2;
    env.crossings(length);
    env.edge_module = -1;
    $display("isolation edge: %s, edge reached %0d times", settings.describe(),
             env.scoreboard.edge_hits[2]);
    target("isolation_edge_truncations", env.scoreboard.truncated_packets[2], 0,
           env.scoreboard.truncated_packets[2] == 0 && env.scoreboard.truncated_packets[0] > 0);
    target("isolation_edge_crossings", env.scoreboard.edge_hits[2], 1,
           env.scoreboard.edge_hits[2] > 0);
  endtask

  // Module 2 has no reservation and the smallest valid cap, so it truncates in every crossing
  // behind modules 0 and 1, which saturate with caps as large as the pool. Its one-word packets
  // must never be dropped while the buffer stays full.
  task headroom_behind();
    gdk_tb_config settings = standard(plusarg("LANES", 12));
    int unsigned  room = settings.limit() - 3 * settings.headroom();
    settings.reservation = '{room / 2, room - room / 2, 0};
    settings.cap = '{settings.pool(), settings.pool(), settings.headroom()};
    // Module 2 truncates from its first packet, before the comparison starts, so the module
    // counters cannot be compared exactly at the end.
    counters_exact = 1'b0;
    bring_up(settings);
    env.check(!settings.config_error(), $sformatf("%s must be valid", settings.describe()));

    env.scoreboard.peak_total = 0;
    traffic(PROFILE_SATURATED, length);
    $display("headroom behind: %s, peak %0d words, module 2 truncated %0d times",
             settings.describe(), env.scoreboard.peak_total, env.scoreboard.truncated_packets[2]);
    for (int m = 0; m < 3; m++) begin
      env.check(
          env.scoreboard.drops_seen[m] == 0, $sformatf(
          "module %0d: %0d packets dropped under a valid setting", m, env.scoreboard.drops_seen[m]
          ));
    end
    env.check(env.scoreboard.truncated_packets[2] + 32 >= length, $sformatf(
              "module 2 truncated only %0d times in %0d crossings",
              env.scoreboard.truncated_packets[2],
              length
              ));
    env.check(env.scoreboard.peak_total + 3 * settings.headroom() + 21 >= settings.limit(),
              $sformatf("the buffer never filled, %0d words at most", env.scoreboard.peak_total));
  endtask

  task target_latency();
    gdk_tb_config settings = standard();
    longint unsigned empty_latency;
    settings.ref_latency = 2;
    foreach (env.stimulus.lane[i]) begin
      env.stimulus.lane[i].latency = 2;
      env.stimulus.lane[i].phase   = i % 2;
    end
    bring_up(settings);
    env.generator.mean = '{1.0, 1.0, 1.0};
    traffic(PROFILE_POISSON, 200);
    empty_latency = env.scoreboard.latency_max;
    target("latency_empty_cycles", empty_latency, 16, empty_latency <= 16);
    env.scoreboard.latency_max = 0;
    traffic(PROFILE_SATURATED, length);
    target("latency_full_cycles", env.scoreboard.latency_max, 80, env.scoreboard.latency_max <= 80);
    // Full packets leave the headroom of every module free, so the buffer is full within one packet
    // of T - E * H.
    env.check(env.scoreboard.peak_total + 3 * settings.headroom() + 21 >= settings.limit(),
              $sformatf("the buffer never filled, %0d words at most", env.scoreboard.peak_total));
  endtask

  // Module counters after the traffic has gone quiet, when no truncation can still be under way
  task check_counters();
    logic [7:0] data[$];
    int unsigned seen_before[3];
    longint unsigned status;
    env.check(env.scoreboard.presync_truncated == 0,
              "truncated packet before the comparison started");

    // Sticky lock loss only after lane events, sticky fast-command error only after strobe errors
    env.registers.read(gdk_pkg::RegStatus, 1, status);
    env.check(
        status[0] == env.chip.config_error() && !status[1] && status[2] &&
                  (!env.lanes_clean || !status[3]) &&
                  status[4] == (env.stimulus.invalid_sent + env.stimulus.off_phase_sent +
                                env.stimulus.missing_sent != 0),
        $sformatf("status register %02h", status));

    for (int m = 0; m < 3; m++) begin
      longint unsigned packets;
      longint unsigned truncations;
      longint unsigned drops;

      // One burst latches each counter at its byte 0, while packets keep coming during the read.
      seen_before[m] = env.scoreboard.full_packets[m];
      env.i2c.read(env.registers.device,
                   gdk_pkg::RegModuleCounters + 16'(gdk_pkg::ModCntStride * m), 10, data);
      packets = {data[3], data[2], data[1], data[0]};
      truncations = {data[7], data[6], data[5], data[4]};
      drops = {data[9], data[8]};
      env.check(truncations == env.scoreboard.truncated_packets[m], $sformatf(
                "module %0d truncation counter %0d, %0d truncated packets seen",
                m,
                truncations,
                env.scoreboard.truncated_packets[m]
                ));
      env.check(drops == 0, $sformatf("module %0d drop counter %0d", m, drops));
      env.check(
          packets >= seen_before[m] &&
                    packets <= env.scoreboard.full_packets[m] + env.scoreboard.presync + 64,
          $sformatf(
          "module %0d packet counter %0d outside %0d to %0d",
          m,
          packets,
          seen_before[m],
          env.scoreboard.full_packets[m] + env.scoreboard.presync + 64
          ));
    end
  endtask

  // Upsets under traffic
  task upsets();
    gdk_tb_config settings = standard();
    longint unsigned first;
    longint unsigned last;
    longint unsigned value;
    settings.gain[0][17] = 12'h9A5;
    settings.threshold[2][4] = 22'h00_5000;
    settings.mask[1] = 48'h0000_0000_00F0;
    bring_up(settings);
    env.generator.mean = '{6.0, 6.0, 6.0};
    traffic(PROFILE_POISSON, 100);
    env.registers.read(gdk_pkg::RegUpsets, 2, first);
    for (int i = 0; i < 12; i++) begin
      int unsigned target = i % 4;
      int unsigned width = (target == 0) ? 12 : (target == 1) ? 22 : (target == 2) ? 3 : 48;
      env.upset(target, i % 3, $urandom_range(width - 1, 0));
      env.crossings(30);
    end
    env.registers.read(gdk_pkg::RegUpsets, 2, last);
    env.check(last - first == 12, $sformatf(
              "upset counter went from %0d to %0d after 12 upsets", first, last));
    env.registers.read(gdk_pkg::RegGain + 2 * 17, 2, value);
    env.check(value == 12'h9A5, $sformatf("gain 17 reads %03h after its upsets", value));
    env.registers.read(gdk_pkg::RegThreshold + 4 * 100, 4, value);
    env.check(value == 22'h00_5000, $sformatf("threshold 100 reads %06h after its upsets", value));
    env.registers.read(gdk_pkg::RegMask + 8, 6, value);
    env.check(value == 48'h0000_0000_00F0, $sformatf("mask 1 reads %012h after its upsets", value));
    traffic(PROFILE_POISSON, length);
  endtask

  task run();
    case (name)
      "identity": identity();
      "profiles": profiles();
      "lanes": lanes();
      "threshold_edge": threshold_edge();
      "gain_extremes": gain_extremes();
      "masks": masks();
      "flip": flip();
      "cell_write": cell_write();
      "relock_burst": relock_burst();
      "slip_word": slip_word();
      "latency_spread": latency_spread();
      "reset_counter": reset_counter();
      "reset_link": reset_link();
      "reset_buffer": reset_buffer();
      "reset_chip": reset_chip();
      "dr1_invalid": dr1_invalid();
      "dr1_valid": dr1_valid();
      "headroom_behind": headroom_behind();
      "dr2": dr2();
      "dr4": dr4();
      "dr5": dr5();
      "dr8": dr8();
      "dr10": dr10();
      "buffer_switch": buffer_switch();
      "reset_status_row": reset_status_row();
      "upsets": upsets();
      "snapshot": snapshot();
      "lane_range": lane_range();
      "config_errors": config_errors();
      "target_truncation": target_truncation();
      "target_fairness": target_fairness();
      "target_isolation": target_isolation();
      "target_isolation_edge": target_isolation_edge();
      "target_latency": target_latency();
      "mode_each", "mode_mixed", "mode_best_choice", "mode_super_cell", "mode_repeater",
          "mode_change", "mode_truncation", "mode_buffer_reset", "mode_invalid", "mode_minimal",
          "mode_spread", "mode_cell_write", "target_latency_modes":
      modes.run(name);
      "repeater_link", "counter_pair", "relock_exact", "count_link": release_tests.run(name);
      "ecc_single", "ecc_header", "ecc_field", "ecc_armed_idle", "ecc_reset_armed", "ecc_disabled",
          "ecc_same_cycle", "ecc_reset_count", "ecc_flip", "ecc_counters":
      ecc_tests.run(name);
      "ae_profiles", "ae_truncation", "ae_switch", "ae_minimal", "ae_example",
          "target_latency_ae": begin
        gdk_tb_ae_tests ae_tests = new(this);
        ae_tests.run(name);
      end
      "ae_extremes": begin
        gdk_tb_ae_extreme_tests extreme_tests = new(this);
        extreme_tests.run(name);
      end
      "ae_writes": begin
        gdk_tb_ae_writes_tests writes_tests = new(this);
        writes_tests.run(name);
      end
      "ae_upsets", "ae_resets", "ae_isolation": begin
        gdk_tb_ae_traffic_tests traffic_tests = new(this);
        traffic_tests.run(name);
      end
      "flag_reset": begin
        gdk_tb_flag_tests flag_tests = new(this);
        flag_tests.run(name);
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
    env.drain();
    if (counters_exact && !env.overflow_allowed) check_counters();
    ecc_tests.check_ecc_counters();
    env.report(name);
  endtask

endclass

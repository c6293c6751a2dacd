class gdk_tb_ae_tests;

  gdk_tb_tests tests;
  gdk_tb_env env;

  function new(gdk_tb_tests tests);
    this.tests = tests;
    this.env = tests.env;
  endfunction

  function int unsigned cover_hits(string name);
    return gdk_tb_cover::hits.exists(name) ? gdk_tb_cover::hits[name] : 0;
  endfunction

  // SETTINGS
  // Thresholds stay at their reset value, which keeps no cell at unity gain, because writing all
  // 144 of them would cost 576 I2C bytes.
  function gdk_tb_config base();
    gdk_tb_config settings = new();
    return settings;
  endfunction

  // Sparse random set. Each chosen filter reads one channel, and each chosen latent reads the
  // four outputs of one chosen filter. The convolution weights lean positive, so the activations
  // are seldom all zero, and the first latent has positive weights, so it reaches full scale
  // on high codes.
  function void random_weights(gdk_tb_config settings, int unsigned filter_count,
                               int unsigned latent_count);
    gdk_tb_ae_weights_t weights;
    int unsigned filters[$];
    while (filters.size() < filter_count) begin
      int unsigned f = $urandom_range(7, 0);
      if (!(f inside {filters})) filters.push_back(f);
    end
    foreach (filters[i]) begin
      int unsigned k = $urandom_range(2, 0);
      for (int y = 0; y < 3; y++) begin
        for (int x = 0; x < 3; x++) begin
          weights.conv_weight[filters[i]][k][y][x] = int'($urandom_range(31, 0)) - 8;
        end
      end
      weights.conv_bias[filters[i]] = int'($urandom_range(400, 0)) - 200;
    end
    for (int i = 0; i < latent_count; i++) begin
      int unsigned n = $urandom_range(15, 0);
      int unsigned f = filters[i%filter_count];
      for (int o = 4 * f; o < 4 * f + 4; o++) begin
        weights.dense_weight[n][o] = (i == 0) ? int'($urandom_range(31, 1)) :
            int'($urandom_range(63, 0)) - 32;
      end
      if (i < 2) weights.dense_bias[n] = int'($urandom_range(2000, 0)) - 1000;
    end
    settings.ae_weights = weights;
    settings.ae_shift1 = 4'($urandom_range(5, 3));
    settings.ae_shift2 = 5'($urandom_range(9, 7));
    $display("autoencoder weights: filters %p, Shift1 %0d, Shift2 %0d", filters, settings.ae_shift1,
             settings.ae_shift2);
  endfunction

  // Lanes at latency 2 with D = 2
  function void latency_lanes(gdk_tb_config settings);
    settings.ref_latency = 2;
    foreach (env.stimulus.lane[i]) begin
      env.stimulus.lane[i].latency = 2;
      env.stimulus.lane[i].phase   = i % 2;
    end
  endfunction

  // The generator draws kept codes from 0x40 up and the others below, as if the unity-gain
  // thresholds were set, so the occupancy profile shapes the network's input.
  function void shape_codes();
    gdk_tb_config shape = new();
    shape.set_threshold_all(gdk_tb_tests::KeepThreshold);
    env.generator.learn(shape);
  endfunction

  // The mode starts once the comparison runs and ends before the drain, as the fixed-length
  // modes do.
  task start(gdk_tb_config settings);
    gdk_tb_config first = settings.copy();
    first.ae_select = '0;
    env.chip_reset();
    env.configure(first, 1'b1);
    env.start_traffic();
    shape_codes();
    select(settings.ae_select);
  endtask

  // A random cycle puts the commits into both cycles of a crossing.
  task select(bit [2:0] modules, int width = -1);
    gdk_tb_config next = env.chip.copy();
    next.ae_select = modules;
    if (width >= 0) next.ae_width = 4'(width);
    env.cycles($urandom_range(1, 0));
    env.set_autoencoder(next);
  endtask

  task set_mode(bit [1:0] module0, bit [1:0] module1, bit [1:0] module2);
    gdk_tb_config next = env.chip.copy();
    next.set_modes(module0, module1, module2);
    env.cycles($urandom_range(1, 0));
    env.status_checked = 1'b0;
    env.registers.write(gdk_pkg::RegMode, {module2, module1, module0}, 1);
    env.chip.mode = next.mode;
    env.cycles(16);
    env.status_checked = 1'b1;
  endtask

  task stop();
    if (env.chip.mode[0] != 0 || env.chip.mode[1] != 0 || env.chip.mode[2] != 0) set_mode(0, 0, 0);
    if (env.chip.ae_select != 0) select(0);
  endtask

  task check_config_error();
    longint unsigned value;
    env.registers.read(gdk_pkg::RegConfigError, 1, value);
    tests.check_error_bits(8'(value), env.chip, 1'b0);
  endtask

  task check_build();
    longint unsigned value;
    env.registers.read(gdk_pkg::RegBuild, 1, value);
    env.check(value == 64'(env.stimulus.built), $sformatf(
              "build register %02h, the build has %04b", value, env.stimulus.built));
  endtask

  function void check_mode_seen(bit [2:0] modules);
    for (int m = 0; m < 3; m++) begin
      string name = $sformatf("mode_autoencoder_module_%0d", m);
      if (modules[m]) env.check(cover_hits(name) > 0, $sformatf("no packet expected for %s", name));
    end
    env.check(cover_hits("ae_latent_nonzero") > 0, "every latent of every packet was zero");
  endfunction

  // PROFILES
  // At W = 4 three modules need 9 words a crossing of the 95 that eight rows carry, so no packet
  // is truncated and every first packet leaves at the empty-buffer latency.
  task profiles();
    gdk_tb_config settings = base();
    latency_lanes(settings);
    random_weights(settings, 2, 6);
    settings.ae_width = 4;
    settings.ae_select = 3'b111;
    env.scoreboard.never_truncate = 3'b111;
    start(settings);
    env.generator.mean = '{4.0, 8.0, 12.0};
    env.scoreboard.latency_max = 0;
    tests.traffic(PROFILE_POISSON, tests.length / 3);
    tests.traffic(PROFILE_BURST, tests.length / 3);
    tests.traffic(PROFILE_SATURATED, tests.length / 3);
    env.check(env.scoreboard.latency_max <= 16, $sformatf(
              "latency %0d cycles at W = 4, over the empty-buffer bound of 16",
              env.scoreboard.latency_max));
    for (int m = 0; m < 3; m++) begin
      env.check(env.scoreboard.truncated_packets[m] == 0, $sformatf(
                "module %0d truncated %0d times at W = 4", m, env.scoreboard.truncated_packets[m]));
    end
    env.check(cover_hits("ae_latent_full_scale") > 0, "no latent reached 2^W - 1");
    check_mode_seen(3'b111);
  endtask

  // TRUNCATION
  // At W = 6 the 12 words a crossing exceed what twelve lanes carry by one word in eight
  // crossings, which would take thousands of crossings to fill the buffer. Repeater packets of 12
  // words fill it first, and the autoencoder then keeps it at the truncation limit. At W = 6 the
  // module whose words are seen a row later takes most of the truncations.
  task truncation();
    int unsigned width = tests.plusarg("W", 6);
    int unsigned earlier[3];
    int unsigned total = 0;
    gdk_tb_config settings = base();
    random_weights(settings, 2, 6);
    settings.ae_width = 4'(width);
    start(settings);
    env.generator.set_profile(PROFILE_SATURATED);
    set_mode(3, 3, 3);
    select(3'b111);
    env.crossings(30);
    earlier = env.scoreboard.truncated_packets;
    tests.traffic(PROFILE_POISSON, tests.length);
    for (int m = 0; m < 3; m++) begin
      int unsigned count = env.scoreboard.truncated_packets[m] - earlier[m];
      total += count;
      $display("module %0d: %0d autoencoder packets truncated at W = %0d", m, count, width);
    end
    env.check(total > 0, $sformatf("no autoencoder packet was truncated at W = %0d", width));
    env.check(cover_hits("truncated_autoencoder") > 0, "no truncated autoencoder packet checked");
    env.check(env.scoreboard.decisions > 0, "no allocator decision was checked");
    check_mode_seen(3'b111);
  endtask

  // SWITCHING
  // AeSelect, AeWidth and Mode change under traffic one write at a time, and each crossing takes
  // every byte by its own commit cycle. The first steps put a module in the mode next to each of
  // the other four modes. One step rewrites a convolution and a dense weight while every module
  // is in the mode, so a crossing may pair the new convolution set with the old dense set.
  task switching();
    bit [2:0] selects[5] = '{3'b100, 3'b001, 3'b010, 3'b011, 3'b111};
    bit [1:0] modes[5][3] = '{'{0, 1, 2}, '{3, 2, 1}, '{1, 3, 0}, '{2, 0, 3}, '{1, 1, 1}};
    int unsigned widths[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
    gdk_tb_config settings = base();
    random_weights(settings, 2, 2);
    settings.bc_count = 6;
    settings.rpt_period = 2;
    widths.shuffle();
    settings.ae_width = 4'(widths[0]);
    start(settings);
    env.generator.mean = '{8.0, 8.0, 8.0};
    env.generator.set_profile(PROFILE_POISSON);
    for (int step = 0; step < 5; step++) begin
      env.crossings(20);
      set_mode(modes[step][0], modes[step][1], modes[step][2]);
      select(selects[step], widths[step]);
    end
    rewrite_weights();
    for (int step = 5; step < widths.size(); step++) begin
      env.crossings(20);
      select(3'($urandom_range(7, 1)), widths[step]);
    end

    // W outside 1 to 8 is used as the nearest end and flags the configuration.
    select(env.chip.ae_select, 0);
    check_config_error();
    select(env.chip.ae_select, 12);
    check_config_error();
    env.check(cover_hits("ae_select_switched") > 0, "AeSelect never changed under traffic");
    for (int w = 1; w <= 8; w++) begin
      env.check(cover_hits($sformatf("ae_width_%0d", w)) > 0, $sformatf(
                "no autoencoder packet at W = %0d", w));
    end
  endtask

  task rewrite_weights();
    gdk_tb_config next = env.chip.copy();
    int unsigned w;
    int unsigned n;
    env.cycles($urandom_range(1, 0));
    for (w = 0; w < 216; w++) if (gdk_tb_ae::conv_weight(next.ae_weights, w) != 0) break;
    next.ae_weights.conv_weight[w/27][(w%27)/9][(w%9)/3][w%3] =
        -gdk_tb_ae::conv_weight(next.ae_weights, w) - 1;
    for (w = 0; w < 512; w++) if (gdk_tb_ae::dense_weight(next.ae_weights, w) != 0) break;
    n = w / 32;
    next.ae_weights.dense_weight[n][w%32] = (gdk_tb_ae::dense_weight(next.ae_weights, w) > 0) ?
        -31 : 31;
    next.ae_select = 3'b111;
    env.set_autoencoder(next);
    env.crossings(20);
  endtask

  // MINIMAL BUILD
  // The weights are unmapped, and a set AeSelect bit gives threshold packets and ConfigError bit 2.
  task minimal();
    longint unsigned value;
    gdk_tb_config settings = base();
    bit built = env.stimulus.built[3];
    for (int c = 0; c < 6; c++) settings.threshold[0][c] = gdk_tb_tests::KeepThreshold;
    env.chip_reset();
    check_build();
    env.registers.write(gdk_pkg::RegAeDenseWeight + 16'd37, 8'h15, 1);
    env.registers.read(gdk_pkg::RegAeDenseWeight + 16'd37, 1, value);
    env.check(value == (built ? 8'h15 : 8'h00), $sformatf("dense weight 37 reads %02h", value));
    env.registers.write(gdk_pkg::RegAeConvBias + 16'd6, 16'h8123, 2);
    env.registers.read(gdk_pkg::RegAeConvBias + 16'd6, 2, value);
    env.check(value == (built ? 16'h8123 : 16'h0000), $sformatf("convolution bias 3 reads %04h",
                                                                 value));
    env.chip.ae_weights.dense_weight[1][5] = built ? 21 : 0;
    env.chip.ae_weights.conv_bias[3] = built ? -32477 : 0;
    settings.ae_weights = env.chip.ae_weights;
    settings.built = env.stimulus.built;
    settings.modes_built = env.stimulus.built != 0;
    env.configure(settings, 1'b1);
    env.start_traffic();
    env.generator.mean = '{8.0, 8.0, 8.0};
    env.generator.set_profile(PROFILE_POISSON);
    select(3'b101);
    env.check(env.chip.error_bits()[2] == !built,
              "a set AeSelect bit must raise ConfigError bit 2 only where the mode is not built");
    check_config_error();
    env.registers.read(gdk_pkg::RegAeSelect, 1, value);
    env.check(value == 3'b101, $sformatf("AeSelect reads %02h", value));
    tests.traffic(PROFILE_SATURATED, tests.length / 2);
    env.check(env.collector.status.size() > 0 &&
                  env.collector.status[$].config_error == env.chip.config_error(),
              "status word configuration error flag");
    select(0);
    check_config_error();
    tests.traffic(PROFILE_POISSON, tests.length / 2);
    if (!built) begin
      for (int m = 0; m < 3; m++) begin
        string name = $sformatf("mode_threshold_module_%0d", m);
        env.check(cover_hits(name) > 0, $sformatf("no packet expected for %s", name));
      end
    end
  endtask

  // WORKED EXAMPLE
  // The example of the specification on module 0, every cell at code 2. Word 0 of crossing 0
  // would be 0x00241388, and other crossings carry their own crossing id in bits 31:27.
  task example();
    localparam bit [31:0] FirstWord = 32'h0024_1388;
    gdk_tb_config settings = base();
    gdk_tb_ae_weights_t weights;
    bit [6:0] code[48];
    bit [7:0] latent[16];
    longint unsigned value;
    int unsigned checked = 0;
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) weights.conv_weight[0][k][i][j] = 1;
      end
    end
    weights.conv_bias[0] = -20;
    for (int o = 0; o < 4; o++) weights.dense_weight[0][o] = 1;
    weights.dense_bias[0] = -3;
    weights.dense_weight[1][0] = -1;
    weights.dense_weight[2][1] = 2;
    settings.ae_weights = weights;
    settings.ae_shift1 = 1;
    settings.ae_shift2 = 2;
    settings.ae_width = 3;
    settings.ae_select = 3'b001;

    // The reference model against the latents the specification gives
    foreach (code[c]) code[c] = 7'd2;
    gdk_tb_ae::network(code, '0, weights, 1, 2, 3, latent);
    env.check(latent[0] == 7 && latent[1] == 0 && latent[2] == 4, $sformatf(
              "model latents %0d %0d %0d, the example gives 7 0 4", latent[0], latent[1], latent[2]));

    env.generator.fixed_code[0] = 2;
    env.scoreboard.keep_log = 1'b1;
    start(settings);
    env.registers.read(gdk_pkg::RegAeConvBias, 2, value);
    env.check(value == 16'hFFEC, $sformatf("convolution bias 0 reads %04h", value));
    env.registers.read(gdk_pkg::RegAeWidth, 1, value);
    env.check(value == 3, $sformatf("AeWidth reads %02h", value));
    tests.traffic(PROFILE_POISSON, tests.length);
    foreach (env.scoreboard.log_packet[i]) begin
      gdk_tb_packet seen = env.scoreboard.log_packet[i];
      if (seen.module_index != 0 || !env.scoreboard.log_autoencoder[i]) continue;
      checked++;
      env.check(seen.word.size() == 3 && seen.word[0] == (FirstWord | {seen.xid, 27'd0}) &&
                    seen.word[1] == 0 && seen.word[2] == 0,
                $sformatf("crossing %0d: %s, the example gives word 0 %08h", seen.crossing,
                          seen.describe(), FirstWord | {seen.xid, 27'd0}));
    end
    env.check(checked >= tests.length / 2, $sformatf(
              "%0d packets of the example checked", checked));
  endtask

  // LATENCY TARGET
  // Module 0 alone in the mode over an empty buffer, then all three at W = 8, 15 words a
  // crossing, which fill the buffer.
  task target_latency();
    gdk_tb_config settings = base();
    latency_lanes(settings);
    random_weights(settings, 2, 6);
    settings.ae_width = 4;
    settings.ae_select = 3'b001;
    start(settings);
    env.generator.mean = '{1.0, 1.0, 1.0};
    env.generator.set_profile(PROFILE_POISSON);
    env.crossings(40);
    env.scoreboard.latency_max = 0;
    env.crossings(200);
    tests.target("latency_autoencoder_empty_cycles", env.scoreboard.latency_max, 16,
                 env.scoreboard.latency_max <= 16);
    select(3'b111, 8);
    env.generator.set_profile(PROFILE_SATURATED);
    env.crossings(40);
    env.scoreboard.latency_max = 0;
    env.scoreboard.peak_total = 0;
    env.crossings(tests.length);
    tests.target("latency_autoencoder_full_cycles", env.scoreboard.latency_max, 80,
                 env.scoreboard.latency_max <= 80);
    env.check(env.scoreboard.peak_total + 3 * settings.headroom() + 21 >= settings.limit(),
              $sformatf("the buffer never filled, %0d words at most", env.scoreboard.peak_total));
  endtask

  task run(string name);
    case (name)
      "ae_profiles": profiles();
      "ae_truncation": truncation();
      "ae_switch": switching();
      "ae_minimal": minimal();
      "ae_example": example();
      "target_latency_ae": target_latency();
      default: $fatal(1, "unknown autoencoder test %s", name);
    endcase
    stop();
  endtask

endclass

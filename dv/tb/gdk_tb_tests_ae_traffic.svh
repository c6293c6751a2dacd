class gdk_tb_ae_traffic_tests;

  localparam int unsigned ConvWeight = 0;
  localparam int unsigned ConvBias = 1;
  localparam int unsigned DenseWeight = 2;
  localparam int unsigned DenseBias = 3;
  localparam int unsigned FirstWeightTarget = 5;  // upset targets 5 to 8 of the testbench top

  static string kind_name[4] = '{"conv_weight", "conv_bias", "dense_weight", "dense_bias"};

  gdk_tb_tests tests;
  gdk_tb_env env;
  gdk_tb_ae_tests ae;
  int unsigned probe[4];  // nonzero weight or bias of each kind, by register index
  int unsigned candidates[4][$];  // every nonzero one, the probe first

  function new(gdk_tb_tests tests);
    this.tests = tests;
    this.env = tests.env;
    ae = new(tests);
  endfunction

  // WEIGHT REGISTERS
  function bit [15:0] address_of(int unsigned kind, int unsigned index);
    case (kind)
      ConvWeight: return gdk_pkg::RegAeConvWeight + 16'(index);
      ConvBias: return gdk_pkg::RegAeConvBias + 16'(2 * index);
      DenseWeight: return gdk_pkg::RegAeDenseWeight + 16'(index);
      default: return gdk_pkg::RegAeDenseBias + 16'(2 * index);
    endcase
  endfunction

  function int unsigned bytes_of(int unsigned kind);
    return (kind == ConvBias || kind == DenseBias) ? 2 : 1;
  endfunction

  function int value_of(gdk_tb_ae_weights_t weights, int unsigned kind, int unsigned index);
    case (kind)
      ConvWeight: return gdk_tb_ae::conv_weight(weights, index);
      ConvBias: return weights.conv_bias[index];
      DenseWeight: return gdk_tb_ae::dense_weight(weights, index);
      default: return weights.dense_bias[index];
    endcase
  endfunction

  // A weight reads back as its 6 bits, a bias as 16.
  function longint unsigned read_value(gdk_tb_ae_weights_t weights, int unsigned kind,
                                       int unsigned index);
    int value = value_of(weights, kind, index);
    return (bytes_of(kind) == 1) ? longint'(value & 63) : longint'(value & 16'hFFFF);
  endfunction

  // The set a copy would hold with one bit of one weight or bias inverted
  function gdk_tb_ae_weights_t flipped(gdk_tb_ae_weights_t weights, int unsigned kind,
                                       int unsigned index, int unsigned bit_index);
    bit [15:0] raw = 16'(value_of(weights, kind, index));
    int value;
    raw[bit_index] = ~raw[bit_index];
    value = (bytes_of(kind) == 1) ? int'($signed(raw[5:0])) : int'($signed(raw));
    case (kind)
      ConvWeight: weights.conv_weight[index/27][index%27/9][index%9/3][index%3] = value;
      ConvBias: weights.conv_bias[index] = value;
      DenseWeight: weights.dense_weight[index/32][index%32] = value;
      default: weights.dense_bias[index] = value;
    endcase
    return weights;
  endfunction

  // SETTINGS
  // Sparse random set at W = 4. One nonzero weight or bias of each kind is chosen as the probe,
  // and a bias that came out zero is given a value.
  function gdk_tb_config in_mode(bit [2:0] modules);
    gdk_tb_config settings = ae.base();
    int unsigned limit[4] = '{216, 8, 512, 16};
    ae.random_weights(settings, 2, 6);
    for (int kind = 0; kind < 4; kind++) begin
      int unsigned found[$];
      for (int unsigned index = 0; index < limit[kind]; index++) begin
        if (value_of(settings.ae_weights, kind, index) != 0) found.push_back(index);
      end
      if (found.size() == 0 && kind == ConvBias) begin
        for (int unsigned w = 0; w < 216; w++)
          if (gdk_tb_ae::conv_weight(settings.ae_weights, w) != 0) found.push_back(w / 27);
        settings.ae_weights.conv_bias[found[0]] = 57;
        found = '{found[0]};
      end
      if (found.size() == 0 && kind == DenseBias) begin
        for (int unsigned w = 0; w < 512; w++)
          if (gdk_tb_ae::dense_weight(settings.ae_weights, w) != 0) found.push_back(w / 32);
        settings.ae_weights.dense_bias[found[0]] = 300;
        found = '{found[0]};
      end
      found.shuffle();
      probe[kind] = found[0];
      candidates[kind] = found;
    end
    settings.ae_width = 4;
    settings.ae_select = modules;
    $display("probes: convolution weight %0d, convolution bias %0d, dense weight %0d, dense bias %0d",
             probe[ConvWeight], probe[ConvBias], probe[DenseWeight], probe[DenseBias]);
    return settings;
  endfunction

  // The aligner model follows lock and loss, so the crossings around a link reset are compared
  // with their zero cells and error flags.
  function void model_aligner();
    env.lanes_clean = 1'b0;
    env.stimulus.aligner_model = 1'b1;
    env.stimulus.lock_good = env.chip.lock_good;
    env.stimulus.lock_bad = env.chip.lock_bad;
    env.scoreboard.keep_log = 1'b1;
  endfunction

  task check_probe(int unsigned kind, string when);
    longint unsigned value;
    env.registers.read(address_of(kind, probe[kind]), bytes_of(kind), value);
    env.check(value == read_value(env.chip.ae_weights, kind, probe[kind]), $sformatf(
              "%s %0d reads %04h %s, written %04h", kind_name[kind], probe[kind], value, when,
              read_value(env.chip.ae_weights, kind, probe[kind])));
  endtask

  task check_settings(gdk_tb_config expected, string when);
    longint unsigned value;
    bit [31:0] written = {
      3'd0, expected.ae_shift2, 4'd0, expected.ae_shift1, 4'd0, expected.ae_width, 5'd0, expected.ae_select
    };
    env.registers.read(gdk_pkg::RegAeSelect, 4, value);
    env.check(value == written, $sformatf(
              "AeSelect to AeShift2 read %08h %s, expected %08h", value, when, written));
  endtask

  task check_command_errors(string when);
    longint unsigned value;
    env.registers.read(gdk_pkg::RegPhaseErrors, 2, value);
    env.check(value == 0, $sformatf("%0d phase errors %s", value, when));
    env.registers.read(gdk_pkg::RegFcErrors, 2, value);
    env.check(value == 0, $sformatf("%0d fast-command errors %s", value, when));
  endtask

  // Latents of one module of an aligned crossing under a given set
  function void latents_of(gdk_tb_crossing view, int unsigned m, gdk_tb_ae_weights_t weights,
                           output bit [7:0] latent[16]);
    bit [6:0] code[48];
    foreach (code[c]) begin
      bit [6:0] aligned_code = view.unused_lanes[12*m+c/4] ? 7'd0 : view.code[m][c];
      code[c] = gdk_tb_format::recompress(gdk_tb_format::calibrate(aligned_code,
                                                                   env.chip.gain[m][c]));
    end
    gdk_tb_ae::network(code, env.chip.mask[m], weights, view.ae_shift1, view.ae_shift2,
                       view.ae_width, latent);
  endfunction

  // Crossings aligned from the given row on whose packets the flipped set would change
  function int unsigned changed_crossings(int unsigned from_row, int unsigned kind,
                                          int unsigned index, int unsigned bit_index);
    int unsigned changed = 0;
    foreach (env.scoreboard.aligned[row]) begin
      gdk_tb_crossing view = env.scoreboard.aligned[row];
      bit differs = 1'b0;
      if (row < from_row || !view.ae_weights_known) continue;
      for (int m = 0; m < 3; m++) begin
        bit [7:0] kept[16];
        bit [7:0] wrong[16];
        if (!gdk_tb_model::autoencoder_used(view, m)) continue;
        latents_of(view, m, view.ae_weights, kept);
        latents_of(view, m, flipped(view.ae_weights, kind, index, bit_index), wrong);
        if (kept != wrong) differs = 1'b1;
      end
      if (differs) changed++;
    end
    return changed;
  endfunction

  // The probe and bit whose flip would have changed the most packets of the last crossings, so
  // a wrong vote could not pass unseen. High bits come first, since they change values most.
  function int unsigned choose_upset(int unsigned kind);
    int unsigned from_row = (env.stimulus.crossing > 60) ? env.stimulus.crossing - 60 : 0;
    int unsigned best = 0;
    int unsigned chosen_bit = 0;
    foreach (candidates[kind][i]) begin
      for (int b = int'(bytes_of(kind)) * 8 - 1; b >= 0; b--) begin
        int unsigned changed;
        if (bytes_of(kind) == 1 && b > 5) continue;
        changed = changed_crossings(from_row, kind, candidates[kind][i], b);
        if (changed > best) begin
          best = changed;
          probe[kind] = candidates[kind][i];
          chosen_bit = b;
        end
      end
      if (best >= 20) break;
    end
    return chosen_bit;
  endfunction

  // UPSETS UNDER TRAFFIC
  // One copy of each kind of weight or bias is flipped at its own time, a different copy each
  // time. The vote must hide it from every packet, and Upsets must count it once.
  task upsets();
    gdk_tb_config settings = in_mode(3'b111);
    longint unsigned count;
    longint unsigned value;
    ae.start(settings);
    env.generator.mean = '{6.0, 9.0, 12.0};
    env.generator.set_profile(PROFILE_POISSON);
    env.crossings(40);
    env.registers.read(gdk_pkg::RegUpsets, 2, count);

    for (int kind = 0; kind < 4; kind++) begin
      int unsigned bit_index = choose_upset(kind);
      int unsigned from_row = env.stimulus.crossing + 4;
      int unsigned changed;
      bit counted;
      env.generator.set_profile((kind % 2) ? PROFILE_BURST : PROFILE_POISSON);
      env.crossings($urandom_range(40, 10));
      env.cycles($urandom_range(1, 0));
      env.upset_vif.register_index = probe[kind];
      env.upset(FirstWeightTarget + kind, (kind + 1) % 3, bit_index);
      $display("upset: %s %0d bit %0d in copy %0d, cycle %0d", kind_name[kind], probe[kind],
               bit_index, (kind + 1) % 3, env.stimulus.cycle);
      env.crossings(30);
      env.registers.read(gdk_pkg::RegUpsets, 2, value);
      counted = value == count + 1;
      env.check(counted, $sformatf("Upsets went from %0d to %0d after an upset of %s %0d", count,
                                   value, kind_name[kind], probe[kind]));
      count = value;

      // The flipped set must change packets, or the check above proves nothing.
      changed = changed_crossings(from_row, kind, probe[kind], bit_index);
      env.check(changed > 0, $sformatf(
                "an outvoted %s %0d bit %0d would change no packet of the crossings checked",
                kind_name[kind], probe[kind], bit_index));
      if (counted && changed > 0) gdk_tb_cover::hit($sformatf("ae_upset_%s", kind_name[kind]));
      $display("upset of %s %0d: %0d crossings would differ under the flipped set", kind_name[kind],
               probe[kind], changed);
    end

    for (int kind = 0; kind < 4; kind++) check_probe(kind, "after its upset");
    tests.traffic(PROFILE_SATURATED, 100);
    ae.check_mode_seen(3'b111);
  endtask

  // RESETS UNDER TRAFFIC
  // The soft reset is sent one crossing ahead and acts at the start of the crossing after that.
  // The I2C START of the probe read falls in the first cycle of that crossing, together with its
  // strobe.
  task soft_reset(bit [3:0] code, string name, int unsigned kind);
    int unsigned acting = env.stimulus.crossing + 2;
    longint unsigned value;
    if (env.stimulus.ae_select != 0) gdk_tb_cover::hit($sformatf("ae_%s_reset", name));
    env.stimulus.send(code);
    while (env.stimulus.crossing < acting) env.cycles(1);
    tests.read_after_reset(address_of(kind, probe[kind]), bytes_of(kind), value);
    env.check(value == read_value(env.chip.ae_weights, kind, probe[kind]), $sformatf(
              "%s %0d reads %04h in the crossing of a %s reset, written %04h", kind_name[kind],
              probe[kind], value, name, read_value(env.chip.ae_weights, kind, probe[kind])));
  endtask

  function int unsigned logged_autoencoder(int unsigned from, int unsigned m, bit autoencoder);
    int unsigned count = 0;
    for (int unsigned i = from; i < env.scoreboard.log_packet.size(); i++) begin
      if (env.scoreboard.log_packet[i].module_index == m &&
          env.scoreboard.log_autoencoder[i] == autoencoder)
        count++;
    end
    return count;
  endfunction

  // Counter, link and buffer resets in the middle of traffic with every module in the mode, then
  // a chip reset. The soft resets keep every setting and weight, and the chip reset clears them.
  task resets();
    gdk_tb_config settings = in_mode(3'b111);
    gdk_tb_config reset_values = new();
    gdk_tb_config next;
    longint unsigned value;
    int unsigned first_logged;
    tests.counters_exact = 1'b0;
    model_aligner();
    ae.start(settings);
    env.generator.mean = '{4.0, 8.0, 12.0};

    // SOFT RESETS
    tests.traffic(PROFILE_POISSON, 40);
    soft_reset(4'h1, "counter", ConvWeight);
    tests.traffic(PROFILE_SATURATED, 40);
    soft_reset(4'h3, "link", ConvBias);
    tests.traffic(PROFILE_BURST, 60);
    soft_reset(4'h4, "buffer", DenseWeight);
    tests.traffic(PROFILE_POISSON, 40);
    check_probe(DenseBias, "after the soft resets");
    check_settings(env.chip, "after the soft resets");
    check_command_errors("after the soft resets");

    // CHIP RESET
    // The strobe and the START come in the first cycle after the block leaves reset.
    if (env.stimulus.ae_select != 0) gdk_tb_cover::hit("ae_chip_reset");
    env.chip_reset_quiet_ports();
    env.stimulus.running = 1'b1;
    tests.read_after_reset(gdk_pkg::RegAeSelect, 1, value);
    env.check(value == 0, $sformatf("AeSelect reads %02h right after a chip reset", value));
    env.chip = reset_values.copy();
    check_settings(reset_values, "after a chip reset");
    for (int kind = 0; kind < 4; kind++) check_probe(kind, "after a chip reset");
    check_command_errors("with the first strobe right after a chip reset");

    // Mode off, packets in threshold mode
    first_logged = env.scoreboard.log_packet.size();
    env.start_traffic();
    ae.shape_codes();
    tests.traffic(PROFILE_POISSON, 60);
    for (int m = 0; m < 3; m++) begin
      env.check(logged_autoencoder(first_logged, m, 1'b0) > 0 &&
                    logged_autoencoder(first_logged, m, 1'b1) == 0, $sformatf(
                "module %0d after the chip reset: %0d threshold and %0d autoencoder packets", m,
                logged_autoencoder(first_logged, m, 1'b0), logged_autoencoder(first_logged, m, 1'b1)));
    end

    // Mode written up again
    first_logged = env.scoreboard.log_packet.size();
    next = env.chip.copy();
    next.ae_weights = settings.ae_weights;
    next.ae_shift1 = settings.ae_shift1;
    next.ae_shift2 = settings.ae_shift2;
    next.ae_width = settings.ae_width;
    next.ae_select = settings.ae_select;
    env.cycles($urandom_range(1, 0));
    env.set_autoencoder(next);
    tests.traffic(PROFILE_SATURATED, 60);
    tests.traffic(PROFILE_POISSON, 60);
    for (int m = 0; m < 3; m++) begin
      env.check(logged_autoencoder(first_logged, m, 1'b1) > 0, $sformatf(
                "module %0d: no autoencoder packet compared after the mode was written again", m));
    end
    check_settings(env.chip, "after the mode was written again");
  endtask

  // ISOLATION
  // Module 2 in the mode keeps its 3-word packets inside its reservation while modules 0 and 1
  // send 48 cells every crossing in threshold mode. Only module 2 thresholds stay at reset.
  task isolation();
    gdk_tb_config settings = tests.standard();
    int unsigned shared = (settings.limit() - 3 * settings.headroom() - 120) / 2;
    int unsigned earlier[3];
    int unsigned full_before;
    settings.reservation = '{shared, shared, 120};
    settings.cap = '{64, 64, settings.headroom()};
    for (int c = 0; c < 48; c++) settings.threshold[2][c] = 22'h3F_FFFF;
    begin
      gdk_tb_config network = in_mode(3'b100);
      settings.ae_weights = network.ae_weights;
      settings.ae_shift1 = network.ae_shift1;
      settings.ae_shift2 = network.ae_shift2;
      settings.ae_width = network.ae_width;
      settings.ae_select = network.ae_select;
    end
    env.check(!settings.config_error(), $sformatf("%s must be valid", settings.describe()));
    env.scoreboard.never_truncate = 3'b100;
    ae.start(settings);

    earlier = env.scoreboard.truncated_packets;
    full_before = env.scoreboard.full_packets[2];
    env.generator.mean = '{0.0, 0.0, 10.0};
    env.generator.profile = '{PROFILE_SATURATED, PROFILE_SATURATED, PROFILE_POISSON};
    env.crossings(tests.length);
    for (int m = 0; m < 2; m++) begin
      env.check(env.scoreboard.truncated_packets[m] > earlier[m], $sformatf(
                "saturated module %0d was never truncated, so module 2 was never squeezed", m));
    end
    env.check(env.scoreboard.truncated_packets[2] == 0, $sformatf(
              "module 2 in the mode truncated %0d times inside its reservation",
              env.scoreboard.truncated_packets[2]));
    env.check(env.scoreboard.full_packets[2] > full_before, "no packet of module 2 was compared");
    $display("isolation: %s, truncated %0d/%0d/%0d, module 2 sent %0d full packets",
             settings.describe(), env.scoreboard.truncated_packets[0] - earlier[0],
             env.scoreboard.truncated_packets[1] - earlier[1], env.scoreboard.truncated_packets[2],
             env.scoreboard.full_packets[2] - full_before);
    if (env.scoreboard.truncated_packets[2] == 0 && env.scoreboard.truncated_packets[0] > earlier[0])
      gdk_tb_cover::hit("ae_isolation_reserved");
    ae.check_mode_seen(3'b100);
  endtask

  task run(string name);
    case (name)
      "ae_upsets": upsets();
      "ae_resets": resets();
      "ae_isolation": isolation();
      default: $fatal(1, "unknown autoencoder traffic test %s", name);
    endcase
    ae.stop();
  endtask

endclass

class gdk_tb_ae_extreme_tests;

  gdk_tb_tests tests;
  gdk_tb_env env;
  gdk_tb_ae_tests ae;

  function new(gdk_tb_tests tests);
    this.tests = tests;
    this.env = tests.env;
    ae = new(tests);
  endfunction

  // WEIGHT SET
  // Filter 0 weighs three codes of channel 0 at +31 and filter 1 the same codes at -32, so a
  // saturated module drives both ends of the first activation from its codes alone. Filters 2
  // and 3 sit at the bias ends. Latents 0 and 1 read filter 0 at +31 and -32, latents 2 to 8 hold
  // biases on both sides of each clamp, and latents 10 to 12 pass single activations through
  // unclamped at W = 8, so a packet shows whether each one was clamped.
  function gdk_tb_ae_weights_t weights();
    gdk_tb_ae_weights_t result;
    int edge_bias[7] = '{255, 256, -1, 1, 2, 32767, -32768};
    for (int j = 0; j < 3; j++) begin
      result.conv_weight[0][0][0][j] = 31;
      result.conv_weight[1][0][0][j] = -32;
    end
    result.conv_bias[2] = -32768;
    result.conv_bias[3] = 32767;
    for (int o = 0; o < 4; o++) begin
      result.dense_weight[0][o] = 31;
      result.dense_weight[1][o] = -32;
    end
    foreach (edge_bias[i]) result.dense_bias[2+i] = edge_bias[i];
    result.dense_weight[10][0] = 1;
    result.dense_weight[11][4] = -1;
    result.dense_bias[11] = 100;
    result.dense_weight[12][8] = -1;
    result.dense_weight[12][12] = 1;
    return result;
  endfunction

  // Every point named must be hit in the phase.
  task phase(string label, int unsigned count, string wanted[$]);
    int unsigned earlier[$];
    int unsigned matched = env.scoreboard.matched;
    foreach (wanted[i]) earlier.push_back(ae.cover_hits(wanted[i]));
    env.crossings(count);
    env.check(env.scoreboard.matched > matched, $sformatf("%s: no packet compared", label));
    foreach (wanted[i]) begin
      env.check(ae.cover_hits(wanted[i]) > earlier[i], $sformatf("%s: %s not hit", label, wanted[i]));
    end
  endtask

  // EXTREMES
  // Module 0 runs saturated and module 1 quiet. At W = 8 one module at a time is in the mode,
  // since two of them with the threshold packet of the third fill the buffer. Module 1 takes
  // Shift1 = 3, where the activation must still clamp after the shift. W = 1 then puts all
  // three modules in the mode. No packet may be truncated, because a truncated packet hides the
  // latents its model computed.
  task extremes();
    gdk_tb_config settings = ae.base();
    gdk_tb_config next;
    int unsigned count = tests.length / 5;
    settings.ae_weights = weights();
    settings.ae_shift1 = 0;
    settings.ae_shift2 = 0;
    settings.ae_width = 8;
    settings.ae_select = 3'b001;
    env.scoreboard.never_truncate = 3'b111;
    ae.start(settings);
    env.generator.profile = '{PROFILE_SATURATED, PROFILE_QUIET, PROFILE_POISSON};

    // Width 8, saturated
    phase("W = 8, module 0", count, '{
          "ae_width_8", "ae_activation_clamp_zero", "ae_activation_clamp_top",
          "ae_latent_clamp_zero", "ae_latent_clamp_top", "ae_latent_clamp_top_w8",
          "mode_autoencoder_module_0"});

    // Width 8, quiet, shift before the clamp
    next = env.chip.copy();
    next.ae_select = 3'b010;
    next.ae_shift1 = 3;
    env.cycles($urandom_range(1, 0));
    env.set_autoencoder(next);
    phase("W = 8, module 1", count, '{
          "ae_activation_clamp_top", "ae_latent_clamp_zero", "ae_latent_clamp_top_w8",
          "mode_autoencoder_module_1"});

    // Width 1, every module
    // W must reach 1 before the other modules join, because three modules at W = 8 fill the
    // buffer in the crossings between the two commits.
    ae.select(3'b010, 1);
    ae.select(3'b111);
    phase("W = 1", count, '{
          "ae_width_1", "ae_activation_clamp_zero", "ae_activation_clamp_top",
          "ae_latent_clamp_zero", "ae_latent_clamp_top", "ae_latent_clamp_top_w1",
          "mode_autoencoder_module_2"});
  endtask

  task run(string name);
    case (name)
      "ae_extremes": extremes();
      default: $fatal(1, "unknown autoencoder test %s", name);
    endcase
    ae.stop();
  endtask

endclass

typedef enum int {
  AE_WRITE_CONV_WEIGHT,
  AE_WRITE_CONV_BIAS,
  AE_WRITE_DENSE_WEIGHT,
  AE_WRITE_DENSE_BIAS,
  AE_WRITE_SHIFT1,
  AE_WRITE_SHIFT2,
  AE_WRITE_WIDTH,
  AE_WRITE_SELECT
} gdk_tb_ae_write_e;

// One write of an autoencoder setting under traffic
class gdk_tb_ae_write;

  static string kind_name[8] = '{
      "conv_weight", "conv_bias", "dense_weight", "dense_bias", "shift1", "shift2", "width", "select"
  };

  gdk_tb_ae_write_e kind;
  int unsigned index;  // w, f or n of the register map
  int old_value;
  int new_value;
  longint unsigned commit_cycle;

  function string name();
    return kind_name[kind];
  endfunction

  // Crossings aligned in a >= t + lead() take the new value.
  function int lead();
    case (kind)
      AE_WRITE_CONV_WEIGHT, AE_WRITE_CONV_BIAS: return -1;
      AE_WRITE_DENSE_WEIGHT, AE_WRITE_DENSE_BIAS: return -3;
      default: return 2;
    endcase
  endfunction

  // REGISTER BYTES
  function bit [15:0] address();
    case (kind)
      AE_WRITE_CONV_WEIGHT: return gdk_pkg::RegAeConvWeight + 16'(index);
      AE_WRITE_CONV_BIAS: return gdk_pkg::RegAeConvBias + 16'(2 * index);
      AE_WRITE_DENSE_WEIGHT: return gdk_pkg::RegAeDenseWeight + 16'(index);
      AE_WRITE_DENSE_BIAS: return gdk_pkg::RegAeDenseBias + 16'(2 * index);
      AE_WRITE_SHIFT1: return gdk_pkg::RegAeShift1;
      AE_WRITE_SHIFT2: return gdk_pkg::RegAeShift2;
      AE_WRITE_WIDTH: return gdk_pkg::RegAeWidth;
      default: return gdk_pkg::RegAeSelect;
    endcase
  endfunction

  function bit wide();
    return kind inside {AE_WRITE_CONV_BIAS, AE_WRITE_DENSE_BIAS};
  endfunction

  // A bias commits with its high byte.
  function bit [15:0] commit_address();
    return address() + 16'(wide());
  endfunction

  function void data(output logic [7:0] bytes[$]);
    bytes.delete();
    if (wide()) begin
      bytes.push_back(8'(new_value));
      bytes.push_back(8'(new_value >>> 8));
    end else if (kind inside {AE_WRITE_CONV_WEIGHT, AE_WRITE_DENSE_WEIGHT}) begin
      bytes.push_back(8'(new_value & 63));
    end else begin
      bytes.push_back(8'(new_value));
    end
  endfunction

  // SETTING VALUES
  function int weight(gdk_tb_ae_weights_t weights);
    case (kind)
      AE_WRITE_CONV_WEIGHT: return gdk_tb_ae::conv_weight(weights, index);
      AE_WRITE_CONV_BIAS: return weights.conv_bias[index];
      AE_WRITE_DENSE_WEIGHT: return gdk_tb_ae::dense_weight(weights, index);
      default: return weights.dense_bias[index];
    endcase
  endfunction

  function void set_weight(inout gdk_tb_ae_weights_t weights, input int value);
    case (kind)
      AE_WRITE_CONV_WEIGHT:
      weights.conv_weight[index/27][(index%27)/9][(index%9)/3][index%3] = value;
      AE_WRITE_CONV_BIAS: weights.conv_bias[index] = value;
      AE_WRITE_DENSE_WEIGHT: weights.dense_weight[index/32][index%32] = value;
      default: weights.dense_bias[index] = value;
    endcase
  endfunction

  function bit weight_kind();
    return kind <= AE_WRITE_DENSE_BIAS;
  endfunction

  // As the registers hold it
  function int value_in(gdk_tb_config settings);
    if (weight_kind()) return weight(settings.ae_weights);
    case (kind)
      AE_WRITE_SHIFT1: return settings.ae_shift1;
      AE_WRITE_SHIFT2: return settings.ae_shift2;
      AE_WRITE_WIDTH: return settings.ae_width;
      default: return settings.ae_select;
    endcase
  endfunction

  function void apply(gdk_tb_config settings);
    if (weight_kind()) set_weight(settings.ae_weights, new_value);
    else if (kind == AE_WRITE_SHIFT1) settings.ae_shift1 = 4'(new_value);
    else if (kind == AE_WRITE_SHIFT2) settings.ae_shift2 = 5'(new_value);
    else if (kind == AE_WRITE_WIDTH) settings.ae_width = 4'(new_value);
    else settings.ae_select = 3'(new_value);
  endfunction

  // As a crossing takes it
  function int value_of(gdk_tb_crossing view);
    if (weight_kind()) return weight(view.ae_weights);
    case (kind)
      AE_WRITE_SHIFT1: return view.ae_shift1;
      AE_WRITE_SHIFT2: return view.ae_shift2;
      AE_WRITE_WIDTH: return view.ae_width;
      default: return view.ae_select;
    endcase
  endfunction

  function gdk_tb_crossing with_value(gdk_tb_crossing view, int value);
    gdk_tb_crossing result = view.copy();
    if (weight_kind()) set_weight(result.ae_weights, value);
    else if (kind == AE_WRITE_SHIFT1) result.ae_shift1 = value;
    else if (kind == AE_WRITE_SHIFT2) result.ae_shift2 = value;
    else if (kind == AE_WRITE_WIDTH) result.ae_width = gdk_pkg::ae_width_used(4'(value));
    else result.ae_select = 3'(value);
    return result;
  endfunction

endclass

class gdk_tb_ae_writes_tests;

  localparam int unsigned FixedCode = 24;  // every cell of module 0

  gdk_tb_tests tests;
  gdk_tb_env env;
  gdk_tb_ae_tests ae;
  bit base_phase;  // commit phase of a write started right after a strobe cycle

  function new(gdk_tb_tests tests);
    this.tests = tests;
    this.env = tests.env;
    ae = new(tests);
  endfunction

  // SETTINGS
  // Module 0 sees the same input in every crossing, and these weights keep its first three
  // latents inside 4 bits (6, 8 and 7), so a change of any layer can move one of them.
  function gdk_tb_config first_settings();
    gdk_tb_config settings = ae.base();
    gdk_tb_ae_weights_t weights;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) weights.conv_weight[0][0][i][j] = 2;
    end
    weights.conv_bias[0] = -100;
    for (int o = 0; o < 4; o++) weights.dense_weight[0][o] = 1;
    weights.dense_bias[0] = -100;
    weights.dense_weight[1][0] = 2;
    weights.dense_weight[1][1] = -1;
    weights.dense_weight[1][3] = 1;
    weights.dense_weight[2][0] = -1;
    weights.dense_bias[2] = 200;
    settings.ae_weights = weights;
    settings.ae_shift1 = 2;
    settings.ae_shift2 = 4;
    settings.ae_width = 4;
    return settings;
  endfunction

  // Modules 1 and 2 carry shaped Poisson traffic.
  task start();
    gdk_tb_ae_write select = new();
    env.generator.fixed_code[0] = FixedCode;
    env.scoreboard.keep_log = 1'b1;
    env.chip_reset();
    env.configure(first_settings(), 1'b1);
    env.start_traffic();
    ae.shape_codes();
    env.generator.mean = '{8.0, 8.0, 8.0};
    env.generator.set_profile(PROFILE_POISSON);

    // The first write measures the phase that the later ones are aligned by.
    select.kind = AE_WRITE_SELECT;
    select.old_value = env.chip.ae_select;
    select.new_value = 3'b111;
    perform(select, 1'b0);
    base_phase = phase_of(select.commit_cycle);
    $display("a write started after a strobe cycle commits in cycle %0d of a crossing", base_phase);
    env.crossings(24);
  endtask

  // COMMIT TIMING
  function bit phase_of(longint unsigned cycle);
    return 1'((cycle ^ env.stimulus.crossing_cycle[env.stimulus.crossing-1]) & 1);
  endfunction

  // The last commit of a write falls a fixed number of cycles after its start, and a byte takes
  // an even number of cycles at this bus timing, so a bias write lands in the phase of a one-byte
  // write. Starting one cycle later moves the commit to the other phase.
  task perform(gdk_tb_ae_write write, bit delay);
    logic [7:0] bytes[$];
    gdk_tb_commit entry;
    write.data(bytes);
    env.status_checked = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.fc_strobe) break;
    end
    if (delay) @(posedge env.vif.clk);
    env.registers.write_bytes(write.address(), bytes);
    entry = env.stimulus.last_commit;
    env.check(entry != null && entry.address == write.commit_address(), $sformatf(
              "no commit seen for the write of %s at %04h", write.name(), write.commit_address()));
    if (entry != null) write.commit_cycle = entry.cycle;
    write.apply(env.chip);
    env.cycles(16);
    env.status_checked = 1'b1;
  endtask

  // MODEL PACKETS
  // Packets computed only for a check, so their cover hits are taken back
  function bit [2:0] differences(gdk_tb_crossing first, gdk_tb_crossing second);
    int unsigned saved[string] = gdk_tb_cover::hits;
    bit [2:0] modules = '0;
    for (int m = 0; m < 3; m++) begin
      gdk_tb_packet one = gdk_tb_model::packet(first, env.chip, m);
      gdk_tb_packet other = gdk_tb_model::packet(second, env.chip, m);
      bit same = one.word.size() == other.word.size();
      foreach (one.word[w]) if (same && one.word[w] != other.word[w]) same = 1'b0;
      modules[m] = !same;
    end
    gdk_tb_cover::hits = saved;
    return modules;
  endfunction

  function bit [2:0] changed(gdk_tb_ae_write write, gdk_tb_crossing view);
    return differences(write.with_value(view, write.old_value), write.with_value(view, write.new_value));
  endfunction

  // The input of module 0 and the settings the chip holds
  function gdk_tb_crossing probe();
    gdk_tb_crossing data = new();
    for (int c = 0; c < 48; c++) data.code[0][c] = 7'(FixedCode);
    data.aligned = 1'b1;
    data.mode = env.chip.mode;
    data.built = env.stimulus.built;
    data.ae_select = env.chip.ae_select;
    data.ae_width = gdk_pkg::ae_width_used(env.chip.ae_width);
    data.ae_shift1 = env.chip.ae_shift1;
    data.ae_shift2 = env.chip.ae_shift2;
    data.ae_weights = env.chip.ae_weights;
    data.ae_weights_known = 1'b1;
    return data;
  endfunction

  // Later writes stay visible while two outputs of filter 0 pass the first activation unclipped
  // and one of the latents 0 to 2 lies inside its range.
  function bit open_range(gdk_tb_config settings);
    bit [6:0] code[48];
    int sum[32];
    int activated[32];
    int dense_sum[16];
    bit [7:0] latent[16];
    int unsigned top = (1 << gdk_pkg::ae_width_used(settings.ae_width)) - 1;
    int unsigned passed = 0;
    bit found = 1'b0;
    foreach (code[c])
      code[c] = gdk_tb_format::recompress(gdk_tb_format::calibrate(7'(FixedCode), settings.gain[0][c]));
    gdk_tb_ae::convolution(code, settings.mask[0], settings.ae_weights, sum);
    gdk_tb_ae::activation(sum, settings.ae_shift1, activated);
    gdk_tb_ae::dense(activated, settings.ae_weights, dense_sum);
    gdk_tb_ae::latents(dense_sum, settings.ae_shift2, gdk_pkg::ae_width_used(settings.ae_width), latent);
    for (int o = 0; o < 4; o++) if (activated[o] > 0 && activated[o] < 255) passed++;
    for (int n = 0; n < 3; n++) if (latent[n] > 0 && latent[n] < top) found = 1'b1;
    return found && passed >= 2;
  endfunction

  // CHOICE OF VALUES
  // Weights move filter 0 and the latents 0 to 2 that read it. The widths keep the buffer from
  // filling. A value that leaves the range open for later writes is preferred, and the second
  // half of the attempts takes any value that changes the packets.
  function gdk_tb_ae_write choose(gdk_tb_ae_write_e kind);
    gdk_tb_ae_write write = new();
    gdk_tb_crossing data = probe();
    write.kind = kind;
    for (int attempt = 0; attempt < 400; attempt++) begin
      int value;
      case (kind)
        AE_WRITE_CONV_WEIGHT: begin
          write.index = $urandom_range(26, 0);
          value = int'($urandom_range(63, 0)) - 32;
        end
        AE_WRITE_CONV_BIAS: begin
          write.index = 0;
          value = int'($urandom_range(800, 0)) - 500;
        end
        AE_WRITE_DENSE_WEIGHT: begin
          write.index = 32 * $urandom_range(2, 0) + $urandom_range(3, 0);
          value = int'($urandom_range(63, 0)) - 32;
        end
        AE_WRITE_DENSE_BIAS: begin
          write.index = $urandom_range(2, 0);
          value = int'($urandom_range(1000, 0)) - 500;
        end
        AE_WRITE_SHIFT1: value = $urandom_range(8, 0);
        AE_WRITE_SHIFT2: value = $urandom_range(12, 0);
        AE_WRITE_WIDTH: value = $urandom_range(4, 2);
        default: value = env.chip.ae_select ^ 3'b100;
      endcase
      write.old_value = write.value_in(env.chip);
      write.new_value = value;
      if (kind == AE_WRITE_SELECT) return write;
      if (value != write.old_value) begin
        bit [2:0] modules = changed(write, data);
        gdk_tb_config next = env.chip.copy();
        write.apply(next);
        if (modules[0] && (kind == AE_WRITE_WIDTH || attempt >= 200 || open_range(next)))
          return write;
      end
    end
    env.check(1'b0, $sformatf("no value of %s changes the packets of module 0", write.name()));
    return write;
  endfunction

  // CHECKS
  // Crossing views by aligned cycle, the first one at or after the given cycle
  function gdk_tb_crossing view_from(longint signed cycle);
    gdk_tb_crossing found = null;
    foreach (env.scoreboard.aligned[row]) begin
      gdk_tb_crossing view = env.scoreboard.aligned[row];
      if (longint'(view.aligned_cycle) < cycle) continue;
      if (found == null || view.aligned_cycle < found.aligned_cycle) found = view;
    end
    return found;
  endfunction

  function bit compared(int unsigned first_log, int unsigned number, int unsigned m);
    for (int i = first_log; i < env.scoreboard.log_packet.size(); i++) begin
      gdk_tb_packet seen = env.scoreboard.log_packet[i];
      if (seen.crossing == number && seen.module_index == m && !seen.truncated) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The crossing aligned last before the apply cycle keeps the old value and the next one takes
  // the new value, both in the model and in the packets.
  function void check_write(gdk_tb_ae_write write, bit phase, int unsigned first_log);
    longint signed apply_cycle = longint'(write.commit_cycle) + write.lead();
    gdk_tb_crossing first_new = view_from(apply_cycle);
    gdk_tb_crossing last_old = (first_new == null) ? null : view_from(first_new.aligned_cycle - 2);
    bit [2:0] shown;
    bit ruled;
    bit both = 1'b0;
    bit passed = 1'b1;
    bit seen_phase = phase_of(write.commit_cycle);

    env.check(seen_phase == phase, $sformatf("%s committed in cycle %0d of a crossing, wanted %0d",
                                            write.name(), seen_phase, phase));
    passed &= seen_phase == phase;
    if (first_new == null || last_old == null ||
        last_old.aligned_cycle + 2 != first_new.aligned_cycle ||
        !first_new.ae_weights_known || !last_old.ae_weights_known) begin
      env.check(1'b0, $sformatf("no settled crossings around cycle %0d for the write of %s",
                                apply_cycle, write.name()));
      return;
    end
    $display("%s %0d to %0d committed in cycle %0d (cycle %0d of its crossing), %s",
             write.name(), write.old_value, write.new_value, write.commit_cycle, seen_phase,
             $sformatf("first taken by crossing %0d aligned in cycle %0d", first_new.number,
                       first_new.aligned_cycle));

    // Model against the apply rule
    ruled = write.value_of(last_old) == write.old_value && write.value_of(first_new) == write.new_value;
    env.check(ruled, $sformatf("model gives %s %0d to crossing %0d and %0d to crossing %0d, %s %0d and %0d",
                               write.name(), write.value_of(last_old), last_old.number,
                               write.value_of(first_new), first_new.number, "the apply rule",
                               write.old_value, write.new_value));
    passed &= ruled;

    // A packet that both values set apart, compared on both sides of the apply cycle
    shown = changed(write, last_old) & changed(write, first_new);
    env.check(shown != 0, $sformatf("the write of %s changes no packet of crossings %0d and %0d",
                                    write.name(), last_old.number, first_new.number));
    for (int m = 0; m < 3; m++) begin
      if (shown[m] && compared(first_log, last_old.number, m) && compared(first_log, first_new.number, m))
        both = 1'b1;
    end
    env.check(both, $sformatf("no changed packet of crossings %0d and %0d was compared in full",
                              last_old.number, first_new.number));
    passed &= both;
    if (passed) gdk_tb_cover::hit($sformatf("ae_commit_%s_phase_%0d", write.name(), phase));
  endfunction

  task step(gdk_tb_ae_write_e kind, bit phase);
    gdk_tb_ae_write write = choose(kind);
    int unsigned first_log = env.scoreboard.log_packet.size();
    perform(write, phase ^ base_phase);
    env.crossings(24);
    check_write(write, phase, first_log);
  endtask

  // WRITES UNDER TRAFFIC
  // Each kind commits once in each cycle of a crossing. Every convolution write is followed by a
  // dense write, so the crossings between them pair the new convolution set with the old dense
  // set.
  task writes();
    gdk_tb_ae_write_e kinds[8] = '{
        AE_WRITE_CONV_WEIGHT, AE_WRITE_DENSE_WEIGHT, AE_WRITE_CONV_BIAS, AE_WRITE_DENSE_BIAS,
        AE_WRITE_SHIFT1, AE_WRITE_SHIFT2, AE_WRITE_WIDTH, AE_WRITE_SELECT
    };
    start();
    for (int pair = 0; pair < 8; pair += 2) begin
      for (int round = 0; round < 2; round++) begin
        bit phase = 1'(round) ^ base_phase;
        step(kinds[pair], phase);
        step(kinds[pair+1], phase);
      end
    end
    for (int m = 0; m < 3; m++) begin
      string name = $sformatf("mode_autoencoder_module_%0d", m);
      env.check(ae.cover_hits(name) > 0, $sformatf("no packet expected for %s", name));
    end
    for (int k = 0; k < 8; k++) begin
      for (int phase = 0; phase < 2; phase++) begin
        string name = $sformatf("ae_commit_%s_phase_%0d", gdk_tb_ae_write::kind_name[k], phase);
        env.check(ae.cover_hits(name) > 0, $sformatf("no checked write of %s committed in cycle %0d",
                                                     gdk_tb_ae_write::kind_name[k], phase));
      end
    end
  endtask

  task run(string name);
    case (name)
      "ae_writes": writes();
      default: $fatal(1, "unknown autoencoder write test %s", name);
    endcase
    ae.stop();
  endtask

endclass

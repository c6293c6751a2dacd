module tb_gdk_ae;
  import gdk_pkg::*;

  `include "gdk_tb_cover.svh"
  `include "gdk_tb_ae.svh"

  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned RandomBursts = 100;
  localparam int unsigned BurstCrossings = 60;  // at most, per burst
  localparam int unsigned ResetRounds = 80;
  localparam int unsigned HalfZeroOffset = 3;
  localparam int unsigned FirstCheck = 8;  // cycles after a
  localparam int unsigned LastCheck = 9;
  localparam int unsigned StreamBits = AeFields * FieldW;
  localparam int unsigned ReportedErrors = 20;

  class crossing;
    int unsigned number;
    int unsigned start;  // cycle a
    int unsigned checks;
    bit example;  // the worked example of the specification
    bit select;
    int unsigned width;
    int unsigned shift1;
    int unsigned shift2;
    bit [47:0] mask;

    bit [6:0] code[MaxCells];
    bit [7:0] latent[AeLatents];
    bit [12:0] field[$];
  endclass

  logic clk = 1'b0;
  logic rst_n;
  gdk_ae_in_t cells;
  gdk_ae_weights_t weights;
  gdk_ae_out_t latent;

  gdk_tb_ae_weights_t weight_sets[$];
  int unsigned weights_from[$];  // first cycle of each set
  bit changing;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  string test_name;
  bit driving_done;
  crossing pending[$];

  // Crossings and the cases they reached
  int unsigned driven;
  int unsigned completed;
  int unsigned dropped;
  int unsigned unselected;
  int unsigned width_seen[AeMaxWidth+1];
  int unsigned conv_negative;
  int unsigned conv_saturated;  // above 255 after Shift1
  int unsigned dense_negative;
  int unsigned dense_saturated;  // above 2^W - 1 after Shift2
  int unsigned example_checks;
  int unsigned split_sets;  // crossings whose two layers saw different weight sets

  always #5 clk = ~clk;

  gdk_ae dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cells  (cells),
      .weights(weights),
      .latent (latent)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // CHECKER
  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= ReportedErrors) $error("%s at cycle %0d", what, cycle);
    end
  endfunction

  function automatic logic seen_bit(input int unsigned position);
    return latent.field[position/FieldW][FieldW-1-position%FieldW];
  endfunction

  function automatic void check_crossing(input crossing expected);
    logic [StreamBits-1:0] tail;
    logic tail_zero;
    logic fields_equal;
    int unsigned used;
    used = AeLatents * expected.width;
    for (int unsigned n = 0; n < AeLatents; n++) begin
      logic [AeMaxWidth-1:0] seen;
      seen = '0;
      for (int unsigned b = 0; b < expected.width; b++) begin
        seen = {seen[AeMaxWidth-2:0], seen_bit(expected.width * n + b)};
      end
      check(seen === AeMaxWidth'(expected.latent[n]), $sformatf(
            "crossing %0d latent %0d: expected %0d, seen %0d",
            expected.number,
            n,
            expected.latent[n],
            seen
            ));
    end

    tail = '0;
    for (int unsigned position = used; position < StreamBits; position++) begin
      tail[position-used] = seen_bit(position);
    end
    tail_zero = (tail === '0);
    check(tail_zero, $sformatf(
          "crossing %0d bits after latent 15: expected 0, seen %h", expected.number, tail));

    fields_equal = 1'b1;
    for (int unsigned f = 0; f < AeFields; f++) begin
      logic [FieldW-1:0] want;
      want = (f < expected.field.size()) ? expected.field[f] : '0;
      if (latent.field[f] !== want) fields_equal = 1'b0;
    end
    check(fields_equal, $sformatf(
          "crossing %0d fields: seen %h, expected the latents above packed by W = %0d",
          expected.number,
          latent.field,
          expected.width
          ));
    if (expected.example) begin
      check(latent.field === {{(AeFields - 1) * FieldW{1'b0}}, 13'h1C40}, $sformatf(
            "crossing %0d of the worked example: fields %h, expected field 0 = 1c40 and zeros",
            expected.number,
            latent.field
            ));
    end
    expected.checks++;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      foreach (pending[index]) begin
        if (cycle == pending[index].start + FirstCheck) predict(pending[index]);
        if (cycle == pending[index].start + FirstCheck || cycle == pending[index].start + LastCheck) begin
          check_crossing(pending[index]);
        end
      end
      while (pending.size() != 0 && cycle >= pending[0].start + LastCheck) begin
        if (pending[0].checks != 2) begin
          $error("crossing %0d checked %0d times", pending[0].number, pending[0].checks);
          errors++;
        end
        completed++;
        void'(pending.pop_front());
      end
    end
  end

  // EXPECTED VALUES
  function automatic int unsigned weights_at(input int unsigned at);
    for (int index = weights_from.size() - 1; index > 0; index--) begin
      if (weights_from[index] <= at) return index;
    end
    return 0;
  endfunction

  // The convolution reads the weights in a + 3 and a + 4, the dense layer in a + 5 and a + 6.
  function automatic void predict(input crossing next);
    int conv_sum[AeConvOutputs];
    int activated[AeConvOutputs];
    int dense_sum[AeLatents];
    int unsigned conv_set;
    int unsigned dense_set;
    conv_set  = weights_at(next.start + 3);
    dense_set = weights_at(next.start + 5);
    split_sets += (conv_set != dense_set);
    gdk_tb_ae::convolution(next.code, next.mask, weight_sets[conv_set], conv_sum);
    gdk_tb_ae::activation(conv_sum, next.shift1, activated);
    gdk_tb_ae::dense(activated, weight_sets[dense_set], dense_sum);
    gdk_tb_ae::latents(dense_sum, next.shift2, next.width, next.latent);
    if (!next.select) begin
      foreach (next.latent[n]) next.latent[n] = '0;
      unselected++;
    end else begin
      foreach (conv_sum[o]) begin
        conv_negative += (conv_sum[o] < 0);
        conv_saturated += (conv_sum[o] >= 0 && (conv_sum[o] >>> next.shift1) > 255);
      end
      foreach (dense_sum[n]) begin
        dense_negative += ((dense_sum[n] >>> next.shift2) < 0);
        dense_saturated += ((dense_sum[n] >>> next.shift2) > (1 << next.width) - 1);
      end
      width_seen[next.width]++;
    end
    gdk_tb_ae::fields(next.latent, next.width, next.field);
  endfunction

  // STIMULUS
  function automatic int signed_value(input int unsigned bits);
    return int'($urandom_range((1 << bits) - 1)) - (1 << (bits - 1));
  endfunction

  function automatic int pick(input int choices[$]);
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic gdk_ae_weights_t packed_weights(input gdk_tb_ae_weights_t set);
    /* verilator no_inline_task */
    gdk_ae_weights_t result;
    for (int f = 0; f < AeFilters; f++) begin
      for (int k = 0; k < AeChannels; k++) begin
        for (int i = 0; i < AeKernel; i++) begin
          for (int j = 0; j < AeKernel; j++) begin
            result.conv_weight[f][k][i][j] = AeWeightW'(set.conv_weight[f][k][i][j]);
          end
        end
      end
      result.conv_bias[f] = AeBiasW'(set.conv_bias[f]);
    end
    for (int n = 0; n < AeLatents; n++) begin
      for (int o = 0; o < AeConvOutputs; o++) begin
        result.dense_weight[n][o] = AeWeightW'(set.dense_weight[n][o]);
      end
      result.dense_bias[n] = AeBiasW'(set.dense_bias[n]);
    end
    return result;
  endfunction

  // Every weight of a layer the same, and every bias of a layer the same
  function automatic gdk_tb_ae_weights_t uniform_weights(
      input int conv_weight, input int conv_bias, input int dense_weight, input int dense_bias);
    /* verilator no_inline_task */
    gdk_tb_ae_weights_t set;
    foreach (set.conv_weight[f, k, i, j]) set.conv_weight[f][k][i][j] = conv_weight;
    foreach (set.conv_bias[f]) set.conv_bias[f] = conv_bias;
    foreach (set.dense_weight[n, o]) set.dense_weight[n][o] = dense_weight;
    foreach (set.dense_bias[n]) set.dense_bias[n] = dense_bias;
    return set;
  endfunction

  function automatic int random_weight(input int unsigned style);
    /* verilator no_inline_task */
    case (style)
      0: return signed_value(AeWeightW);
      1: return int'($urandom_range(7)) - 4;
      2: return ($urandom_range(4) == 0) ? signed_value(AeWeightW) : 0;
      default: return pick('{-32, -31, -1, 0, 1, 30, 31});
    endcase
  endfunction

  function automatic int random_bias(input int unsigned style);
    /* verilator no_inline_task */
    case (style)
      0: return signed_value(AeBiasW);
      1: return int'($urandom_range(1023)) - 512;
      2: return ($urandom_range(1) == 0) ? signed_value(12) : 0;
      default: return pick('{-32768, -32767, -1, 0, 1, 32766, 32767});
    endcase
  endfunction

  // The convolution may be all positive, so that few activations are zero.
  function automatic gdk_tb_ae_weights_t random_weights();
    /* verilator no_inline_task */
    gdk_tb_ae_weights_t set;
    int unsigned style;
    bit positive;
    style = $urandom_range(3);
    positive = ($urandom_range(3) == 0);
    foreach (set.conv_weight[f, k, i, j]) begin
      set.conv_weight[f][k][i][j] = random_weight(style);
      if (positive && set.conv_weight[f][k][i][j] < 0) begin
        set.conv_weight[f][k][i][j] = -set.conv_weight[f][k][i][j] - 1;
      end
    end
    foreach (set.conv_bias[f]) set.conv_bias[f] = random_bias(style);
    foreach (set.dense_weight[n, o]) set.dense_weight[n][o] = random_weight(style);
    foreach (set.dense_bias[n]) set.dense_bias[n] = random_bias(style);
    return set;
  endfunction

  function automatic crossing new_crossing(input bit select, input int unsigned width,
                                           input int unsigned shift1, input int unsigned shift2);
    /* verilator no_inline_task */
    crossing next;
    next = new();
    next.select = select;
    next.width = width;
    next.shift1 = shift1;
    next.shift2 = shift2;
    return next;
  endfunction

  // Shifts are drawn over the full range half of the time, otherwise near the scale of
  // the sums, so that fewer latents saturate.
  function automatic crossing random_crossing();
    /* verilator no_inline_task */
    crossing next;
    int unsigned width;
    int unsigned shift1;
    int shift2;
    int unsigned code_style;
    int unsigned mask_style;
    byte unsigned level;
    width  = $urandom_range(AeMaxWidth, 1);
    shift1 = ($urandom_range(1) == 0) ? $urandom_range(15) : $urandom_range(9, 3);
    shift2 = int'(14 - width) + int'($urandom_range(8)) - 4;
    if ($urandom_range(1) == 0 || shift2 < 0) shift2 = int'($urandom_range(31));
    next = new_crossing($urandom_range(7) != 0, width, shift1, shift2);

    code_style = $urandom_range(9);
    mask_style = $urandom_range(9);
    level = 8'($urandom_range(127));
    for (int c = 0; c < MaxCells; c++) begin
      case (code_style)
        0, 1, 2, 3: next.code[c] = 7'($urandom_range(127));
        4, 5: next.code[c] = 7'($urandom_range(15));
        6, 7: next.code[c] = ($urandom_range(4) == 0) ? 7'($urandom_range(127)) : 7'd0;
        8: next.code[c] = 7'(level);
        default: next.code[c] = 7'($urandom_range(127, 112));
      endcase
      case (mask_style)
        0, 1, 2, 3: next.mask[c] = 1'b0;
        4, 5, 6: next.mask[c] = ($urandom_range(7) == 0);
        7: next.mask[c] = 1'($urandom);
        8: next.mask[c] = (c >= 24);
        default: next.mask[c] = 1'b1;
      endcase
    end
    return next;
  endfunction

  function automatic crossing level_crossing(input int unsigned code, input bit [47:0] mask,
                                             input int unsigned width, input int unsigned shift1,
                                             input int unsigned shift2);
    /* verilator no_inline_task */
    crossing next;
    next = new_crossing(1'b1, width, shift1, shift2);
    foreach (next.code[c]) next.code[c] = 7'(code);
    next.mask = mask;
    return next;
  endfunction

  function automatic logic [HalfCells-1:0][CodeW-1:0] half_codes(input crossing next,
                                                                 input int unsigned half);
    /* verilator no_inline_task */
    logic [HalfCells-1:0][CodeW-1:0] codes;
    for (int i = 0; i < HalfCells; i++) codes[i] = next.code[HalfCells*half+i];
    return codes;
  endfunction

  function automatic logic [HalfCells-1:0][CodeW-1:0] random_codes();
    /* verilator no_inline_task */
    logic [HalfCells-1:0][CodeW-1:0] codes;
    for (int i = 0; i < HalfCells; i++) codes[i] = CodeW'($urandom);
    return codes;
  endfunction

  // Inputs between crossings carry noise, with W in range because the register file clamps it
  task automatic scramble();
    cells.valid  = 1'b0;
    cells.half   = 1'($urandom);
    cells.select = 1'($urandom);
    cells.width  = AeWidthW'($urandom_range(AeMaxWidth, 1));
    cells.shift1 = AeShift1W'($urandom);
    cells.shift2 = AeShift2W'($urandom);
    cells.code   = random_codes();
    cells.mask   = HalfCells'($urandom);
  endtask

  // Drives half 0 now and half 1 in the next cycle, both at the negative edge
  task automatic drive(input crossing next);
    next.number = driven;
    driven++;
    next.start = cycle - HalfZeroOffset;
    if (changing && next.start % 2 != 0)
      $fatal(1, "crossing %0d starts in a second cycle", next.number);
    pending.push_back(next);
    for (int half = 0; half < 2; half++) begin
      cells.valid  = 1'b1;
      cells.half   = 1'(half);
      cells.select = next.select;
      cells.width  = AeWidthW'(next.width);
      cells.shift1 = AeShift1W'(next.shift1);
      cells.shift2 = AeShift2W'(next.shift2);
      cells.code   = half_codes(next, half);
      cells.mask   = next.mask[HalfCells*half+:HalfCells];
      @(negedge clk);
    end
  endtask

  task automatic idle(input int unsigned slots);
    repeat (2 * slots) begin
      scramble();
      @(negedge clk);
    end
  endtask

  task automatic drain();
    while (pending.size() != 0) idle(1);
  endtask

  // The weights change only while no crossing is in flight.
  task automatic apply_weights(input gdk_tb_ae_weights_t set);
    weight_sets.push_back(set);
    weights_from.push_back(cycle);
    weights <= packed_weights(set);
  endtask

  task automatic load_weights(input gdk_tb_ae_weights_t set);
    drain();
    apply_weights(set);
  endtask

  // A new set takes effect as a second cycle begins, so each pair of reads sees one set.
  always @(posedge clk) begin
    if (changing && (cycle + 1) % 2 == 1 && $urandom_range(2) == 0) begin
      gdk_tb_ae_weights_t set;
      set = random_weights();
      weight_sets.push_back(set);
      weights_from.push_back(cycle + 1);
      weights <= packed_weights(set);
    end
  end

  task automatic run_burst(input int unsigned count);
    repeat (count) begin
      drive(random_crossing());
      if ($urandom_range(3) == 0) idle($urandom_range(3, 1));
    end
  endtask

  // TESTS
  task automatic run_random();
    repeat (RandomBursts) begin
      load_weights(random_weights());
      run_burst($urandom_range(BurstCrossings, 1));
    end
  endtask

  // New weights as any second cycle begins, while crossings are in flight
  task automatic run_weights();
    load_weights(random_weights());
    changing = 1'b1;
    repeat (RandomBursts) run_burst($urandom_range(BurstCrossings, 1));
    drain();
    changing = 1'b0;
  endtask

  // The numbers printed in the worked example of the specification
  task automatic check_example_model(input crossing example);
    int conv_sum[AeConvOutputs];
    int activated[AeConvOutputs];
    int dense_sum[AeLatents];
    int conv_expected[AeConvOutputs];
    int activated_expected[AeConvOutputs];
    int dense_expected[AeLatents];
    bit [7:0] latent_expected[AeLatents];
    conv_expected = '{0: 34, 1: 16, 2: 16, 3: 4, default: 0};
    activated_expected = '{0: 17, 1: 8, 2: 8, 3: 2, default: 0};
    dense_expected = '{0: 32, 1: -17, 2: 16, default: 0};
    latent_expected = '{0: 7, 1: 0, 2: 4, default: 0};
    gdk_tb_ae::convolution(example.code, example.mask, weight_sets[$], conv_sum);
    gdk_tb_ae::activation(conv_sum, example.shift1, activated);
    gdk_tb_ae::dense(activated, weight_sets[$], dense_sum);
    check(conv_sum == conv_expected, "model: convolution sums of the worked example");
    check(activated == activated_expected, "model: activations of the worked example");
    check(dense_sum == dense_expected, "model: dense sums of the worked example");
    check(example.latent == latent_expected, "model: latents of the worked example");
    check(gdk_tb_ae::count(example.width) == 4, "model: count of the worked example");
    check(
        example.field.size() == 4 && example.field[0] == 13'h1C40 && example.field[1] == 0 &&
              example.field[2] == 0 && example.field[3] == 0,
        "model: fields of the worked example");
    check(example.field[0][12:3] == 10'h388, "model: bits 9:0 of word 0 of the worked example");
    example_checks += 7;
  endtask

  task automatic run_example();
    gdk_tb_ae_weights_t set;
    crossing example;
    set = uniform_weights(0, 0, 0, 0);
    for (int k = 0; k < AeChannels; k++) begin
      for (int i = 0; i < AeKernel; i++) begin
        for (int j = 0; j < AeKernel; j++) set.conv_weight[0][k][i][j] = 1;
      end
    end
    set.conv_bias[0] = -20;
    for (int o = 0; o < 4; o++) set.dense_weight[0][o] = 1;
    set.dense_bias[0] = -3;
    set.dense_weight[1][0] = -1;
    set.dense_weight[2][1] = 2;
    load_weights(set);
    example = level_crossing(2, '0, 3, 1, 2);
    example.example = 1'b1;
    drive(example);
    drain();
    check_example_model(example);
  endtask

  // Packet count and words of every W in the table of the specification
  task automatic check_count_table();
    int unsigned counts[AeMaxWidth] = '{2, 3, 4, 5, 7, 8, 9, 10};
    int unsigned words [AeMaxWidth] = '{2, 2, 3, 3, 4, 4, 5, 5};
    for (int unsigned width = 1; width <= AeMaxWidth; width++) begin
      int unsigned count;
      count = gdk_tb_ae::count(width);
      check(count == counts[width-1] && (22 + 13 * count + 31) / 32 == words[width-1], $sformatf(
            "model: W = %0d gives count %0d", width, count));
      check(int'(ae_count(AeWidthW'(width))) == count, $sformatf(
            "package: ae_count(%0d) is %0d, expected %0d", width, ae_count(AeWidthW'(width)), count
            ));
    end
  endtask

  // One crossing of every W with the given shifts, back to back
  task automatic every_width(input int unsigned code, input bit [47:0] mask,
                             input int unsigned shift1, input int unsigned shift2);
    for (int unsigned width = 1; width <= AeMaxWidth; width++) begin
      drive(level_crossing(code, mask, width, shift1, shift2));
    end
  endtask

  task automatic run_extremes();
    int unsigned full_shift1[$];
    int unsigned full_shift2[$];
    full_shift1 = '{0, 9, 10, 11, 15};
    full_shift2 = '{0, 11, 12, 15, 18, 31};

    check_count_table();
    run_example();

    // Codes 127 with every weight +31, then -32
    load_weights(uniform_weights(31, 0, 31, 0));
    every_width(127, '0, 0, 0);
    every_width(127, '0, 15, 31);
    every_width(127, '0, 15, 0);
    drive(new_crossing(1'b0, 8, 0, 0));
    load_weights(uniform_weights(31, 32767, 31, 32767));
    foreach (full_shift1[index]) begin
      foreach (full_shift2[other]) begin
        drive(level_crossing(127, '0, 8, full_shift1[index], full_shift2[other]));
      end
    end
    load_weights(uniform_weights(-32, 0, -32, 0));
    every_width(127, '0, 0, 0);
    every_width(127, '0, 15, 31);
    load_weights(uniform_weights(-32, -32768, -32, -32768));
    every_width(127, '0, 0, 0);
    every_width(127, '0, 0, 31);

    // Largest dense sums of both signs
    load_weights(uniform_weights(31, 32767, -32, -32768));
    every_width(127, '0, 0, 0);
    every_width(127, '0, 0, 31);
    load_weights(uniform_weights(-32, 32767, 31, 32767));
    every_width(127, '0, 0, 0);
    every_width(127, '0, 15, 16);

    // Biases alone, at both ends
    foreach (full_shift1[index]) begin
      load_weights(uniform_weights(pick('{-32, 0, 31}), 32767, 0, pick('{-32768, 32767})));
      foreach (full_shift2[other]) begin
        drive(level_crossing(
              0, '0, $urandom_range(AeMaxWidth, 1), full_shift1[index], full_shift2[other]));
      end
    end
    load_weights(uniform_weights(0, 32767, 1, -32768));
    for (int unsigned shift1 = 0; shift1 <= 15; shift1++)
      drive(level_crossing(0, '0, 8, shift1, 0));
    load_weights(uniform_weights(0, -32768, 0, 32767));
    for (int unsigned shift2 = 0; shift2 <= 31; shift2++)
      drive(level_crossing(0, '0, 8, 0, shift2));

    // All codes 0, every cell masked, shifts at both ends, W of 1 and 8
    repeat (12) begin
      load_weights(random_weights());
      every_width(0, '0, $urandom_range(15), $urandom_range(31));
      every_width(127, '1, $urandom_range(15), $urandom_range(31));
      drive(level_crossing($urandom_range(127), '1, 1, 0, 0));
      foreach (full_shift1[index]) begin
        foreach (full_shift2[other]) begin
          crossing next;
          next = random_crossing();
          next.select = 1'b1;
          next.width = ($urandom_range(1) == 0) ? 1 : 8;
          next.shift1 = full_shift1[index];
          next.shift2 = full_shift2[other];
          drive(next);
        end
      end
    end
  endtask

  // Reset in the middle of traffic, sometimes between the two halves of a crossing, with
  // the next crossing in the first cycle after it. Crossings in flight leave the scoreboard.
  task automatic run_reset();
    load_weights(random_weights());
    for (int round = 0; round < ResetRounds; round++) begin
      run_burst($urandom_range(12, 1));
      if ($urandom_range(1) == 0) begin
        crossing cut;
        cut = random_crossing();
        cells.valid = 1'b1;
        cells.half = 1'b0;
        cells.select = cut.select;
        cells.width = AeWidthW'(cut.width);
        cells.shift1 = AeShift1W'(cut.shift1);
        cells.shift2 = AeShift2W'(cut.shift2);
        cells.code = half_codes(cut, 0);
        cells.mask = cut.mask[HalfCells-1:0];
        @(negedge clk);
      end
      rst_n = 1'b0;
      dropped += pending.size();
      pending.delete();
      if ($urandom_range(3) == 0) begin
        apply_weights(random_weights());
      end
      repeat ($urandom_range(
          3, 1
      )) begin
        scramble();
        @(negedge clk);
      end
      rst_n = 1'b1;
    end
    run_burst($urandom_range(12, 1));
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    scramble();
    apply_weights(uniform_weights(0, 0, 0, 0));
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random":   run_random();
      "extremes": run_extremes();
      "reset":    run_reset();
      "weights":  run_weights();
      default:    $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    idle(2);
    driving_done = 1'b1;
  end

  // END OF TEST
  always @(negedge clk) begin
    if (driving_done) begin
      string summary;
      bit every_width_seen;
      every_width_seen = 1'b1;
      for (int width = 1; width <= AeMaxWidth; width++) begin
        if (width_seen[width] == 0) every_width_seen = 1'b0;
      end
      summary = $sformatf(
          "crossings %0d (checked %0d, dropped at a reset %0d, not selected %0d, weights changed between the layers %0d), conv sums negative %0d, saturated %0d, dense sums negative %0d, saturated %0d",
          driven,
          completed,
          dropped,
          unselected,
          split_sets,
          conv_negative,
          conv_saturated,
          dense_negative,
          dense_saturated
      );
      if (pending.size() != 0 || completed + dropped != driven) begin
        $error("%0d crossings driven, %0d checked, %0d dropped", driven, completed, dropped);
        errors++;
      end
      if (test_name != "reset" && (conv_negative == 0 || conv_saturated == 0 ||
                                   dense_negative == 0 || dense_saturated == 0 ||
                                   unselected == 0 || !every_width_seen)) begin
        $error("a case was not reached: %s", summary);
        errors++;
      end
      if (test_name == "weights" && split_sets == 0) begin
        $error("no crossing saw a change of weights between its two layers");
        errors++;
      end
      if (test_name == "extremes" && example_checks == 0) begin
        $error("the worked example was not checked");
        errors++;
      end
      if (checks == 0 || errors != 0) begin
        $fatal(1, "TEST FAILED: ae_%s checks=%0d errors=%0d", test_name, checks, errors);
      end
      $display("%s", summary);
      $display("TEST PASSED: ae_%s checks=%0d", test_name, checks);
      $finish;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %s stopped after %0d cycles", test_name, cycle);
    end
  end

endmodule

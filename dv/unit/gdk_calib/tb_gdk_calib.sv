// Calibration unit test against the full-width arithmetic.
module tb_gdk_calib;
  import gdk_pkg::*;
  import tb_gdk_calib_model::*;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Combinations = 128 * 4096;
  localparam int unsigned GapCrossings = 600;
  localparam logic [GainW-1:0] SpecialGains[6] = '{
      12'h000,
      12'h001,
      12'h7FF,
      12'h800,
      12'h801,
      12'hFFF
  };

  class crossing;
    gdk_token_t  token;
    int unsigned code  [TotalCells];
    int unsigned gain  [TotalCells];
  endclass

  logic clk = 1'b0;
  logic rst_n;
  gdk_aligned_t aligned;
  logic [TotalCells-1:0][GainW-1:0] gain;
  gdk_cal_t cal;
  logic [MaxModules-1:0][SumW-1:0] module_sum;

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned saturated;
  int unsigned zero_gain;
  string test_name;
  bit driving_done;
  crossing sent[$];
  int unsigned starts[$];

  always #5 clk = ~clk;

  assign module_sum = cal.sum;

  gdk_calib dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .aligned(aligned),
      .gain   (gain),
      .cal    (cal)
  );

  // STIMULUS HELPERS
  function automatic logic [TotalCells-1:0][GainW-1:0] random_gains();
    logic [TotalCells-1:0][GainW-1:0] word;
    for (int index = 0; index < TotalCells; index++) begin
      word[index] = GainW'($urandom);
    end
    return word;
  endfunction

  function automatic logic [TotalCells-1:0][GainW-1:0] gain_word(input crossing source);
    logic [TotalCells-1:0][GainW-1:0] word;
    for (int index = 0; index < TotalCells; index++) begin
      word[index] = GainW'(source.gain[index]);
    end
    return word;
  endfunction

  function automatic gdk_token_t random_token(input int unsigned mask_style);
    gdk_token_t token;
    token.xid     = XidW'($urandom);
    token.restart = 1'($urandom);
    token.error   = MaxModules'($urandom);
    for (int m = 0; m < MaxModules; m++) begin
      token.mode[m] = gdk_mode_e'($urandom_range(3));
      case (mask_style)
        0: token.mask[m] = '0;
        1: token.mask[m] = '1;
        default: token.mask[m] = {$urandom, $urandom};
      endcase
    end
    token.bc_count   = 5'($urandom);
    token.rpt_period = 8'($urandom);
    token.ae_select  = MaxModules'($urandom);
    token.ae_width   = AeWidthW'($urandom);
    token.ae_shift1  = AeShift1W'($urandom);
    token.ae_shift2  = AeShift2W'($urandom);
    return token;
  endfunction

  task automatic drive(input crossing next, input int unsigned idle_slots);
    @(posedge clk);
    aligned.valid <= 1'b1;
    aligned.token <= next.token;
    for (int lane = 0; lane < MaxLanes; lane++) begin
      logic [WordW-1:0] word;
      word[WordW-1-:LaneHdrW] = LaneHdrW'($urandom);
      for (int slot = 0; slot < CellsPerLane; slot++) begin
        int cell_index;
        cell_index = (lane / LanesPerModule) * MaxCells + (lane % LanesPerModule) * CellsPerLane + slot;
        word[WordW-LaneHdrW-1-CodeW*slot-:CodeW] = CodeW'(next.code[cell_index]);
      end
      aligned.word[lane] <= word;
    end
    gain <= gain_word(next);
    sent.push_back(next);

    @(posedge clk);
    aligned.valid <= 1'b0;

    // Scramble everything the unit must not read outside its window
    for (int slot = 0; slot < 2 * idle_slots; slot++) begin
      @(posedge clk);
      aligned.token <= random_token(2);
      for (int lane = 0; lane < MaxLanes; lane++) begin
        aligned.word[lane] <= $urandom;
      end
      gain <= random_gains();
    end
  endtask

  // MONITOR AND CHECKER
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && aligned.valid) begin
      starts.push_back(cycle);
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s at cycle %0d", what, cycle);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && cal.valid) begin
      if (sent.size() == 0 || starts.size() == 0) begin
        errors++;
        $error("calibrated half with no crossing in flight at cycle %0d", cycle);
      end else begin
        crossing expected;
        int unsigned half;
        expected = sent[0];
        half = int'(cal.half);
        check(cycle == starts[0] + 3 + half, $sformatf("half %0d late or early", half));
        check(cal.token == expected.token, "token");
        for (int m = 0; m < MaxModules; m++) begin
          longint unsigned sum;
          sum = 0;
          for (int c = 0; c < MaxCells; c++) begin
            int unsigned index;
            longint unsigned value;
            logic [CalW-1:0] got_value;
            logic [CodeW-1:0] got_code;
            int unsigned want_code;
            index = MaxCells * m + c;
            value = calibrated(expected.code[index], expected.gain[index]);
            if (!expected.token.mask[m][c] && (c < HalfCells || half == 1)) begin
              sum += value / 16;
            end
            if (c / HalfCells == half) begin
              saturated += (value == CalMax);
              zero_gain += (expected.gain[index] == 0);
              got_value = cal.value[m][c%HalfCells];
              got_code  = cal.code[m][c%HalfCells];
              want_code = recompress(value);
              check(got_value == CalW'(value), $sformatf(
                    "value of cell %0d (code %0d, gain %0d) is %0d, expected %0d",
                    index,
                    expected.code[index],
                    expected.gain[index],
                    got_value,
                    value
                    ));
              check(got_code == CodeW'(want_code), $sformatf(
                    "code of cell %0d is %0d, expected %0d", index, got_code, want_code));
            end
          end
          check(module_sum[m] == SumW'(sum), $sformatf(
                "sum of module %0d half %0d: %0d, expected %0d", m, half, module_sum[m], sum));
        end
        if (half == 1) begin
          void'(sent.pop_front());
          void'(starts.pop_front());
        end
      end
    end
  end

  // TESTS
  task automatic run_sweep();
    for (int unsigned first = 0; first < Combinations; first += TotalCells) begin
      crossing next;
      next = new();
      next.token = random_token($urandom_range(2));
      for (int index = 0; index < TotalCells; index++) begin
        int unsigned combination;
        combination = (first + index) % Combinations;
        next.code[index] = combination % 128;
        next.gain[index] = combination / 128;
      end
      drive(next, 0);
    end
  endtask

  task automatic run_gaps();
    for (int count = 0; count < GapCrossings; count++) begin
      crossing next;
      next = new();
      next.token = random_token($urandom_range(2));
      for (int index = 0; index < TotalCells; index++) begin
        next.code[index] = ($urandom_range(3) == 0) ? $urandom_range(127, 112) :
            $urandom_range(127);
        next.gain[index] = ($urandom_range(1) == 0) ? SpecialGains[$urandom_range(5)] :
            $urandom_range(4095);
      end
      drive(next, $urandom_range(2));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    aligned = '0;
    gain = '0;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "sweep";
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "sweep": run_sweep();
      "gaps":  run_gaps();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (8) @(posedge clk);
    driving_done = 1'b1;
  end

  // END OF TEST
  always @(posedge clk) begin
    if (driving_done) begin
      if (sent.size() != 0) begin
        $error("%0d crossings never left calibration", sent.size());
        errors++;
      end
      if (saturated == 0 || zero_gain == 0) begin
        $error("no saturated cell or no zero gain was checked");
        errors++;
      end
      if (checks == 0 || errors != 0) begin
        $fatal(1, "TEST FAILED: %s checks=%0d errors=%0d", test_name, checks, errors);
      end
      $display("saturated cells %0d, cells at zero gain %0d", saturated, zero_gain);
      $display("TEST PASSED: calib_%s checks=%0d", test_name, checks);
      $finish;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %s stopped after %0d cycles", test_name, cycle);
    end
  end

endmodule

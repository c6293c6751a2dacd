// Calibration and threshold selection together against a reference model.
module tb_gdk_select;
  import gdk_pkg::*;
  import tb_gdk_calib_model::*;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Crossings = 1500;
  localparam longint unsigned ThresholdMax = (longint'(1) << ThrW) - 1;
  localparam logic [GainW-1:0] SpecialGains[6] = '{
      12'h000,
      12'h001,
      12'h7FF,
      12'h800,
      12'h801,
      12'hFFF
  };

  class crossing;
    int unsigned slot;
    gdk_token_t  token;
    int unsigned code  [TotalCells];
    int unsigned gain  [TotalCells];
  endclass

  class slot_thresholds;
    longint unsigned value[TotalCells];
  endclass

  logic clk = 1'b0;
  logic rst_n;
  gdk_aligned_t aligned;
  logic [TotalCells-1:0][GainW-1:0] gain;
  logic [TotalCells-1:0][ThrW-1:0] threshold;
  gdk_cal_t cal;
  gdk_sel_t sel;
  gdk_sel_t sel_previous;

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned kept_total;
  int unsigned dropped_at_edge;
  int unsigned kept_at_edge;
  int unsigned empty_modules;
  int unsigned full_modules;
  string test_name;
  bit driving_done;
  crossing sent[$];
  int unsigned starts[$];
  int unsigned hold_check;
  slot_thresholds thresholds_of[int unsigned];

  always #5 clk = ~clk;

  gdk_calib u_calib (
      .clk    (clk),
      .rst_n  (rst_n),
      .aligned(aligned),
      .gain   (gain),
      .cal    (cal)
  );

  gdk_select u_select (
      .clk      (clk),
      .rst_n    (rst_n),
      .cal      (cal),
      .threshold(threshold),
      .sel      (sel)
  );

  // STIMULUS HELPERS
  function automatic logic [TotalCells-1:0][ThrW-1:0] threshold_word(input slot_thresholds source);
    logic [TotalCells-1:0][ThrW-1:0] word;
    for (int index = 0; index < TotalCells; index++) begin
      word[index] = ThrW'(source.value[index]);
    end
    return word;
  endfunction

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

  function automatic gdk_token_t random_token();
    gdk_token_t token;
    token.xid   = XidW'($urandom);
    token.error = MaxModules'($urandom);
    for (int m = 0; m < MaxModules; m++) begin
      token.mode[m] = gdk_mode_e'($urandom_range(3));
      token.mask[m] = {$urandom, $urandom};
    end
    token.bc_count   = 5'($urandom);
    token.rpt_period = 8'($urandom);
    token.ae_select  = MaxModules'($urandom);
    token.ae_width   = AeWidthW'($urandom_range(AeMaxWidth, 1));
    token.ae_shift1  = AeShift1W'($urandom);
    token.ae_shift2  = AeShift2W'($urandom);
    return token;
  endfunction

  function automatic logic [MaxCells-1:0] pick_mask();
    int unsigned choice;
    choice = $urandom_range(5);
    case (choice)
      0: return '0;
      1: return '1;
      2: return {24'h0, 24'hFFFFFF};
      3: return {24{2'b01}};
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic crossing random_crossing(input string style);
    crossing next;
    next = new();
    next.token = random_token();
    for (int m = 0; m < MaxModules; m++) begin
      if (style != "random") begin
        next.token.mask[m] = pick_mask();
      end
    end
    for (int index = 0; index < TotalCells; index++) begin
      next.code[index] = ($urandom_range(3) == 0) ? $urandom_range(127, 112) : $urandom_range(127);
      next.gain[index] = ($urandom_range(1) == 0) ? SpecialGains[$urandom_range(5)] :
          $urandom_range(4095);
    end
    return next;
  endfunction

  // Thresholds of a slot are compared with the crossing launched one slot earlier
  function automatic slot_thresholds make_thresholds(input crossing target, input string style);
    slot_thresholds result;
    int unsigned spread;
    result = new();
    spread = $urandom_range(2);
    for (int index = 0; index < TotalCells; index++) begin
      longint unsigned value;
      int unsigned choice;
      choice = $urandom_range(5);
      value  = (target == null) ? 0 : calibrated(target.code[index], target.gain[index]);
      if (target == null || style == "random") begin
        result.value[index] = {$urandom, $urandom} & ThresholdMax;
      end else if (style == "masks") begin
        case (spread)
          0: result.value[index] = 0;
          1: result.value[index] = ThresholdMax;
          default: result.value[index] = ($urandom_range(1) == 0) ? 0 : ThresholdMax;
        endcase
      end else begin
        case (choice)
          0: result.value[index] = value;
          1: result.value[index] = (value < ThresholdMax) ? value + 1 : value;
          2: result.value[index] = (value > 0) ? value - 1 : 0;
          3: result.value[index] = 0;
          4: result.value[index] = ThresholdMax;
          default: result.value[index] = {$urandom, $urandom} & ThresholdMax;
        endcase
      end
    end
    return result;
  endfunction

  task automatic drive_slot(input int unsigned slot, input crossing next, input crossing previous,
                            input string style);
    slot_thresholds current;
    current = make_thresholds(previous, style);
    thresholds_of[slot] = current;

    @(posedge clk);
    threshold <= threshold_word(current);
    if (next != null) begin
      next.slot = slot;
      aligned.valid <= 1'b1;
      aligned.token <= next.token;
      for (int lane = 0; lane < MaxLanes; lane++) begin
        logic [WordW-1:0] word;
        word[WordW-1-:LaneHdrW] = LaneHdrW'($urandom);
        for (int position = 0; position < CellsPerLane; position++) begin
          int cell_index;
          cell_index = (lane / LanesPerModule) * MaxCells +
              (lane % LanesPerModule) * CellsPerLane + position;
          word[WordW-LaneHdrW-1-CodeW*position-:CodeW] = CodeW'(next.code[cell_index]);
        end
        aligned.word[lane] <= word;
      end
      gain <= gain_word(next);
      sent.push_back(next);
    end else begin
      aligned.token <= random_token();
      for (int lane = 0; lane < MaxLanes; lane++) begin
        aligned.word[lane] <= $urandom;
      end
      gain <= random_gains();
    end

    @(posedge clk);
    aligned.valid <= 1'b0;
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
    if (rst_n && hold_check == cycle && hold_check != 0) begin
      check(sel.mod == sel_previous.mod, "selected modules did not hold for two cycles");
    end

    if (rst_n && sel.valid) begin
      if (sent.size() == 0 || starts.size() == 0) begin
        errors++;
        $error("sel.valid with no crossing in flight at cycle %0d", cycle);
      end else begin
        crossing expected;
        slot_thresholds limits;
        expected = sent.pop_front();
        limits   = thresholds_of[expected.slot+1];
        check(cycle == starts.pop_front() + 5, "sel.valid late or early");
        sel_previous = sel;
        hold_check   = cycle + 1;

        for (int m = 0; m < MaxModules; m++) begin
          logic [MaxCells-1:0] keep;
          longint unsigned sum;
          int unsigned count;
          keep  = '0;
          sum   = 0;
          count = 0;
          for (int c = 0; c < MaxCells; c++) begin
            int unsigned index;
            longint unsigned value;
            index = MaxCells * m + c;
            value = calibrated(expected.code[index], expected.gain[index]);
            if (!expected.token.mask[m][c]) begin
              sum += value / 16;
              if (value >= limits.value[index]) begin
                keep[c] = 1'b1;
                count++;
                kept_at_edge += (value == limits.value[index]);
              end else if (value + 1 == limits.value[index]) begin
                dropped_at_edge++;
              end
            end
            check(sel.mod[m].code[c] == CodeW'(recompress(value)), $sformatf(
                  "code of cell %0d", index));
          end
          kept_total += count;
          empty_modules += (count == 0);
          full_modules += (count == MaxCells);
          check(sel.mod[m].keep == keep, $sformatf(
                "keep of module %0d: %h, expected %h", m, sel.mod[m].keep, keep));
          check(sel.mod[m].count == CountW'(count), $sformatf(
                "count of module %0d: %0d, expected %0d", m, sel.mod[m].count, count));
          check(sel.mod[m].sum == SumW'(sum), $sformatf(
                "sum of module %0d: %0d, expected %0d", m, sel.mod[m].sum, sum));
          check(sel.mod[m].xid == expected.token.xid, "xid");
          check(sel.mod[m].error == expected.token.error[m], "error flag");
          check(sel.mod[m].mode == expected.token.mode[m], "mode");
          check(sel.mod[m].bc_count == expected.token.bc_count, "bc_count");
          check(sel.mod[m].rpt_period == expected.token.rpt_period, "rpt_period");
          check(sel.mod[m].ae_select == expected.token.ae_select[m], "ae_select");
          check(sel.mod[m].ae_width == expected.token.ae_width, "ae_width");
        end
      end
    end
  end

  // TESTS
  task automatic run(input string style);
    crossing previous;
    int unsigned slot;
    int unsigned launched;
    previous = null;
    slot = 0;
    launched = 0;
    while (launched < Crossings) begin
      crossing next;
      next = null;
      if (style != "random" || $urandom_range(3) != 0) begin
        next = random_crossing(style);
        launched++;
      end
      drive_slot(slot, next, previous, style);
      previous = next;
      slot++;
    end
    for (int extra = 0; extra < 4; extra++) begin
      drive_slot(slot, null, previous, style);
      previous = null;
      slot++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    aligned = '0;
    gain = '0;
    threshold = '0;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "edges";
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "edges", "masks", "random": run(test_name);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (4) @(posedge clk);
    driving_done = 1'b1;
  end

  // END OF TEST
  always @(posedge clk) begin
    if (driving_done) begin
      if (sent.size() != 0) begin
        $error("%0d crossings never left selection", sent.size());
        errors++;
      end
      if (test_name == "edges" && (dropped_at_edge == 0 || kept_at_edge == 0)) begin
        $error("no cell exactly at or one below its threshold was exercised");
        errors++;
      end
      if (test_name == "masks" && (empty_modules == 0 || full_modules == 0)) begin
        $error("no module with every cell kept or with none kept");
        errors++;
      end
      if (checks == 0 || errors != 0) begin
        $fatal(1, "TEST FAILED: %s checks=%0d errors=%0d", test_name, checks, errors);
      end
      $display("kept %0d, exactly at threshold %0d, one below %0d", kept_total, kept_at_edge,
               dropped_at_edge);
      $display("modules with none kept %0d, with all kept %0d", empty_modules, full_modules);
      $display("TEST PASSED: select_%s checks=%0d", test_name, checks);
      $finish;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %s stopped after %0d cycles", test_name, cycle);
    end
  end

endmodule

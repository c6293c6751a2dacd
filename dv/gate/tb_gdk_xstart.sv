`timescale 1ns / 1ps

module tb_gdk_xstart;
  import gdk_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SettleCycles = 6;
  localparam int unsigned DefaultCrossings = 40;
  localparam int unsigned FirstRowCrossing = 2;
  localparam logic [7:0] IdleCommand = 8'h0F;
  localparam logic [7:0] StatusSync = 8'hBC;
  localparam logic [5:0] StatusCount = 6'd62;

  // CLOCK
  logic clk = 1'b0;

  always #6.25 clk = ~clk;

  // DEVICE UNDER TEST
  logic                              rst_n;
  logic [            6:0]            i2c_addr;
  logic                              i2c_scl;
  logic                              i2c_sda;
  logic                              i2c_sda_low;
  logic [            7:0]            fc_word;
  logic                              fc_strobe;
  logic [   MaxLanes-1:0][WordW-1:0] lane_word;
  logic [   MaxLanes-1:0]            lane_valid;
  logic [MaxOutLanes-1:0][WordW-1:0] out_word;
  logic                              out_strobe;

  gdk_conc dut (
      .clk(clk),
      .rst_n(rst_n),
      .i2c_addr(i2c_addr),
      .i2c_scl(i2c_scl),
      .i2c_sda(i2c_sda),
      .i2c_sda_low(i2c_sda_low),
      .fc_word(fc_word),
      .fc_strobe(fc_strobe),
      .lane_word(lane_word),
      .lane_valid(lane_valid),
      .out_word(out_word),
      .out_strobe(out_strobe)
  );

  // CHECKS
  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic expect_control(input string phase, input logic strobe_expected);
    checks++;
    if (out_strobe !== strobe_expected || i2c_sda_low !== 1'b0) begin
      errors++;
      $error("%s: out_strobe %b (expected %b), i2c_sda_low %b (expected 0)", phase, out_strobe,
             strobe_expected, i2c_sda_low);
    end
  endtask

  task automatic expect_known_words(input string phase);
    checks++;
    if ($isunknown(out_word)) begin
      errors++;
      for (int lane = 0; lane < MaxOutLanes; lane++) begin
        if ($isunknown(out_word[lane])) $error("%s: out_word lane %0d is %h", phase, lane, out_word[lane]);
      end
    end
  endtask

  task automatic expect_status_word(input int unsigned row);
    logic [WordW-1:0] word;
    word = out_word[0];
    checks++;
    if (word[31:24] !== StatusSync || word[15:10] !== StatusCount || word[4:0] !== 5'(row / 8)) begin
      errors++;
      $error("row %0d: status word %h has no sync 0x%h, count %0d and index %0d", row, word, StatusSync,
             StatusCount, row / 8);
    end
  endtask

  // SEQUENCE
  // Every flop starts at x, and only the reset may make the outputs known.
  initial begin
    int unsigned crossings;
    string       phase;

    if (!$value$plusargs("CROSSINGS=%d", crossings)) crossings = DefaultCrossings;
    rst_n = 1'b0;
    i2c_addr = 7'h2A;
    i2c_scl = 1'b1;
    i2c_sda = 1'b1;
    fc_word = IdleCommand;
    fc_strobe = 1'b0;
    lane_word = '0;
    lane_valid = '0;

    repeat (ResetCycles) begin
      @(negedge clk);
      expect_control("in reset", 1'b0);
    end
    rst_n = 1'b1;
    repeat (SettleCycles) begin
      @(negedge clk);
      expect_control("after reset", 1'b0);
    end

    // A strobe in the first cycle of every crossing, rows from crossing 2 on. Outputs change at the
    // rising edge, so each cycle is checked at its falling edge.
    for (int unsigned crossing = 0; crossing < crossings; crossing++) begin
      fc_strobe = 1'b1;
      #1;
      phase = $sformatf("crossing %0d, first cycle", crossing);
      expect_control(phase, crossing >= FirstRowCrossing);
      if (crossing >= FirstRowCrossing) begin
        expect_known_words(phase);
        if ((crossing - FirstRowCrossing) % 8 == 0) expect_status_word(crossing - FirstRowCrossing);
      end
      @(negedge clk);
      fc_strobe = 1'b0;
      #1;
      phase = $sformatf("crossing %0d, second cycle", crossing);
      expect_control(phase, 1'b0);
      if (crossing >= FirstRowCrossing) expect_known_words(phase);
      @(negedge clk);
    end

    if (checks == 0) $fatal(1, "no check was made");
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("TEST PASSED: tb_gdk_xstart checks=%0d", checks);
    $finish;
  end

endmodule

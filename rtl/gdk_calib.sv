// Gain calibration of 72 cells a cycle, half a crossing at a time.
module gdk_calib
  import gdk_pkg::*;
#(
    // Calibration is the same in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type in_t = gdk_aligned_t,
    parameter type out_t = gdk_cal_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  in_t                              aligned,
    input  logic [TotalCells-1:0][GainW-1:0] gain,
    output out_t                             cal
);

  localparam int unsigned HalfLanes = LanesPerModule / 2;

  // HALF SEQUENCE
  // Half 0 is taken in the aligned.valid cycle and half 1 in the next, while the
  // words and token still hold. The half select drives the code and gain multiplexers
  // of all 72 cells, so each cell has its own kept copy of it.
  (* keep = "true" *) logic [MaxModules*HalfCells-1:0] second;
  logic [2:1] valid_q;
  logic [2:1] half_q;
  gdk_token_t token_q1;
  gdk_token_t token_q2;
  logic cal_valid;
  logic cal_half;
  gdk_token_t cal_token;
  logic [MaxModules-1:0][HalfCells-1:0][CalW-1:0] cal_value;
  logic [MaxModules-1:0][HalfCells-1:0][CodeW-1:0] cal_code;
  logic [MaxModules-1:0][SumW-1:0] module_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second    <= '0;
      valid_q   <= '0;
      half_q    <= '0;
      cal_valid <= 1'b0;
      cal_half  <= 1'b0;
    end else begin
      second    <= {(MaxModules * HalfCells) {aligned.valid}};
      valid_q   <= {valid_q[1], aligned.valid || second[0]};
      half_q    <= {half_q[1], second[0]};
      cal_valid <= valid_q[2];
      cal_half  <= half_q[2];
    end
  end

  always_ff @(posedge clk) begin
    token_q1  <= aligned.token;
    token_q2  <= token_q1;
    cal_token <= token_q2;
  end

  for (genvar m = 0; m < MaxModules; m++) begin : g_module
    logic [HalfCells-1:0][CalW-1:0] calibrated;
    logic [HalfCells-1:0] mask;

    // CELLS
    for (genvar c = 0; c < HalfCells; c++) begin : g_cell
      localparam int unsigned Lane = LanesPerModule * m + c / CellsPerLane;
      localparam int unsigned Slot = c % CellsPerLane;
      localparam int unsigned Msb = WordW - LaneHdrW - 1 - CodeW * Slot;
      localparam int unsigned Cell = MaxCells * m + c;
      localparam int unsigned Copy = HalfCells * m + c;

      logic [CodeW-1:0] code;
      logic [GainW-1:0] cell_gain;

      assign code = second[Copy] ? aligned.word[Lane+HalfLanes][Msb-:CodeW] :
          aligned.word[Lane][Msb-:CodeW];
      assign cell_gain = second[Copy] ? gain[Cell+HalfCells] : gain[Cell];

      gdk_cell_cal u_cell (
          .clk         (clk),
          .code        (code),
          .gain        (cell_gain),
          .calibrated  (calibrated[c]),
          .value       (cal_value[m][c]),
          .recompressed(cal_code[m][c])
      );
    end

    // MODULE SUM
    assign mask = half_q[2]
        ? token_q2.mask[m][MaxCells-1:HalfCells]
        : token_q2.mask[m][HalfCells-1:0];

    gdk_sum u_sum (
        .clk  (clk),
        .half (half_q[2]),
        .mask (mask),
        .value(calibrated),
        .sum  (module_sum[m])
    );
  end

  // OUTPUT
  always_comb begin
    cal.valid = cal_valid;
    cal.half  = cal_half;
    cal.token = cal_token;
    cal.value = cal_value;
    cal.code  = cal_code;
    cal.sum   = module_sum;
  end

  // ASSERTIONS
  // Lint counts disable iff as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  aligned_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |=> !aligned.valid)
  else $error("aligned.valid longer than one cycle");

  token_stable_in_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |=> $stable(aligned.token))
  else $error("token changed inside a crossing");

  gain_stable_in_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |=> $stable(gain))
  else $error("gain changed between the halves of a crossing");

  half1_follows_half0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal.valid && !cal.half |=> cal.valid && cal.half)
  else $error("calibrated half 1 missing");

  half1_after_half0 :
  assert property (@(posedge clk) disable iff (!rst_n) cal.valid && cal.half |-> $past(
      cal.valid && !cal.half
  ))
  else $error("calibrated half 1 without half 0");
  /* verilator lint_on SYNCASYNCNET */

endmodule

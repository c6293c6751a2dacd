// Threshold selection and kept count for every module of a crossing.
module gdk_select
  import gdk_pkg::*;
#(
    // Selection is the same in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type in_t = gdk_cal_t,
    parameter type out_t = gdk_sel_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  in_t                             cal,
    input  logic [TotalCells-1:0][ThrW-1:0] threshold,
    output out_t                            sel
);

  localparam int unsigned HalfCountW = CountW - 1;

  function automatic logic [HalfCountW-1:0] popcount(input logic [HalfCells-1:0] bits);
    logic [HalfCountW-1:0] total;
    total = '0;
    for (int index = 0; index < HalfCells; index++) begin
      total += HalfCountW'(bits[index]);
    end
    return total;
  endfunction

  logic first_half;
  logic second_half;
  logic [MaxModules-1:0][SumW-1:0] module_sum;
  logic sel_valid;
  gdk_sel_module_t [MaxModules-1:0] selected_q;

  assign first_half  = cal.valid && !cal.half;
  assign second_half = cal.valid && cal.half;
  assign module_sum  = cal.sum;

  // VALID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= second_half;
    end
  end

  for (genvar m = 0; m < MaxModules; m++) begin : g_module
    logic [HalfCells-1:0][ThrW-1:0] threshold_first;
    logic [HalfCells-1:0][ThrW-1:0] threshold_second;
    logic [HalfCells-1:0][ThrW-1:0] threshold_second_q;
    logic [HalfCells-1:0] keep_first;
    logic [HalfCells-1:0] keep_second;
    logic [HalfCells-1:0] keep_first_q;
    logic [HalfCountW-1:0] count_first_q;
    logic [HalfCells-1:0][CodeW-1:0] code_first_q;

    assign threshold_first  = threshold[MaxCells*m+:HalfCells];
    assign threshold_second = threshold[MaxCells*m+HalfCells+:HalfCells];

    // COMPARE
    // Half 1 is compared against thresholds sampled with half 0, so both halves
    // see the value of one crossing slot.
    for (genvar c = 0; c < HalfCells; c++) begin : g_cell
      assign keep_first[c] = !cal.token.mask[m][c] && (cal.value[m][c] >= threshold_first[c]);
      assign keep_second[c] = !cal.token.mask[m][HalfCells+c] &&
          (cal.value[m][c] >= threshold_second_q[c]);
    end

    // FIRST HALF
    always_ff @(posedge clk) begin
      if (first_half) begin
        threshold_second_q <= threshold_second;
        keep_first_q       <= keep_first;
        count_first_q      <= popcount(keep_first);
        code_first_q       <= cal.code[m];
      end
    end

    // MODULE OUTPUT
    gdk_sel_module_t selected;

    always_comb begin
      selected.keep       = {keep_second, keep_first_q};
      selected.code       = {cal.code[m], code_first_q};
      selected.count      = CountW'(count_first_q) + CountW'(popcount(keep_second));
      selected.sum        = module_sum[m];
      selected.xid        = cal.token.xid;
      selected.error      = cal.token.error[m];
      selected.mode       = cal.token.mode[m];
      selected.bc_count   = cal.token.bc_count;
      selected.rpt_period = cal.token.rpt_period;
      selected.ae_select  = cal.token.ae_select[m];
      selected.ae_width   = cal.token.ae_width;
    end

    always_ff @(posedge clk) begin
      if (second_half) begin
        selected_q[m] <= selected;
      end
    end
  end

  // OUTPUT
  always_comb begin
    sel.valid = sel_valid;
    sel.mod   = selected_q;
  end

  // ASSERTIONS
  // Lint counts disable iff as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  half_1_follows :
  assert property (@(posedge clk) disable iff (!rst_n) first_half |=> second_half)
  else $error("half 1 missing");

  half_0_precedes :
  assert property (@(posedge clk) disable iff (!rst_n) second_half |-> $past(first_half))
  else $error("half 1 without half 0");

  valid_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |=> !sel_valid)
  else $error("sel.valid longer than one cycle");

  for (genvar m = 0; m < MaxModules; m++) begin : g_check
    masked_never_kept :
    assert property (@(posedge clk) disable iff (!rst_n) second_half |->
        (g_module[m].selected.keep & cal.token.mask[m]) == '0)
    else $error("masked cell kept");

    count_matches_keep :
    assert property (@(posedge clk) disable iff (!rst_n) sel_valid |->
        selected_q[m].count == CountW'($countones(
        selected_q[m].keep
    )))
    else $error("kept count differs from the keep mask");
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule

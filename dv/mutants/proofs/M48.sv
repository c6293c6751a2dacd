// Dense stage with and without the fault of M48, driven as the engine drives it.
module M48
  import gdk_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n_free,
    input logic                                         start,
    input logic [AeConvOutputs-1:0][AeConvSumW-1:0]     sum,
    input logic                                         select,
    input logic [     AeWidthW-1:0]                     width,
    input logic [    AeShift1W-1:0]                     shift1,
    input logic [    AeShift2W-1:0]                     shift2,
    input gdk_ae_weights_t                              weights,
    input logic [    AeLatents-1:0][AeDenseSumW-1:0]    dense_sum  // sum register of both copies
);

  // RESET
  // The first cycle is in reset, and the reset may come back at any later cycle.
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = rst_n_free && !first;

  // BOTH COPIES
  gdk_ae_out_t gold_latent;
  gdk_ae_out_t gate_latent;

  gold u_gold (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .sum    (sum),
      .select (select),
      .width  (width),
      .shift1 (shift1),
      .shift2 (shift2),
      .weights  (weights),
      .dense_sum(dense_sum),
      .latent   (gold_latent)
  );

  gate u_gate (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .sum    (sum),
      .select (select),
      .width  (width),
      .shift1 (shift1),
      .shift2 (shift2),
      .weights  (weights),
      .dense_sum(dense_sum),
      .latent   (gate_latent)
  );

  // INPUT RULES OF THE ENGINE
  logic                 start_before;
  logic                 select_before;
  logic [ AeWidthW-1:0] width_before;
  logic [AeShift1W-1:0] shift1_before;
  logic [AeShift2W-1:0] shift2_before;

  always_ff @(posedge clk) begin
    start_before  <= rst_n && start;
    select_before <= select;
    width_before  <= width;
    shift1_before <= shift1;
    shift2_before <= shift2;
  end

  // The engine drives start from its own flop of cells.valid && cells.half, which the reset
  // clears. Calibration sends half 1 only in the cycle after half 0, so start is never high in
  // two cycles in a row.
  start_low_in_reset :
  assume property (@(posedge clk) rst_n || !start);

  start_pulse :
  assume property (@(posedge clk) disable iff (!rst_n) !(start_before && start));

  // The engine loads select, width and the shifts only in a cycle with cells.half, and the
  // cycle after start has none, so they hold from start to the next cycle.
  settings_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      !start_before || {select, width, shift1, shift2} ==
      {select_before, width_before, shift1_before, shift2_before});

  // SAME OUTPUT
  latent_equal :
  assert property (@(posedge clk) gold_latent == gate_latent);

endmodule

// Autoencoder engine of one module, from the calibrated codes of a crossing to its latent fields.
module gdk_ae
  import gdk_pkg::*;
#(
    parameter type in_t = gdk_ae_in_t,
    parameter type weights_t = gdk_ae_weights_t,
    parameter type out_t = gdk_ae_out_t
) (
    input  logic     clk,
    // The assertions read the reset in disable iff, which is not a second reset path.
    // verilator lint_off SYNCASYNCNET
    input  logic     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  in_t      cells,
    input  weights_t weights,
    output out_t     latent
);

  // INPUT GATING
  in_t gated;

  always_comb begin
    gated = cells;
    for (int unsigned i = 0; i < HalfCells; i++) begin
      if (!cells.valid || !cells.select || cells.mask[i]) begin
        gated.code[i] = '0;
      end
    end
  end

  // CONTROL
  // cell_half repeats cells.valid && !cells.half of the cycle before, which equals cells.half in
  // every valid cycle and keeps the wide half-select net of calibration off the multipliers.
  logic                 cell_half;
  logic                 start;  // a + 5
  logic                 dense_select;  // held in a + 5 and a + 6
  logic [ AeWidthW-1:0] dense_width;
  logic [AeShift1W-1:0] dense_shift1;
  logic [AeShift2W-1:0] dense_shift2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_half    <= 1'b0;
      start        <= 1'b0;
      dense_select <= 1'b0;
      dense_width  <= '0;
      dense_shift1 <= '0;
      dense_shift2 <= '0;
    end else begin
      cell_half <= cells.valid && !cells.half;
      start     <= cells.valid && cells.half;
      if (cells.valid && cells.half) begin
        dense_select <= cells.select;
      end
      if (cells.valid && cells.half && cells.select) begin
        dense_width  <= cells.width;
        dense_shift1 <= cells.shift1;
        dense_shift2 <= cells.shift2;
      end
    end
  end

  // STAGES
  logic [AeConvOutputs-1:0][AeConvSumW-1:0] sum;

  gdk_ae_conv u_conv (
      .clk    (clk),
      .rst_n  (rst_n),
      .cells  (gated),
      .half   (cell_half),
      .weights(weights),
      .sum    (sum)
  );

  gdk_ae_dense u_dense (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .sum    (sum),
      .select (dense_select),
      .width  (dense_width),
      .shift1 (dense_shift1),
      .shift2 (dense_shift2),
      .weights(weights),
      .latent (latent)
  );

  // ASSERTIONS
  half_one_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    cells.valid && !cells.half |=> cells.valid && cells.half);

  half_zero_precedes :
  assert property (@(posedge clk) disable iff (!rst_n) cells.valid && cells.half |-> $past(
      cells.valid && !cells.half
  ));

  half_copy :
  assert property (@(posedge clk) disable iff (!rst_n) cells.valid |-> cell_half == cells.half);

  control_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cells.valid && !cells.half |=> $stable(
      {cells.select, cells.width, cells.shift1, cells.shift2}
  ));

  idle_latent_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cells.valid && cells.half && !cells.select
      |-> ##4 latent == '0);

  latent_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cells.valid && cells.half |-> ##5 $stable(
      latent
  ));

endmodule

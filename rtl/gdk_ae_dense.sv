// Autoencoder dense layer and latent stage, from the convolution sums to the packed latent fields.
module gdk_ae_dense
  import gdk_pkg::*;
(
    input  logic                                                clk,
    // The assertions read the reset in disable iff, which is not a second reset path.
    // verilator lint_off SYNCASYNCNET
    input  logic                                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                start,
    input  logic            [AeConvOutputs-1:0][AeConvSumW-1:0] sum,
    input  logic                                                select,
    input  logic            [     AeWidthW-1:0]                 width,
    input  logic            [    AeShift1W-1:0]                 shift1,
    input  logic            [    AeShift2W-1:0]                 shift2,
    // The convolution weights and biases belong to the convolution stage
    // verilator lint_off UNUSEDSIGNAL
    input  gdk_ae_weights_t                                     weights,
    // verilator lint_on UNUSEDSIGNAL
    output gdk_ae_out_t                                         latent
);

  localparam int unsigned DenseInputs = AeConvOutputs;
  localparam int unsigned HalfInputs = DenseInputs / 2;  // inputs taken in each cycle
  localparam int unsigned ProductW = AeActW + AeWeightW;
  localparam int unsigned MagnitudeW = AeDenseSumW - 1;
  localparam int unsigned PlaceW = $clog2(AeMaxWidth);
  localparam int unsigned StreamW = AeFields * FieldW;
  localparam int unsigned TailW = StreamW - AeLatentBits;  // zero bits after latent 15

  typedef logic signed [AeDenseSumW-1:0] dense_sum_t;
  typedef logic [AeLatentBits-1:0] placed_t;  // stream bit 0 at the top

  if (DenseInputs != 2 * HalfInputs || AeMaxWidth != 2 ** PlaceW) begin : g_shape_check
    $error("gdk_ae_dense: the inputs are shared by two cycles and W is coded in %0d bits", PlaceW);
  end

  if (StreamW <= AeLatentBits || TailW > FieldW) begin : g_stream_check
    $error("gdk_ae_dense: the last of %0d fields must end in zero bits", AeFields);
  end

  // Stream bits from 16 W on, for the assertions
  function automatic logic [AeFields-1:0][FieldW-1:0] tail_mask(input logic [PlaceW-1:0] place);
    logic [AeFields-1:0][FieldW-1:0] mask;
    mask = '0;
    for (int unsigned bit_index = 0; bit_index < StreamW; bit_index++) begin
      if (bit_index >= AeLatents * (int'(place) + 1)) begin
        mask[bit_index/FieldW][FieldW-1-bit_index%FieldW] = 1'b1;
      end
    end
    return mask;
  endfunction

  // First activation, min(max(s, 0) >> Shift1, 255)
  function automatic logic [AeActW-1:0] activate(input logic [AeConvSumW-1:0] conv_sum,
                                                 input logic [AeShift1W-1:0] shift);
    logic [AeConvSumW-2:0] shifted;
    logic [    AeActW-1:0] value;

    shifted = conv_sum[AeConvSumW-2:0] >> shift;
    if (conv_sum[AeConvSumW-1]) begin
      value = '0;
    end else if (shifted[AeConvSumW-2:AeActW] != '0) begin
      value = '1;
    end else begin
      value = shifted[AeActW-1:0];
    end
    return value;
  endfunction

  // Latent value, min(max(d >> Shift2, 0), limit). A negative sum stays negative after the
  // shift, so its sign alone gives zero and the magnitude can be shifted as unsigned.
  function automatic logic [AeMaxWidth-1:0] saturate(input dense_sum_t dense_sum,
                                                     input logic [AeShift2W-1:0] shift,
                                                     input logic [AeMaxWidth-1:0] limit);
    logic [MagnitudeW-1:0] magnitude;
    logic [AeMaxWidth-1:0] value;

    magnitude = dense_sum[MagnitudeW-1:0] >> shift;
    if (dense_sum[AeDenseSumW-1]) begin
      value = '0;
    end else if (magnitude > MagnitudeW'(limit)) begin
      value = limit;
    end else begin
      value = magnitude[AeMaxWidth-1:0];
    end
    return value;
  endfunction

  // STAGE FLAGS
  // dense_half marks a + 6 of a selected crossing only, so the shared multipliers and the sum
  // register stay still while the engine is idle.
  logic dense_first;  // a + 5 of a selected crossing
  logic stage6;  // a + 6 of any crossing
  logic stage7;  // a + 7 of any crossing
  logic dense_half;
  logic latent_select;  // a + 7 of a selected crossing

  assign dense_first = start && select;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage6        <= 1'b0;
      stage7        <= 1'b0;
      dense_half    <= 1'b0;
      latent_select <= 1'b0;
    end else begin
      stage6        <= start;
      stage7        <= stage6;
      dense_half    <= dense_first;
      latent_select <= dense_half;
    end
  end

  // FIRST ACTIVATION
  // Activation unit i takes input i in a + 5 and input i + 16 in a + 6.
  logic [HalfInputs-1:0][AeActW-1:0] activation;

  for (genvar i = 0; i < HalfInputs; i++) begin : g_activation
    logic [AeConvSumW-1:0] conv_sum;

    assign conv_sum = dense_half ? sum[i+HalfInputs] : sum[i];
    assign activation[i] = activate(conv_sum, shift1);
  end

  // DENSE LAYER
  // One register per latent holds the partial sum in a + 6 and the whole sum in a + 7. The bias
  // enters with the first half, so both cycles add sixteen products and one more term.
  dense_sum_t [AeLatents-1:0] dense_sum;
  dense_sum_t [AeLatents-1:0] dense_next;

  for (genvar n = 0; n < AeLatents; n++) begin : g_latent
    logic [HalfInputs-1:0][ProductW-1:0] product;
    dense_sum_t addend;

    for (genvar i = 0; i < HalfInputs; i++) begin : g_product
      logic [AeWeightW-1:0] weight;

      assign weight = dense_half ? weights.dense_weight[n][i+HalfInputs] :
          weights.dense_weight[n][i];
      assign product[i] = ProductW'($signed(weight)) * ProductW'($signed({1'b0, activation[i]}));
    end

    assign addend = dense_half ? dense_sum[n] : AeDenseSumW'($signed(weights.dense_bias[n]));

    always_comb begin
      dense_next[n] = addend;
      for (int unsigned i = 0; i < HalfInputs; i++) begin
        dense_next[n] = dense_next[n] + AeDenseSumW'($signed(product[i]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dense_first || dense_half) begin
      dense_sum <= dense_next;
    end
  end

  // LATENT SETTINGS
  logic [AeShift2W-1:0] shift2_late;
  logic [AeMaxWidth-1:0] limit;  // 2^W - 1
  logic [PlaceW-1:0] place;  // W - 1

  always_ff @(posedge clk) begin
    if (dense_half) begin
      shift2_late <= shift2;
      limit       <= AeMaxWidth'((1 << width) - 1);
      place       <= PlaceW'(width - 1'b1);
    end
  end

  // LATENT VALUES
  logic [AeLatents-1:0][AeMaxWidth-1:0] level;

  for (genvar n = 0; n < AeLatents; n++) begin : g_level
    assign level[n] = saturate(dense_sum[n], shift2_late, limit);
  end

  // PLACEMENT BY W
  placed_t [AeMaxWidth-1:0] placed;
  logic    [   StreamW-1:0] stream;  // stream bit 0 at the top

  always_comb begin
    for (int unsigned w = 1; w <= AeMaxWidth; w++) begin
      placed[w-1] = '0;
      for (int unsigned n = 0; n < AeLatents; n++) begin
        for (int unsigned b = 0; b < w; b++) begin
          placed[w-1][AeLatentBits-1-w*n-b] = level[n][w-1-b];
        end
      end
    end
  end

  assign stream = {placed[place], TailW'(0)};

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (stage7) begin
      for (int unsigned f = 0; f < AeFields; f++) begin
        latent.field[f] <= latent_select ? stream[StreamW-1-FieldW*f-:FieldW] : '0;
      end
    end
  end

  // ASSERTIONS
  start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start);

  width_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && select |-> width != '0 && width <= AeWidthW'(AeMaxWidth));

  settings_hold :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> $stable(
      {select, width, shift1, shift2}
  ));

  sums_hold :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> $stable(sum));

  dense_weights_hold :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> $stable(
      {weights.dense_weight, weights.dense_bias}
  ));

  latent_holds :
  assert property (@(posedge clk) disable iff (!rst_n) stage7 |=> ##1 $stable(latent));

  idle_latent_zero :
  assert property (@(posedge clk) disable iff (!rst_n) stage7 && !latent_select |=> latent == '0);

  stream_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage7 && latent_select |=> (latent.field & tail_mask(
      $past(place)
  )) == '0);

endmodule

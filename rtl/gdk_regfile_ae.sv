// Triplicated weights and biases of the autoencoder, with their write slot and readback.
module gdk_regfile_ae
  import gdk_pkg::*;
#(
    parameter int unsigned REGISTERS = 752
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic first,
    input logic write_request,
    input logic [RegAddrW-1:0] address,
    input logic [RegDataW-1:0] wdata,
    input logic [RegDataW-1:0] shadow_low,  // low byte of a bias, from the shared shadow
    output logic shadow_write,
    output logic [RegDataW-1:0] rdata,  // zero outside these registers
    output gdk_ae_weights_t weights,  // voted
    output logic [REGISTERS-1:0] upset  // weights first, then biases
);

  localparam int unsigned Copies = 3;
  localparam int unsigned ConvWeights = AeFilters * AeChannels * AeKernel * AeKernel;
  localparam int unsigned DenseWeights = AeLatents * AeConvOutputs;
  localparam int unsigned Weights = ConvWeights + DenseWeights;
  localparam int unsigned Biases = AeFilters + AeLatents;
  localparam int unsigned WeightIndexW = $clog2(Weights);
  localparam int unsigned BiasIndexW = $clog2(Biases);

  typedef struct packed {
    logic [Biases-1:0][AeBiasW-1:0]    bias;    // convolution biases first
    logic [Weights-1:0][AeWeightW-1:0] weight;  // convolution weights first
  } weight_set_t;

  typedef struct packed {
    logic                    valid;
    logic                    bias;   // else a weight
    logic [WeightIndexW-1:0] index;
    logic [AeBiasW-1:0]      value;
  } pending_t;

  // ADDRESS DECODE
  logic                    conv_weight_hit;
  logic                    conv_bias_hit;
  logic                    dense_weight_hit;
  logic                    dense_bias_hit;
  logic                    weight_hit;
  logic                    bias_hit;
  logic                    high_byte;
  logic [WeightIndexW-1:0] weight_index;
  logic [  BiasIndexW-1:0] bias_index;

  assign conv_weight_hit = register_hit(address, RegAeConvWeight, ConvWeights);
  assign conv_bias_hit = register_hit(address, RegAeConvBias, 2 * AeFilters);
  assign dense_weight_hit = register_hit(address, RegAeDenseWeight, DenseWeights);
  assign dense_bias_hit = register_hit(address, RegAeDenseBias, 2 * AeLatents);
  assign weight_hit = conv_weight_hit || dense_weight_hit;
  assign bias_hit = conv_bias_hit || dense_bias_hit;
  assign high_byte = address[0];

  always_comb begin
    weight_index = WeightIndexW'(address - RegAeConvWeight);
    if (dense_weight_hit) begin
      weight_index = WeightIndexW'(ConvWeights) + WeightIndexW'(address - RegAeDenseWeight);
    end
    bias_index = BiasIndexW'((address - RegAeConvBias) >> 1);
    if (dense_bias_hit) begin
      bias_index = BiasIndexW'(AeFilters) + BiasIndexW'((address - RegAeDenseBias) >> 1);
    end
  end

  // PENDING COMMIT
  // A commit waits for the end of the next first cycle, so every layer of a crossing reads one
  // setting in both of its cycles. A second commit before that pushes the first one out at once.
  // Without a crossing phase the commit is taken in the next cycle.
  pending_t pending;
  logic     commit_weight;
  logic     commit_bias;
  logic     commit;
  logic     apply;

  assign commit_weight = write_request && weight_hit;
  assign commit_bias = write_request && bias_hit && high_byte;
  assign commit = commit_weight || commit_bias;
  assign shadow_write = write_request && bias_hit && !high_byte;
  assign apply = pending.valid && (first || !run || commit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (commit_weight) begin
      pending <= '{
          valid: 1'b1,
          bias: 1'b0,
          index: weight_index,
          value: AeBiasW'(wdata[AeWeightW-1:0])
      };
    end else if (commit_bias) begin
      pending <= '{
          valid: 1'b1,
          bias: 1'b1,
          index: WeightIndexW'(bias_index),
          value: {wdata, shadow_low}
      };
    end else if (apply) begin
      pending.valid <= 1'b0;
    end
  end

  // COPIES AND VOTE
  weight_set_t [Copies-1:0] copy;
  weight_set_t              voted;
  weight_set_t              disagree;
  weight_set_t              next_set;

  assign voted = (copy[0] & copy[1]) | (copy[0] & copy[2]) | (copy[1] & copy[2]);
  assign disagree = (copy[0] ^ copy[1]) | (copy[0] ^ copy[2]);

  always_comb begin
    next_set = voted;
    if (apply && pending.bias) begin
      next_set.bias[pending.index[BiasIndexW-1:0]] = pending.value;
    end
    if (apply && !pending.bias) begin
      next_set.weight[pending.index] = pending.value[AeWeightW-1:0];
    end
  end

  // Synthesis would merge three flops with one input, so each copy of the set sits in a
  // preserved wrapper of its own, as in every other triplicated register.
  for (genvar index = 0; index < Copies; index++) begin : g_copy
    (* keep_hierarchy = "yes", dont_touch = "true" *)
    gdk_tmr_copy #(
        .WIDTH($bits(weight_set_t)),
        .RESET_VALUE('0)
    ) u_copy (
        .clk(clk),
        .rst_n(rst_n),
        .d(next_set),
        .q(copy[index])
    );
  end

  // UPSETS
  always_comb begin
    for (int w = 0; w < Weights; w++) begin
      upset[w] = |disagree.weight[w];
    end
    for (int b = 0; b < Biases; b++) begin
      upset[Weights+b] = |disagree.bias[b];
    end
  end

  // WEIGHT SET
  assign weights = '{
          conv_weight: voted.weight[ConvWeights-1:0],
          conv_bias: voted.bias[AeFilters-1:0],
          dense_weight: voted.weight[Weights-1:ConvWeights],
          dense_bias: voted.bias[Biases-1:AeFilters]
      };

  // READ DATA
  logic [AeWeightW-1:0] weight_read;
  logic [  AeBiasW-1:0] bias_read;

  always_comb begin
    weight_read = '0;
    bias_read   = '0;
    for (int w = 0; w < Weights; w++) begin
      weight_read |= voted.weight[w] & {AeWeightW{weight_index == WeightIndexW'(w)}};
    end
    for (int b = 0; b < Biases; b++) begin
      bias_read |= voted.bias[b] & {AeBiasW{bias_index == BiasIndexW'(b)}};
    end
    if (pending.valid && !pending.bias && (pending.index == weight_index)) begin
      weight_read = pending.value[AeWeightW-1:0];
    end
    if (pending.valid && pending.bias && (pending.index[BiasIndexW-1:0] == bias_index)) begin
      bias_read = pending.value;
    end
    rdata = '0;
    if (weight_hit) begin
      rdata = RegDataW'(weight_read);
    end
    if (bias_hit) begin
      rdata = bias_read[RegDataW*high_byte+:RegDataW];
    end
  end

  // ASSERTIONS
  if (REGISTERS != Weights + Biases) begin : g_count_check
    $error("gdk_regfile_ae: the upset port counts %0d registers", Weights + Biases);
  end

  // The reset is sampled by disable iff only, never by a flop.
  // verilator lint_off SYNCASYNCNET
  commit_into_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !pending.valid);

  // verilog_format: off
  set_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(weights) && run && $past(run) |-> $past(first));
  // verilog_format: on

  pending_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending.valid && first && !commit |=> !pending.valid);

  // verilog_format: off
  weight_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_weight && !pending.valid |=> pending.valid && !pending.bias
      && (pending.value == AeBiasW'($past(wdata[AeWeightW-1:0]))));
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule

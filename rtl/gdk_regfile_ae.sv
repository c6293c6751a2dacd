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
  localparam int unsigned ConvWeightOffsetW = $clog2(ConvWeights);
  localparam int unsigned DenseWeightOffsetW = $clog2(DenseWeights);
  localparam int unsigned ConvBiasOffsetW = $clog2(AeFilters);
  localparam int unsigned DenseBiasOffsetW = $clog2(AeLatents);
  localparam int unsigned OffsetW = DenseWeightOffsetW;

  typedef struct packed {
    logic [Biases-1:0][AeBiasW-1:0]    bias;    // convolution biases first
    logic [Weights-1:0][AeWeightW-1:0] weight;  // convolution weights first
  } weight_set_t;

  typedef struct packed {
    logic               valid;
    logic               bias;    // else a weight
    logic               dense;   // else a convolution register
    logic [OffsetW-1:0] offset;  // within its group
    logic [AeBiasW-1:0] value;
  } pending_t;

  // ADDRESS DECODE
  // Every group starts on a boundary of its own size, so its offset is taken from the low address
  // bits. An adder here would sit in the read path from the address to the read data.
  logic                          conv_weight_hit;
  logic                          conv_bias_hit;
  logic                          dense_weight_hit;
  logic                          dense_bias_hit;
  logic                          weight_hit;
  logic                          bias_hit;
  logic                          high_byte;
  logic [ ConvWeightOffsetW-1:0] conv_weight_offset;
  logic [DenseWeightOffsetW-1:0] dense_weight_offset;
  logic [   ConvBiasOffsetW-1:0] conv_bias_offset;
  logic [  DenseBiasOffsetW-1:0] dense_bias_offset;

  assign conv_weight_hit = register_hit(address, RegAeConvWeight, ConvWeights);
  assign conv_bias_hit = register_hit(address, RegAeConvBias, 2 * AeFilters);
  assign dense_weight_hit = register_hit(address, RegAeDenseWeight, DenseWeights);
  assign dense_bias_hit = register_hit(address, RegAeDenseBias, 2 * AeLatents);
  assign weight_hit = conv_weight_hit || dense_weight_hit;
  assign bias_hit = conv_bias_hit || dense_bias_hit;
  assign high_byte = address[0];

  assign conv_weight_offset = address[ConvWeightOffsetW-1:0];
  assign dense_weight_offset = address[DenseWeightOffsetW-1:0];
  assign conv_bias_offset = address[ConvBiasOffsetW:1];
  assign dense_bias_offset = address[DenseBiasOffsetW:1];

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
          dense: dense_weight_hit,
          offset: dense_weight_hit ? OffsetW'(dense_weight_offset) : OffsetW'(conv_weight_offset),
          value: AeBiasW'(wdata[AeWeightW-1:0])
      };
    end else if (commit_bias) begin
      pending <= '{
          valid: 1'b1,
          bias: 1'b1,
          dense: dense_bias_hit,
          offset: dense_bias_hit ? OffsetW'(dense_bias_offset) : OffsetW'(conv_bias_offset),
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

  // Set index
  logic [WeightIndexW-1:0] pending_weight;
  logic [  BiasIndexW-1:0] pending_bias;

  always_comb begin
    pending_weight = WeightIndexW'(pending.offset);
    pending_bias   = BiasIndexW'(pending.offset);
    if (pending.dense) begin
      pending_weight = WeightIndexW'(ConvWeights) + WeightIndexW'(pending.offset);
      pending_bias   = BiasIndexW'(AeFilters) + BiasIndexW'(pending.offset);
    end
  end

  always_comb begin
    next_set = voted;
    if (apply && pending.bias) begin
      next_set.bias[pending_bias] = pending.value;
    end
    if (apply && !pending.bias) begin
      next_set.weight[pending_weight] = pending.value[AeWeightW-1:0];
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
  logic                 conv_weight_pending;
  logic                 dense_weight_pending;
  logic                 conv_bias_pending;
  logic                 dense_bias_pending;
  logic [AeWeightW-1:0] conv_weight_read;
  logic [AeWeightW-1:0] dense_weight_read;
  logic [  AeBiasW-1:0] conv_bias_read;
  logic [  AeBiasW-1:0] dense_bias_read;
  logic [  AeBiasW-1:0] bias_read;

  assign conv_weight_pending = pending.valid && !pending.bias && !pending.dense
      && (pending.offset == OffsetW'(conv_weight_offset));
  assign dense_weight_pending = pending.valid && !pending.bias && pending.dense
      && (pending.offset == OffsetW'(dense_weight_offset));
  assign conv_bias_pending = pending.valid && pending.bias && !pending.dense
      && (pending.offset == OffsetW'(conv_bias_offset));
  assign dense_bias_pending = pending.valid && pending.bias && pending.dense
      && (pending.offset == OffsetW'(dense_bias_offset));

  always_comb begin
    conv_weight_read = '0;
    dense_weight_read = '0;
    conv_bias_read = '0;
    dense_bias_read = '0;
    for (int w = 0; w < ConvWeights; w++) begin
      conv_weight_read |= voted.weight[w]
          & {AeWeightW{conv_weight_offset == ConvWeightOffsetW'(w)}};
    end
    for (int w = 0; w < DenseWeights; w++) begin
      dense_weight_read |= voted.weight[ConvWeights+w]
          & {AeWeightW{dense_weight_offset == DenseWeightOffsetW'(w)}};
    end
    for (int b = 0; b < AeFilters; b++) begin
      conv_bias_read |= voted.bias[b] & {AeBiasW{conv_bias_offset == ConvBiasOffsetW'(b)}};
    end
    for (int b = 0; b < AeLatents; b++) begin
      dense_bias_read |= voted.bias[AeFilters+b]
          & {AeBiasW{dense_bias_offset == DenseBiasOffsetW'(b)}};
    end

    if (conv_weight_pending) begin
      conv_weight_read = pending.value[AeWeightW-1:0];
    end
    if (dense_weight_pending) begin
      dense_weight_read = pending.value[AeWeightW-1:0];
    end
    if (conv_bias_pending) begin
      conv_bias_read = pending.value;
    end
    if (dense_bias_pending) begin
      dense_bias_read = pending.value;
    end

    bias_read = ({AeBiasW{conv_bias_hit}} & conv_bias_read)
        | ({AeBiasW{dense_bias_hit}} & dense_bias_read);
    rdata = (RegDataW'({AeWeightW{conv_weight_hit}} & conv_weight_read))
        | (RegDataW'({AeWeightW{dense_weight_hit}} & dense_weight_read))
        | ({RegDataW{bias_hit}} & bias_read[RegDataW*high_byte+:RegDataW]);
  end

  // ASSERTIONS
  if (RegAeConvWeight % (2 ** ConvWeightOffsetW) != 0
      || RegAeDenseWeight % (2 ** DenseWeightOffsetW) != 0
      || RegAeConvBias % (2 ** (ConvBiasOffsetW + 1)) != 0
      || RegAeDenseBias % (2 ** (DenseBiasOffsetW + 1)) != 0) begin : g_base_check
    $error("gdk_regfile_ae: a weight or bias group does not start on a boundary of its size");
  end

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

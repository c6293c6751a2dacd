// Convolution stage of the autoencoder engine, both halves of a crossing on one set of multipliers.
module gdk_ae_conv
  import gdk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic half,  // local copy of cells.half
    // The half, mask, width and shifts of the cells and the dense weights belong to other stages
    // verilator lint_off UNUSEDSIGNAL
    input gdk_ae_in_t cells,  // codes gated to zero
    input gdk_ae_weights_t weights,
    // verilator lint_on UNUSEDSIGNAL
    output logic [AeConvOutputs-1:0][AeConvSumW-1:0] sum
);

  localparam int unsigned Halves = 2;
  localparam int unsigned Stride = 2;
  localparam int unsigned ChannelCells = AeSide * AeSide;
  localparam int unsigned Taps = AeChannels * AeKernel * AeKernel;
  localparam int unsigned FilterOutputs = AeConvSide * AeConvSide;
  localparam int unsigned ProductW = CodeW + AeWeightW;
  localparam int unsigned SourceW = $clog2(HalfCells);
  localparam int unsigned TapW = $clog2(Taps);
  localparam int unsigned TargetW = $clog2(FilterOutputs);

  typedef logic [Taps-1:0][AeWeightW-1:0] filter_weights_t;

  // TABLES
  // A slot is one multiplier of a filter. It belongs to one code wire and serves up to one tap in
  // each half, and a wire has as many slots as the busier of its two cells has taps.
  function automatic bit in_window(input int unsigned row, input int unsigned column,
                                   input int unsigned u, input int unsigned v);
    return row >= Stride * u && row < Stride * u + AeKernel && column >= Stride * v
        && column < Stride * v + AeKernel;
  endfunction

  function automatic int unsigned cell_taps(input int unsigned cell_index);
    int unsigned row;
    int unsigned column;
    int unsigned count;
    row = (cell_index % ChannelCells) / AeSide;
    column = cell_index % AeSide;
    count = 0;
    for (int unsigned u = 0; u < AeConvSide; u++) begin
      for (int unsigned v = 0; v < AeConvSide; v++) begin
        if (in_window(row, column, u, v)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  function automatic int unsigned count_slots();
    int unsigned total;
    total = 0;
    for (int unsigned source = 0; source < HalfCells; source++) begin
      if (cell_taps(source) > cell_taps(source + HalfCells)) begin
        total += cell_taps(source);
      end else begin
        total += cell_taps(source + HalfCells);
      end
    end
    return total;
  endfunction

  // Taps of one output in one half, the adder inputs it needs in that cycle
  function automatic int unsigned count_terms(input int unsigned half_index,
                                              input int unsigned target);
    int unsigned cell_index;
    int unsigned row;
    int unsigned column;
    int unsigned count;
    count = 0;
    for (int unsigned source = 0; source < HalfCells; source++) begin
      cell_index = source + half_index * HalfCells;
      row = (cell_index % ChannelCells) / AeSide;
      column = cell_index % AeSide;
      for (int unsigned u = 0; u < AeConvSide; u++) begin
        for (int unsigned v = 0; v < AeConvSide; v++) begin
          if (AeConvSide * u + v == target && in_window(row, column, u, v)) begin
            count++;
          end
        end
      end
    end
    return count;
  endfunction

  function automatic int unsigned max_terms();
    int unsigned largest;
    largest = 0;
    for (int unsigned half_index = 0; half_index < Halves; half_index++) begin
      for (int unsigned target = 0; target < FilterOutputs; target++) begin
        if (count_terms(half_index, target) > largest) begin
          largest = count_terms(half_index, target);
        end
      end
    end
    return largest;
  endfunction

  localparam int unsigned Slots = count_slots();
  localparam int unsigned MaxTerms = max_terms();
  localparam int unsigned SlotW = $clog2(Slots);

  typedef struct packed {
    logic [Slots-1:0][SourceW-1:0]             source;
    logic [Halves-1:0][Slots-1:0]              used;
    logic [Halves-1:0][Slots-1:0][TapW-1:0]    tap;     // 9 * channel + 3 * row + column
    logic [Halves-1:0][Slots-1:0][TargetW-1:0] target;  // 2 * u + v
  } slot_map_t;

  typedef struct packed {
    logic [Halves-1:0][FilterOutputs-1:0][MaxTerms-1:0]            used;
    logic [Halves-1:0][FilterOutputs-1:0][MaxTerms-1:0][SlotW-1:0] slot;
  } term_map_t;

  // A slot idle in one half keeps the weight of the other half, which removes its select
  function automatic slot_map_t build_slots();
    slot_map_t   map;
    int unsigned first;
    int unsigned count;
    int unsigned busiest;
    int unsigned cell_index;
    int unsigned channel;
    int unsigned row;
    int unsigned column;
    map   = '0;
    first = 0;
    for (int unsigned source = 0; source < HalfCells; source++) begin
      busiest = 0;
      for (int unsigned half_index = 0; half_index < Halves; half_index++) begin
        cell_index = source + half_index * HalfCells;
        channel = cell_index / ChannelCells;
        row = (cell_index % ChannelCells) / AeSide;
        column = cell_index % AeSide;
        count = 0;
        for (int unsigned u = 0; u < AeConvSide; u++) begin
          for (int unsigned v = 0; v < AeConvSide; v++) begin
            if (in_window(row, column, u, v)) begin
              map.source[first+count] = SourceW'(source);
              map.used[half_index][first+count] = 1'b1;
              map.tap[half_index][first+count] = TapW'(
                  (channel * AeKernel + row - Stride * u) * AeKernel + column - Stride * v);
              map.target[half_index][first+count] = TargetW'(AeConvSide * u + v);
              count++;
            end
          end
        end
        if (count > busiest) begin
          busiest = count;
        end
      end
      first += busiest;
    end

    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (!map.used[0][slot]) begin
        map.tap[0][slot] = map.tap[1][slot];
      end
      if (!map.used[1][slot]) begin
        map.tap[1][slot] = map.tap[0][slot];
      end
    end
    return map;
  endfunction

  // Adder input p of an output takes the p-th slot routed to it in the current half
  function automatic term_map_t build_terms(
      input logic [Halves-1:0][Slots-1:0] used,
      input logic [Halves-1:0][Slots-1:0][TargetW-1:0] target_of);
    term_map_t   map;
    int unsigned count;
    map = '0;
    for (int unsigned half_index = 0; half_index < Halves; half_index++) begin
      for (int unsigned target = 0; target < FilterOutputs; target++) begin
        count = 0;
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (used[half_index][slot] && target_of[half_index][slot] == TargetW'(target)) begin
            map.used[half_index][target][count] = 1'b1;
            map.slot[half_index][target][count] = SlotW'(slot);
            count++;
          end
        end
      end
    end
    return map;
  endfunction

  localparam slot_map_t SlotMap = build_slots();
  localparam term_map_t TermMap = build_terms(SlotMap.used, SlotMap.target);

  if (Slots != 45 || MaxTerms != 15) begin : g_shape_check
    $error("gdk_ae_conv: the slot tables are built for 45 slots and 15 terms per filter");
  end

  // FILTERS
  logic load_partial;
  logic load_sum;

  assign load_partial = cells.valid && !half && cells.select;
  assign load_sum = cells.valid && half;

  for (genvar f = 0; f < AeFilters; f++) begin : g_filter
    filter_weights_t                           filter_weight;
    logic            [Slots-1:0][ProductW-1:0] product;

    assign filter_weight = weights.conv_weight[f];

    // MULTIPLIERS
    for (genvar s = 0; s < Slots; s++) begin : g_slot
      localparam int unsigned Source = int'(SlotMap.source[s]);
      localparam int unsigned TapZero = int'(SlotMap.tap[0][s]);
      localparam int unsigned TapOne = int'(SlotMap.tap[1][s]);

      logic [AeWeightW-1:0] weight;

      assign weight = half ? filter_weight[TapOne] : filter_weight[TapZero];
      assign product[s] = ProductW'($signed({1'b0, cells.code[Source]}) * $signed(weight));
    end

    // ADDERS
    // Half 0 adds the bias and half 1 the partial sum, so one adder per output serves both cycles
    for (genvar o = 0; o < FilterOutputs; o++) begin : g_output
      logic [MaxTerms-1:0][ProductW-1:0] term;
      logic [AeConvSumW-1:0] partial;
      logic [AeConvSumW-1:0] total;

      for (genvar p = 0; p < MaxTerms; p++) begin : g_term
        localparam bit UsedZero = TermMap.used[0][o][p];
        localparam bit UsedOne = TermMap.used[1][o][p];
        localparam int unsigned SlotZero = int'(TermMap.slot[0][o][p]);
        localparam int unsigned SlotOne = int'(TermMap.slot[1][o][p]);

        assign term[p] = half ? (UsedOne ? product[SlotOne] : '0) :
            (UsedZero ? product[SlotZero] : '0);
      end

      always_comb begin
        total = half ? partial : AeConvSumW'($signed(weights.conv_bias[f]));
        for (int unsigned p = 0; p < MaxTerms; p++) begin
          total = total + AeConvSumW'($signed(term[p]));
        end
      end

      always_ff @(posedge clk) begin
        if (load_partial) begin
          partial <= total;
        end
        if (load_sum) begin
          sum[FilterOutputs*f+o] <= cells.select ? total : '0;
        end
      end
    end
  end

  // ASSERTIONS
  idle_sum_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cells.valid && half && !cells.select |=>
      sum == '0);

  sum_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cells.valid && half |=> ##1 $stable(sum));

  weights_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cells.valid && !half |=> $stable(
      {weights.conv_weight, weights.conv_bias}
  ));

  idle_codes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !cells.select |-> cells.code == '0);

endmodule

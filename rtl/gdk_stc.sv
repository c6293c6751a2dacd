// Super-trigger-cell fields, one coded sum and largest-cell index per group of four cells.
module gdk_stc
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type in_t = gdk_cal_t,
    parameter type out_t = gdk_mode_fields_t
) (
    input  logic clk,
    // The assertions read the reset in disable iff, which is not a second reset path.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    // Codes, sums and all token fields but the mask belong to the other modes
    // verilator lint_off UNUSEDSIGNAL
    input  in_t  cal,
    // verilator lint_on UNUSEDSIGNAL
    output out_t fields
);

  localparam int unsigned GroupsPerHalf = HalfCells / CellsPerLane;
  localparam int unsigned ScaledW = CalW - 4;
  localparam int unsigned PairSumW = ScaledW + 1;
  localparam int unsigned GroupSumW = ScaledW + $clog2(CellsPerLane);
  localparam int unsigned LateModule = 2;  // module 2 leaves the packer one cycle after 0 and 1
  localparam int unsigned ZeroW = FieldW - SumCodeW - StcIndexW;

  typedef struct packed {
    logic [SumCodeW-1:0]  sum_code;
    logic [StcIndexW-1:0] index;
  } group_t;

  typedef struct packed {
    logic [1:0][PairSumW-1:0] pair_sum;  // cells 0 and 1, cells 2 and 3
    logic [StcIndexW-1:0]     index;
  } partial_t;

  typedef struct packed {
    logic [GroupSumW-1:0] sum;
    logic [StcIndexW-1:0] index;
  } summed_t;

  typedef logic [CellsPerLane-1:0][CalW-1:0] cells_t;

  if (CFG.cells != MaxCells || CFG.lanes != LanesPerModule
      || CFG.modules > MaxModules) begin : g_size_check
    $error("gdk_stc: groups are built for %0d cells on %0d lanes", MaxCells, LanesPerModule);
  end

  // A masked cell enters both the sum and the index as 0. The largest cell is found from all six
  // compares at once. A cell wins when it is above every lower position and not below any higher
  // one, which gives the lowest position on a tie.
  function automatic partial_t reduce_group(input cells_t value,
                                            input logic [CellsPerLane-1:0] mask);
    cells_t                                        masked;
    logic     [CellsPerLane-1:0][   GroupSumW-1:0] term;
    logic     [CellsPerLane-1:0][CellsPerLane-1:0] above;  // [low][high]: high above low
    logic                                          largest;
    partial_t                                      partial;

    for (int unsigned position = 0; position < CellsPerLane; position++) begin
      masked[position] = mask[position] ? '0 : value[position];
      term[position]   = GroupSumW'(value[position][CalW-1:4]);
    end

    above = '0;
    for (int unsigned high = 1; high < CellsPerLane; high++) begin
      for (int unsigned low = 0; low < high; low++) begin
        above[low][high] = masked[high] > masked[low];
      end
    end

    // Position 0 is the largest when no other position wins
    partial.index = '0;
    for (int unsigned position = 1; position < CellsPerLane; position++) begin
      largest = 1'b1;
      for (int unsigned other = 0; other < CellsPerLane; other++) begin
        if (other < position && !above[other][position]) begin
          largest = 1'b0;
        end
        if (other > position && above[position][other]) begin
          largest = 1'b0;
        end
      end
      if (largest) begin
        partial.index = StcIndexW'(position);
      end
    end

    // The masks pick each pair sum after its adder, which keeps them off the carry chain
    for (int unsigned pair = 0; pair < 2; pair++) begin
      case (mask[2*pair+:2])
        2'b00:   partial.pair_sum[pair] = PairSumW'(term[2*pair] + term[2*pair+1]);
        2'b01:   partial.pair_sum[pair] = PairSumW'(term[2*pair+1]);
        2'b10:   partial.pair_sum[pair] = PairSumW'(term[2*pair]);
        default: partial.pair_sum[pair] = '0;
      endcase
    end
    return partial;
  endfunction

  // LOAD STROBES
  // cell_half repeats cal.valid && !cal.half of the cycle before, which equals cal.half in every
  // valid cycle. The local flop keeps the wide half-select net of calibration off the reduction.
  logic       cell_half;
  logic [3:1] half_one_delay;  // half 1 seen one to three cycles ago

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_half      <= 1'b0;
      half_one_delay <= '0;
    end else begin
      cell_half      <= cal.valid && !cal.half;
      half_one_delay <= {half_one_delay[2:1], cal.valid && cal.half};
    end
  end

  // MODULES
  logic [MaxModules-1:0][StcFields-1:0][FieldW-1:0] group_field;

  for (genvar m = 0; m < MaxModules; m++) begin : g_module
    if (m < CFG.modules) begin : g_used
      logic     [    HalfCells-1:0] mask;
      partial_t [GroupsPerHalf-1:0] reduced;
      partial_t [GroupsPerHalf-1:0] reduced_q;
      summed_t  [GroupsPerHalf-1:0] summed;
      summed_t  [GroupsPerHalf-1:0] summed_q;
      group_t   [GroupsPerHalf-1:0] coded;
      group_t   [GroupsPerHalf-1:0] half_q2;
      group_t   [    StcFields-1:0] result;

      // REDUCE THE ARRIVING HALF
      assign mask = cell_half ? cal.token.mask[m][MaxCells-1:HalfCells] :
          cal.token.mask[m][HalfCells-1:0];

      for (genvar g = 0; g < GroupsPerHalf; g++) begin : g_group
        assign reduced[g] = reduce_group(
            cal.value[m][CellsPerLane*g+:CellsPerLane], mask[CellsPerLane*g+:CellsPerLane]
        );
      end

      // GROUP SUMS AND CODES
      // The pair sums are added in the cycle after the reduction and coded in the next, so
      // each cycle has a single adder or the coding. The result register takes the codes of
      // half 1 as they are formed, which leaves the half delay as long as before.
      always_ff @(posedge clk) begin
        reduced_q <= reduced;
      end

      for (genvar g = 0; g < GroupsPerHalf; g++) begin : g_code
        assign summed[g].sum = GroupSumW'(reduced_q[g].pair_sum[0]) +
            GroupSumW'(reduced_q[g].pair_sum[1]);
        assign summed[g].index = reduced_q[g].index;
        assign coded[g].sum_code = compress_sum(SumW'(summed_q[g].sum));
        assign coded[g].index = summed_q[g].index;
      end

      always_ff @(posedge clk) begin
        summed_q <= summed;
      end

      // HALF DELAY
      // Half 0 of a crossing is coded one cycle before its half 1, so the pair in
      // (coded, q2) or (q2, q3) is one whole crossing.
      always_ff @(posedge clk) begin
        half_q2 <= coded;
      end

      // RESULT REGISTER
      // Modules 0 and 1 load in a + 6 and hold through a + 8, module 2 loads a cycle later
      // and holds through a + 9. The early load saves a stage of 60 flops per module.
      if (m == LateModule) begin : g_late
        group_t [GroupsPerHalf-1:0] half_q3;

        always_ff @(posedge clk) begin
          half_q3 <= half_q2;
        end

        always_ff @(posedge clk) begin
          if (half_one_delay[3]) begin
            result <= {half_q2, half_q3};
          end
        end
      end else begin : g_early
        always_ff @(posedge clk) begin
          if (half_one_delay[2]) begin
            result <= {coded, half_q2};
          end
        end
      end

      for (genvar j = 0; j < StcFields; j++) begin : g_field
        assign group_field[m][j] = {result[j], ZeroW'(0)};
      end
    end else begin : g_absent
      assign group_field[m] = '0;
    end
  end

  // OUTPUT
  always_comb begin
    fields = '0;
    for (int unsigned m = 0; m < MaxModules; m++) begin
      for (int unsigned j = 0; j < StcFields; j++) begin
        fields.field[m][j] = group_field[m][j];
      end
    end
  end

  // ASSERTIONS
  half_one_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal.valid && !cal.half |=> cal.valid && cal.half);

  half_zero_precedes :
  assert property (@(posedge clk) disable iff (!rst_n) cal.valid && cal.half |-> $past(
      cal.valid && !cal.half
  ));

  half_copy :
  assert property (@(posedge clk) disable iff (!rst_n) cal.valid |-> cell_half == cal.half);

  mask_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cal.valid && !cal.half |=> $stable(
      cal.token.mask
  ));

  for (genvar m = 0; m < MaxModules; m++) begin : g_check
    for (genvar j = 0; j < ModeFields; j++) begin : g_field
      if (j < StcFields) begin : g_group
        zero_bits :
        assert property (@(posedge clk) disable iff (!rst_n) fields.field[m][j][ZeroW-1:0] == '0);
      end else begin : g_unused
        unused_field_zero :
        assert property (@(posedge clk) disable iff (!rst_n) fields.field[m][j] == '0);
      end
    end

    if (m < CFG.modules) begin : g_used
      for (genvar g = 0; g < GroupsPerHalf; g++) begin : g_group
        masked_group_empty :
        assert property (@(posedge clk) disable iff (!rst_n)
          cal.valid && &g_module[m].g_used.mask[CellsPerLane*g+:CellsPerLane] |->
            g_module[m].g_used.reduced[g] == '0);
      end
    end
  end

endmodule

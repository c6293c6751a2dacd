// Module energy sum over the unmasked cells of both halves, kept in carry-save form.
module gdk_sum
  import gdk_pkg::*;
(
    input  logic                           clk,
    input  logic                           half,
    input  logic [HalfCells-1:0]           mask,   // 1 = masked
    input  logic [HalfCells-1:0][CalW-1:0] value,
    output logic [     SumW-1:0]           sum
);

  localparam int unsigned Operands = HalfCells + 2;

  function automatic int unsigned reduced(input int unsigned count);
    return count - count / 3;
  endfunction

  function automatic int unsigned tree_levels(input int unsigned count);
    int unsigned levels;
    int unsigned left;
    levels = 0;
    left   = count;
    for (int unsigned step = 0; step < count; step++) begin
      if (left > 2) begin
        left = reduced(left);
        levels++;
      end
    end
    return levels;
  endfunction

  function automatic int unsigned operands_at(input int unsigned level);
    int unsigned count;
    count = Operands;
    for (int unsigned step = 0; step < level; step++) begin
      count = reduced(count);
    end
    return count;
  endfunction

  localparam int unsigned Levels = tree_levels(Operands);

  logic [SumW-1:0] save_q;
  logic [SumW-1:0] carry_q;
  logic [SumW-1:0] save;
  logic [SumW-1:0] carry;

  // CARRY-SAVE TREE
  // Half 1 adds its cells to the pair left by half 0, so only one carry-propagate
  // adder is needed per module, at the output.
  always_comb begin
    logic [Operands-1:0][SumW-1:0] operand;
    logic [Operands-1:0][SumW-1:0] next;
    int unsigned count;
    int unsigned groups;

    for (int index = 0; index < HalfCells; index++) begin
      operand[index] = mask[index] ? '0 : SumW'(value[index][CalW-1:FracW]);
    end
    operand[HalfCells]   = half ? save_q : '0;
    operand[HalfCells+1] = half ? carry_q : '0;

    for (int unsigned level = 0; level < Levels; level++) begin
      count  = operands_at(level);
      groups = count / 3;
      next   = operand;
      for (int unsigned group = 0; group < groups; group++) begin
        next[2*group] = operand[3*group] ^ operand[3*group+1] ^ operand[3*group+2];
        next[2*group+1] = ((operand[3*group] & operand[3*group+1]) |
                           (operand[3*group] & operand[3*group+2]) |
                           (operand[3*group+1] & operand[3*group+2])) << 1;
      end
      for (int unsigned rest = 0; rest < count - 3 * groups; rest++) begin
        next[2*groups+rest] = operand[3*groups+rest];
      end
      operand = next;
    end

    save  = operand[0];
    carry = operand[1];
  end

  always_ff @(posedge clk) begin
    save_q  <= save;
    carry_q <= carry;
  end

  // RESOLVE
  assign sum = save_q + carry_q;

endmodule

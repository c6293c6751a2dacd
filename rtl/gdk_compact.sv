// Compaction of the kept 13-bit fields of one module by prefix count and log shifter.
module gdk_compact
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type side_t = logic
) (
    input  logic                             clk,
    // The assertions read the reset in disable iff, which is not a second reset path.
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                             in_valid,
    input  logic  [MaxCells-1:0]             keep,
    input  logic  [MaxCells-1:0][ CodeW-1:0] code,
    input  side_t                            side_in,
    output logic                             out_valid,
    output logic  [MaxCells-1:0][FieldW-1:0] field,
    output side_t                            side_out
);

  localparam int unsigned Levels = $clog2(MaxCells);

  typedef logic [MaxCells-1:0] plane_t;
  typedef logic [MaxCells-1:0][FieldW-1:0] fields_t;

  // Move every flagged entry down by distance. Entries that stay and entries
  // that arrive are ORed, which is safe because kept fields never collide when
  // the levels are taken least significant first.
  function automatic plane_t move_plane(input plane_t bits, input plane_t move,
                                        input int unsigned distance);
    return (bits & ~move) | ((bits & move) >> distance);
  endfunction

  function automatic fields_t move_fields(input fields_t fields, input plane_t move,
                                          input int unsigned distance);
    fields_t moved;
    for (int unsigned c = 0; c < MaxCells; c++) begin
      moved[c] = move[c] ? '0 : fields[c];
    end
    for (int unsigned c = 0; c + distance < MaxCells; c++) begin
      if (move[c+distance]) begin
        moved[c] = moved[c] | fields[c+distance];
      end
    end
    return moved;
  endfunction

  function automatic plane_t collisions(input plane_t used, input plane_t move,
                                        input int unsigned distance);
    return used & ~move & (move >> distance);
  endfunction

  // PREFIX COUNT
  // The shift of a kept cell is the number of dropped cells below it, built
  // here as an inclusive scan of the dropped bits in log depth.
  plane_t                               kept;
  logic    [MaxCells-1:0][  Levels-1:0] dropped;
  fields_t                              entry_field;
  logic    [  Levels-1:0][MaxCells-1:0] entry_move;

  always_comb begin
    for (int unsigned c = 0; c < MaxCells; c++) begin
      kept[c] = keep[c] && (c < CFG.cells);
      dropped[c] = Levels'(!kept[c]);
    end

    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned c = MaxCells - 1; c >= (1 << level); c--) begin
        dropped[c] = dropped[c] + dropped[c-(1<<level)];
      end
    end

    for (int unsigned c = 0; c < MaxCells; c++) begin
      entry_field[c] = kept[c] ? {CellAddrW'(c), code[c]} : '0;
      for (int unsigned level = 0; level < Levels; level++) begin
        entry_move[level][c] = kept[c] && dropped[c][level];
      end
    end
  end

  // STAGE 1
  logic                               stage1_valid;
  side_t                              stage1_side;
  fields_t                            stage1_field;
  logic    [Levels-1:0][MaxCells-1:0] stage1_move;
  plane_t                             stage1_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_side  <= side_in;
    stage1_field <= entry_field;
    stage1_move  <= entry_move;
    stage1_used  <= kept;
  end

  // SHIFT BY 1 AND 2
  fields_t                            shift1_field;
  logic    [Levels-1:1][MaxCells-1:0] shift1_move;
  plane_t                             shift1_used;
  fields_t                            shift2_field;
  logic    [Levels-1:2][MaxCells-1:0] shift2_move;
  plane_t                             shift2_used;
  logic    [       1:0][MaxCells-1:0] stage1_collide;

  always_comb begin
    stage1_collide[0] = collisions(stage1_used, stage1_move[0], 1);
    shift1_field = move_fields(stage1_field, stage1_move[0], 1);
    shift1_used = move_plane(stage1_used, stage1_move[0], 1);
    for (int unsigned plane = 1; plane < Levels; plane++) begin
      shift1_move[plane] = move_plane(stage1_move[plane], stage1_move[0], 1);
    end

    stage1_collide[1] = collisions(shift1_used, shift1_move[1], 2);
    shift2_field = move_fields(shift1_field, shift1_move[1], 2);
    shift2_used = move_plane(shift1_used, shift1_move[1], 2);
    for (int unsigned plane = 2; plane < Levels; plane++) begin
      shift2_move[plane] = move_plane(shift1_move[plane], shift1_move[1], 2);
    end
  end

  // STAGE 2
  logic                               stage2_valid;
  side_t                              stage2_side;
  fields_t                            stage2_field;
  logic    [Levels-1:2][MaxCells-1:0] stage2_move;
  plane_t                             stage2_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage2_side  <= stage1_side;
    stage2_field <= shift2_field;
    stage2_move  <= shift2_move;
    stage2_used  <= shift2_used;
  end

  // SHIFT BY 4 AND 8
  fields_t                            shift4_field;
  logic    [Levels-1:3][MaxCells-1:0] shift4_move;
  plane_t                             shift4_used;
  fields_t                            shift8_field;
  logic    [Levels-1:4][MaxCells-1:0] shift8_move;
  plane_t                             shift8_used;
  logic    [       1:0][MaxCells-1:0] stage2_collide;

  always_comb begin
    stage2_collide[0] = collisions(stage2_used, stage2_move[2], 4);
    shift4_field = move_fields(stage2_field, stage2_move[2], 4);
    shift4_used = move_plane(stage2_used, stage2_move[2], 4);
    for (int unsigned plane = 3; plane < Levels; plane++) begin
      shift4_move[plane] = move_plane(stage2_move[plane], stage2_move[2], 4);
    end

    stage2_collide[1] = collisions(shift4_used, shift4_move[3], 8);
    shift8_field = move_fields(shift4_field, shift4_move[3], 8);
    shift8_used = move_plane(shift4_used, shift4_move[3], 8);
    for (int unsigned plane = 4; plane < Levels; plane++) begin
      shift8_move[plane] = move_plane(shift4_move[plane], shift4_move[3], 8);
    end
  end

  // STAGE 3
  logic                               stage3_valid;
  side_t                              stage3_side;
  fields_t                            stage3_field;
  logic    [Levels-1:4][MaxCells-1:0] stage3_move;
  plane_t                             stage3_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage3_side  <= stage2_side;
    stage3_field <= shift8_field;
    stage3_move  <= shift8_move;
    stage3_used  <= shift8_used;
  end

  // SHIFT BY 16 AND 32
  // The last two levels drive the outputs without a register, because the
  // caller assembles and registers the packet in this same cycle.
  fields_t                            shift16_field;
  logic    [Levels-1:5][MaxCells-1:0] shift16_move;
  plane_t                             shift16_used;
  plane_t                             final_used;
  logic    [       1:0][MaxCells-1:0] stage3_collide;

  always_comb begin
    stage3_collide[0] = collisions(stage3_used, stage3_move[4], 16);
    shift16_field = move_fields(stage3_field, stage3_move[4], 16);
    shift16_used = move_plane(stage3_used, stage3_move[4], 16);
    shift16_move[5] = move_plane(stage3_move[5], stage3_move[4], 16);

    stage3_collide[1] = collisions(shift16_used, shift16_move[5], 32);
    field = move_fields(shift16_field, shift16_move[5], 32);
    final_used = move_plane(shift16_used, shift16_move[5], 32);
  end

  assign out_valid = stage3_valid;
  assign side_out  = stage3_side;

  // ASSERTIONS
  int unsigned kept_in;
  int unsigned kept_out;

  assign kept_in  = $countones(stage3_used);
  assign kept_out = $countones(final_used);

  stage1_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) stage1_valid |-> stage1_collide == '0);

  stage2_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) stage2_valid |-> stage2_collide == '0);

  stage3_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) stage3_valid |-> stage3_collide == '0);

  fields_packed_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> ((final_used + 1'b1) & final_used) == '0);

  fields_all_kept :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> kept_out == kept_in);

endmodule

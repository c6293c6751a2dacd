// Best-choice ranking of the cells of every module by a pipelined sorting network.
module gdk_best_choice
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
    input  in_t  cal,
    output out_t fields
);

  localparam int unsigned ListSize = MaxBcCount;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned GroupRankW = $clog2(GroupSize);

  // The whole entry is the sort key, so higher codes rank first and lower addresses next
  typedef struct packed {
    logic [CodeW-1:0]     code;
    logic [CellAddrW-1:0] inverse_address;
  } entry_t;

  typedef entry_t [GroupSize-1:0] group_t;
  typedef logic [GroupSize-1:0][GroupRankW-1:0] group_rank_t;
  typedef entry_t [HalfCells-1:0] half_t;
  typedef entry_t [ListSize-1:0] list_t;

  if (EmptyAddress != '1 || MaxCells > int'(EmptyAddress)) begin : g_empty_check
    $error("gdk_best_choice: a masked cell must read as the empty field");
  end

  if (HalfCells != 3 * GroupSize || ListSize != 2 * GroupSize) begin : g_shape_check
    $error("gdk_best_choice: the network is built for three groups of %0d per half", GroupSize);
  end

  // Every compare is made between entries whose address order is known from where they sit,
  // so an 8-bit compare of the open flag and the code decides the rank. A tie goes to the
  // lower address.
  function automatic logic [CodeW:0] rank_key(input entry_t entry);
    return {entry.inverse_address != '0, entry.code};
  endfunction

  // Rank of each of eight entries in address order, the count of entries ranked above it
  function automatic group_rank_t group_rank(input group_t entries);
    group_rank_t rank;
    logic [GroupSize-1:0][GroupSize-1:0] above;  // [index][other]: other ranks above index

    above = '0;
    for (int unsigned high = 1; high < GroupSize; high++) begin
      for (int unsigned low = 0; low < high; low++) begin
        above[low][high] = rank_key(entries[high]) > rank_key(entries[low]);
        above[high][low] = !above[low][high];
      end
    end

    for (int unsigned index = 0; index < GroupSize; index++) begin
      rank[index] = GroupRankW'($countones(above[index]));
    end
    return rank;
  endfunction

  // Eight entries placed by rank, which gives a descending group
  function automatic group_t group_place(input group_t entries, input group_rank_t rank);
    group_t result;
    result = '0;
    for (int unsigned position = 0; position < GroupSize; position++) begin
      for (int unsigned index = 0; index < GroupSize; index++) begin
        if (rank[index] == GroupRankW'(position)) begin
          result[position] = result[position] | entries[index];
        end
      end
    end
    return result;
  endfunction

  // Top of two descending lists, the first holding the lower addresses. An entry lands at its own
  // position plus the number of entries of the other list ranked above it.
  function automatic list_t merge_top(input list_t first, input int unsigned first_size,
                                      input list_t second, input int unsigned second_size);
    list_t result;
    logic [ListSize-1:0][ListSize-1:0] second_above;  // [first][second]
    logic [ListSize-1:0][ListSize+1:0] first_behind;  // [first][count]: count seconds above
    logic [ListSize-1:0][ListSize+1:0] second_behind;  // [second][count]: count firsts at or above

    for (int unsigned low = 0; low < ListSize; low++) begin
      for (int unsigned high = 0; high < ListSize; high++) begin
        second_above[low][high] = rank_key(second[high]) > rank_key(first[low]);
      end
    end

    // Thermometer counts, because both lists are sorted
    first_behind  = '0;
    second_behind = '0;
    for (int unsigned index = 0; index < ListSize; index++) begin
      if (index < first_size) begin
        first_behind[index][0] = 1'b1;
        for (int unsigned count = 1; count <= second_size; count++) begin
          first_behind[index][count] = second_above[index][count-1];
        end
      end
      if (index < second_size) begin
        second_behind[index][0] = 1'b1;
        for (int unsigned count = 1; count <= first_size; count++) begin
          second_behind[index][count] = !second_above[count-1][index];
        end
      end
    end

    result = '0;
    for (int unsigned position = 0; position < ListSize; position++) begin
      for (int unsigned index = 0; index <= position; index++) begin
        if (first_behind[index][position-index] && !first_behind[index][position-index+1]) begin
          result[position] = result[position] | first[index];
        end
        if (second_behind[index][position-index] && !second_behind[index][position-index+1]) begin
          result[position] = result[position] | second[index];
        end
      end
    end
    return result;
  endfunction

  // CONTROL PIPELINE
  // cell_half repeats cal.valid && !cal.half of the cycle before, which equals cal.half in every
  // valid cycle. The local flop keeps the wide half-select net of calibration off the first stage.
  logic              cell_half;
  logic              stage1_valid;
  logic              stage1_half;
  logic              stage2_valid;
  logic              stage2_half;
  logic              merge_valid;
  logic              fields_valid;
  logic [CountW-1:0] stage1_count;
  logic [CountW-1:0] stage2_count;
  logic [CountW-1:0] merge_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_half    <= 1'b0;
      stage1_valid <= 1'b0;
      stage1_half  <= 1'b0;
      stage2_valid <= 1'b0;
      stage2_half  <= 1'b0;
      merge_valid  <= 1'b0;
      fields_valid <= 1'b0;
    end else begin
      cell_half    <= cal.valid && !cal.half;
      stage1_valid <= cal.valid;
      stage1_half  <= cal.half;
      stage2_valid <= stage1_valid;
      stage2_half  <= stage1_half;
      merge_valid  <= stage2_valid && stage2_half;
      fields_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_count <= bc_fields(cal.token.bc_count);
    stage2_count <= stage1_count;
    if (stage2_valid && stage2_half) begin
      merge_count <= stage2_count;
    end
  end

  // MODULES
  list_t [MaxModules-1:0]                           module_half_top;
  list_t [MaxModules-1:0]                           module_merged;
  logic  [MaxModules-1:0][ListSize-1:0][FieldW-1:0] module_fields;

  for (genvar m = 0; m < MaxModules; m++) begin : g_module
    if (m < CFG.modules) begin : g_built
      half_t cell_entry;
      group_rank_t [HalfCells/GroupSize-1:0] cell_rank;
      half_t stage1_entry;
      group_rank_t [HalfCells/GroupSize-1:0] stage1_rank;
      half_t group_sorted;
      half_t group_merged;
      half_t stage2_entry;
      list_t half_top;
      list_t sorted_half0;
      list_t sorted_half1;
      list_t merged;
      logic [ListSize-1:0][FieldW-1:0] fields_next;
      logic [ListSize-1:0][FieldW-1:0] fields_q;

      // CELL ENTRIES
      // A masked cell enters as the zero entry. It ranks below every unmasked cell,
      // whose inverted address is at least 16, and it reads as the empty field.
      always_comb begin
        for (int unsigned c = 0; c < HalfCells; c++) begin
          int unsigned address;
          address = c + (cell_half ? HalfCells : 0);
          cell_entry[c] = '0;
          if (!cal.token.mask[m][address] && address < CFG.cells) begin
            cell_entry[c].code = cal.code[m][c];
            cell_entry[c].inverse_address = ~CellAddrW'(address);
          end
        end
      end

      // RANKS IN GROUPS OF EIGHT
      always_comb begin
        for (int unsigned group = 0; group < HalfCells / GroupSize; group++) begin
          cell_rank[group] = group_rank(cell_entry[GroupSize*group+:GroupSize]);
        end
      end

      always_ff @(posedge clk) begin
        stage1_entry <= cell_entry;
        stage1_rank  <= cell_rank;
      end

      // GROUPS PLACED, MERGE OF GROUPS 0 AND 1
      always_comb begin
        list_t first;
        list_t second;
        list_t pair;
        for (int unsigned group = 0; group < HalfCells / GroupSize; group++) begin
          group_sorted[GroupSize*group+:GroupSize] =
              group_place(stage1_entry[GroupSize*group+:GroupSize], stage1_rank[group]);
        end

        first  = '0;
        second = '0;
        for (int unsigned index = 0; index < GroupSize; index++) begin
          first[index]  = group_sorted[index];
          second[index] = group_sorted[GroupSize+index];
        end
        pair = merge_top(first, GroupSize, second, GroupSize);
        group_merged = group_sorted;
        for (int unsigned index = 0; index < ListSize; index++) begin
          group_merged[index] = pair[index];
        end
      end

      always_ff @(posedge clk) begin
        stage2_entry <= group_merged;
      end

      // TOP SIXTEEN OF THE HALF
      always_comb begin
        list_t pair;
        list_t last_group;
        last_group = '0;
        for (int unsigned index = 0; index < ListSize; index++) begin
          pair[index] = stage2_entry[index];
        end
        for (int unsigned index = 0; index < GroupSize; index++) begin
          last_group[index] = stage2_entry[ListSize+index];
        end
        half_top = merge_top(pair, ListSize, last_group, GroupSize);
      end

      always_ff @(posedge clk) begin
        if (stage2_valid && !stage2_half) begin
          sorted_half0 <= half_top;
        end
        if (stage2_valid && stage2_half) begin
          sorted_half1 <= half_top;
        end
      end

      // MERGE OF THE HALVES
      always_comb begin
        merged = merge_top(sorted_half0, ListSize, sorted_half1, ListSize);

        for (int unsigned f = 0; f < ListSize; f++) begin
          if (f >= merge_count) begin
            fields_next[f] = '0;
          end else begin
            fields_next[f] = {~merged[f].inverse_address, merged[f].code};
          end
        end
      end

      // OUTPUT REGISTER
      // Loaded once per crossing, so modules 0 and 1 read it in a + 8 and module 2 in a + 9.
      always_ff @(posedge clk) begin
        if (merge_valid) begin
          fields_q <= fields_next;
        end
      end

      assign module_fields[m]   = fields_q;
      assign module_half_top[m] = half_top;
      assign module_merged[m]   = merged;
    end else begin : g_absent
      assign module_half_top[m] = '0;
      assign module_merged[m]   = '0;
      assign module_fields[m]   = '0;
    end
  end

  // OUTPUT
  always_comb begin
    fields = '0;
    for (int unsigned m = 0; m < MaxModules; m++) begin
      for (int unsigned f = 0; f < ListSize; f++) begin
        fields.field[m][f] = module_fields[m][f];
      end
    end
  end

  // Only the codes, the masks and the best-choice count are ranked here
  logic unused_input;
  assign unused_input = ^{cal.value, cal.sum, cal.token.xid, cal.token.restart, cal.token.error,
                          cal.token.mode, cal.token.rpt_period};

  // ASSERTIONS
  // The code bits of a field are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CellAddrW-1:0] address_of(input logic [FieldW-1:0] field);
    return field[FieldW-1-:CellAddrW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic cell_open(input logic [MaxCells-1:0] mask,
                                     input logic [CellAddrW-1:0] address);
    return int'(address) < CFG.cells && !mask[address];
  endfunction

  // Cells of the first count fields, empty fields left out, appear once
  function automatic logic distinct_cells(input logic [ListSize-1:0][FieldW-1:0] chosen,
                                          input logic [CountW-1:0] count);
    logic distinct;
    distinct = 1'b1;
    for (int unsigned first = 0; first < ListSize; first++) begin
      for (int unsigned second = first + 1; second < ListSize; second++) begin
        if (second < count && address_of(
                chosen[first]
            ) != EmptyAddress && address_of(
                chosen[first]
            ) == address_of(
                chosen[second]
            )) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  half_1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal.valid && !cal.half |=> cal.valid && cal.half);

  half_0_precedes :
  assert property (@(posedge clk) disable iff (!rst_n) cal.valid && cal.half |-> $past(
      cal.valid && !cal.half
  ));

  token_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cal.valid && cal.half |-> $stable(
      cal.token
  ));

  half_copy :
  assert property (@(posedge clk) disable iff (!rst_n) cal.valid |-> cell_half == cal.half);

  field_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid |-> merge_count >= 1 && int'(merge_count) <= ListSize);

  // Only masked cells share a key, the zero entry
  function automatic logic ranked_pair(input entry_t higher, input entry_t lower);
    return higher > lower || (higher == '0 && lower == '0);
  endfunction

  for (genvar m = 0; m < CFG.modules; m++) begin : g_module_check
    for (genvar index = 0; index + 1 < ListSize; index++) begin : g_order
      half_sorted :
      assert property (@(posedge clk) disable iff (!rst_n) stage2_valid |-> ranked_pair(
          module_half_top[m][index], module_half_top[m][index+1]
      ));

      merged_sorted :
      assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> ranked_pair(
          module_merged[m][index], module_merged[m][index+1]
      ));
    end

    chosen_distinct :
    assert property (@(posedge clk) disable iff (!rst_n) fields_valid |-> distinct_cells(
        module_fields[m], $past(merge_count)
    ));

    for (genvar f = 0; f < ListSize; f++) begin : g_field
      // The mask of a crossing is that of its half-1 cycle, four cycles before the fields show.
      chosen_unmasked :
      assert property (@(posedge clk) disable iff (!rst_n) fields_valid && f < $past(
          merge_count
      ) && address_of(
          module_fields[m][f]
      ) != EmptyAddress |-> cell_open(
          $past(cal.token.mask[m], 4), address_of(module_fields[m][f])
      ));

      empty_code_zero :
      assert property (@(posedge clk) disable iff (!rst_n) fields_valid && address_of(
          module_fields[m][f]
      ) == EmptyAddress |-> module_fields[m][f][CodeW-1:0] == '0);

      if (f + 1 < ListSize) begin : g_next
        empty_fields_last :
        assert property (@(posedge clk) disable iff (!rst_n)
          fields_valid && module_fields[m][f] == {EmptyAddress, CodeW'(0)}
            |-> module_fields[m][f+1] == {EmptyAddress, CodeW'(0)} || module_fields[m][f+1] == '0);
      end
    end

    for (genvar f = 0; f < ModeFields; f++) begin : g_zero
      fields_past_count_zero :
      assert property (@(posedge clk) disable iff (!rst_n) fields_valid && f >= $past(
          merge_count
      ) |-> fields.field[m][f] == '0);
    end
  end

endmodule

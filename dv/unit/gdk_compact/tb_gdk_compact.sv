module tb_gdk_compact;
  import gdk_pkg::*;

  localparam int unsigned Latency = 3;
  localparam int unsigned WatchdogCycles = 200000;

  typedef logic [MaxCells-1:0][FieldW-1:0] fields_t;
  typedef logic [15:0] tag_t;

  logic                              clk;
  logic                              rst_n;
  logic                              in_valid;
  logic    [MaxCells-1:0]            keep;
  logic    [MaxCells-1:0][CodeW-1:0] code;
  tag_t                              side_in;
  logic                              out_valid;
  fields_t                           field;
  tag_t                              side_out;

  gdk_compact #(
      .CFG(GDK_CFG_DEFAULT),
      .side_t(tag_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .keep(keep),
      .code(code),
      .side_in(side_in),
      .out_valid(out_valid),
      .field(field),
      .side_out(side_out)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // REFERENCE MODEL
  function automatic fields_t expected_fields(input logic [MaxCells-1:0] mask,
                                              input logic [MaxCells-1:0][CodeW-1:0] codes);
    fields_t result;
    int unsigned next;
    result = '0;
    next   = 0;
    for (int unsigned index = 0; index < MaxCells; index++) begin
      if (mask[index]) begin
        result[next] = {6'(index), codes[index]};
        next++;
      end
    end
    return result;
  endfunction

  // STIMULUS PATTERNS
  function automatic logic [MaxCells-1:0] random_mask(input int unsigned percent);
    logic [MaxCells-1:0] mask;
    for (int unsigned index = 0; index < MaxCells; index++) begin
      mask[index] = ($urandom_range(99) < percent);
    end
    return mask;
  endfunction

  function automatic logic [MaxCells-1:0] pattern_mask(input int unsigned index);
    logic [MaxCells-1:0] mask;
    int unsigned low;
    int unsigned high;
    if (index == 0) begin
      mask = '0;
    end else if (index == 1) begin
      mask = '1;
    end else if (index == 2) begin
      mask = {(MaxCells / 2) {2'b01}};
    end else if (index == 3) begin
      mask = {(MaxCells / 2) {2'b10}};
    end else if (index < 4 + MaxCells) begin
      mask = '0;
      mask[index-4] = 1'b1;
    end else if (index < 4 + 2 * MaxCells) begin
      mask = '1;
      mask[index-4-MaxCells] = 1'b0;
    end else begin
      case ($urandom_range(
          5
      ))
        0: mask = random_mask(5);
        1: mask = random_mask(50);
        2: mask = random_mask(95);
        3: mask = random_mask($urandom_range(100));
        4: begin
          low  = $urandom_range(MaxCells - 1);
          high = $urandom_range(MaxCells - 1, low);
          mask = '0;
          for (int unsigned index = low; index <= high; index++) begin
            mask[index] = 1'b1;
          end
        end
        default: mask = MaxCells'({$urandom(), $urandom()});
      endcase
    end
    return mask;
  endfunction

  // SCOREBOARD
  int unsigned failures;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  fields_t     expected_queue[$];
  tag_t        tag_queue     [$];
  int unsigned due_queue     [$];
  int unsigned checks;
  int unsigned vectors;
  int unsigned sent;

  task automatic check_output();
    fields_t     expected;
    tag_t        tag;
    int unsigned due;
    if (!out_valid) begin
      if (due_queue.size() != 0 && due_queue[0] <= cycle) begin
        fail($sformatf("vector %0d missing at cycle %0d", tag_queue[0], cycle));
      end
      return;
    end
    if (expected_queue.size() == 0) begin
      fail($sformatf("output without input at cycle %0d", cycle));
      return;
    end
    expected = expected_queue.pop_front();
    tag = tag_queue.pop_front();
    due = due_queue.pop_front();
    checks++;
    if (side_out != tag) begin
      fail($sformatf("side band %0h, expected %0h", side_out, tag));
    end
    if (cycle != due) begin
      fail($sformatf("vector %0d left at cycle %0d, expected %0d", tag, cycle, due));
    end
    for (int unsigned position = 0; position < MaxCells; position++) begin
      if (field[position] !== expected[position]) begin
        fail($sformatf(
             "vector %0d position %0d: field %h, expected %h",
             tag,
             position,
             field[position],
             expected[position]
             ));
      end
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("VECTORS=%d", vectors)) begin
      vectors = 5000;
    end
    checks = 0;
    failures = 0;
    sent = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    keep = '0;
    code = '0;
    side_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (sent < vectors || expected_queue.size() != 0) begin
      @(negedge clk);
      check_output();
      in_valid = 1'b0;
      for (int unsigned index = 0; index < MaxCells; index++) begin
        code[index] = CodeW'($urandom());
      end
      keep = MaxCells'({$urandom(), $urandom()});
      side_in = tag_t'($urandom());
      if (sent < vectors && $urandom_range(9) != 0) begin
        in_valid = 1'b1;
        keep = pattern_mask(sent);
        side_in = tag_t'(sent);
        expected_queue.push_back(expected_fields(keep, code));
        tag_queue.push_back(side_in);
        due_queue.push_back(cycle + Latency);
        sent++;
      end
    end

    if (checks != vectors) begin
      fail($sformatf("%0d vectors checked of %0d", checks, vectors));
    end
    if (checks == 0) begin
      $fatal(1, "no checks made");
    end
    if (failures != 0) begin
      $fatal(1, "%0d failures", failures);
    end
    $display("TEST PASSED: gdk_compact checks=%0d", checks);
    $finish;
  end

endmodule

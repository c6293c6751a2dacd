// Triplicated register with majority vote and refresh every cycle.
module gdk_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             load,
    input  logic [WIDTH-1:0] load_value,
    output logic [WIDTH-1:0] value,       // voted
    output logic             upset        // copies disagree in this cycle
);

  localparam int unsigned Copies = 3;

  logic [Copies-1:0][WIDTH-1:0] copy;
  logic [WIDTH-1:0] next_value;

  // VOTE
  assign value = (copy[0] & copy[1]) | (copy[0] & copy[2]) | (copy[1] & copy[2]);
  assign upset = (copy[0] != copy[1]) || (copy[0] != copy[2]);

  // REFRESH
  assign next_value = load ? load_value : value;

  // Synthesis would merge three flops with one input, so every copy sits in
  // a preserved wrapper of its own.
  for (genvar index = 0; index < Copies; index++) begin : g_copy
    (* keep_hierarchy = "yes", dont_touch = "true" *)
    gdk_tmr_copy #(
        .WIDTH(WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_copy (
        .clk(clk),
        .rst_n(rst_n),
        .d(next_value),
        .q(copy[index])
    );
  end

  // ASSERTIONS
  // The reset is sampled by disable iff only, never by a flop.
  // verilator lint_off SYNCASYNCNET
  // A single upset is outvoted, so the refreshed value survives it.
  value_refreshed :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> value == $past(next_value));

  upset_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) upset |=> !upset);
  // verilator lint_on SYNCASYNCNET

endmodule

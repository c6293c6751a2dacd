// One copy of a triplicated register, kept as its own cell group.
module gdk_tmr_copy #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  (* keep = "true" *) logic [WIDTH-1:0] stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored <= RESET_VALUE;
    end else begin
      stored <= d;
    end
  end

  assign q = stored;

endmodule

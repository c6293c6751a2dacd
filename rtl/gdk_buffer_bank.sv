// One buffer bank of flops with several write ports into consecutive rows.
module gdk_buffer_bank #(
    parameter  int unsigned ROWS  = 32,
    parameter  int unsigned WIDTH = 35,
    parameter  int unsigned PORTS = 4,
    localparam int unsigned RowW  = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                        clk,
    input  logic [PORTS-1:0]            wr_en,
    input  logic [PORTS-1:0][ RowW-1:0] wr_row,
    input  logic [PORTS-1:0][WIDTH-1:0] wr_data,
    input  logic [ RowW-1:0]            rd_row,
    output logic [WIDTH-1:0]            rd_data
);

  // STORAGE
  // The data flops have no reset. The reader only takes rows that were written.
  logic [ROWS-1:0][WIDTH-1:0] entry;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic [PORTS-1:0] hit;
    logic [WIDTH-1:0] data;

    always_comb begin
      data = '0;
      for (int port = 0; port < PORTS; port++) begin
        hit[port] = wr_en[port] && (wr_row[port] == RowW'(row));
        if (hit[port]) begin
          data = wr_data[port];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (|hit) begin
        entry[row] <= data;
      end
    end
  end

  // READ PORT
  assign rd_data = entry[rd_row];

  // ASSERTIONS
  // The formal reader takes no implication or sequence, so the proofs state their
  // own properties and these stay with simulation.
`ifndef FORMAL
  for (genvar first = 0; first < PORTS; first++) begin : g_port_checks
    for (genvar second = first + 1; second < PORTS; second++) begin : g_pair
      assert property (@(posedge clk)
          wr_en[first] && wr_en[second] |-> wr_row[first] != wr_row[second]);
    end
  end
`endif

endmodule

// One buffer bank of flops with several write ports into consecutive rows.
module gdk_buffer_bank #(
    parameter  int unsigned ROWS  = 32,
    parameter  int unsigned WIDTH = 48,
    parameter  int unsigned PORTS = 4,
    localparam int unsigned RowW  = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                        clk,
    input  logic [PORTS-1:0]            wr_en,
    input  logic [PORTS-1:0][ RowW-1:0] wr_row,
    input  logic [PORTS-1:0][WIDTH-1:0] wr_data,
    input  logic [ RowW-1:0]            rd_row,
    output logic [WIDTH-1:0]            rd_data,
    input  logic [ RowW-1:0]            peek_row,
    output logic [WIDTH-1:0]            peek_data
);

  localparam bit ByResidue = (PORTS > 1) && ((PORTS & (PORTS - 1)) == 0) && (ROWS % PORTS == 0);
  localparam int unsigned ResidueW = (PORTS > 1) ? $clog2(PORTS) : 1;

  // STORAGE
  // The data flops have no reset. The reader only takes rows that were written.
  logic [ROWS-1:0][WIDTH-1:0] entry;
  logic [ROWS-1:0]            row_hit;
  logic [ROWS-1:0][WIDTH-1:0] row_data;

  for (genvar row = 0; row < ROWS; row++) begin : g_entry
    always_ff @(posedge clk) begin
      if (row_hit[row]) begin
        entry[row] <= row_data[row];
      end
    end
  end

  // WRITE SELECT
  // The buffer writes consecutive rows, so every enabled port has its own row
  // residue when PORTS is a power of two that divides ROWS. The data is then
  // steered once per residue rather than once per row, and merged by OR
  // because no two enabled ports share a residue.
  if (ByResidue) begin : g_residue
    logic [PORTS-1:0][WIDTH-1:0] residue_data;

    always_comb begin
      for (int residue = 0; residue < PORTS; residue++) begin
        residue_data[residue] = '0;
        for (int port = 0; port < PORTS; port++) begin
          if (wr_en[port] && wr_row[port][ResidueW-1:0] == ResidueW'(residue)) begin
            residue_data[residue] = residue_data[residue] | wr_data[port];
          end
        end
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      always_comb begin
        row_hit[row] = 1'b0;
        for (int port = 0; port < PORTS; port++) begin
          row_hit[row] = row_hit[row] || (wr_en[port] && wr_row[port] == RowW'(row));
        end
        row_data[row] = residue_data[row%PORTS];
      end
    end
  end else begin : g_port
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      always_comb begin
        row_hit[row]  = 1'b0;
        row_data[row] = '0;
        for (int port = 0; port < PORTS; port++) begin
          if (wr_en[port] && wr_row[port] == RowW'(row)) begin
            row_hit[row]  = 1'b1;
            row_data[row] = wr_data[port];
          end
        end
      end
    end
  end

  // READ PORTS
  assign rd_data   = entry[rd_row];
  assign peek_data = entry[peek_row];

  // ASSERTIONS
  // The formal reader takes no implication or sequence, so these checks are left
  // out when FORMAL is defined and serve simulation only.
`ifndef FORMAL
  for (genvar first = 0; first < PORTS; first++) begin : g_port_checks
    for (genvar second = first + 1; second < PORTS; second++) begin : g_pair
      assert property (@(posedge clk)
          wr_en[first] && wr_en[second] |-> wr_row[first] != wr_row[second]);

      if (ByResidue) begin : g_residue_check
        assert property (@(posedge clk) wr_en[first] && wr_en[second] |->
            wr_row[first][ResidueW-1:0] != wr_row[second][ResidueW-1:0]);
      end
    end
  end
`endif

endmodule

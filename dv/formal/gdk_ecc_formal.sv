// Proof harness of the buffer word decoder over every data value.
module gdk_ecc_formal
  import gdk_pkg::*;
(
    input logic [   WordW-1:0] data,
    input logic [CodeBits-1:0] flips   // code bits inverted after the encoder
);

  localparam int unsigned CheckMsb = CodeBits - 1;

  // REFERENCE ENCODER
  // verilog_format: off
  localparam logic [WordW-1:0][CheckW-1:0] Columns = {
      7'h62, 7'h61, 7'h58, 7'h54, 7'h52, 7'h51, 7'h4C, 7'h4A,
      7'h49, 7'h46, 7'h45, 7'h43, 7'h38, 7'h34, 7'h32, 7'h31,
      7'h2C, 7'h2A, 7'h29, 7'h26, 7'h25, 7'h23, 7'h1C, 7'h1A,
      7'h19, 7'h16, 7'h15, 7'h13, 7'h0E, 7'h0D, 7'h0B, 7'h07
  };
  // verilog_format: on

  function automatic logic [CheckW-1:0] reference_check(input logic [WordW-1:0] value);
    logic [CheckW-1:0] check;
    check = '0;
    for (int j = 0; j < WordW; j++) begin
      if (value[j]) check ^= Columns[j];
    end
    return check;
  endfunction

  // DECODER
  // One decoder sees the clean word with any pattern of flipped code bits, and each case below
  // asserts its outcome when the pattern is its own. This keeps the model to a single decoder.
  logic [CodeBits-1:0] clean;
  logic [CodeBits-1:0] stored;
  logic [   WordW-1:0] corrected_data;
  logic                corrected;
  logic                uncorrectable;

  assign clean  = {reference_check(data), data};
  assign stored = clean ^ flips;

  gdk_ecc_dec u_dec (
      .data          (stored[WordW-1:0]),
      .check         (stored[CheckMsb:WordW]),
      .corrected_data(corrected_data),
      .corrected     (corrected),
      .uncorrectable (uncorrectable)
  );

  // CLEAN WORD
  always_comb begin
    if (flips == '0) begin
      clean_word : assert (corrected_data == data && !corrected && !uncorrectable);
    end
  end

  // SINGLE FLIPS
  for (genvar bit_index = 0; bit_index < CodeBits; bit_index++) begin : g_single
    localparam logic [CodeBits-1:0] Pattern = CodeBits'(1) << bit_index;

    always_comb begin
      if (flips == Pattern) begin
        single_corrected : assert (corrected_data == data && corrected && !uncorrectable);
      end
    end
  end

  // PAIRS OF FLIPS
  for (genvar first = 0; first < CodeBits; first++) begin : g_first
    for (genvar second = first + 1; second < CodeBits; second++) begin : g_second
      localparam logic [CodeBits-1:0] Pattern = (CodeBits'(1) << first) | (CodeBits'(1) << second);

      always_comb begin
        if (flips == Pattern) begin
          pair_uncorrectable :
          assert (corrected_data == stored[WordW-1:0] && !corrected && uncorrectable);
        end
      end
    end
  end

endmodule

// One trigger cell through decode, gain multiply, shift and recompression.
module gdk_cell_cal
  import gdk_pkg::*;
(
    input  logic             clk,
    input  logic [CodeW-1:0] code,
    input  logic [GainW-1:0] gain,
    output logic [ CalW-1:0] calibrated,   // stage 2, one cycle ahead of value
    output logic [ CalW-1:0] value,
    output logic [CodeW-1:0] recompressed
);

  localparam int unsigned MantissaW = MantW + 1;
  localparam int unsigned ProductW = MantissaW + GainW;
  localparam int unsigned ShiftedW = ProductW + (1 << ExpW) - 2;
  localparam int unsigned DropBits = GainShift - FracW;
  localparam int unsigned ScaledW = CalW - FracW;
  localparam int unsigned ZerosW = 4;  // shifter levels of 8, 4, 2 and 1

  // DECODE AND MULTIPLY
  // The decoded value is {1, m} << (e - 1) (or m for e = 0) times 16, so only
  // a 4-bit mantissa meets the gain and the exponent becomes a shift.
  logic [ExpW-1:0] exponent;
  logic [MantissaW-1:0] mantissa;
  logic [ExpW-1:0] shift;
  logic [ProductW-1:0] product;

  assign exponent = code[CodeW-1:MantW];
  assign mantissa = {exponent != '0, code[MantW-1:0]};
  assign shift = (exponent == '0) ? '0 : exponent - 1'b1;
  assign product = ProductW'(mantissa) * ProductW'(gain);

  logic [ProductW-1:0] product_q;
  logic [    ExpW-1:0] shift_q;

  always_ff @(posedge clk) begin
    product_q <= product;
    shift_q   <= shift;
  end

  // SHIFT AND SATURATE
  logic [ShiftedW-1:0] shifted;
  logic [CalW:0] floored;

  assign shifted = ShiftedW'(product_q) << shift_q;
  assign floored = (CalW + 1)'(shifted >> DropBits);

  always_ff @(posedge clk) begin
    calibrated <= floored[CalW] ? '1 : floored[CalW-1:0];
  end

  // RECOMPRESS
  // Normalize the integer part with a four-level shifter. The shift count gives the exponent.
  logic [ScaledW-1:0] scaled;
  logic [ScaledW-1:0] level8;
  logic [ScaledW-1:0] level4;
  logic [ScaledW-1:0] level2;
  logic [ScaledW-1:0] normalized;
  logic [ ZerosW-1:0] leading_zeros;
  logic [  CodeW-1:0] code_next;

  assign scaled = calibrated[CalW-1:FracW];

  always_comb begin
    leading_zeros[3] = (scaled[ScaledW-1-:8] == '0);
    level8 = leading_zeros[3] ? scaled << 8 : scaled;
    leading_zeros[2] = (level8[ScaledW-1-:4] == '0);
    level4 = leading_zeros[2] ? level8 << 4 : level8;
    leading_zeros[1] = (level4[ScaledW-1-:2] == '0);
    level2 = leading_zeros[1] ? level4 << 2 : level4;
    leading_zeros[0] = !level2[ScaledW-1];
    normalized = leading_zeros[0] ? level2 << 1 : level2;

    if (scaled[ScaledW-1:MantW] == '0) begin
      code_next = CodeW'(scaled[MantW-1:0]);
    end else begin
      code_next = {
        ExpW'(ScaledW - 3) - ExpW'(leading_zeros), MantW'(normalized >> (ScaledW - 1 - MantW))
      };
    end
  end

  always_ff @(posedge clk) begin
    value        <= calibrated;
    recompressed <= code_next;
  end

endmodule

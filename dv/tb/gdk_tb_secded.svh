typedef enum int {
  ECC_CLEAN,
  ECC_CORRECTED,
  ECC_UNCORRECTABLE
} gdk_tb_ecc_e;

// SECDED code of one 32-bit word, written out from the column table of the specification
class gdk_tb_secded;

  localparam int unsigned DataBits = 32;
  localparam int unsigned CheckBits = 7;
  localparam int unsigned CodeWordBits = DataBits + CheckBits;

  // verilog_format: off
  static bit [CheckBits-1:0] column[DataBits] = '{
      7'h07, 7'h0B, 7'h0D, 7'h0E, 7'h13, 7'h15, 7'h16, 7'h19,
      7'h1A, 7'h1C, 7'h23, 7'h25, 7'h26, 7'h29, 7'h2A, 7'h2C,
      7'h31, 7'h32, 7'h34, 7'h38, 7'h43, 7'h45, 7'h46, 7'h49,
      7'h4A, 7'h4C, 7'h51, 7'h52, 7'h54, 7'h58, 7'h61, 7'h62
  };
  // verilog_format: on

  // The table must list the weight-three values in ascending order.
  static function bit columns_consistent();
    int unsigned next = 0;
    for (int unsigned value = 0; value < (1 << CheckBits) && next < DataBits; value++) begin
      if ($countones(value) == 3) begin
        if (column[next] != CheckBits'(value)) return 1'b0;
        next++;
      end
    end
    return next == DataBits;
  endfunction

  static function bit [CheckBits-1:0] check_bits(bit [DataBits-1:0] data);
    bit [CheckBits-1:0] check = '0;
    for (int j = 0; j < DataBits; j++) if (data[j]) check ^= column[j];
    return check;
  endfunction

  // Check bits above the data, as in bits 38:0 of a buffer entry
  static function bit [CodeWordBits-1:0] encode(bit [DataBits-1:0] data);
    return {check_bits(data), data};
  endfunction

  static function bit [CheckBits-1:0] syndrome(bit [CodeWordBits-1:0] code);
    return check_bits(code[DataBits-1:0]) ^ code[CodeWordBits-1:DataBits];
  endfunction

  // Data sent and event of a stored code word, by the syndrome table
  static function gdk_tb_ecc_e decode(bit [CodeWordBits-1:0] code, output bit [DataBits-1:0] data);
    bit [CheckBits-1:0] value = syndrome(code);
    data = code[DataBits-1:0];
    if (value == 0) return ECC_CLEAN;
    if ($countones(value) == 1) return ECC_CORRECTED;
    for (int j = 0; j < DataBits; j++) begin
      if (value == column[j]) begin
        data[j] = ~data[j];
        return ECC_CORRECTED;
      end
    end
    return ECC_UNCORRECTABLE;
  endfunction

endclass

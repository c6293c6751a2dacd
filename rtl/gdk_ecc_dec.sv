// SECDED decoder of one buffer word.
module gdk_ecc_dec
  import gdk_pkg::*;
(
    input  logic [ WordW-1:0] data,
    input  logic [CheckW-1:0] check,
    output logic [ WordW-1:0] corrected_data,
    output logic              corrected,       // one data or check bit was flipped
    output logic              uncorrectable    // syndrome of two or more flipped bits
);

  // SYNDROME
  logic [CheckW-1:0] syndrome;
  logic              odd;
  logic [ WordW-1:0] flip;
  logic              check_bit;

  assign syndrome = ecc_check_bits(data) ^ check;
  assign odd = ^syndrome;

  always_comb begin
    for (int bit_index = 0; bit_index < WordW; bit_index++) begin
      flip[bit_index] = syndrome == EccColumns[bit_index];
    end
  end

  assign check_bit = $countones(syndrome) == 1;

  // CORRECTION
  assign corrected_data = data ^ flip;
  assign corrected = odd && (check_bit || flip != '0);
  assign uncorrectable = syndrome != '0 && !corrected;

  // ASSERTIONS
  // The formal reader has no $onehot0 and no $isunknown. In simulation the
  // inputs are unknown until the first entry is read, and the checks wait.
  logic known;

`ifdef FORMAL
  assign known = 1'b1;
`else
  assign known = !$isunknown({data, check});
`endif

  // One syndrome, one outcome
  flip_at_most_one :
  assert final (!known || (flip & (flip - 1'b1)) == '0);

  corrected_or_not :
  assert final (!known || !(corrected && uncorrectable));

endmodule

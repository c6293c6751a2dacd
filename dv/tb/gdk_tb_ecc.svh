`include "gdk_tb_secded.svh"

// Buffer entry, the code word of its data with three copies of its module tag and start bit
class gdk_tb_ecc;

  static function bit [47:0] encode(bit [31:0] data, bit [1:0] module_index, bit start);
    return {{3{start}}, {3{module_index}}, gdk_tb_secded::encode(data)};
  endfunction

  // Data sent, voted copies and the event of one read entry
  static function gdk_tb_ecc_e decode(bit [47:0] entry, output bit [31:0] data,
                                      output bit [1:0] module_index, output bit start);
    gdk_tb_ecc_e code_event;
    bit [2:0] starts = entry[47:45];
    bit [1:0] tags[3] = '{entry[40:39], entry[42:41], entry[44:43]};
    bit differ = !(starts == 3'b000 || starts == 3'b111) || tags[0] != tags[1] ||
        tags[0] != tags[2];
    code_event = gdk_tb_secded::decode(entry[38:0], data);
    start = (starts[0] & starts[1]) | (starts[0] & starts[2]) | (starts[1] & starts[2]);
    module_index = (tags[0] & tags[1]) | (tags[0] & tags[2]) | (tags[1] & tags[2]);
    if (code_event == ECC_CLEAN && differ) return ECC_CORRECTED;
    return code_event;
  endfunction

  // Bits an EccInject value flips
  static function bit [47:0] inject_mask(bit [31:0] value);
    bit [47:0] mask = '0;
    int unsigned first = value[13:8];
    int unsigned second = value[21:16];
    if (value[25]) begin
      if (first <= 38) mask[first] = 1'b1;
      if (second <= 38) mask[second] = 1'b1;
    end else if (first <= 47) begin
      mask[first] = 1'b1;
    end
    return mask;
  endfunction

  static function bit [31:0] inject_value(int unsigned index, int unsigned first,
                                          int unsigned second = 0, bit two = 1'b0);
    return {6'd0, two, 1'b1, 2'd0, 6'(second), 2'd0, 6'(first), 2'd0, 6'(index)};
  endfunction

  // Cover name of the flipped entry field
  static function string field_name(bit [47:0] mask);
    if ($countones(mask) == 2) return "ecc_two_bits";
    for (int b = 0; b < 48; b++) begin
      if (mask[b]) begin
        if (b < 32) return "ecc_data_bit";
        if (b < 39) return "ecc_check_bit";
        if (b < 45) return $sformatf("ecc_tag_copy_%0d", (b - 39) / 2);
        return $sformatf("ecc_start_copy_%0d", b - 45);
      end
    end
    return "ecc_no_flip";
  endfunction

endclass

// Receiver framing by the count of each first word, with the re-framing rule of the status rows
class gdk_tb_framer;

  bit in_packet;
  int unsigned remaining;

  static function int unsigned length_of(bit [31:0] first);
    return first[26] ? 1 : gdk_tb_format::packet_words(first[15:10]);
  endfunction

  // Lane of the first start the framing puts in a row, 0 for none
  function int unsigned first_start(bit [31:0] words[$], int unsigned first_lane);
    bit framing = in_packet;
    int unsigned left = remaining;
    foreach (words[k]) begin
      if (framing) begin
        left--;
        if (left == 0) framing = 1'b0;
      end else if (words[k] != 32'h0000FC00) begin
        return first_lane + k;
      end
    end
    return 0;
  endfunction

  // Returns 1 for a word that starts a packet, and sets done on its last word
  function bit take(bit [31:0] word, output bit done, output bit skipped);
    bit starts = 1'b0;
    done = 1'b0;
    skipped = 1'b0;
    if (!in_packet) begin
      if (word == 32'h0000FC00) begin
        skipped = 1'b1;
        return 1'b0;
      end
      starts = 1'b1;
      remaining = length_of(word);
      in_packet = 1'b1;
    end
    remaining--;
    if (remaining == 0) begin
      in_packet = 1'b0;
      done = 1'b1;
    end
    return starts;
  endfunction

endclass

class gdk_tb_packet;

  int unsigned module_index;
  int unsigned crossing;  // sender crossing since the start of the run
  bit [4:0] xid;
  bit truncated;
  bit error;
  bit [7:0] sum_code;
  bit [5:0] count;
  bit [5:0] address[$];
  bit [6:0] code[$];
  bit [31:0] word[$];

  // Collector side
  longint unsigned first_cycle;
  int unsigned first_row;
  int unsigned first_lane;
  int unsigned word_row[$];
  string odd_start;  // first word no packet can have
  bit reframe;  // words dropped by a re-framing, first_lane is the new start

  function int unsigned length();
    return truncated ? 1 : gdk_tb_format::packet_words(count);
  endfunction

  function void build();
    bit stream[$];
    bit [7:0] header = {xid, truncated, error, 1'b0};
    for (int b = 7; b >= 0; b--) stream.push_back(header[b]);
    for (int b = 7; b >= 0; b--) stream.push_back(sum_code[b]);
    for (int b = 5; b >= 0; b--) stream.push_back(count[b]);
    if (!truncated) begin
      foreach (address[i]) begin
        for (int b = 5; b >= 0; b--) stream.push_back(address[i][b]);
        for (int b = 6; b >= 0; b--) stream.push_back(code[i][b]);
      end
    end
    while (stream.size() % 32 != 0) stream.push_back(1'b0);
    word.delete();
    for (int w = 0; w < stream.size() / 32; w++) begin
      bit [31:0] value;
      for (int b = 0; b < 32; b++) value[31-b] = stream[32*w+b];
      word.push_back(value);
    end
  endfunction

  // Header fields from the first word
  function void parse_first(bit [31:0] first);
    xid = first[31:27];
    truncated = first[26];
    error = first[25];
    sum_code = first[23:16];
    count = first[15:10];
  endfunction

  function gdk_tb_packet as_truncated();
    gdk_tb_packet short_packet = new();
    short_packet.module_index = module_index;
    short_packet.crossing = crossing;
    short_packet.xid = xid;
    short_packet.truncated = 1'b1;
    short_packet.error = error;
    short_packet.sum_code = sum_code;
    short_packet.count = count;
    short_packet.build();
    return short_packet;
  endfunction

  function string describe();
    string text = $sformatf(
        "module %0d crossing %0d xid %0d trunc %0b err %0b sum 0x%02h count %0d words",
        module_index,
        crossing,
        xid,
        truncated,
        error,
        sum_code,
        count
    );
    foreach (word[w]) text = {text, $sformatf(" %08h", word[w])};
    return text;
  endfunction

endclass

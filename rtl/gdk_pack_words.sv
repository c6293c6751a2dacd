// Packet word assembly from the header, sum code, count and compacted fields.
module gdk_pack_words
  import gdk_pkg::*;
(
    input  logic [    XidW-1:0]             xid,
    input  logic                            truncated,
    input  logic                            error,
    input  logic [SumCodeW-1:0]             sum_code,
    input  logic [  CountW-1:0]             count,
    input  logic [    LenW-1:0]             full_len,
    input  logic [MaxCells-1:0][FieldW-1:0] field,
    output logic [    LenW-1:0]             len,
    output logic [MaxWords-1:0][ WordW-1:0] word
);

  localparam int unsigned StreamW = MaxWords * WordW;
  localparam int unsigned BodyW = StreamW - PrefixW;

  gdk_pkt_hdr_t               header;
  logic         [  BodyW-1:0] body;
  logic         [StreamW-1:0] stream;

  // STREAM
  always_comb begin
    header = '{xid: xid, truncated: truncated, error: error, spare: 1'b0};

    body   = '0;
    for (int unsigned index = 0; index < MaxCells; index++) begin
      body[BodyW-1-FieldW*index-:FieldW] = field[index];
    end
    if (truncated) begin
      body = '0;
    end

    stream = {header, sum_code, count, body};
    for (int unsigned index = 0; index < MaxWords; index++) begin
      word[index] = stream[StreamW-1-WordW*index-:WordW];
    end
    len = truncated ? LenW'(1) : full_len;
  end

endmodule

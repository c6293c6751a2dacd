// Packer of the minimal build with the latent fields of M44 at zero and at one.
module M44
  import gdk_pkg::*;
(
    input logic             clk,
    input logic             rst_n_free,
    input gdk_sel_t         sel,
    input gdk_mode_fields_t best_fields,
    input gdk_mode_fields_t super_fields,
    input gdk_mode_fields_t repeat_fields,
    input gdk_rpt_send_t    rpt_send,
    input gdk_alloc_rsp_t   alloc_rsp
);

  // The top level of the minimal build cannot be read for a proof, so the proof is made on the
  // packer. In that build ae_fields is driven only by the faulty line and read only by the
  // packer, so equal packer outputs for both values mean equal outputs of the top level.

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = rst_n_free && !first;

  // BOTH VALUES
  gdk_alloc_req_t gold_alloc_req;
  gdk_alloc_req_t gate_alloc_req;
  gdk_buf_wr_t    gold_buf_wr;
  gdk_buf_wr_t    gate_buf_wr;

  gold u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .sel          (sel),
      .best_fields  (best_fields),
      .super_fields (super_fields),
      .repeat_fields(repeat_fields),
      .rpt_send     (rpt_send),
      .alloc_req    (gold_alloc_req),
      .alloc_rsp    (alloc_rsp),
      .buf_wr       (gold_buf_wr)
  );

  gate u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .sel          (sel),
      .best_fields  (best_fields),
      .super_fields (super_fields),
      .repeat_fields(repeat_fields),
      .rpt_send     (rpt_send),
      .alloc_req    (gate_alloc_req),
      .alloc_rsp    (alloc_rsp),
      .buf_wr       (gate_buf_wr)
  );

  // SAME OUTPUT
  outputs_equal :
  assert property (@(posedge clk) gold_alloc_req == gate_alloc_req && gold_buf_wr == gate_buf_wr);

endmodule

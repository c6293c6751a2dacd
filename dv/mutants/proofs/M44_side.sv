// Packer of the minimal build with its latent fields tied to all zeros or all ones.
module M44_side
  import gdk_pkg::*;
#(
    parameter bit ONES = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  gdk_sel_t         sel,
    input  gdk_mode_fields_t best_fields,
    input  gdk_mode_fields_t super_fields,
    input  gdk_mode_fields_t repeat_fields,
    input  gdk_rpt_send_t    rpt_send,
    output gdk_alloc_req_t   alloc_req,
    input  gdk_alloc_rsp_t   alloc_rsp,
    output gdk_buf_wr_t      buf_wr
);

  gdk_ae_fields_t ae_fields;

  assign ae_fields = ONES ? '1 : '0;

  gdk_packer #(
      .CFG(GDK_CFG_MINIMAL)
  ) u_packer (
      .clk          (clk),
      .rst_n        (rst_n),
      .sel          (sel),
      .best_fields  (best_fields),
      .super_fields (super_fields),
      .repeat_fields(repeat_fields),
      .rpt_send     (rpt_send),
      .ae_fields    (ae_fields),
      .alloc_req    (alloc_req),
      .alloc_rsp    (alloc_rsp),
      .buf_wr       (buf_wr)
  );

endmodule

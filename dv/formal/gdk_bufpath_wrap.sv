// Allocator, shared buffer and output formatter, wired as in the core.
module gdk_bufpath_wrap
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  gdk_tick_t                                      tick,
    input  gdk_ctrl_t                                      ctrl,
    input  logic                                           config_error,
    input  logic                                           overflow,
    input  logic                                           unlocked,
    input  logic                                           ecc_error,
    input  gdk_inject_t                                    inject,
    output logic                                           inject_done,
    input  gdk_alloc_req_t                                 alloc_req,
    output gdk_alloc_rsp_t                                 alloc_rsp,
    output gdk_alloc_status_t                              alloc_status,
    input  gdk_buf_wr_t                                    buf_wr,
    output gdk_buf_rd_req_t                                rd_req,
    output gdk_buf_rd_rsp_t                                rd_rsp,
    output gdk_drain_t                                     drain,
    output logic                                           discard,
    output logic                                           flush,
    output logic                                           buffer_apply,
    output gdk_fmt_status_t                                fmt_status,
    output logic              [MaxOutLanes-1:0][WordW-1:0] out_word,
    output logic                                           out_strobe
);

  // ALLOCATOR
  gdk_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .tick        (tick),
      .ctrl        (ctrl),
      .flush       (flush),
      .buffer_apply(buffer_apply),
      .alloc_req   (alloc_req),
      .alloc_rsp   (alloc_rsp),
      .drain       (drain),
      .status      (alloc_status)
  );

  // BUFFER
  gdk_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .buf_wr     (buf_wr),
      .rd_req     (rd_req),
      .rd_rsp     (rd_rsp),
      .discard    (discard),
      .inject     (inject),
      .inject_done(inject_done)
  );

  // OUTPUT
  gdk_outfmt #(
      .CFG(CFG)
  ) u_outfmt (
      .clk         (clk),
      .rst_n       (rst_n),
      .tick        (tick),
      .ctrl        (ctrl),
      .config_error(config_error),
      .overflow    (overflow),
      .unlocked    (unlocked),
      .ecc_error   (ecc_error),
      .rd_req      (rd_req),
      .rd_rsp      (rd_rsp),
      .discard     (discard),
      .flush       (flush),
      .buffer_apply(buffer_apply),
      .drain       (drain),
      .status      (fmt_status),
      .out_word    (out_word),
      .out_strobe  (out_strobe)
  );

endmodule

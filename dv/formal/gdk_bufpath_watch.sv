// Random choice of the word the buffer-path checker follows.
module gdk_bufpath_watch
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT
) (
    input  logic            clk,
    output logic            watch_request,
    output logic            watch_slot,
    output logic [LenW-1:0] watch_index
);

  // Drawn at the falling edge to avoid a race with the checker at the rising edge.
  always @(negedge clk) begin
    watch_request = $urandom_range(3, 0) == 0;
    watch_slot    = 1'($urandom_range(1, 0));
    watch_index   = LenW'($urandom_range(CFG.max_words - 1, 0));
  end

endmodule

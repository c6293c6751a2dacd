// Reset synchronizer: asserts asynchronously, releases on the clock.
module gdk_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  gdk_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .d(1'b1),
      .q(rst_n_sync)
  );

endmodule

interface gdk_conc_if (
    input logic clk
);
  import gdk_pkg::*;

  logic                              rst_n;
  logic [            6:0]            i2c_addr;
  logic [            7:0]            fc_word;
  logic                              fc_strobe;
  logic [   MaxLanes-1:0][WordW-1:0] lane_word;
  logic [   MaxLanes-1:0]            lane_valid;
  logic [MaxOutLanes-1:0][WordW-1:0] out_word;
  logic                              out_strobe;

endinterface

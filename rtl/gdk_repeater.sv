// Repeater count and the raw codes of every module held for its sending crossings.
module gdk_repeater
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type in_t = gdk_aligned_t,
    parameter type send_t = gdk_rpt_send_t,
    parameter type out_t = gdk_mode_fields_t
) (
    input  logic  clk,
    // The assertions read the reset in disable iff, which is not a second reset path.
    // verilator lint_off SYNCASYNCNET
    input  logic  rst_n,
    // verilator lint_on SYNCASYNCNET
    // Lane headers and the token fields of the other modes are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  in_t   aligned,
    // verilator lint_on UNUSEDSIGNAL
    output send_t send,
    output out_t  fields
);

  localparam int unsigned LaneCodesW = CellsPerLane * CodeW;
  localparam int unsigned ModuleCodesW = LanesPerModule * LaneCodesW;
  localparam int unsigned StreamW = RptFields * FieldW;
  localparam int unsigned Stages = 4;
  localparam int unsigned SendDelay = 2 * Stages - 1;
  localparam int unsigned SendFirst = 4;  // send register loads in a + 4 and a + 5

  if (CFG.cells != MaxCells || CFG.lanes != LanesPerModule
      || CFG.modules > MaxModules) begin : g_size_check
    $error(
        "gdk_repeater: the stream is built for %0d cells on %0d lanes", MaxCells, LanesPerModule
    );
  end

  // REPEATER COUNT
  logic [RptPeriodW-1:0] count;
  logic [  RptPeriodW:0] count_step;  // one bit wider, so 255 + 1 cannot wrap
  logic [RptPeriodW-1:0] period;
  logic [RptPeriodW-1:0] count_next;
  logic                  sending;

  assign period = rpt_period_used(aligned.token.rpt_period);
  assign count_step = (RptPeriodW + 1)'(count) + 1'b1;

  always_comb begin
    if (aligned.token.restart || count_step >= (RptPeriodW + 1)'(period)) begin
      count_next = '0;
    end else begin
      count_next = count_step[RptPeriodW-1:0];
    end
  end

  assign sending = (count_next == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (aligned.valid) begin
      count <= count_next;
    end
  end

  // SEND DELAY
  // Each sending crossing walks its own bits down this line, one place a cycle.
  // Odd places load the code stages and places 4 and 5 drive the send output.
  logic [MaxModules-1:0] send_now;
  logic [SendDelay:1][MaxModules-1:0] send_delay;

  for (genvar m = 0; m < MaxModules; m++) begin : g_send
    assign send_now[m] = (m < CFG.modules) && aligned.valid && sending &&
        (aligned.token.mode[m] == MODE_REPEATER);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_delay <= '0;
      send       <= '0;
    end else begin
      send_delay <= {send_delay[SendDelay-1:1], send_now};
      send.send  <= send_delay[SendFirst] | send_delay[SendFirst+1];
    end
  end

  // CODE STAGES
  // Stage s loads a sending crossing at the end of a + 2s - 1, so the last stage holds it in
  // a + 8 and a + 9. Four stages are the fewest that keep back-to-back sending crossings apart.
  for (genvar m = 0; m < MaxModules; m++) begin : g_module
    logic [StreamW-1:0] stream;

    if (m < CFG.modules) begin : g_used
      logic [LanesPerModule-1:0][LaneCodesW-1:0] lane_codes;
      logic [Stages:1][ModuleCodesW-1:0] stage;

      for (genvar lane = 0; lane < LanesPerModule; lane++) begin : g_lane
        assign lane_codes[LanesPerModule-1-lane] =
            aligned.word[LanesPerModule*m+lane][LaneCodesW-1:0];
      end

      always_ff @(posedge clk) begin
        if (send_delay[1][m]) begin
          stage[1] <= lane_codes;
        end
        for (int unsigned s = 2; s <= Stages; s++) begin
          if (send_delay[2*s-1][m]) begin
            stage[s] <= stage[s-1];
          end
        end
      end

      assign stream = {stage[Stages], (StreamW - ModuleCodesW)'(0)};
    end else begin : g_absent
      assign stream = '0;
    end

    // Field 0 is the most significant part of the stream
    for (genvar f = 0; f < RptFields; f++) begin : g_field
      assign fields.field[m][f] = stream[StreamW-1-FieldW*f-:FieldW];
    end
  end

  // ASSERTIONS
  logic [SendFirst+2:1] valid_delay;
  logic [SendFirst+2:1][MaxModules-1:0] repeater_delay;  // repeater mode of those crossings

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay    <= '0;
      repeater_delay <= '0;
    end else begin
      valid_delay <= {valid_delay[SendFirst+1:1], aligned.valid};
      for (int unsigned m = 0; m < MaxModules; m++) begin
        repeater_delay[1][m] <= aligned.token.mode[m] == MODE_REPEATER;
      end
      repeater_delay[SendFirst+2:2] <= repeater_delay[SendFirst+1:1];
    end
  end

  crossing_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |=> !aligned.valid);

  token_holds :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |=> $stable(aligned.token));

  words_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |=> $stable(aligned.word));

  count_below_period :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid |-> count_next < period);

  restart_sends :
  assert property (@(posedge clk) disable iff (!rst_n) aligned.valid && aligned.token.restart |->
    sending);

  for (genvar m = 0; m < MaxModules; m++) begin : g_check
    send_for_repeater_only :
    assert property (@(posedge clk) disable iff (!rst_n) send.send[m] |->
      (valid_delay[SendFirst+1] && repeater_delay[SendFirst+1][m]) ||
      (valid_delay[SendFirst+2] && repeater_delay[SendFirst+2][m]));

    send_two_cycles :
    assert property (@(posedge clk) disable iff (!rst_n)
      send.send[m] && valid_delay[SendFirst+1] |=> send.send[m]);

    stream_tail_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      fields.field[m][RptFields-1][StreamW-ModuleCodesW-1:0] == '0);
  end

endmodule

// Fast-command decoder, crossing phase and bunch counters.
module gdk_timing
  import gdk_pkg::*;
#(
    // The timing unit is the same in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type tick_t = gdk_tick_t,
    parameter type status_t = gdk_timing_status_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic    [FcWordW-1:0] fc_word,
    input  logic                  fc_strobe,
    output tick_t                 tick,
    output status_t               status
);

  localparam logic [BunchW-1:0] LastBunch = BunchW'(BunchesPerOrbit - 1);

  // COMMAND DECODE
  gdk_fc_e word_code;
  logic    word_valid;
  logic    in_phase;
  logic    accept;
  logic    crossing_end;

  assign word_code = gdk_fc_e'(fc_word[FcWordW-1:FcCodeW]);
  assign word_valid = (fc_word[FcCodeW-1:0] == ~fc_word[FcWordW-1:FcCodeW])
      && (word_code <= FC_SNAPSHOT);

  // The first strobe after reset is in phase by definition
  assign in_phase = !tick.run || tick.first;
  assign accept = fc_strobe && in_phase;
  assign crossing_end = tick.run && !tick.first;

  gdk_fc_e pending;  // command for the next crossing

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= FC_IDLE;
    end else begin
      pending <= (accept && word_valid) ? word_code : FC_IDLE;
    end
  end

  // PHASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick.run   <= 1'b0;
      tick.first <= 1'b0;
    end else begin
      tick.run   <= tick.run || fc_strobe;
      tick.first <= crossing_end;
    end
  end

  // COUNTERS AND PULSES
  logic bunch_wrap;
  logic counter_reset;
  logic orbit_reset;

  assign bunch_wrap = (tick.bunch == LastBunch);
  assign counter_reset = (pending == FC_COUNTER_RESET);
  assign orbit_reset = (pending == FC_ORBIT_RESET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick.xid           <= '0;
      tick.bunch         <= '0;
      tick.orbit         <= '0;
      tick.counter_reset <= 1'b0;
      tick.orbit_reset   <= 1'b0;
      tick.link_reset    <= 1'b0;
      tick.buffer_reset  <= 1'b0;
      tick.snapshot      <= 1'b0;
    end else begin
      tick.counter_reset <= crossing_end && counter_reset;
      tick.orbit_reset   <= crossing_end && orbit_reset;
      tick.link_reset    <= crossing_end && (pending == FC_LINK_RESET);
      tick.buffer_reset  <= crossing_end && (pending == FC_BUFFER_RESET);
      tick.snapshot      <= crossing_end && (pending == FC_SNAPSHOT);

      if (crossing_end) begin
        tick.xid <= counter_reset ? '0 : tick.xid + 1'b1;

        if (counter_reset || bunch_wrap) begin
          tick.bunch <= '0;
        end else begin
          tick.bunch <= tick.bunch + 1'b1;
        end

        // A counter reset on the last bunch does not count as an orbit
        if (orbit_reset) begin
          tick.orbit <= '0;
        end else if (bunch_wrap && !counter_reset) begin
          tick.orbit <= tick.orbit + 1'b1;
        end
      end
    end
  end

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status.fc_error    <= 1'b0;
      status.phase_error <= 1'b0;
    end else begin
      status.fc_error    <= accept && !word_valid;
      status.phase_error <= tick.run && (fc_strobe != tick.first);
    end
  end

  // ASSERTIONS
  first_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) tick.first |-> tick.run);

  phase_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tick.run |=> tick.run);

  first_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tick.first |=> !tick.first);

  crossing_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) tick.run && !tick.first |=> tick.first);

  pulses_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tick.counter_reset || tick.orbit_reset || tick.link_reset || tick.buffer_reset ||
       tick.snapshot) |-> tick.first);

  one_pulse_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tick.counter_reset, tick.orbit_reset, tick.link_reset, tick.buffer_reset, tick.snapshot}
  ));

  bunch_in_orbit :
  assert property (@(posedge clk) disable iff (!rst_n) tick.bunch <= LastBunch);

endmodule

module tb_gdk_timing;
  import gdk_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned Orbit = 3564;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0] fc_word = '0;
  logic fc_strobe = 1'b0;

  always #5 clk = !clk;

  // DUT
  gdk_tick_t tick;
  gdk_timing_status_t status;

  gdk_timing dut (
      .clk(clk),
      .rst_n(rst_n),
      .fc_word(fc_word),
      .fc_strobe(fc_strobe),
      .tick(tick),
      .status(status)
  );

  // REFERENCE DECODER
  typedef enum int {
    CMD_NONE,
    CMD_IDLE,
    CMD_COUNTER_RESET,
    CMD_ORBIT_RESET,
    CMD_LINK_RESET,
    CMD_BUFFER_RESET,
    CMD_SNAPSHOT
  } command_e;

  function automatic command_e decode(logic [7:0] word);
    case (word)
      8'h0F:   return CMD_IDLE;
      8'h1E:   return CMD_COUNTER_RESET;
      8'h2D:   return CMD_ORBIT_RESET;
      8'h3C:   return CMD_LINK_RESET;
      8'h4B:   return CMD_BUFFER_RESET;
      8'h5A:   return CMD_SNAPSHOT;
      default: return CMD_NONE;
    endcase
  endfunction

  function automatic logic [7:0] encode(command_e command);
    logic [3:0] code = 4'(int'(command) - 1);
    return {code, ~code};
  endfunction

  // REFERENCE MODEL
  // Expected outputs for the cycle after each edge, from the inputs of the cycle before it
  gdk_tick_t expect_tick;
  gdk_timing_status_t expect_status;
  bit fixed;
  int unsigned age;  // cycles since the phase-fixing strobe
  command_e command;

  always @(posedge clk) begin
    bit was_fixed;
    bit in_phase;
    bit wrap;
    if (!rst_n) begin
      expect_tick = '0;
      expect_status = '0;
      fixed = 1'b0;
      age = 0;
      command = CMD_NONE;
    end else begin
      was_fixed = fixed;
      if (fixed) age++;
      if (fc_strobe && !fixed) begin
        fixed = 1'b1;
        age   = 0;
      end
      in_phase = (age % 2 == 0);
      expect_status = '0;

      if (was_fixed && fc_strobe != in_phase) expect_status.phase_error = 1'b1;
      if (fc_strobe && in_phase) begin
        command = decode(fc_word);
        expect_status.fc_error = (command == CMD_NONE);
      end

      expect_tick.run = fixed;
      expect_tick.first = fixed && age % 2 == 1;
      expect_tick.counter_reset = 1'b0;
      expect_tick.orbit_reset = 1'b0;
      expect_tick.link_reset = 1'b0;
      expect_tick.buffer_reset = 1'b0;
      expect_tick.snapshot = 1'b0;
      if (expect_tick.first) begin
        wrap = (expect_tick.bunch == BunchW'(Orbit - 1));
        expect_tick.xid++;
        expect_tick.bunch = wrap ? '0 : expect_tick.bunch + 1'b1;
        if (wrap) expect_tick.orbit++;
        case (command)
          CMD_COUNTER_RESET: begin
            expect_tick.counter_reset = 1'b1;
            expect_tick.xid = '0;
            expect_tick.bunch = '0;
            if (wrap) expect_tick.orbit--;
          end
          CMD_ORBIT_RESET: begin
            expect_tick.orbit_reset = 1'b1;
            expect_tick.orbit = '0;
          end
          CMD_LINK_RESET: expect_tick.link_reset = 1'b1;
          CMD_BUFFER_RESET: expect_tick.buffer_reset = 1'b1;
          CMD_SNAPSHOT: expect_tick.snapshot = 1'b1;
          default: ;
        endcase
        command = CMD_NONE;
      end
    end
  end

  // CHECKING
  int unsigned checks;
  int unsigned errors;
  int unsigned pulses;

  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (tick !== expect_tick || status !== expect_status) begin
        errors++;
        $error("tick %p status %p, expected %p %p", tick, status, expect_tick, expect_status);
      end
      if (tick.counter_reset || tick.orbit_reset || tick.link_reset || tick.buffer_reset ||
          tick.snapshot)
        pulses++;
    end
  end

  // STIMULUS
  // Inputs change on the falling edge
  task automatic idle_cycle();
    @(negedge clk);
    fc_strobe <= 1'b0;
    fc_word   <= 8'($urandom);
  endtask

  task automatic strobe_cycle(logic [7:0] word);
    @(negedge clk);
    fc_strobe <= 1'b1;
    fc_word   <= word;
  endtask

  task automatic crossing(logic [7:0] word);
    strobe_cycle(word);
    idle_cycle();
  endtask

  task automatic restart(int unsigned delay, logic [7:0] first_word);
    @(negedge clk);
    rst_n <= 1'b0;
    fc_strobe <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (delay) idle_cycle();
    crossing(first_word);
  endtask

  function automatic logic [7:0] random_command();
    int unsigned pick = $urandom_range(99);
    if (pick < 5) return 8'($urandom);
    if (pick < 60) return encode(CMD_IDLE);
    return encode(command_e'($urandom_range(int'(CMD_SNAPSHOT), int'(CMD_COUNTER_RESET))));
  endfunction

  task automatic test_commands();
    restart(5, encode(CMD_COUNTER_RESET));
    for (int command = int'(CMD_IDLE); command <= int'(CMD_SNAPSHOT); command++) begin
      crossing(encode(command_e'(command)));
      crossing(encode(CMD_IDLE));
    end
    repeat (2000) crossing(random_command());
    restart(4, encode(CMD_SNAPSHOT));
    repeat (200) crossing(random_command());
  endtask

  task automatic test_invalid();
    int unsigned order[$];
    restart(0, encode(CMD_IDLE));
    for (int word = 0; word < 256; word++) crossing(8'(word));
    for (int word = 0; word < 256; word++) order.push_back(word);
    order.shuffle();
    foreach (order[index]) crossing(8'(order[index]));
    restart(1, 8'hFF);
    repeat (10) crossing(encode(CMD_IDLE));
  endtask

  task automatic test_phase();
    int unsigned pick;
    for (int run = 0; run < 4; run++) begin
      restart($urandom_range(7), random_command());
      repeat (1500) begin
        pick = $urandom_range(99);
        if (pick < 10) begin
          // Missing strobe
          idle_cycle();
          idle_cycle();
        end else if (pick < 20) begin
          // Off-phase strobe with a command that must not act
          idle_cycle();
          strobe_cycle(random_command());
        end else if (pick < 25) begin
          strobe_cycle(random_command());
          strobe_cycle(random_command());
        end else begin
          crossing(random_command());
        end
      end
    end
  endtask

  task automatic test_wrap();
    restart(2, encode(CMD_COUNTER_RESET));
    repeat (Orbit + 10) crossing(encode(CMD_IDLE));

    // Orbit reset on the wrapping crossing, sent one crossing ahead of it
    while (expect_tick.bunch != BunchW'(Orbit - 2)) crossing(encode(CMD_IDLE));
    crossing(encode(CMD_ORBIT_RESET));
    repeat (Orbit + 5) crossing(encode(CMD_IDLE));

    // Counter reset on the wrapping crossing
    while (expect_tick.bunch != BunchW'(Orbit - 2)) crossing(encode(CMD_IDLE));
    crossing(encode(CMD_COUNTER_RESET));
    repeat (Orbit + 5) crossing(encode(CMD_IDLE));
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "commands";
    case (test_name)
      "commands": test_commands();
      "invalid": test_invalid();
      "phase": test_phase();
      "wrap": test_wrap();
      default: $fatal(1, "unknown TEST %s", test_name);
    endcase
    repeat (4) idle_cycle();

    if (pulses == 0 && test_name != "invalid") $fatal(1, "no command pulse seen");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (checks == 0) $fatal(1, "no checks made");
    $display("TEST PASSED: timing_%s checks=%0d", test_name, checks);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule

module tb_regs;
  import gdk_pkg::*;
  import gdk_i2c_bfm_pkg::*;

  localparam int unsigned HalfPeriod = 6;
  localparam longint unsigned WatchdogCycles = 1_500_000;
  localparam logic [6:0] DeviceAddr = 7'h2A;
  localparam int unsigned Headroom = 37;  // H at two or more lanes in a 384-word buffer
  localparam int unsigned Depth = 384;
  localparam int unsigned UpsetTargets = 9;  // registers that force_upset can hit

  // Fast-command words
  localparam logic [7:0] FcIdle = 8'h0F;
  localparam logic [7:0] FcCounterReset = 8'h1E;
  localparam logic [7:0] FcOrbitReset = 8'h2D;
  localparam logic [7:0] FcLinkReset = 8'h3C;
  localparam logic [7:0] FcBufferReset = 8'h4B;
  localparam logic [7:0] FcSnapshot = 8'h5A;

  // RegStatus bits
  localparam int unsigned StConfigError = 0;
  localparam int unsigned StOverflow = 1;
  localparam int unsigned StPhaseLocked = 2;
  localparam int unsigned StLockLost = 3;
  localparam int unsigned StFcError = 4;
  localparam int unsigned StEccError = 5;

  // CLOCK AND PINS
  logic clk = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  logic                              rst_n;
  logic [            6:0]            i2c_addr;
  logic [            7:0]            fc_word;
  logic                              fc_strobe;
  logic [   MaxLanes-1:0][WordW-1:0] lane_word;
  logic [   MaxLanes-1:0]            lane_valid;
  logic [MaxOutLanes-1:0][WordW-1:0] out_word;
  logic                              out_strobe;

  gdk_i2c_if i2c_if (.clk(clk));

  // DEVICE UNDER TEST
  gdk_conc #(
      .CFG(GDK_CFG_BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .i2c_addr(i2c_addr),
      .i2c_scl(i2c_if.scl),
      .i2c_sda(i2c_if.sda),
      .i2c_sda_low(i2c_if.target_sda_low),
      .fc_word(fc_word),
      .fc_strobe(fc_strobe),
      .lane_word(lane_word),
      .lane_valid(lane_valid),
      .out_word(out_word),
      .out_strobe(out_strobe)
  );

  // WATCHDOG
  longint unsigned watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // CHECKS
  string test_name;
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(string what, logic [63:0] seen, logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: seen 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endfunction

  function automatic void check_true(string what, bit condition);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // CROSSING MODEL
  // Crossing j occupies pin cycles s + 2j and s + 2j + 1, where s is the phase-fixing strobe.
  // The lane senders number their crossings the same way, so sender crossing k is local crossing k.
  longint unsigned cycle = 0;
  bit strobes_on;
  bit phase_fixed;
  longint unsigned phase_cycle;  // s
  int crossing;  // current pin crossing, -1 before the phase is fixed
  bit in_phase;  // this cycle is the first of a crossing
  logic [4:0] xid_history[$];
  logic [BunchW-1:0] bunch_history[$];
  logic [OrbitW-1:0] orbit_history[$];
  logic [3:0] pending_code;  // command word of the current crossing

  // Fast-command requests
  logic [7:0] fc_queue[$];
  int unsigned fc_sent;  // words taken from the queue
  int fc_sent_crossing;  // crossing of the last word taken
  int unsigned fc_skip;  // in-phase strobes still to leave out
  bit fc_extra;  // one off-phase strobe in the next second cycle
  logic [7:0] fc_extra_word;

  // Lane senders
  bit lanes_on;
  bit lane_muted[MaxLanes];
  int lanes_muted_from;  // every sender stops from this crossing, -1 for never
  bit fixed_codes;  // every cell sends fixed_code
  logic [CodeW-1:0] fixed_code;
  int unsigned lane_latency[MaxLanes];
  bit lane_phase[MaxLanes];
  logic [31:0] code_salt;

  function automatic bit valid_command(logic [7:0] word);
    return word[7:4] == ~word[3:0] && word[7:4] <= 4'(FC_SNAPSHOT);
  endfunction

  // Counters of crossing j from those of crossing j - 1 and the command received in it
  task automatic advance_counters();
    logic [4:0] xid;
    logic [BunchW-1:0] bunch;
    logic [OrbitW-1:0] orbit;
    xid   = xid_history[$];
    bunch = bunch_history[$];
    orbit = orbit_history[$];
    if (pending_code == 4'(FC_COUNTER_RESET)) begin
      xid   = '0;
      bunch = '0;
    end else begin
      xid = xid + 1'b1;
      if (int'(bunch) == BunchesPerOrbit - 1) begin
        bunch = '0;
        if (pending_code != 4'(FC_ORBIT_RESET)) orbit = orbit + 1'b1;
      end else begin
        bunch = bunch + 1'b1;
      end
      if (pending_code == 4'(FC_ORBIT_RESET)) orbit = '0;
    end
    xid_history.push_back(xid);
    bunch_history.push_back(bunch);
    orbit_history.push_back(orbit);
  endtask

  // Codes are a hash of sender crossing and lane, so any word driven earlier can be rebuilt
  function automatic logic [27:0] sender_codes(int sender, int lane);
    logic [31:0] mixed;
    if (fixed_codes) return {4{fixed_code}};
    mixed = (32'(sender) * 32'h9E37_79B1) ^ (32'(lane) * 32'h85EB_CA77) ^ code_salt;
    mixed = mixed ^ (mixed >> 15);
    mixed = mixed * 32'h2C1B_3C6D;
    mixed = mixed ^ (mixed >> 12);
    return mixed[27:0];
  endfunction

  function automatic logic [WordW-1:0] driven_word(int at, int lane);
    int sender;
    sender = at - int'(lane_latency[lane]);
    if (sender < 0) return '0;
    return {xid_history[sender][3:0], sender_codes(sender, lane)};
  endfunction

  // PIN DRIVER
  event driver_step;  // the pins of the new cycle are set and the model is up to date

  task automatic drive_pins();
    forever begin
      @(posedge clk);
      cycle++;
      in_phase = 1'b0;

      // Phase and crossing
      if (!phase_fixed && strobes_on && rst_n) begin
        phase_fixed = 1'b1;
        phase_cycle = cycle;
        crossing = 0;
        pending_code = 4'(FC_IDLE);
        xid_history = {5'd0};
        bunch_history = {12'd0};
        orbit_history = {32'd0};
        in_phase = 1'b1;
      end else if (phase_fixed && ((cycle - phase_cycle) % 2 == 0)) begin
        crossing++;
        in_phase = 1'b1;
        advance_counters();
        pending_code = 4'(FC_IDLE);
      end

      // Fast commands
      fc_strobe <= 1'b0;
      if (phase_fixed && in_phase) begin
        if (fc_skip > 0) begin
          fc_skip--;
        end else begin
          logic [7:0] word;
          word = FcIdle;
          if (fc_queue.size() > 0) begin
            word = fc_queue.pop_front();
            fc_sent++;
            fc_sent_crossing = crossing;
          end
          fc_strobe <= 1'b1;
          fc_word   <= word;
          if (valid_command(word)) pending_code = word[7:4];
        end
      end else if (phase_fixed && fc_extra) begin
        fc_extra = 1'b0;
        fc_strobe <= 1'b1;
        fc_word   <= fc_extra_word;
      end

      // Lane words
      lane_valid <= '0;
      if (phase_fixed && lanes_on) begin
        for (int lane = 0; lane < MaxLanes; lane++) begin
          if (lane_muted[lane] || (lanes_muted_from >= 0 && crossing >= lanes_muted_from)) begin
            continue;
          end
          if (lane_phase[lane] == !in_phase && crossing >= int'(lane_latency[lane])) begin
            lane_word[lane]  <= driven_word(crossing, lane);
            lane_valid[lane] <= 1'b1;
          end
        end
      end
      ->driver_step;
    end
  endtask

  // Sets the senders, starts the strobes and lets the lanes lock
  task automatic start_traffic(bit with_lanes);
    for (int lane = 0; lane < MaxLanes; lane++) begin
      lane_latency[lane] = $urandom_range(3, 0);
      lane_phase[lane]   = 1'($urandom_range(1, 0));
    end
    lanes_on   = with_lanes;
    strobes_on = 1'b1;
    wait (phase_fixed);
  endtask

  task automatic wait_crossings(int count);
    int target;
    target = crossing + count;
    while (crossing < target) @(driver_step);
  endtask

  // Sends one word at the next in-phase strobe and returns the crossing it went out in
  task automatic send_command(logic [7:0] word, output int sent_crossing);
    int unsigned target;
    target = fc_sent + fc_queue.size() + 1;
    fc_queue.push_back(word);
    wait (fc_sent >= target);
    sent_crossing = fc_sent_crossing;
  endtask

  task automatic hold_reset();
    @(driver_step);
    rst_n <= 1'b0;
    strobes_on = 1'b0;
    lanes_on = 1'b0;
    phase_fixed = 1'b0;
    crossing = -1;
    fc_queue = {};
    fc_skip = 0;
    fc_extra = 1'b0;
    lanes_muted_from = -1;
    foreach (lane_muted[lane]) lane_muted[lane] = 1'b0;
    repeat (3) @(driver_step);
  endtask

  task automatic chip_reset();
    hold_reset();
    rst_n <= 1'b1;
    repeat (3) @(driver_step);
  endtask

  // OUTPUT MONITOR
  int unsigned row_count;  // rows since chip reset
  longint unsigned last_row_cycle;
  int unsigned lanes_in_force;
  int unsigned words_left;  // of the packet being framed
  gdk_status_word_t last_status;
  int unsigned applied_rows[$];
  int unsigned status_rows;
  bit ecc_events;  // the test has forced an ECC event since the chip reset
  typedef struct {
    int unsigned row;
    logic [4:0] xid;
    bit truncated;
    bit error;
    int unsigned count;
  } packet_t;
  packet_t packets[$];

  function automatic int unsigned words_of(int unsigned count);
    return (22 + 13 * count + 31) / 32;
  endfunction

  // Returns whether the word starts a packet
  task automatic frame_word(logic [WordW-1:0] word, output bit start);
    packet_t packet;
    start = 1'b0;
    if (words_left > 0) begin
      words_left--;
      return;
    end
    if (word == IdleWord) return;
    start = 1'b1;
    packet.row = row_count;
    packet.xid = word[31:27];
    packet.truncated = word[26];
    packet.error = word[25];
    packet.count = int'(word[15:10]);
    check_true($sformatf(
               "row %0d: packet header 0x%08h with spare bit or count over 48", row_count, word),
               word[24] == 1'b0 && packet.count <= MaxCells);
    if (packet.truncated) begin
      check("truncated packet low bits", 64'(word[9:0]), 64'd0);
      words_left = 0;
    end else begin
      words_left = words_of(packet.count) - 1;
    end
    packets.push_back(packet);
  endtask

  task automatic monitor_output();
    bit idle_above;
    bit start;
    int unsigned start_lane;
    forever begin
      @(driver_step);
      if (!rst_n) begin
        // The first edge only loads the reset, so a random start state may still show there
        if (cycle > 1) check_true("no output row in reset", !out_strobe);
        row_count = 0;
        status_rows = 0;
        words_left = 0;
        lanes_in_force = 0;
        last_row_cycle = 0;
        packets = {};
        applied_rows = {};
        ecc_events = 1'b0;
      end else if (out_strobe) begin
        if (row_count > 0) begin
          check("cycles between output rows", cycle - last_row_cycle, 2);
        end
        last_row_cycle = cycle;
        if (row_count % StatusPeriod == 0) begin
          last_status = gdk_status_word_t'(out_word[0]);
          check("status sync", 64'(last_status.sync), 64'(StatusSync));
          check("status count", 64'(last_status.count), 64'(StatusCount));
          check("status index", 64'(last_status.index), 64'(status_rows % 32));
          if (!ecc_events) check("status uncorrectable", 64'(last_status.uncorrectable), 64'd0);
          lanes_in_force = int'(last_status.lanes);
          if (last_status.applied) applied_rows.push_back(row_count);
          status_rows++;
        end
        idle_above = 1'b1;
        start_lane = 0;
        for (int slot = 0; slot < MaxOutLanes; slot++) begin
          if (slot >= lanes_in_force) begin
            idle_above &= out_word[slot] == IdleWord;
          end else if (!(slot == 0 && row_count % StatusPeriod == 0)) begin
            frame_word(out_word[slot], start);
            if (start && start_lane == 0) start_lane = slot;
          end
        end
        if (row_count % StatusPeriod == 0) begin
          check($sformatf("row %0d: status start lane", row_count), 64'(last_status.start_lane),
                64'(start_lane));
        end
        check_true($sformatf("row %0d: idle words above %0d lanes", row_count, lanes_in_force),
                   idle_above);
        row_count++;
      end
    end
  endtask

  // I2C
  gdk_i2c_bfm bfm;
  int unsigned ack_count;
  int ack_crossing[$];  // crossing of every acknowledge seen at the pin

  task automatic watch_acks();
    logic previous;
    previous = 1'b0;
    forever begin
      @(driver_step);
      if (i2c_if.target_sda_low && !previous) begin
        ack_crossing.push_back(crossing);
        ack_count++;
      end
      previous = i2c_if.target_sda_low;
    end
  endtask

  task automatic reg_write(logic [15:0] addr, logic [7:0] data[$]);
    bfm.write(DeviceAddr, addr, data);
  endtask

  task automatic reg_read(logic [15:0] addr, int unsigned count, output logic [7:0] data[$]);
    bfm.read(DeviceAddr, addr, count, data);
    check("bytes read", 64'(data.size()), 64'(count));
  endtask

  // Little-endian values of up to eight bytes
  task automatic write_value(logic [15:0] addr, int unsigned bytes, logic [63:0] value);
    logic [7:0] data[$];
    for (int unsigned index = 0; index < bytes; index++) data.push_back(value[8*index+:8]);
    reg_write(addr, data);
  endtask

  task automatic read_value(logic [15:0] addr, int unsigned bytes, output logic [63:0] value);
    logic [7:0] data[$];
    reg_read(addr, bytes, data);
    value = '0;
    for (int unsigned index = 0; index < bytes && index < data.size(); index++) begin
      value[8*index+:8] = data[index];
    end
  endtask

  task automatic expect_value(string what, logic [15:0] addr, int unsigned bytes,
                              logic [63:0] expected);
    logic [63:0] value;
    read_value(addr, bytes, value);
    check($sformatf("%s (0x%04h)", what, addr), value, expected);
  endtask

  // Reads a live counter and returns the crossing in which its first byte was requested
  task automatic read_live(logic [15:0] addr, int unsigned bytes, output logic [63:0] value,
                           output int read_crossing);
    int unsigned first_ack;
    first_ack = ack_count;
    read_value(addr, bytes, value);
    // Acknowledges of device address, address high, address low, then the read address
    read_crossing = ack_crossing[first_ack+3];
  endtask

  // The latch instant is known from the pins only to within the synchronizer delay, so a
  // live value may come from one crossing before or after the acknowledge.
  function automatic bit bunch_near(logic [BunchW-1:0] value, int at);
    for (int index = at - 2; index <= at + 1; index++) begin
      if (index >= 0 && index < bunch_history.size() && bunch_history[index] == value) return 1;
    end
    return 0;
  endfunction

  function automatic bit xid_near(logic [4:0] value, int at);
    for (int index = at - 2; index <= at + 1; index++) begin
      if (index >= 0 && index < xid_history.size() && xid_history[index] == value) return 1;
    end
    return 0;
  endfunction

  function automatic bit orbit_near(logic [OrbitW-1:0] value, int at);
    for (int index = at - 2; index <= at + 1; index++) begin
      if (index >= 0 && index < orbit_history.size() && orbit_history[index] == value) return 1;
    end
    return 0;
  endfunction

  // LIMITS
  function automatic int unsigned limit_words(int unsigned lanes);
    int unsigned rows_limit;
    if (lanes == 0) return 0;
    rows_limit = 33 * lanes - 5;
    return (rows_limit < Depth) ? rows_limit : Depth;
  endfunction

  // Fewest rows, the first a status row, that carry T words, plus the four rows a decision
  // sees the drain late
  function automatic int unsigned headroom_rows(int unsigned lanes);
    int unsigned limit;
    int unsigned carried;
    limit = limit_words(lanes);
    if (lanes == 0) return 0;
    carried = 0;
    for (int unsigned rows = 1; rows < 1000; rows++) begin
      carried += (rows % StatusPeriod == 1) ? lanes - 1 : lanes;
      if (carried >= limit) return rows + 4;
    end
    return 0;
  endfunction

  typedef struct {
    logic [2:0]  enable;
    int unsigned lanes;
    int unsigned reservation[MaxModules];
    int unsigned cap[MaxModules];
    int unsigned bc_count;
    int unsigned rpt_period;
    logic [7:0]  mode;
    logic [2:0]  ae_select;
    int unsigned ae_width;
  } setting_t;

  // RegConfigError bits {ae_width_range, k_range, n_range, lane_range, mode_not_built,
  // reservation_over, cap_under}
  function automatic logic [6:0] expected_error(setting_t setting);
    logic [6:0] error;
    int unsigned lanes;  // as the allocator takes it
    int unsigned room;
    int unsigned reserved;
    error = '0;

    // Bits 0 and 1 judge a count out of range with the limits of the count the allocator uses
    lanes = setting.lanes;
    if (lanes == 0) lanes = 1;
    if (lanes > MaxOutLanes) lanes = MaxOutLanes;
    room = headroom_rows(lanes);
    reserved = 0;
    error[3] = (setting.lanes == 0) || (setting.lanes > MaxOutLanes);
    for (int m = 0; m < MaxModules; m++) begin
      if (setting.enable[m]) begin
        reserved += setting.reservation[m] + room;
        if (setting.cap[m] < room) error[0] = 1'b1;
      end
    end
    error[1] = reserved > limit_words(lanes);
    error[4] = (setting.bc_count < 1) || (setting.bc_count > 16);
    error[5] = (setting.rpt_period == 0);
    error[2] = mode_not_built(setting.mode) ||
        (!GDK_CFG_BUILD.autoencoder && setting.ae_select != 0);
    error[6] = (setting.ae_width == 0) || (setting.ae_width > 8);
    return error;
  endfunction

  function automatic bit mode_not_built(logic [7:0] mode);
    for (int m = 0; m < MaxModules; m++) begin
      case (mode[2*m+:2])
        2'd1: if (!GDK_CFG_BUILD.best_choice) return 1;
        2'd2: if (!GDK_CFG_BUILD.super_cell) return 1;
        2'd3: if (!GDK_CFG_BUILD.repeater) return 1;
        default: ;
      endcase
    end
    return 0;
  endfunction

  `include "tb_regs_tests.svh"

  // RUN
  initial begin
    bfm = new(i2c_if);
    bfm.set_rate(I2C_FAST_PLUS);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    i2c_addr = DeviceAddr;
    fc_word = FcIdle;
    fc_strobe = 1'b0;
    lane_word = '0;
    lane_valid = '0;
    crossing = -1;
    lanes_muted_from = -1;
    fixed_codes = 1'b0;
    fixed_code = '0;
    code_salt = $urandom;
    fork
      drive_pins();
      monitor_output();
      watch_acks();
    join_none
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "reset_values": test_reset_values();
      "write_read": test_write_read();
      "config_error": test_config_error();
      "first_cycle_after_reset": test_first_cycle_after_reset();
      "counters_and_snapshot": test_counters_and_snapshot();
      "forced_upset": test_forced_upset();
      "lane_lock_status": test_lane_lock_status();
      "ecc_inject": test_ecc_inject();
      "ecc_status": test_ecc_status();
      "autoencoder": test_autoencoder();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    check("I2C errors", 64'(bfm.errors), 64'd0);
    if (errors > 0) $fatal(1, "TEST FAILED: %s errors=%0d checks=%0d", test_name, errors, checks);
    if (checks == 0) $fatal(1, "TEST FAILED: %s made no checks", test_name);
    $display("TEST PASSED: %s checks=%0d", test_name, checks);
    $finish;
  end

endmodule

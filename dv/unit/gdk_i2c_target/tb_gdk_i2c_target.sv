module tb_gdk_i2c_target;
  import gdk_pkg::*;
  import gdk_i2c_bfm_pkg::*;

  localparam logic [6:0] DeviceAddress = 7'h2A;
  localparam int unsigned WatchdogCycles = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  gdk_i2c_if bus (.clk(clk));
  gdk_reg_req_t       reg_req;
  gdk_reg_rsp_t       reg_rsp;
  logic               sda_low;
  logic               scl_pin;
  logic               sda_pin;
  logic         [2:0] scl_late;
  logic               sda_late;
  logic               scl_skew;
  logic               sda_skew;

  // Skew between the pins as the synchronizers could see it. SCL three cycles late makes SDA
  // lead it by two, the margin of the START and STOP detection. SDA one cycle late shortens
  // the data set-up time by a cycle.
  always @(posedge clk) begin
    scl_late <= {scl_late[1:0], bus.scl};
    sda_late <= bus.sda;
  end

  assign scl_pin = scl_skew ? scl_late[2] : bus.scl;
  assign sda_pin = sda_skew ? sda_late : bus.sda;

  gdk_i2c_target dut (
      .clk(clk),
      .rst_n(rst_n),
      .dev_addr(DeviceAddress),
      .scl(scl_pin),
      .sda(sda_pin),
      .sda_low(sda_low),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp)
  );

  assign bus.target_sda_low = sda_low;

  // REGISTER MODEL
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [7:0]  data;
  } access_t;

  logic [7:0] memory[logic [15:0]];
  access_t accesses[$];

  function automatic logic [7:0] background(logic [15:0] addr);
    return addr[15:8] ^ (addr[7:0] * 8'd37) ^ 8'h5C;
  endfunction

  always @(posedge clk) begin
    reg_rsp <= '0;
    if (reg_req.valid) begin
      accesses.push_back('{reg_req.write, reg_req.addr, reg_req.wdata});
      if (reg_req.write) begin
        memory[reg_req.addr] = reg_req.wdata;
      end else begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.rdata <= memory.exists(
            reg_req.addr
        ) ? memory[reg_req.addr] : background(
            reg_req.addr
        );
      end
    end
  end

  // CHECKING
  int unsigned checks;
  int unsigned errors;
  logic [7:0] expected[logic [15:0]];
  logic [15:0] pointer;

  function automatic logic [7:0] expected_byte(logic [15:0] addr);
    return expected.exists(addr) ? expected[addr] : background(addr);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic void check_writes(logic [15:0] addr, logic [7:0] data[$]);
    check(accesses.size() == data.size(), $sformatf(
          "write at %04h: %0d bus accesses, expected %0d", addr, accesses.size(), data.size()));
    foreach (data[index]) begin
      if (index < accesses.size()) begin
        check(
            accesses[index].write && accesses[index].addr == addr + 16'(index) &&
                  accesses[index].data == data[index],
            $sformatf(
            "write %0d: got %0b %04h %02h, expected write %04h %02h",
            index,
            accesses[index].write,
            accesses[index].addr,
            accesses[index].data,
            addr + 16'(index),
            data[index]
            ));
      end
      expected[addr+16'(index)] = data[index];
    end
    pointer  = addr + 16'(data.size());
    accesses = {};
  endfunction

  function automatic void check_reads(logic [15:0] addr, int unsigned count, logic [7:0] data[$]);
    check(accesses.size() == count, $sformatf(
          "read at %04h: %0d bus accesses, expected %0d", addr, accesses.size(), count));
    check(data.size() == count, $sformatf(
          "read at %04h: %0d bytes on the bus, expected %0d", addr, data.size(), count));
    for (int unsigned index = 0; index < count; index++) begin
      if (index < accesses.size()) begin
        check(!accesses[index].write && accesses[index].addr == addr + 16'(index), $sformatf(
              "read %0d: got %0b %04h, expected read %04h",
              index,
              accesses[index].write,
              accesses[index].addr,
              addr + 16'(index)
              ));
      end
      if (index < data.size()) begin
        check(data[index] == expected_byte(addr + 16'(index)), $sformatf(
              "read %04h: got %02h, expected %02h",
              addr + 16'(index),
              data[index],
              expected_byte(
                  addr + 16'(index)
              )
              ));
      end
    end
    pointer  = addr + 16'(count);
    accesses = {};
  endfunction

  function automatic void check_no_access(string what);
    check(accesses.size() == 0, $sformatf("%s: %0d bus accesses", what, accesses.size()));
    accesses = {};
  endfunction

  // STIMULUS
  gdk_i2c_bfm bfm;

  function automatic void random_bytes(int unsigned count, output logic [7:0] data[$]);
    data = {};
    repeat (count) data.push_back(8'($urandom));
  endfunction

  task automatic good_write(logic [15:0] addr, int unsigned count);
    logic [7:0] data[$];
    random_bytes(count, data);
    bfm.write(DeviceAddress, addr, data);
    check(bfm.last_acked, $sformatf("write at %04h not acknowledged", addr));
    check_writes(addr, data);
  endtask

  task automatic good_read(logic [15:0] addr, int unsigned count);
    logic [7:0] data[$];
    bfm.read(DeviceAddress, addr, count, data);
    check(bfm.last_acked, $sformatf("read at %04h not acknowledged", addr));
    check_reads(addr, count, data);
  endtask

  task automatic current_read(int unsigned count);
    logic [7:0] data[$];
    logic [15:0] addr = pointer;
    bfm.read_current(DeviceAddress, count, data);
    check(bfm.last_acked, "read at the current address not acknowledged");
    check_reads(addr, count, data);
  endtask

  task automatic reset_tests();
    logic [7:0] data[$];

    // No ACK in reset
    bfm.check_ack = 1'b0;
    random_bytes(2, data);
    bfm.write(DeviceAddress, 16'h0040, data);
    check(!bfm.last_acked, "write acknowledged in reset");
    check_no_access("write in reset");
    bfm.check_ack = 1'b1;

    // START in the first cycle after reset, and two cycles before its end
    for (int lead = 0; lead <= 2; lead += 2) begin
      random_bytes(3, data);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (5) @(posedge clk);
      fork
        begin
          repeat (lead + 1) @(posedge clk);
          rst_n <= 1'b1;
        end
        bfm.write(DeviceAddress, 16'h0123, data);
      join
      check(bfm.last_acked, $sformatf(
            "write with START %0d cycles before reset end not acknowledged", lead));
      check_writes(16'h0123, data);
    end

    // Reset in the third data byte
    random_bytes(4, data);
    bfm.check_ack = 1'b0;
    fork
      bfm.write(DeviceAddress, 16'h0200, data);
      begin
        wait (accesses.size() == 2);
        bfm.wait_cycles(4 * (bfm.low_cycles + bfm.high_cycles));
        rst_n <= 1'b0;
        bfm.wait_cycles(20);
        rst_n <= 1'b1;
      end
    join
    bfm.check_ack = 1'b1;
    check(!bfm.last_acked, "bytes after a reset acknowledged");
    data = data[0:1];
    check_writes(16'h0200, data);
    pointer = 16'h0000;
  endtask

  task automatic address_tests();
    logic [7:0] data[$];

    // Other device addresses
    bfm.check_ack = 1'b0;
    random_bytes(2, data);
    bfm.write(DeviceAddress ^ 7'h01, 16'h0010, data);
    check(!bfm.last_acked, "foreign address acknowledged on write");
    bfm.read(DeviceAddress ^ 7'h40, 16'h0010, 2, data);
    check(!bfm.last_acked, "foreign address acknowledged on read");
    check_no_access("foreign address");
    bfm.check_ack = 1'b1;
  endtask

  task automatic bus_error_tests();
    logic [15:0] addr;

    for (int use_stop = 0; use_stop < 2; use_stop++) begin
      for (int unsigned bits = 1; bits < 8; bits += 3) begin
        addr = 16'($urandom);
        bfm.bus_error(DeviceAddress, addr, 8'($urandom), bits, use_stop[0]);
        check_no_access($sformatf("bus error after %0d bits", bits));
        pointer = addr;
        if (use_stop == 0) begin
          good_write(16'($urandom), 2);
        end else begin
          current_read(2);
        end
      end
    end
  endtask

  task automatic spike_tests();
    bfm.spike_cycles = 4;
    good_write(16'h0300, 5);
    good_read(16'h0300, 5);
    current_read(2);
    bfm.spike_cycles = 0;

    // Idle bus
    repeat (4) begin
      bfm.spike(1'b1, 4);
      bfm.wait_cycles(30);
      bfm.spike(1'b0, 4);
      bfm.wait_cycles(30);
    end
    check_no_access("spikes on the idle bus");
    current_read(1);
  endtask

  task automatic skew_tests();
    int unsigned setup = bfm.setup_cycles;

    // Zero hold time
    scl_skew = 1'b1;
    bfm.hold_cycles = 1;
    good_write(16'h0400, 4);
    good_read(16'h0400, 4);
    current_read(2);
    bfm.hold_cycles = 0;
    scl_skew = 1'b0;

    // Shortest data set-up time
    sda_skew = 1'b1;
    bfm.setup_cycles = 3;
    good_write(16'h0500, 4);
    good_read(16'h0500, 4);
    current_read(2);
    bfm.setup_cycles = setup;
    sda_skew = 1'b0;
  endtask

  task automatic traffic(int unsigned transfers);
    logic [15:0] addr;
    repeat (transfers) begin
      addr = ($urandom_range(3) == 0) ? 16'($urandom) : 16'($urandom_range(16'h0fff));
      case ($urandom_range(
          2
      ))
        0: good_write(addr, $urandom_range(6, 1));
        1: good_read(addr, $urandom_range(6, 1));
        default: current_read($urandom_range(4, 1));
      endcase
    end
  endtask

  string rate_name;
  int unsigned transfers;

  initial begin
    bfm = new(bus);
    scl_skew = 1'b0;
    sda_skew = 1'b0;
    if (!$value$plusargs("RATE=%s", rate_name)) rate_name = "fast_plus";
    case (rate_name)
      "standard": bfm.set_rate(I2C_STANDARD);
      "fast": bfm.set_rate(I2C_FAST);
      "fast_plus": bfm.set_rate(I2C_FAST_PLUS);
      default: $fatal(1, "unknown RATE %s", rate_name);
    endcase
    if (!$value$plusargs("TRANSFERS=%d", transfers)) transfers = 10;

    repeat (10) @(posedge clk);
    reset_tests();
    address_tests();
    good_write(16'h00FC, 8);
    good_write(16'hFFFE, 4);
    good_read(16'h00FA, 12);
    good_read(16'hFFFF, 3);
    current_read(3);
    bus_error_tests();
    spike_tests();
    skew_tests();
    traffic(transfers);

    checks += bfm.checks;
    errors += bfm.errors;
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (checks == 0) $fatal(1, "no checks made");
    $display("TEST PASSED: i2c_%s checks=%0d", rate_name, checks);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule

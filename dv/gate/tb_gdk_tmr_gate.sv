`timescale 1ns / 1ps

module tb_gdk_tmr_gate;
  import gdk_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Targets = 6;
  localparam int unsigned DefaultTrials = 24;

  typedef enum int unsigned {
    KIND_GAIN,
    KIND_THRESHOLD,
    KIND_MASK,
    KIND_RPT_PERIOD
  } kind_e;

  typedef struct {
    kind_e       kind;
    int unsigned index;  // cell or module
    int unsigned copy;
    int unsigned width;
    int unsigned flop_bit;  // the bit upset in a flat netlist
  } target_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle_count = 0;

  always #6.25 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // DEVICE UNDER TEST
  gdk_tick_t                                      tick;
  gdk_reg_req_t                                   reg_req;
  gdk_reg_rsp_t                                   reg_rsp;
  gdk_ctrl_t                                      ctrl;
  logic               [TotalCells-1:0][GainW-1:0] gain;
  logic               [TotalCells-1:0][ ThrW-1:0] threshold;
  logic                                           buffer_apply;
  gdk_timing_status_t                             timing_status;
  gdk_align_status_t                              align_status;
  gdk_alloc_status_t                              alloc_status;
  gdk_fmt_status_t                                fmt_status;
  logic                                           config_error;
  logic                                           overflow;
  gdk_inject_t                                    inject;
  logic                                           ecc_error;
  gdk_ae_weights_t                                ae_weights;

  gdk_regfile dut (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .ctrl(ctrl),
      .gain(gain),
      .threshold(threshold),
      .buffer_apply(buffer_apply),
      .timing_status(timing_status),
      .align_status(align_status),
      .alloc_status(alloc_status),
      .fmt_status(fmt_status),
      .config_error(config_error),
      .overflow(overflow),
      .inject(inject),
      .inject_done(1'b0),
      .ecc_error(ecc_error),
      .ae_weights(ae_weights)
  );

  // UPSET TARGETS
  // Each copy is reached by the instance name that synthesis keeps for it. A routed netlist is flat,
  // so with GDK_FLAT_NETLIST the upset goes into one flop of the copy instead of its q port.
  target_t targets[Targets];

  initial begin
    targets[0] = '{kind: KIND_GAIN, index: 5, copy: 1, width: GainW, flop_bit: 3};
    targets[1] = '{kind: KIND_GAIN, index: 130, copy: 0, width: GainW, flop_bit: 11};
    targets[2] = '{kind: KIND_THRESHOLD, index: 77, copy: 2, width: ThrW, flop_bit: 9};
    targets[3] = '{kind: KIND_THRESHOLD, index: 0, copy: 0, width: ThrW, flop_bit: 21};
    targets[4] = '{kind: KIND_MASK, index: 1, copy: 1, width: MaxCells, flop_bit: 40};
    targets[5] = '{kind: KIND_RPT_PERIOD, index: 0, copy: 2, width: 8, flop_bit: 0};
`ifdef GDK_FLAT_NETLIST
    // The routed register file holds the gains and thresholds of module 0 only.
    targets[1] = '{kind: KIND_GAIN, index: 30, copy: 0, width: GainW, flop_bit: 11};
    targets[2] = '{kind: KIND_THRESHOLD, index: 47, copy: 2, width: ThrW, flop_bit: 9};
`endif
  end

  logic [MaxCells-1:0] flip_value;
  logic flip_bit;

`ifdef GDK_FLAT_NETLIST
  // A bit that resets to one is stored inverted, so a flop is compared with the same flop of another
  // copy and never with the register value.
  function automatic logic copy_flop(input int unsigned target);
    case (target)
      0: return dut.\g_cell[5].u_gain.g_copy[1].u_copy/stored[3]$_DFF_PN0_ .Q;
      1: return dut.\g_cell[30].u_gain.g_copy[0].u_copy/stored[11]$_DFF_PN1_ .Q;
      2: return dut.\g_cell[47].u_threshold.g_copy[2].u_copy/stored[9]$_DFF_PN1_ .Q;
      3: return dut.\g_cell[0].u_threshold.g_copy[0].u_copy/stored[21]$_DFF_PN1_ .Q;
      4: return dut.\g_module[1].u_mask.g_copy[1].u_copy/stored[40]$_DFF_PN0_ .Q;
      default: return dut.\u_rpt_period.g_copy[2].u_copy/stored[0]$_DFF_PN1_ .Q;
    endcase
  endfunction

  function automatic logic partner_flop(input int unsigned target);
    case (target)
      0: return dut.\g_cell[5].u_gain.g_copy[0].u_copy/stored[3]$_DFF_PN0_ .Q;
      1: return dut.\g_cell[30].u_gain.g_copy[2].u_copy/stored[11]$_DFF_PN1_ .Q;
      2: return dut.\g_cell[47].u_threshold.g_copy[0].u_copy/stored[9]$_DFF_PN1_ .Q;
      3: return dut.\g_cell[0].u_threshold.g_copy[1].u_copy/stored[21]$_DFF_PN1_ .Q;
      4: return dut.\g_module[1].u_mask.g_copy[0].u_copy/stored[40]$_DFF_PN0_ .Q;
      default: return dut.\u_rpt_period.g_copy[0].u_copy/stored[0]$_DFF_PN1_ .Q;
    endcase
  endfunction

  task automatic force_copy(input int unsigned target);
    flip_bit = ~copy_flop(target);
    case (target)
      0: force dut.\g_cell[5].u_gain.g_copy[1].u_copy/stored[3]$_DFF_PN0_ .Q = flip_bit;
      1: force dut.\g_cell[30].u_gain.g_copy[0].u_copy/stored[11]$_DFF_PN1_ .Q = flip_bit;
      2: force dut.\g_cell[47].u_threshold.g_copy[2].u_copy/stored[9]$_DFF_PN1_ .Q = flip_bit;
      3: force dut.\g_cell[0].u_threshold.g_copy[0].u_copy/stored[21]$_DFF_PN1_ .Q = flip_bit;
      4: force dut.\g_module[1].u_mask.g_copy[1].u_copy/stored[40]$_DFF_PN0_ .Q = flip_bit;
      default: force dut.\u_rpt_period.g_copy[2].u_copy/stored[0]$_DFF_PN1_ .Q = flip_bit;
    endcase
  endtask

  task automatic release_copy(input int unsigned target);
    case (target)
      0: release dut.\g_cell[5].u_gain.g_copy[1].u_copy/stored[3]$_DFF_PN0_ .Q;
      1: release dut.\g_cell[30].u_gain.g_copy[0].u_copy/stored[11]$_DFF_PN1_ .Q;
      2: release dut.\g_cell[47].u_threshold.g_copy[2].u_copy/stored[9]$_DFF_PN1_ .Q;
      3: release dut.\g_cell[0].u_threshold.g_copy[0].u_copy/stored[21]$_DFF_PN1_ .Q;
      4: release dut.\g_module[1].u_mask.g_copy[1].u_copy/stored[40]$_DFF_PN0_ .Q;
      default: release dut.\u_rpt_period.g_copy[2].u_copy/stored[0]$_DFF_PN1_ .Q;
    endcase
  endtask

  function automatic int unsigned upset_bit(input target_t target);
    return target.flop_bit;
  endfunction

  function automatic bit copy_holds(input int unsigned target, input logic [MaxCells-1:0] expected);
    return copy_flop(target) === partner_flop(target);
  endfunction

  function automatic bit force_reached(input int unsigned target);
    return copy_flop(target) === flip_bit && partner_flop(target) === ~flip_bit;
  endfunction
`else

  function automatic logic [MaxCells-1:0] copy_value(input int unsigned target);
    case (target)
      0: return MaxCells'(dut.\g_cell[5].u_gain.g_copy[1].u_copy .q);
      1: return MaxCells'(dut.\g_cell[130].u_gain.g_copy[0].u_copy .q);
      2: return MaxCells'(dut.\g_cell[77].u_threshold.g_copy[2].u_copy .q);
      3: return MaxCells'(dut.\g_cell[0].u_threshold.g_copy[0].u_copy .q);
      4: return MaxCells'(dut.\g_module[1].u_mask.g_copy[1].u_copy .q);
      default: return MaxCells'(dut.\u_rpt_period.g_copy[2].u_copy .q);
    endcase
  endfunction

  task automatic force_copy(input int unsigned target);
    case (target)
      0: force dut.\g_cell[5].u_gain.g_copy[1].u_copy .q = flip_value[GainW-1:0];
      1: force dut.\g_cell[130].u_gain.g_copy[0].u_copy .q = flip_value[GainW-1:0];
      2: force dut.\g_cell[77].u_threshold.g_copy[2].u_copy .q = flip_value[ThrW-1:0];
      3: force dut.\g_cell[0].u_threshold.g_copy[0].u_copy .q = flip_value[ThrW-1:0];
      4: force dut.\g_module[1].u_mask.g_copy[1].u_copy .q = flip_value;
      default: force dut.\u_rpt_period.g_copy[2].u_copy .q = flip_value[7:0];
    endcase
  endtask

  task automatic release_copy(input int unsigned target);
    case (target)
      0: release dut.\g_cell[5].u_gain.g_copy[1].u_copy .q;
      1: release dut.\g_cell[130].u_gain.g_copy[0].u_copy .q;
      2: release dut.\g_cell[77].u_threshold.g_copy[2].u_copy .q;
      3: release dut.\g_cell[0].u_threshold.g_copy[0].u_copy .q;
      4: release dut.\g_module[1].u_mask.g_copy[1].u_copy .q;
      default: release dut.\u_rpt_period.g_copy[2].u_copy .q;
    endcase
  endtask

  function automatic int unsigned upset_bit(input target_t target);
    return $urandom_range(target.width - 1);
  endfunction

  function automatic bit copy_holds(input int unsigned target, input logic [MaxCells-1:0] expected);
    return copy_value(target) === expected;
  endfunction

  function automatic bit force_reached(input int unsigned target);
    return copy_value(target) === flip_value;
  endfunction
`endif

  // REGISTER ACCESS
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  task automatic write_byte(input logic [RegAddrW-1:0] address, input logic [RegDataW-1:0] data);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: address, wdata: data};
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic read_byte(input logic [RegAddrW-1:0] address, output logic [RegDataW-1:0] data);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b0, addr: address, wdata: '0};
    @(negedge clk);
    reg_req = '0;
    checks++;
    if (reg_rsp.valid !== 1'b1) begin
      fail($sformatf("read of 0x%04h: no response", address));
    end
    data = reg_rsp.rdata;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic write_bytes(input logic [RegAddrW-1:0] base, input logic [MaxCells-1:0] value,
                             input int unsigned bytes);
    for (int unsigned offset = 0; offset < bytes; offset++) begin
      write_byte(base + RegAddrW'(offset), value[8*offset+:8]);
    end
  endtask

  function automatic logic [RegAddrW-1:0] last_address(input target_t target);
    case (target.kind)
      KIND_GAIN: return RegGain + RegAddrW'(2 * target.index + 1);
      KIND_THRESHOLD: return RegThreshold + RegAddrW'(4 * target.index + 3);
      KIND_MASK: return RegMask + RegAddrW'(8 * target.index + 5);
      default: return RegRptPeriod;
    endcase
  endfunction

  task automatic write_register(input target_t target, input logic [MaxCells-1:0] value);
    case (target.kind)
      KIND_GAIN: write_bytes(RegGain + RegAddrW'(2 * target.index), value, 2);
      KIND_THRESHOLD: write_bytes(RegThreshold + RegAddrW'(4 * target.index), value, 4);
      KIND_MASK: write_bytes(RegMask + RegAddrW'(8 * target.index), value, 6);
      default: write_byte(RegRptPeriod, value[7:0]);
    endcase
  endtask

  function automatic logic [MaxCells-1:0] voted_value(input target_t target);
    case (target.kind)
      KIND_GAIN: return MaxCells'(gain[target.index]);
      KIND_THRESHOLD: return MaxCells'(threshold[target.index]);
      KIND_MASK: return ctrl.mask[target.index];
      default: return MaxCells'(ctrl.rpt_period);
    endcase
  endfunction

  function automatic logic [MaxCells-1:0] reset_value(input target_t target);
    case (target.kind)
      KIND_GAIN: return MaxCells'(12'h800);
      KIND_THRESHOLD: return MaxCells'(22'h3FFFFF);
      KIND_MASK: return '0;
      default: return MaxCells'(8'd1);
    endcase
  endfunction

  function automatic logic [MaxCells-1:0] random_value(input int unsigned width);
    logic [MaxCells-1:0] value;
    value = MaxCells'({$urandom(), $urandom()});
    return value & ((MaxCells'(1) << width) - 1);
  endfunction

  task automatic expect_value(input string what, input target_t target,
                              input logic [MaxCells-1:0] expected);
    logic [MaxCells-1:0] seen;
    seen = voted_value(target);
    checks++;
    if (seen !== expected) begin
      fail($sformatf(
           "%s: %s %0d reads 0x%0h, expected 0x%0h",
           what,
           target.kind.name(),
           target.index,
           seen,
           expected
           ));
    end
  endtask

  task automatic expect_copy(input string what, input int unsigned number,
                             input logic [MaxCells-1:0] expected);
    checks++;
    if (!copy_holds(number, expected)) begin
      fail($sformatf("%s: copy %0d of target %0d does not hold 0x%0h", what, targets[number].copy, number,
                     expected));
    end
  endtask

  // UPSET TRIAL
  // The copy output is forced from a falling edge to the next falling edge,
  // so exactly one rising edge sees the copies disagree.
  int unsigned upsets_made = 0;

  task automatic upset_trial(input int unsigned number);
    target_t                    target;
    logic        [MaxCells-1:0] value;
    int unsigned                bit_index;

    target = targets[number];
    value  = random_value(target.width);
    write_register(target, value);
    idle(3);
    expect_value("written", target, value);
    expect_copy("written", number, value);

    bit_index  = upset_bit(target);
    flip_value = value ^ (MaxCells'(1) << bit_index);
    @(negedge clk);
    force_copy(number);
    #1;
    expect_value("during upset", target, value);
    checks++;
    if (!force_reached(number)) begin
      fail($sformatf("target %0d: the force did not reach the copy", number));
    end

    @(negedge clk);
    release_copy(number);
    upsets_made++;
    #1;
    expect_value("after upset", target, value);
    expect_copy("repaired", number, value);

    idle(2);
    expect_value("settled", target, value);
    expect_copy("settled", number, value);
  endtask

  // For a register that loads straight from the bus, the write lands in the
  // same rising edge as the upset and must win in every copy.
  task automatic write_wins_trial(input int unsigned number);
    target_t                    target;
    logic        [MaxCells-1:0] value;
    logic        [MaxCells-1:0] written;
    int unsigned                bit_index;

    target = targets[number];
    value  = random_value(target.width);
    write_register(target, value);
    idle(3);
    expect_value("written", target, value);

    written = random_value(target.width);
    bit_index = upset_bit(target);
    flip_value = value ^ (MaxCells'(1) << bit_index);
    if (target.kind == KIND_MASK) begin
      write_bytes(RegMask + RegAddrW'(8 * target.index), written, 5);
    end

    @(negedge clk);
    force_copy(number);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: last_address(target), wdata: '0};
    reg_req.wdata = (target.kind == KIND_MASK) ? written[47:40] : written[7:0];
    #1;
    expect_value("write under upset", target, value);

    @(negedge clk);
    reg_req = '0;
    release_copy(number);
    upsets_made++;
    #1;
    expect_value("write won", target, written);
    expect_copy("write won", number, written);

    idle(2);
    expect_value("settled after write", target, written);
    expect_copy("settled after write", number, written);
  endtask

  task automatic check_upset_count();
    logic [RegDataW-1:0] low;
    logic [RegDataW-1:0] high;
    idle(4);
    read_byte(RegUpsets, low);
    read_byte(RegUpsets + 1, high);
    checks++;
    if ({high, low} !== 16'(upsets_made)) begin
      fail($sformatf("upset counter reads %0d, %0d upsets were made", {high, low}, upsets_made));
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned trials;

    if (!$value$plusargs("TRIALS=%d", trials)) begin
      trials = DefaultTrials;
    end
    rst_n = 1'b0;
    tick = '0;
    reg_req = '0;
    buffer_apply = 1'b0;
    timing_status = '0;
    align_status = '0;
    alloc_status = '0;
    fmt_status = '0;
    flip_value = '0;
    idle(3);
    rst_n = 1'b1;
    idle(2);

    for (int unsigned number = 0; number < Targets; number++) begin
      expect_value("reset", targets[number], reset_value(targets[number]));
      expect_copy("reset", number, reset_value(targets[number]));
    end

    for (int unsigned trial = 0; trial < trials; trial++) begin
      int unsigned number;
      logic        direct_load;
      number = trial % Targets;
      direct_load = targets[number].kind inside {KIND_MASK, KIND_RPT_PERIOD};
      if (direct_load && (trial / Targets) % 2 == 1) begin
        write_wins_trial(number);
      end else begin
        upset_trial(number);
      end
    end
    check_upset_count();

    if (checks == 0) begin
      $fatal(1, "no check was made");
    end
    if (errors != 0) begin
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
    $display("TEST PASSED: tb_gdk_tmr_gate checks=%0d", checks);
    $finish;
  end

endmodule

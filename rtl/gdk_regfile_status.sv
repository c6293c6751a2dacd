// Status bits, event counters and the snapshot of the register file.
module gdk_regfile_status
  import gdk_pkg::*;
#(
    parameter type req_t = gdk_reg_req_t,
    parameter int unsigned UpsetW = 11
) (
    input logic clk,
    input logic rst_n,
    input logic phase_locked,
    input logic [XidW-1:0] xid,
    input logic [BunchW-1:0] bunch,
    input logic [OrbitW-1:0] orbit,
    input req_t reg_req,
    input gdk_cfg_error_t config_error_bits,
    input logic [UpsetW-1:0] upset_increment,  // registers in disagreement
    input gdk_timing_status_t timing_status,
    input gdk_align_status_t align_status,
    input gdk_alloc_status_t alloc_status,
    input logic [MaxModules-1:0][OccW-1:0] fmt_discarded,
    input logic [LaneCountW-1:0] fmt_corrected,
    input logic [LaneCountW-1:0] fmt_uncorrectable,
    output logic [RegDataW-1:0] rdata,  // zero outside this page
    output logic overflow,
    output logic ecc_error
);

  localparam int unsigned CounterW = 16;
  localparam int unsigned LongCounterW = 32;
  localparam int unsigned ValueW = 40;
  localparam int unsigned PaddedW = 64;

  typedef struct packed {
    logic [LongCounterW-1:0] packets;
    logic [LongCounterW-1:0] truncations;
    logic [CounterW-1:0]     drops;
    logic [CounterW-1:0]     discards;
    logic [CounterW-1:0]     lock_loss;
    logic [CounterW-1:0]     relock;
  } module_counters_t;

  typedef enum logic [2:0] {
    STATUS_CONFIG_ERROR = 3'd0,
    STATUS_OVERFLOW     = 3'd1,
    STATUS_LOCKED       = 3'd2,
    STATUS_LOCK_LOST    = 3'd3,
    STATUS_FC_ERROR     = 3'd4,
    STATUS_ECC_ERROR    = 3'd5
  } status_bit_e;

  logic                read_request;
  logic                write_request;
  logic [RegAddrW-1:0] address;

  assign read_request = reg_req.valid && !reg_req.write;
  assign write_request = reg_req.valid && reg_req.write;
  assign address = reg_req.addr;

  // STICKY STATUS
  // A new event wins over a write-one-to-clear in the same cycle.
  logic overflow_sticky;
  logic lock_lost_sticky;
  logic fc_error_sticky;
  logic ecc_error_sticky;
  logic status_write;

  assign status_write = write_request && (address == RegStatus);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_sticky  <= 1'b0;
      lock_lost_sticky <= 1'b0;
      fc_error_sticky  <= 1'b0;
      ecc_error_sticky <= 1'b0;
    end else begin
      if (alloc_status.overflow) begin
        overflow_sticky <= 1'b1;
      end else if (status_write && reg_req.wdata[STATUS_OVERFLOW]) begin
        overflow_sticky <= 1'b0;
      end

      if (|align_status.lock_loss) begin
        lock_lost_sticky <= 1'b1;
      end else if (status_write && reg_req.wdata[STATUS_LOCK_LOST]) begin
        lock_lost_sticky <= 1'b0;
      end

      if (timing_status.fc_error || timing_status.phase_error) begin
        fc_error_sticky <= 1'b1;
      end else if (status_write && reg_req.wdata[STATUS_FC_ERROR]) begin
        fc_error_sticky <= 1'b0;
      end

      if (fmt_uncorrectable != '0) begin
        ecc_error_sticky <= 1'b1;
      end else if (status_write && reg_req.wdata[STATUS_ECC_ERROR]) begin
        ecc_error_sticky <= 1'b0;
      end
    end
  end

  assign overflow  = overflow_sticky;
  assign ecc_error = ecc_error_sticky;

  logic [RegDataW-1:0] status_byte;

  always_comb begin
    status_byte = '0;
    status_byte[STATUS_CONFIG_ERROR] = |config_error_bits;
    status_byte[STATUS_OVERFLOW] = overflow_sticky;
    status_byte[STATUS_LOCKED] = phase_locked;
    status_byte[STATUS_LOCK_LOST] = lock_lost_sticky;
    status_byte[STATUS_FC_ERROR] = fc_error_sticky;
    status_byte[STATUS_ECC_ERROR] = ecc_error_sticky;
  end

  // EVENT COUNTERS
  // A long counter adds in two halves. A single 32-bit adder behind the late status inputs
  // was mapped to a carry chain that missed the clock.
  localparam int unsigned HalfCounterW = LongCounterW / 2;

  function automatic logic [LongCounterW-1:0] count_up(input logic [LongCounterW-1:0] count,
                                                       input logic step);
    logic [HalfCounterW-1:0] low;
    logic [HalfCounterW-1:0] high;
    low  = count[HalfCounterW-1:0];
    high = count[LongCounterW-1:HalfCounterW];
    return {high + HalfCounterW'(step && (&low)), low + HalfCounterW'(step)};
  endfunction

  module_counters_t [MaxModules-1:0] module_count;
  logic             [  CounterW-1:0] fc_errors;
  logic             [  CounterW-1:0] phase_errors;
  logic             [  CounterW-1:0] xid_mismatches;
  logic             [  CounterW-1:0] upsets;
  logic             [  CounterW-1:0] ecc_corrected;
  logic             [  CounterW-1:0] ecc_uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      module_count <= '0;
      fc_errors <= '0;
      phase_errors <= '0;
      xid_mismatches <= '0;
      upsets <= '0;
      ecc_corrected <= '0;
      ecc_uncorrectable <= '0;
    end else begin
      for (int m = 0; m < MaxModules; m++) begin
        module_count[m].packets <= count_up(module_count[m].packets, alloc_status.accepted[m]);
        module_count[m].truncations <= count_up(
            module_count[m].truncations, alloc_status.truncated[m]
        );
        module_count[m].drops <= module_count[m].drops + CounterW'(alloc_status.dropped[m]);
        module_count[m].discards <= module_count[m].discards
            + CounterW'(alloc_status.discarded[m]) + CounterW'(fmt_discarded[m]);
        module_count[m].lock_loss <= module_count[m].lock_loss
            + CounterW'(align_status.lock_loss[m]);
        module_count[m].relock <= module_count[m].relock + CounterW'(align_status.relock[m]);
      end
      fc_errors <= fc_errors + CounterW'(timing_status.fc_error);
      phase_errors <= phase_errors + CounterW'(timing_status.phase_error);
      xid_mismatches <= xid_mismatches + CounterW'(align_status.xid_mismatch);
      upsets <= upsets + CounterW'(upset_increment);
      ecc_corrected <= ecc_corrected + CounterW'(fmt_corrected);
      ecc_uncorrectable <= ecc_uncorrectable + CounterW'(fmt_uncorrectable);
    end
  end

  // SNAPSHOT
  logic [MaxLanes-1:0][WordW-1:0] snap_word;
  logic [  BunchW-1:0]            snap_bunch;
  logic [  OrbitW-1:0]            snap_orbit;
  logic [    XidW-1:0]            snap_xid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_word  <= '0;
      snap_bunch <= '0;
      snap_orbit <= '0;
      snap_xid   <= '0;
    end else if (align_status.snap_valid) begin
      snap_word  <= align_status.snap_word;
      snap_bunch <= bunch;
      snap_orbit <= orbit;
      snap_xid   <= xid;
    end
  end

  // READ DECODE
  logic             [       6:0] module_offset;
  logic             [       4:0] counter_offset;
  logic             [       7:0] snap_offset;
  logic                          item_hit;
  logic                          item_latched;  // byte 0 read fills the holding register
  logic             [ValueW-1:0] item_value;
  logic             [       2:0] item_byte;
  module_counters_t              counters;
  logic             [ WordW-1:0] snap_read;

  assign module_offset  = 7'(address - RegModuleCounters);
  assign counter_offset = module_offset[4:0];
  assign snap_offset    = 8'(address - RegSnapWord);

  always_comb begin
    counters = '0;
    for (int m = 0; m < MaxModules; m++) begin
      counters |= module_count[m] & {$bits(module_counters_t) {module_offset[6:5] == ModuleW'(m)}};
    end
    snap_read = '0;
    for (int lane = 0; lane < MaxLanes; lane++) begin
      snap_read |= snap_word[lane] & {WordW{snap_offset[7:2] == 6'(lane)}};
    end
  end

  always_comb begin
    item_hit = 1'b1;
    item_latched = 1'b1;
    item_value = '0;
    item_byte = '0;
    if (address == RegStatus) begin
      item_latched = 1'b0;
      item_value   = ValueW'(status_byte);
    end else if (address == RegConfigError) begin
      item_latched = 1'b0;
      item_value   = ValueW'(config_error_bits);
    end else if (register_hit(address, RegUpsets, 2)) begin
      item_value = ValueW'(upsets);
      item_byte  = 3'(address - RegUpsets);
    end else if (register_hit(address, RegLaneLock, 5)) begin
      item_value = ValueW'(align_status.lane_locked);
      item_byte  = 3'(address - RegLaneLock);
    end else if (address == RegXid) begin
      item_latched = 1'b0;
      item_value   = ValueW'(xid);
    end else if (register_hit(address, RegBunch, 2)) begin
      item_value = ValueW'(bunch);
      item_byte  = 3'(address - RegBunch);
    end else if (register_hit(address, RegOrbit, 4)) begin
      item_value = ValueW'(orbit);
      item_byte  = 3'(address - RegOrbit);
    end else if (register_hit(address, RegFcErrors, 2)) begin
      item_value = ValueW'(fc_errors);
      item_byte  = 3'(address - RegFcErrors);
    end else if (register_hit(address, RegPhaseErrors, 2)) begin
      item_value = ValueW'(phase_errors);
      item_byte  = 3'(address - RegPhaseErrors);
    end else if (register_hit(address, RegXidMismatch, 2)) begin
      item_value = ValueW'(xid_mismatches);
      item_byte  = 3'(address - RegXidMismatch);
    end else if (register_hit(address, RegEccCorrected, 2)) begin
      item_value = ValueW'(ecc_corrected);
      item_byte  = 3'(address - RegEccCorrected);
    end else if (register_hit(address, RegEccUncorrectable, 2)) begin
      item_value = ValueW'(ecc_uncorrectable);
      item_byte  = 3'(address - RegEccUncorrectable);
    end else if (register_hit(address, RegModuleCounters, MaxModules * ModCntStride)) begin
      if (counter_offset < 5'(ModCntTruncations)) begin
        item_value = ValueW'(counters.packets);
        item_byte  = 3'(counter_offset - 5'(ModCntPackets));
      end else if (counter_offset < 5'(ModCntDrops)) begin
        item_value = ValueW'(counters.truncations);
        item_byte  = 3'(counter_offset - 5'(ModCntTruncations));
      end else if (counter_offset < 5'(ModCntDiscards)) begin
        item_value = ValueW'(counters.drops);
        item_byte  = 3'(counter_offset - 5'(ModCntDrops));
      end else if (counter_offset < 5'(ModCntLockLoss)) begin
        item_value = ValueW'(counters.discards);
        item_byte  = 3'(counter_offset - 5'(ModCntDiscards));
      end else if (counter_offset < 5'(ModCntRelock)) begin
        item_value = ValueW'(counters.lock_loss);
        item_byte  = 3'(counter_offset - 5'(ModCntLockLoss));
      end else if (counter_offset < 5'(ModCntRelock + 2)) begin
        item_value = ValueW'(counters.relock);
        item_byte  = 3'(counter_offset - 5'(ModCntRelock));
      end else begin
        item_hit = 1'b0;
        item_latched = 1'b0;
      end
    end else if (register_hit(address, RegSnapWord, 4 * MaxLanes)) begin
      item_value = ValueW'(snap_read);
      item_byte  = {1'b0, snap_offset[1:0]};
    end else if (register_hit(address, RegSnapBunch, 2)) begin
      item_value = ValueW'(snap_bunch);
      item_byte  = 3'(address - RegSnapBunch);
    end else if (register_hit(address, RegSnapOrbit, 4)) begin
      item_value = ValueW'(snap_orbit);
      item_byte  = 3'(address - RegSnapOrbit);
    end else if (address == RegSnapXid) begin
      item_latched = 1'b0;
      item_value   = ValueW'(snap_xid);
    end else begin
      item_hit = 1'b0;
      item_latched = 1'b0;
    end
  end

  // HOLDING REGISTER
  // One holding register serves every latched value, so software reads the
  // bytes of one value before it starts on the next.
  logic [ValueW-1:0] hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (read_request && item_latched && (item_byte == '0)) begin
      hold <= item_value;
    end
  end

  logic [PaddedW-1:0] read_value;

  always_comb begin
    read_value = PaddedW'(item_value);
    if (item_latched && (item_byte != '0)) begin
      read_value = PaddedW'(hold);
    end
    rdata = item_hit ? read_value[RegDataW*item_byte+:RegDataW] : '0;
  end

  // ASSERTIONS
  // The reset is sampled by disable iff only, never by a flop.
  // verilator lint_off SYNCASYNCNET
  overflow_sticky_set :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_status.overflow |=> overflow);

  ecc_error_sticky_set :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_uncorrectable != '0 |=> ecc_error);

  byte_0_latches :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_request && item_latched && (item_byte == '0) |=> hold == $past(
      item_value
  ));
  // verilator lint_on SYNCASYNCNET

endmodule

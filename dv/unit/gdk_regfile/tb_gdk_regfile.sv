module tb_gdk_regfile;
  import gdk_pkg::*;

  localparam int unsigned Builds = 2;  // default, minimal
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxPending = 8;
  localparam int unsigned Depth = 384;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle_count = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // STIMULUS
  gdk_tick_t tick;
  gdk_reg_req_t reg_req;
  logic buffer_apply;
  gdk_timing_status_t timing_status;
  gdk_align_status_t align_status;
  gdk_alloc_status_t alloc_status;
  gdk_fmt_status_t fmt_status;
  logic inject_done;
  int unsigned upset_marker;  // bits forced in this cycle, for the model

  // DEVICES UNDER TEST
  gdk_reg_rsp_t rsp[Builds];
  gdk_ctrl_t ctrl[Builds];
  logic [TotalCells-1:0][GainW-1:0] gain[Builds];
  logic [TotalCells-1:0][ThrW-1:0] threshold[Builds];
  logic config_error[Builds];
  logic overflow[Builds];
  gdk_inject_t inject[Builds];
  logic ecc_error[Builds];
  gdk_ae_weights_t ae_weights[Builds];

  gdk_regfile #(
      .CFG(GDK_CFG_DEFAULT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .reg_req(reg_req),
      .reg_rsp(rsp[0]),
      .ctrl(ctrl[0]),
      .gain(gain[0]),
      .threshold(threshold[0]),
      .buffer_apply(buffer_apply),
      .timing_status(timing_status),
      .align_status(align_status),
      .alloc_status(alloc_status),
      .fmt_status(fmt_status),
      .config_error(config_error[0]),
      .overflow(overflow[0]),
      .inject(inject[0]),
      .inject_done(inject_done),
      .ecc_error(ecc_error[0]),
      .ae_weights(ae_weights[0])
  );

  gdk_regfile #(
      .CFG(GDK_CFG_MINIMAL)
  ) dut_minimal (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .reg_req(reg_req),
      .reg_rsp(rsp[1]),
      .ctrl(ctrl[1]),
      .gain(gain[1]),
      .threshold(threshold[1]),
      .buffer_apply(buffer_apply),
      .timing_status(timing_status),
      .align_status(align_status),
      .alloc_status(alloc_status),
      .fmt_status(fmt_status),
      .config_error(config_error[1]),
      .overflow(overflow[1]),
      .inject(inject[1]),
      .inject_done(inject_done),
      .ecc_error(ecc_error[1]),
      .ae_weights(ae_weights[1])
  );

  // REFERENCE MODEL STATE
  typedef struct {
    int unsigned threshold;
    int unsigned index;
    int unsigned value;
    int unsigned cycle;
  } pending_entry_t;

  typedef struct {
    int base;
    logic [15:0] value;
    int unsigned cycle;
  } ae_pending_t;

  localparam int unsigned AeSpan = 16'h0500;  // autoencoder addresses from RegAeConvWeight

  int unsigned           model_cycle;
  logic           [ 2:0] m_enable_staged;
  logic           [ 2:0] m_enable_active;
  logic           [ 3:0] m_lanes_staged;
  logic           [ 3:0] m_lanes_active;
  logic           [ 3:0] m_ref_staged;
  logic           [ 3:0] m_ref_active;
  logic           [ 3:0] m_lock_good;
  logic           [ 3:0] m_lock_bad;
  logic           [ 5:0] m_mode;
  logic           [ 4:0] m_bc_count;
  logic           [ 7:0] m_rpt_period;
  logic           [ 8:0] m_reservation_staged[         3];
  logic           [ 8:0] m_reservation_active[         3];
  logic           [ 8:0] m_cap_staged        [         3];
  logic           [ 8:0] m_cap_active        [         3];
  logic           [47:0] m_mask              [         3];
  logic           [11:0] m_gain_read         [TotalCells];
  logic           [11:0] m_gain_out          [TotalCells];
  logic           [21:0] m_threshold_read    [TotalCells];
  logic           [21:0] m_threshold_out     [TotalCells];
  pending_entry_t        m_pending           [         $];
  logic           [ 7:0] m_shadow            [         5];
  logic           [39:0] m_hold;
  logic           [ 6:0] m_config_error      [    Builds];
  logic                  m_overflow;
  logic                  m_lock_lost;
  logic                  m_fc_error;
  logic                  m_ecc_error;
  gdk_inject_t           m_inject;
  logic           [15:0] m_ecc_corrected;
  logic           [15:0] m_ecc_uncorrectable;
  logic           [31:0] m_packets           [         3];
  logic           [31:0] m_truncations       [         3];
  logic           [15:0] m_drops             [         3];
  logic           [15:0] m_discards          [         3];
  logic           [15:0] m_lock_loss         [         3];
  logic           [15:0] m_relock            [         3];
  logic           [15:0] m_fc_errors;
  logic           [15:0] m_phase_errors;
  logic           [15:0] m_xid_mismatches;
  logic           [15:0] m_upsets;
  int unsigned           m_upset_delay       [         2];
  logic           [31:0] m_snap_word         [  MaxLanes];
  logic           [11:0] m_snap_bunch;
  logic           [31:0] m_snap_orbit;
  logic           [ 4:0] m_snap_xid;
  logic                  m_rsp_valid;
  logic           [ 7:0] m_rsp_data          [    Builds];
  logic           [ 2:0] m_ae_select;
  logic           [ 3:0] m_ae_width;
  logic           [ 3:0] m_ae_shift1;
  logic           [ 4:0] m_ae_shift2;
  logic           [15:0] m_ae_value          [    AeSpan];  // at the offset of byte 0

  // REFERENCE LIMITS
  function automatic int ref_limit(int lanes);
    int rows;
    rows = 33 * lanes - 5;
    if (lanes == 0) return 0;
    return (rows < Depth) ? rows : Depth;
  endfunction

  function automatic int ref_headroom(int lanes);
    int limit;
    limit = ref_limit(lanes);
    if (lanes == 0) return 0;
    for (int rows = 1; rows < 4 * Depth; rows++) begin
      if (rows * lanes - (rows + 7) / 8 >= limit) return rows + 4;
    end
    return 0;
  endfunction

  function automatic logic ref_mode_built(int build, logic [1:0] mode);
    if (build == 0) return 1'b1;
    return mode == 2'd0;
  endfunction

  // Lane count as the allocator takes it
  function automatic int ref_lanes_taken(logic [3:0] lanes);
    if (lanes == 0) return 1;
    return (lanes > 12) ? 12 : int'(lanes);
  endfunction

  function automatic logic [6:0] ref_config_error(int build);
    logic [6:0] error;
    int lanes;
    int room;
    int reserved;
    error = '0;
    lanes = ref_lanes_taken(m_lanes_staged);
    room = ref_headroom(lanes);
    reserved = 0;
    for (int m = 0; m < 3; m++) begin
      if (m_enable_staged[m]) begin
        reserved += int'(m_reservation_staged[m]) + room;
        if (int'(m_cap_staged[m]) < room) error[0] = 1'b1;
      end
    end
    error[1] = reserved > ref_limit(lanes);
    for (int m = 0; m < 3; m++) begin
      if (!ref_mode_built(build, m_mode[2*m+:2])) error[2] = 1'b1;
    end
    if (build != 0 && m_ae_select != 0) error[2] = 1'b1;
    error[3] = (m_lanes_staged == 0) || (m_lanes_staged > 12);
    error[4] = (m_bc_count == 0) || (m_bc_count > 16);
    error[5] = (m_rpt_period == 0);
    error[6] = (m_ae_width == 0) || (m_ae_width > 8);
    return error;
  endfunction

  // AUTOENCODER WEIGHT SET
  gdk_ae_weights_t m_ae_weights;
  ae_pending_t m_ae_pending[$];

  // Offset of byte 0 of the weight or bias at an address, or -1 where unmapped
  function automatic int ae_register(logic [15:0] address);
    int offset;
    offset = int'(address) - 16'h1000;
    if (offset inside {[0 : 215], [16'h200 : 16'h3FF]}) return offset;
    if (offset inside {[16'h100 : 16'h10F], [16'h400 : 16'h41F]}) return offset & ~1;
    return -1;
  endfunction

  function automatic logic ae_is_bias(int base);
    return base inside {[16'h100 : 16'h10F], [16'h400 : 16'h41F]};
  endfunction

  function automatic void ae_place(int base, logic [15:0] value);
    int index;
    if (base < 16'h100) begin
      m_ae_weights.conv_weight[base/27][base/9%3][base/3%3][base%3] = value[5:0];
    end else if (base < 16'h200) begin
      m_ae_weights.conv_bias[(base-16'h100)/2] = value;
    end else if (base < 16'h400) begin
      index = base - 16'h200;
      m_ae_weights.dense_weight[index/32][index%32] = value[5:0];
    end else begin
      m_ae_weights.dense_bias[(base-16'h400)/2] = value;
    end
  endfunction

  function automatic logic [15:0] ae_field(gdk_ae_weights_t weights, int base);
    int index;
    if (base < 16'h100) return 16'(weights.conv_weight[base/27][base/9%3][base/3%3][base%3]);
    if (base < 16'h200) return weights.conv_bias[(base-16'h100)/2];
    index = base - 16'h200;
    if (base < 16'h400) return 16'(weights.dense_weight[index/32][index%32]);
    return weights.dense_bias[(base-16'h400)/2];
  endfunction

  // REFERENCE READ
  function automatic logic [7:0] byte_of(logic [63:0] value, int index);
    return value[8*index+:8];
  endfunction

  // Byte index within a latched register, or -1 for any other address.
  function automatic int ref_latched(logic [15:0] address, output logic [39:0] value);
    int offset;
    int m;
    value = '0;
    if (address inside {[16'h0802 : 16'h0803]}) begin
      value = 40'(m_upsets);
      return int'(address - 16'h0802);
    end
    if (address inside {[16'h0808 : 16'h080C]}) begin
      value = 40'(align_status.lane_locked);
      return int'(address - 16'h0808);
    end
    if (address inside {[16'h0812 : 16'h0813]}) begin
      value = 40'(tick.bunch);
      return int'(address - 16'h0812);
    end
    if (address inside {[16'h0814 : 16'h0817]}) begin
      value = 40'(tick.orbit);
      return int'(address - 16'h0814);
    end
    if (address inside {[16'h0818 : 16'h0819]}) begin
      value = 40'(m_fc_errors);
      return int'(address - 16'h0818);
    end
    if (address inside {[16'h081A : 16'h081B]}) begin
      value = 40'(m_phase_errors);
      return int'(address - 16'h081A);
    end
    if (address inside {[16'h081C : 16'h081D]}) begin
      value = 40'(m_xid_mismatches);
      return int'(address - 16'h081C);
    end
    if (address inside {[16'h0820 : 16'h0821]}) begin
      value = 40'(m_ecc_corrected);
      return int'(address - 16'h0820);
    end
    if (address inside {[16'h0822 : 16'h0823]}) begin
      value = 40'(m_ecc_uncorrectable);
      return int'(address - 16'h0822);
    end
    if (address inside {[16'h0840 : 16'h089F]}) begin
      m = int'(address - 16'h0840) / 32;
      offset = int'(address - 16'h0840) % 32;
      if (offset < 4) begin
        value = 40'(m_packets[m]);
        return offset;
      end
      if (offset < 8) begin
        value = 40'(m_truncations[m]);
        return offset - 4;
      end
      if (offset < 10) begin
        value = 40'(m_drops[m]);
        return offset - 8;
      end
      if (offset < 12) begin
        value = 40'(m_discards[m]);
        return offset - 10;
      end
      if (offset < 14) begin
        value = 40'(m_lock_loss[m]);
        return offset - 12;
      end
      if (offset < 16) begin
        value = 40'(m_relock[m]);
        return offset - 14;
      end
      return -1;
    end
    if (address inside {[16'h0900 : 16'h098F]}) begin
      value = 40'(m_snap_word[int'(address-16'h0900)/4]);
      return int'(address - 16'h0900) % 4;
    end
    if (address inside {[16'h0990 : 16'h0991]}) begin
      value = 40'(m_snap_bunch);
      return int'(address - 16'h0990);
    end
    if (address inside {[16'h0994 : 16'h0997]}) begin
      value = 40'(m_snap_orbit);
      return int'(address - 16'h0994);
    end
    return -1;
  endfunction

  function automatic logic [7:0] ref_plain_read(int build, logic [15:0] address);
    int offset;
    case (address)
      16'h0000: return 8'h47;
      16'h0001: return 8'h03;
      16'h0002: return (build == 0) ? 8'h0F : 8'h00;
      16'h0010: return 8'(m_enable_staged);
      16'h0011: return 8'(m_lanes_staged);
      16'h0012: return 8'(m_ref_staged);
      16'h0013: return 8'(m_lock_good);
      16'h0014: return 8'(m_lock_bad);
      16'h0015: return 8'(m_mode);
      16'h0016: return 8'(m_bc_count);
      16'h0017: return m_rpt_period;
      16'h0018: return 8'(m_inject.index);
      16'h0019: return 8'(m_inject.first);
      16'h001A: return 8'(m_inject.second);
      16'h001B: return {6'b0, m_inject.two, m_inject.armed};
      16'h001C: return 8'(m_ae_select);
      16'h001D: return 8'(m_ae_width);
      16'h001E: return 8'(m_ae_shift1);
      16'h001F: return 8'(m_ae_shift2);
      16'h0800:
      return {
        2'b0, m_ecc_error, m_fc_error, m_lock_lost, tick.run, m_overflow, |m_config_error[build]
      };
      16'h0801: return 8'(m_config_error[build]);
      16'h0810: return 8'(tick.xid);
      16'h0998: return 8'(m_snap_xid);
      default: ;
    endcase
    if (address inside {[16'h0020 : 16'h0025]}) begin
      offset = int'(address - 16'h0020);
      return byte_of(64'(m_reservation_staged[offset/2]), offset % 2);
    end
    if (address inside {[16'h0028 : 16'h002D]}) begin
      offset = int'(address - 16'h0028);
      return byte_of(64'(m_cap_staged[offset/2]), offset % 2);
    end
    if (address inside {[16'h0030 : 16'h0047]}) begin
      offset = int'(address - 16'h0030);
      if (offset % 8 < 6) return byte_of(64'(m_mask[offset/8]), offset % 8);
      return 8'h00;
    end
    if (address inside {[16'h0100 : 16'h021F]}) begin
      offset = int'(address - 16'h0100);
      return byte_of(64'(m_gain_read[offset/2]), offset % 2);
    end
    if (address inside {[16'h0400 : 16'h063F]}) begin
      offset = int'(address - 16'h0400);
      return byte_of(64'(m_threshold_read[offset/4]), offset % 4);
    end
    offset = ae_register(address);
    if (build == 0 && offset >= 0) begin
      return byte_of(64'(m_ae_value[offset]), int'(address) - 16'h1000 - offset);
    end
    return 8'h00;
  endfunction

  // REFERENCE WRITE
  function automatic void ref_write(logic [15:0] address, logic [7:0] data);
    int offset;
    int base;
    pending_entry_t entry;
    case (address)
      16'h0010: m_enable_staged = data[2:0];
      16'h0011: m_lanes_staged = data[3:0];
      16'h0012: m_ref_staged = data[3:0];
      16'h0013: m_lock_good = data[3:0];
      16'h0014: m_lock_bad = data[3:0];
      16'h0015: m_mode = data[5:0];
      16'h0016: m_bc_count = data[4:0];
      16'h0017: m_rpt_period = data;
      16'h0018, 16'h0019, 16'h001A: m_shadow[address-16'h0018] = data;
      16'h001B: begin
        m_inject.index = m_shadow[0][5:0];
        m_inject.first = m_shadow[1][5:0];
        m_inject.second = m_shadow[2][5:0];
        m_inject.armed = data[0];
        m_inject.two = data[1];
      end
      16'h001C: m_ae_select = data[2:0];
      16'h001D: m_ae_width = data[3:0];
      16'h001E: m_ae_shift1 = data[3:0];
      16'h001F: m_ae_shift2 = data[4:0];
      default: ;
    endcase
    if (address inside {[16'h0020 : 16'h0025]}) begin
      offset = int'(address - 16'h0020);
      if (offset % 2 == 0) m_shadow[0] = data;
      else m_reservation_staged[offset/2] = {data[0], m_shadow[0]};
    end
    if (address inside {[16'h0028 : 16'h002D]}) begin
      offset = int'(address - 16'h0028);
      if (offset % 2 == 0) m_shadow[0] = data;
      else m_cap_staged[offset/2] = {data[0], m_shadow[0]};
    end
    if (address inside {[16'h0030 : 16'h0047]}) begin
      offset = int'(address - 16'h0030);
      if (offset % 8 < 5) begin
        m_shadow[offset%8] = data;
      end else if (offset % 8 == 5) begin
        m_mask[offset/8] = {data, m_shadow[4], m_shadow[3], m_shadow[2], m_shadow[1], m_shadow[0]};
      end
    end
    if (address inside {[16'h0100 : 16'h021F]}) begin
      offset = int'(address - 16'h0100);
      if (offset % 2 == 0) begin
        m_shadow[0] = data;
      end else begin
        entry = '{
            threshold: 0,
            index: offset / 2,
            value: {data[3:0], m_shadow[0]},
            cycle: model_cycle
        };
        m_gain_read[offset/2] = 12'(entry.value);
        m_pending.push_back(entry);
      end
    end
    if (address inside {[16'h0400 : 16'h063F]}) begin
      offset = int'(address - 16'h0400);
      if (offset % 4 < 3) begin
        m_shadow[offset%4] = data;
      end else begin
        entry = '{
            threshold: 1,
            index: offset / 4,
            value: {m_shadow[2][5:0], m_shadow[1], m_shadow[0]},
            cycle: model_cycle
        };
        m_threshold_read[offset/4] = 22'(entry.value);
        m_pending.push_back(entry);
      end
    end

    // Autoencoder weights and biases. The minimal build ignores a bias low byte, and the shadow
    // modelled here is that of the default build.
    base = ae_register(address);
    if (base >= 0) begin
      if (ae_is_bias(base) && (int'(address) - 16'h1000 == base)) begin
        m_shadow[0] = data;
      end else begin
        m_ae_value[base] = ae_is_bias(base) ? {data, m_shadow[0]} : 16'(data[5:0]);
        m_ae_pending.push_back('{base: base, value: m_ae_value[base], cycle: model_cycle});
      end
    end
  endfunction

  // REFERENCE RESET
  function automatic void ref_reset();
    model_cycle = 0;
    m_enable_staged = 3'h7;
    m_enable_active = 3'h7;
    m_lanes_staged = 4'd12;
    m_lanes_active = 4'd12;
    m_ref_staged = 4'd4;
    m_ref_active = 4'd4;
    m_lock_good = 4'd4;
    m_lock_bad = 4'd4;
    m_mode = '0;
    m_bc_count = 5'd16;
    m_rpt_period = 8'd1;
    for (int m = 0; m < 3; m++) begin
      m_reservation_staged[m] = 9'd64;
      m_reservation_active[m] = 9'd64;
      m_cap_staged[m] = 9'd96;
      m_cap_active[m] = 9'd96;
      m_mask[m] = '0;
      m_packets[m] = '0;
      m_truncations[m] = '0;
      m_drops[m] = '0;
      m_discards[m] = '0;
      m_lock_loss[m] = '0;
      m_relock[m] = '0;
    end
    for (int c = 0; c < TotalCells; c++) begin
      m_gain_read[c] = 12'h800;
      m_gain_out[c] = 12'h800;
      m_threshold_read[c] = 22'h3FFFFF;
      m_threshold_out[c] = 22'h3FFFFF;
    end
    m_pending.delete();
    for (int b = 0; b < 5; b++) m_shadow[b] = '0;
    m_hold = '0;
    for (int build = 0; build < Builds; build++) m_config_error[build] = '0;
    m_overflow = 1'b0;
    m_lock_lost = 1'b0;
    m_fc_error = 1'b0;
    m_ecc_error = 1'b0;
    m_inject = '0;
    m_ecc_corrected = '0;
    m_ecc_uncorrectable = '0;
    m_fc_errors = '0;
    m_phase_errors = '0;
    m_xid_mismatches = '0;
    m_upsets = '0;
    m_upset_delay[0] = 0;
    m_upset_delay[1] = 0;
    for (int lane = 0; lane < MaxLanes; lane++) m_snap_word[lane] = '0;
    m_snap_bunch = '0;
    m_snap_orbit = '0;
    m_snap_xid   = '0;
    m_rsp_valid  = 1'b0;
    for (int build = 0; build < Builds; build++) m_rsp_data[build] = '0;
    m_ae_select = '0;
    m_ae_width  = 4'd4;
    m_ae_shift1 = '0;
    m_ae_shift2 = '0;
    foreach (m_ae_value[offset]) m_ae_value[offset] = '0;
    m_ae_weights = '0;
    m_ae_pending.delete();
  endfunction

  // REFERENCE CYCLE
  function automatic void ref_cycle();
    logic [39:0] latched_value;
    int latched_byte;
    logic [6:0] next_config_error[Builds];
    logic status_write;
    pending_entry_t remaining[$];

    // Read response
    m_rsp_valid = reg_req.valid && !reg_req.write;
    for (int build = 0; build < Builds; build++) m_rsp_data[build] = '0;
    if (m_rsp_valid) begin
      latched_byte = ref_latched(reg_req.addr, latched_value);
      for (int build = 0; build < Builds; build++) begin
        if (latched_byte == 0) m_rsp_data[build] = latched_value[7:0];
        else if (latched_byte > 0) m_rsp_data[build] = m_hold[8*latched_byte+:8];
        else m_rsp_data[build] = ref_plain_read(build, reg_req.addr);
      end
      if (latched_byte == 0) m_hold = latched_value;
    end

    // Configuration error from this cycle's settings
    for (int build = 0; build < Builds; build++) next_config_error[build] = ref_config_error(build);

    // Sticky status
    status_write = reg_req.valid && reg_req.write && (reg_req.addr == 16'h0800);
    if (alloc_status.overflow) m_overflow = 1'b1;
    else if (status_write && reg_req.wdata[1]) m_overflow = 1'b0;
    if (|align_status.lock_loss) m_lock_lost = 1'b1;
    else if (status_write && reg_req.wdata[3]) m_lock_lost = 1'b0;
    if (timing_status.fc_error || timing_status.phase_error) m_fc_error = 1'b1;
    else if (status_write && reg_req.wdata[4]) m_fc_error = 1'b0;
    if (fmt_status.uncorrectable != 0) m_ecc_error = 1'b1;
    else if (status_write && reg_req.wdata[5]) m_ecc_error = 1'b0;

    // Counters
    for (int m = 0; m < 3; m++) begin
      m_packets[m] += 32'(alloc_status.accepted[m]);
      m_truncations[m] += 32'(alloc_status.truncated[m]);
      m_drops[m] += 16'(alloc_status.dropped[m]);
      m_discards[m] += 16'(alloc_status.discarded[m]) + 16'(fmt_status.discarded[m]);
      m_lock_loss[m] += 16'(align_status.lock_loss[m]);
      m_relock[m] += 16'(align_status.relock[m]);
    end
    m_fc_errors += 16'(timing_status.fc_error);
    m_phase_errors += 16'(timing_status.phase_error);
    m_xid_mismatches += 16'(align_status.xid_mismatch);
    m_ecc_corrected += 16'(fmt_status.corrected);
    m_ecc_uncorrectable += 16'(fmt_status.uncorrectable);
    m_upsets += 16'(m_upset_delay[1]);
    m_upset_delay[1] = m_upset_delay[0];
    m_upset_delay[0] = upset_marker;

    // Snapshot
    if (align_status.snap_valid) begin
      for (int lane = 0; lane < MaxLanes; lane++) m_snap_word[lane] = align_status.snap_word[lane];
      m_snap_bunch = tick.bunch;
      m_snap_orbit = tick.orbit;
      m_snap_xid   = tick.xid;
    end

    // Staged settings
    if (buffer_apply) begin
      m_enable_active = m_enable_staged;
      m_lanes_active = m_lanes_staged;
      m_reservation_active = m_reservation_staged;
      m_cap_active = m_cap_staged;
    end
    if (tick.link_reset) m_ref_active = m_ref_staged;

    // Gains and thresholds reach the outputs after a cycle without tick.first
    foreach (m_pending[i]) begin
      if (m_pending[i].cycle < model_cycle && !tick.first) begin
        if (m_pending[i].threshold != 0)
          m_threshold_out[m_pending[i].index] = 22'(m_pending[i].value);
        else m_gain_out[m_pending[i].index] = 12'(m_pending[i].value);
      end else begin
        remaining.push_back(m_pending[i]);
      end
    end
    m_pending = remaining;

    // Weights and biases reach the output at the end of the first tick.first cycle after the
    // commit, or of the cycle after it while the crossing phase is stopped
    while (m_ae_pending.size() > 0 && m_ae_pending[0].cycle < model_cycle
        && (tick.first || !tick.run)) begin
      ae_place(m_ae_pending[0].base, m_ae_pending[0].value);
      void'(m_ae_pending.pop_front());
    end

    // The buffer's done pulse disarms, and a commit of the same cycle overrides it
    if (inject_done) m_inject.armed = 1'b0;

    // Bus write
    if (reg_req.valid && reg_req.write) ref_write(reg_req.addr, reg_req.wdata);

    for (int build = 0; build < Builds; build++) m_config_error[build] = next_config_error[build];
    model_cycle++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_reset();
    end else begin
      ref_cycle();
    end
  end

  // OUTPUT CHECKS
  int unsigned model_checks = 0;
  int unsigned model_errors = 0;
  logic checks_enabled = 1'b0;

  function automatic gdk_ctrl_t ref_ctrl(int build);
    gdk_ctrl_t expected;
    expected = '0;
    expected.enable = m_enable_active;
    expected.out_lanes = m_lanes_active;
    for (int m = 0; m < 3; m++) begin
      expected.reservation[m] = m_reservation_active[m];
      expected.cap[m] = m_cap_active[m];
      expected.mask[m] = m_mask[m];
      expected.mode[m] = ref_mode_built(build, m_mode[2*m+:2]) ? gdk_mode_e'(m_mode[2*m+:2]) :
          MODE_THRESHOLD;
    end
    expected.ref_latency = m_ref_active;
    expected.lock_good = m_lock_good;
    expected.lock_bad = m_lock_bad;
    expected.bc_count = m_bc_count;
    expected.rpt_period = m_rpt_period;
    expected.ae_select = (build == 0) ? m_ae_select : '0;
    expected.ae_width = (m_ae_width == 0) ? 4'd1 : (m_ae_width > 8) ? 4'd8 : m_ae_width;
    expected.ae_shift1 = m_ae_shift1;
    expected.ae_shift2 = m_ae_shift2;
    return expected;
  endfunction

  function automatic void output_mismatch(string what, int build);
    model_errors++;
    if (model_errors < 20) begin
      $error("cycle %0d build %0d: %s differs from the model", cycle_count, build, what);
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && checks_enabled) begin
      for (int build = 0; build < Builds; build++) begin
        if (rsp[build].valid !== m_rsp_valid) output_mismatch("reg_rsp.valid", build);
        if (m_rsp_valid && (rsp[build].rdata !== m_rsp_data[build])) begin
          output_mismatch($sformatf(
                          "reg_rsp.rdata %02h (model %02h)", rsp[build].rdata, m_rsp_data[build]),
                          build);
        end
        if (ctrl[build] !== ref_ctrl(build)) output_mismatch("ctrl", build);
        for (int c = 0; c < TotalCells; c++) begin
          if (gain[build][c] !== m_gain_out[c]) output_mismatch($sformatf("gain %0d", c), build);
          if (threshold[build][c] !== m_threshold_out[c]) begin
            output_mismatch($sformatf("threshold %0d", c), build);
          end
        end
        if (config_error[build] !== |m_config_error[build]) output_mismatch("config_error", build);
        if (overflow[build] !== m_overflow) output_mismatch("overflow", build);
        if (inject[build] !== m_inject) output_mismatch("inject", build);
        if (ecc_error[build] !== m_ecc_error) output_mismatch("ecc_error", build);
        if (ae_weights[build] !== ((build == 0) ? m_ae_weights : gdk_ae_weights_t'('0))) begin
          output_mismatch("ae_weights", build);
        end
        model_checks++;
      end
    end
  end

  // DRIVER
  int unsigned       directed_checks = 0;
  int unsigned       directed_errors = 0;
  logic              traffic = 1'b0;
  logic              tick_enabled = 1'b0;
  logic              request_counter_reset = 1'b0;
  logic              request_link_reset = 1'b0;
  logic              request_snapshot = 1'b0;
  logic        [7:0] read_data                    [Builds];

  task automatic advance_tick();
    logic first_next;
    first_next = tick.run && !tick.first;
    tick.counter_reset = 1'b0;
    tick.orbit_reset = 1'b0;
    tick.link_reset = 1'b0;
    tick.buffer_reset = 1'b0;
    tick.snapshot = 1'b0;
    if (!tick_enabled) begin
      tick.run   = 1'b0;
      tick.first = 1'b0;
      return;
    end
    tick.run   = 1'b1;
    tick.first = first_next;
    if (first_next) begin
      tick.xid = tick.xid + 1'b1;
      if (tick.bunch == 12'(BunchesPerOrbit - 1)) begin
        tick.bunch = '0;
        tick.orbit = tick.orbit + 1;
      end else begin
        tick.bunch = tick.bunch + 1'b1;
      end
      if (request_counter_reset) begin
        tick.counter_reset = 1'b1;
        tick.xid = '0;
        tick.bunch = '0;
        request_counter_reset = 1'b0;
      end
      if (request_link_reset) begin
        tick.link_reset = 1'b1;
        request_link_reset = 1'b0;
      end
    end
  endtask

  task automatic drive_status();
    timing_status = '0;
    alloc_status = '0;
    fmt_status = '0;
    inject_done = 1'b0;
    align_status.lock_loss = '0;
    align_status.relock = '0;
    align_status.xid_mismatch = '0;
    align_status.snap_valid = 1'b0;
    if (request_snapshot) begin
      align_status.snap_valid = 1'b1;
      for (int lane = 0; lane < MaxLanes; lane++) align_status.snap_word[lane] = $urandom;
      request_snapshot = 1'b0;
    end
    if (!traffic) return;
    for (int m = 0; m < 3; m++) begin
      alloc_status.accepted[m] = ($urandom_range(0, 3) != 0);
      alloc_status.truncated[m] = ($urandom_range(0, 5) == 0);
      alloc_status.dropped[m] = ($urandom_range(0, 20) == 0);
      alloc_status.discarded[m] = ($urandom_range(0, 15) == 0);
      fmt_status.discarded[m] = ($urandom_range(0, 15) == 0) ? 9'($urandom) : '0;
      align_status.lock_loss[m] = ($urandom_range(0, 9) == 0) ? 4'($urandom) : '0;
      align_status.relock[m] = ($urandom_range(0, 9) == 0) ? 4'($urandom) : '0;
    end
    fmt_status.applied = ($urandom_range(0, 30) == 0);
    if ($urandom_range(0, 7) == 0) fmt_status.corrected = 4'($urandom_range(1, MaxOutLanes));
    if ($urandom_range(0, 40) == 0) fmt_status.uncorrectable = 4'($urandom_range(1, MaxOutLanes));
    inject_done = ($urandom_range(0, 20) == 0);
    alloc_status.overflow = ($urandom_range(0, 60) == 0);
    align_status.xid_mismatch = ($urandom_range(0, 7) == 0) ? 6'($urandom) : '0;
    if ($urandom_range(0, 40) == 0) align_status.lane_locked = {4'($urandom), 32'($urandom)};
    if ($urandom_range(0, 150) == 0) begin
      align_status.snap_valid = 1'b1;
      for (int lane = 0; lane < MaxLanes; lane++) align_status.snap_word[lane] = $urandom;
    end
    timing_status.fc_error = ($urandom_range(0, 40) == 0);
    timing_status.phase_error = ($urandom_range(0, 40) == 0);
  endtask

  // One cycle: wait for the negedge, take the response, drive the next inputs.
  task automatic step();
    @(negedge clk);
    for (int build = 0; build < Builds; build++) read_data[build] = rsp[build].rdata;
    reg_req = '0;
    buffer_apply = 1'b0;
    upset_marker = 0;
    advance_tick();
    drive_status();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic bus_write(logic [15:0] address, logic [7:0] data);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: address, wdata: data};
    step();
  endtask

  task automatic bus_read(logic [15:0] address);
    reg_req = '{valid: 1'b1, write: 1'b0, addr: address, wdata: '0};
    step();
  endtask

  task automatic write_bytes(logic [15:0] address, logic [63:0] value, int bytes);
    for (int b = 0; b < bytes; b++) begin
      bus_write(address + 16'(b), value[8*b+:8]);
      step();
    end
  endtask

  task automatic apply_staged();
    buffer_apply = 1'b1;
    step();
  endtask

  task automatic expect_value(string what, logic [63:0] seen, logic [63:0] expected);
    directed_checks++;
    if (seen !== expected) begin
      directed_errors++;
      $error("cycle %0d: %s is %0h, expected %0h", cycle_count, what, seen, expected);
    end
  endtask

  // Reads both builds and checks the byte against an expected value.
  task automatic read_expect(logic [15:0] address, logic [7:0] expected);
    bus_read(address);
    for (int build = 0; build < Builds; build++) begin
      expect_value($sformatf("read %04h build %0d", address, build), 64'(read_data[build]),
                   64'(expected));
    end
  endtask

  task automatic wait_first();
    do step(); while (!tick.first);
  endtask

  // ADDRESS LISTS
  logic [15:0] mapped_addresses[$];

  function automatic void build_address_list();
    mapped_addresses.delete();
    for (int a = 16'h0000; a <= 16'h0002; a++) mapped_addresses.push_back(16'(a));
    for (int a = 16'h0010; a <= 16'h001F; a++) mapped_addresses.push_back(16'(a));
    for (int a = 16'h0020; a <= 16'h0025; a++) mapped_addresses.push_back(16'(a));
    for (int a = 16'h0028; a <= 16'h002D; a++) mapped_addresses.push_back(16'(a));
    for (int m = 0; m < 3; m++) begin
      for (int b = 0; b < 6; b++) mapped_addresses.push_back(16'(16'h0030 + 8 * m + b));
    end
    for (int a = 16'h0100; a < 16'h0220; a++) mapped_addresses.push_back(16'(a));
    for (int a = 16'h0400; a < 16'h0640; a++) mapped_addresses.push_back(16'(a));
    for (int a = 16'h0800; a <= 16'h0803; a++) mapped_addresses.push_back(16'(a));
    for (int a = 16'h0808; a <= 16'h080C; a++) mapped_addresses.push_back(16'(a));
    mapped_addresses.push_back(16'h0810);
    for (int a = 16'h0812; a <= 16'h081D; a++) mapped_addresses.push_back(16'(a));
    for (int a = 16'h0820; a <= 16'h0823; a++) mapped_addresses.push_back(16'(a));
    for (int m = 0; m < 3; m++) begin
      for (int b = 0; b < 16; b++) mapped_addresses.push_back(16'(16'h0840 + 32 * m + b));
    end
    for (int a = 16'h0900; a < 16'h0992; a++) mapped_addresses.push_back(16'(a));
    for (int a = 16'h0994; a <= 16'h0998; a++) mapped_addresses.push_back(16'(a));
  endfunction

  function automatic logic is_mapped(logic [15:0] address);
    foreach (mapped_addresses[i]) if (mapped_addresses[i] == address) return 1'b1;
    return 1'b0;
  endfunction

  // TESTS
  task automatic test_reset();
    // Reset values, read in the first cycle after reset
    read_expect(RegChipId, 8'h47);
    read_expect(RegRevision, 8'h03);
    bus_read(RegBuild);
    expect_value("build, default", 64'(read_data[0]), 64'h0F);
    expect_value("build, minimal", 64'(read_data[1]), 64'h00);
    read_expect(RegEnable, 8'h07);
    read_expect(RegOutLanes, 8'd12);
    read_expect(RegRefLatency, 8'd4);
    read_expect(RegLockGood, 8'd4);
    read_expect(RegLockBad, 8'd4);
    read_expect(RegMode, 8'd0);
    read_expect(RegBcCount, 8'd16);
    read_expect(RegRptPeriod, 8'd1);
    for (int b = 0; b < 4; b++) read_expect(RegEccInject + 16'(b), 8'h00);
    for (int b = 0; b < 2; b++) begin
      read_expect(RegEccCorrected + 16'(b), 8'h00);
      read_expect(RegEccUncorrectable + 16'(b), 8'h00);
    end
    for (int m = 0; m < 3; m++) begin
      read_expect(RegReservation + 16'(2 * m), 8'd64);
      read_expect(RegReservation + 16'(2 * m + 1), 8'd0);
      read_expect(RegCap + 16'(2 * m), 8'd96);
      read_expect(RegCap + 16'(2 * m + 1), 8'd0);
    end
    for (int c = 0; c < TotalCells; c += 29) begin
      read_expect(RegGain + 16'(2 * c), 8'h00);
      read_expect(RegGain + 16'(2 * c + 1), 8'h08);
      read_expect(RegThreshold + 16'(4 * c), 8'hFF);
      read_expect(RegThreshold + 16'(4 * c + 2), 8'h3F);
      read_expect(RegThreshold + 16'(4 * c + 3), 8'h00);
    end
    read_expect(RegStatus, 8'h00);
    read_expect(RegConfigError, 8'h00);
    for (int build = 0; build < Builds; build++) begin
      expect_value("reset gain", 64'(gain[build][TotalCells-1]), 64'h800);
      expect_value("reset threshold", 64'(threshold[build][0]), 64'h3FFFFF);
      expect_value("reset enable", 64'(ctrl[build].enable), 64'h7);
      expect_value("reset cap", 64'(ctrl[build].cap[2]), 64'd96);
      expect_value("reset inject", 64'(inject[build]), 64'd0);
      expect_value("reset ecc_error", 64'(ecc_error[build]), 64'd0);
    end
    foreach (mapped_addresses[i]) bus_read(mapped_addresses[i]);
  endtask

  task automatic test_control();
    logic [7:0] enable_value;
    tick_enabled = 1'b1;
    idle(6);
    for (int round = 0; round < 6; round++) begin
      enable_value = 8'($urandom);
      bus_write(RegEnable, enable_value);
      bus_write(RegOutLanes, 8'($urandom));
      bus_write(RegRefLatency, 8'($urandom));
      bus_write(RegLockGood, 8'($urandom));
      bus_write(RegLockBad, 8'($urandom));
      bus_write(RegMode, 8'($urandom));
      bus_write(RegBcCount, 8'($urandom));
      bus_write(RegRptPeriod, 8'($urandom));
      for (int m = 0; m < 3; m++) begin
        write_bytes(RegReservation + 16'(2 * m), 64'($urandom), 2);
        write_bytes(RegCap + 16'(2 * m), 64'($urandom), 2);
        write_bytes(RegMask + 16'(8 * m), {$urandom, $urandom}, 6);
      end
      idle(3);

      // Staged values stay off ctrl until the buffer switch
      read_expect(RegEnable, {5'b0, enable_value[2:0]});
      if (round % 2 == 0) begin
        apply_staged();
        step();
        for (int build = 0; build < Builds; build++) begin
          expect_value("enable after apply", 64'(ctrl[build].enable), 64'(enable_value[2:0]));
        end
      end
      if (round % 3 == 0) begin
        request_link_reset = 1'b1;
        idle(4);
      end
      foreach (mapped_addresses[i]) begin
        if (mapped_addresses[i] < 16'h0100) bus_read(mapped_addresses[i]);
      end

      // A write that meets the switch waits for the next one
      reg_req = '{valid: 1'b1, write: 1'b1, addr: RegEnable, wdata: 8'($urandom)};
      buffer_apply = 1'b1;
      step();
      idle(2);
    end
  endtask

  task automatic test_cells();
    int target;
    logic [21:0] value;
    logic [11:0] old_gain;
    logic [21:0] old_threshold;
    logic [11:0] previous_gain;
    logic [21:0] previous_threshold;
    logic gain_written;

    // Every gain and threshold, with the crossing phase stopped
    for (int c = 0; c < TotalCells; c++) begin
      write_bytes(RegGain + 16'(2 * c), 64'($urandom), 2);
      write_bytes(RegThreshold + 16'(4 * c), 64'($urandom), 4);
    end
    idle(3);
    for (int a = int'(RegGain); a < int'(RegGain) + 2 * TotalCells; a++) bus_read(16'(a));
    for (int a = int'(RegThreshold); a < int'(RegThreshold) + 4 * TotalCells; a++) bus_read(16'(a));

    tick_enabled = 1'b1;
    idle(5);
    for (int round = 0; round < 40; round++) begin
      target = $urandom_range(0, TotalCells - 1);
      value = 22'($urandom);
      old_gain = gain[0][target];
      old_threshold = threshold[0][target];

      // Lower bytes do not move the driven value
      bus_write(RegGain + 16'(2 * target), value[7:0]);
      idle($urandom_range(0, 4));
      expect_value("gain before its last byte", 64'(gain[0][target]), 64'(old_gain));
      bus_write(RegThreshold + 16'(4 * target), value[7:0]);
      bus_write(RegThreshold + 16'(4 * target + 1), value[15:8]);
      bus_write(RegThreshold + 16'(4 * target + 2), {2'b0, value[21:16]});
      idle($urandom_range(0, 3));
      expect_value("threshold before its last byte", 64'(threshold[0][target]), 64'(old_threshold));

      // The last byte commits, the output changes only entering a tick.first cycle
      gain_written = ($urandom_range(0, 1) == 0);
      if (gain_written) begin
        bus_write(RegGain + 16'(2 * target + 1), {4'b0, value[11:8]});
      end else begin
        bus_write(RegThreshold + 16'(4 * target + 3), 8'($urandom));
      end
      previous_gain = gain[0][target];
      previous_threshold = threshold[0][target];
      for (int wait_cycle = 0; wait_cycle < 6; wait_cycle++) begin
        step();
        if (tick.run && !tick.first) begin
          expect_value("gain outside tick.first", 64'(gain[0][target]), 64'(previous_gain));
          expect_value("threshold outside tick.first", 64'(threshold[0][target]),
                       64'(previous_threshold));
        end
        previous_gain = gain[0][target];
        previous_threshold = threshold[0][target];
      end
      if (gain_written) begin
        expect_value("gain after commit", 64'(gain[1][target]), 64'(value[11:0]));
      end else begin
        expect_value("threshold after commit", 64'(threshold[1][target]), 64'(value));
      end
      bus_read(RegGain + 16'(2 * target));
      bus_read(RegGain + 16'(2 * target + 1));
      bus_read(RegThreshold + 16'(4 * target + 2));
    end

    // Commits in consecutive cycles both land, the second one in a tick.first cycle
    checks_enabled = 1'b0;
    bus_write(RegGain + 16'd20, 8'h5C);
    do step(); while (tick.first);
    bus_write(RegGain + 16'd21, 8'h01);
    bus_write(RegGain + 16'd23, 8'h02);
    idle(6);
    checks_enabled = 1'b1;
    for (int build = 0; build < Builds; build++) begin
      expect_value("first of two commits", 64'(gain[build][10]), 64'h15C);
      expect_value("second of two commits", 64'(gain[build][11]), 64'h25C);
    end

    // Back-to-back reads right after a commit return the new value
    target = 77;
    bus_write(RegGain + 16'(2 * target), 8'hA5);
    bus_write(RegGain + 16'(2 * target + 1), 8'hF3);
    read_expect(RegGain + 16'(2 * target), 8'hA5);
    read_expect(RegGain + 16'(2 * target + 1), 8'h03);
    idle(4);
    for (int build = 0; build < Builds; build++) begin
      expect_value("gain 77", 64'(gain[build][target]), 64'h3A5);
    end
  endtask

  task automatic test_status();
    tick_enabled = 1'b1;
    traffic = 1'b1;
    idle(20);
    for (int round = 0; round < 30; round++) begin
      idle($urandom_range(5, 200));

      // Multi-byte values in order, with traffic between the bytes
      for (int a = int'(RegStatus); a <= int'(RegXidMismatch) + 1; a++) begin
        bus_read(16'(a));
        if ($urandom_range(0, 2) == 0) idle($urandom_range(1, 5));
      end
      for (int m = 0; m < 3; m++) begin
        for (int b = 0; b < 16; b++) begin
          bus_read(16'(int'(RegModuleCounters) + 32 * m + b));
          idle($urandom_range(0, 3));
        end
      end
      if (round % 5 == 0) begin
        for (int a = int'(RegSnapWord); a <= int'(RegSnapXid); a++) bus_read(16'(a));
      end

      // Clear the sticky bits with random masks
      bus_write(RegStatus, 8'($urandom));
      bus_read(RegStatus);
    end

    // Clear under no traffic
    traffic = 1'b0;
    idle(3);
    bus_write(RegStatus, 8'hFF);
    bus_read(RegStatus);
    expect_value("status after clearing", 64'(read_data[0] & 8'h3A), 64'h00);
    request_snapshot = 1'b1;
    idle(2);
    for (int a = int'(RegSnapWord); a <= int'(RegSnapXid); a++) bus_read(16'(a));
  endtask

  function automatic logic [15:0] unmapped_high();
    logic [15:0] address;
    do address = 16'($urandom_range(16'h1000, 16'hFFFF)); while (ae_register(address) >= 0);
    return address;
  endfunction

  task automatic test_unmapped();
    logic [7:0] data;
    tick_enabled = 1'b1;
    traffic = 1'b1;
    idle(10);
    for (int a = 0; a < 16'h1000; a++) begin
      if (!is_mapped(16'(a))) begin
        data = 8'($urandom);
        bus_write(16'(a), data);
        read_expect(16'(a), 8'h00);
      end
    end
    for (int round = 0; round < 200; round++) begin
      data = 8'($urandom);
      bus_write(unmapped_high(), data);
      read_expect(unmapped_high(), 8'h00);
    end
    traffic = 1'b0;
    foreach (mapped_addresses[i]) bus_read(mapped_addresses[i]);
  endtask

  int lane_counts[6] = '{0, 1, 12, 13, 14, 15};
  int limit_settings[4][2] = '{'{0, 10}, '{0, 36}, '{0, 40}, '{92, 40}};  // reservation, cap

  task automatic test_config();
    // Limits on the default settings are valid
    idle(2);
    read_expect(RegConfigError, 8'h00);

    // Cap below the headroom
    write_bytes(RegCap + 16'd2, 64'(ref_headroom(12) - 1), 2);
    read_expect(RegConfigError, 8'h01);
    write_bytes(RegCap + 16'd2, 64'(ref_headroom(12)), 2);
    read_expect(RegConfigError, 8'h00);

    // Disabled modules are not checked
    write_bytes(RegCap, 64'(0), 2);
    bus_write(RegEnable, 8'h06);
    step();
    read_expect(RegConfigError, 8'h00);
    bus_write(RegEnable, 8'h07);
    step();
    read_expect(RegConfigError, 8'h01);
    write_bytes(RegCap, 64'(96), 2);

    // Reservations 128/128/128 leave no headroom
    for (int m = 0; m < 3; m++) write_bytes(RegReservation + 16'(2 * m), 64'd128, 2);
    read_expect(RegConfigError, 8'h02);
    bus_read(RegStatus);
    for (int m = 0; m < 3; m++) write_bytes(RegReservation + 16'(2 * m), 64'd64, 2);
    read_expect(RegConfigError, 8'h00);

    // Lane counts
    bus_write(RegOutLanes, 8'd0);
    step();
    read_expect(RegConfigError, 8'h0A);
    bus_write(RegOutLanes, 8'd3);
    step();
    read_expect(RegConfigError, 8'h02);
    bus_write(RegOutLanes, 8'd13);
    step();
    bus_read(RegConfigError);
    bus_write(RegOutLanes, 8'd4);
    step();
    for (int m = 0; m < 3; m++) write_bytes(RegReservation + 16'(2 * m), 64'd0, 2);
    read_expect(RegConfigError, 8'h00);
    bus_write(RegOutLanes, 8'd12);
    step();
    for (int m = 0; m < 3; m++) write_bytes(RegReservation + 16'(2 * m), 64'd64, 2);

    // Limits at the lane count taken
    bus_write(RegEnable, 8'h07);
    foreach (lane_counts[i]) begin
      bus_write(RegOutLanes, 8'(lane_counts[i]));
      foreach (limit_settings[j]) begin
        for (int m = 0; m < 3; m++) begin
          write_bytes(RegReservation + 16'(2 * m), 64'(limit_settings[j][0]), 2);
          write_bytes(RegCap + 16'(2 * m), 64'(limit_settings[j][1]), 2);
        end
        idle(2);
        bus_read(RegConfigError);
        for (int build = 0; build < Builds; build++) begin
          expect_value($sformatf("config error, %0d lanes, reservations %0d, caps %0d, build %0d",
                                 lane_counts[i], limit_settings[j][0], limit_settings[j][1], build),
                       64'(read_data[build]), 64'(ref_config_error(build)));
        end
      end
    end
    bus_write(RegOutLanes, 8'd12);
    for (int m = 0; m < 3; m++) begin
      write_bytes(RegReservation + 16'(2 * m), 64'd64, 2);
      write_bytes(RegCap + 16'(2 * m), 64'd96, 2);
    end
    read_expect(RegConfigError, 8'h00);

    // Best choice parameters
    bus_write(RegBcCount, 8'd0);
    step();
    read_expect(RegConfigError, 8'h10);
    bus_write(RegBcCount, 8'd17);
    step();
    read_expect(RegConfigError, 8'h10);
    bus_write(RegBcCount, 8'd1);
    step();
    read_expect(RegConfigError, 8'h00);
    bus_write(RegRptPeriod, 8'd0);
    step();
    read_expect(RegConfigError, 8'h20);
    bus_write(RegRptPeriod, 8'd255);
    step();
    read_expect(RegConfigError, 8'h00);

    // Modes not built in the minimal build fall back to threshold
    for (int value = 0; value < 64; value++) begin
      bus_write(RegMode, 8'(value));
      step();
      bus_read(RegConfigError);
      expect_value("mode error, default", 64'(read_data[0]), 64'h00);
      expect_value("mode error, minimal", 64'(read_data[1]), (value == 0) ? 64'h00 : 64'h04);
      for (int m = 0; m < 3; m++) begin
        expect_value("mode, default", 64'(ctrl[0].mode[m]), 64'((value >> (2 * m)) & 3));
        expect_value("mode, minimal", 64'(ctrl[1].mode[m]), 64'(MODE_THRESHOLD));
      end
      bus_read(RegStatus);
    end
    bus_write(RegMode, 8'h00);
    step();
    idle(2);
  endtask

  // AUTOENCODER
  // First and last of each array and one inside, as offsets from RegAeConvWeight
  int ae_samples[10] = '{0, 46, 215, 16'h100, 16'h10E, 16'h200, 16'h271, 16'h3FF, 16'h400, 16'h41E};

  task automatic expect_ae_read(logic [15:0] address, logic [7:0] expected);
    bus_read(address);
    expect_value($sformatf("read %04h, default", address), 64'(read_data[0]), 64'(expected));
    expect_value($sformatf("read %04h, minimal", address), 64'(read_data[1]), 64'h00);
  endtask

  task automatic expect_ae_output(int base, logic [15:0] expected);
    expect_value($sformatf("ae_weights at %04h", 16'h1000 + base), 64'(ae_field(ae_weights[0], base
                 )), 64'(expected));
  endtask

  task automatic test_ae();
    int base;
    logic bias;
    logic in_first;
    logic [15:0] value;
    logic [15:0] expected;
    logic [3:0] width_used;

    // Reset values
    read_expect(RegAeSelect, 8'h00);
    read_expect(RegAeWidth, 8'd4);
    read_expect(RegAeShift1, 8'h00);
    read_expect(RegAeShift2, 8'h00);
    foreach (ae_samples[i]) read_expect(16'h1000 + 16'(ae_samples[i]), 8'h00);
    for (int build = 0; build < Builds; build++) begin
      expect_value("reset ae_weights", 64'(ae_weights[build] == '0), 64'd1);
    end

    // Width in use and its error, bits above the field dropped
    for (int width = 0; width < 16; width++) begin
      bus_write(RegAeWidth, 8'hF0 | 8'(width));
      step();
      read_expect(RegConfigError, (width == 0 || width > 8) ? 8'h40 : 8'h00);
      read_expect(RegAeWidth, 8'(width));
      width_used = (width == 0) ? 4'd1 : (width > 8) ? 4'd8 : 4'(width);
      for (int build = 0; build < Builds; build++) begin
        expect_value("ae_width in use", 64'(ctrl[build].ae_width), 64'(width_used));
      end
    end
    bus_write(RegAeWidth, 8'd3);
    step();
    read_expect(RegConfigError, 8'h00);

    // Select, not built in the minimal build
    for (int select = 1; select < 9; select++) begin
      bus_write(RegAeSelect, 8'hF8 | 8'(select));
      step();
      bus_read(RegConfigError);
      expect_value("select error, default", 64'(read_data[0]), 64'h00);
      expect_value("select error, minimal", 64'(read_data[1]), (select % 8 != 0) ? 64'h04 : 64'h00);
      read_expect(RegAeSelect, 8'(select % 8));
      expect_value("ae_select, default", 64'(ctrl[0].ae_select), 64'(select % 8));
      expect_value("ae_select, minimal", 64'(ctrl[1].ae_select), 64'h0);
    end

    // Shifts
    for (int round = 0; round < 3; round++) begin
      value = (round == 0) ? 16'hFFFF : 16'($urandom);
      bus_write(RegAeShift1, value[7:0]);
      bus_write(RegAeShift2, value[15:8]);
      read_expect(RegAeShift1, 8'(value[3:0]));
      read_expect(RegAeShift2, 8'(value[12:8]));
      for (int build = 0; build < Builds; build++) begin
        expect_value("ae_shift1", 64'(ctrl[build].ae_shift1), 64'(value[3:0]));
        expect_value("ae_shift2", 64'(ctrl[build].ae_shift2), 64'(value[12:8]));
      end
    end

    // With the crossing phase stopped the weight set takes a commit one cycle later
    bus_write(RegAeDenseWeight + 16'd5, 8'h2A);
    expect_ae_output(16'h205, 16'h0000);
    step();
    expect_ae_output(16'h205, 16'h002A);

    // Weights and biases at their extremes, committed in either phase
    tick_enabled = 1'b1;
    idle(3);
    foreach (ae_samples[i]) begin
      base = ae_samples[i];
      bias = ae_is_bias(base);
      in_first = (i % 3 == 0);
      value = bias ? ((i % 2 == 0) ? 16'h8000 : 16'h7FFF) : ((i % 2 == 0) ? 16'h00E0 : 16'h001F);
      expected = bias ? value : (value & 16'h003F);
      if (bias) bus_write(16'h1000 + 16'(base), value[7:0]);
      while (tick.first != in_first) step();
      bus_write(16'h1000 + 16'(base) + 16'(bias), bias ? value[15:8] : value[7:0]);
      expect_ae_output(base, 16'h0000);
      expect_ae_read(16'h1000 + 16'(base), expected[7:0]);
      expect_ae_output(base, in_first ? 16'h0000 : expected);
      expect_ae_read(16'h1000 + 16'(base) + 16'(bias), bias ? expected[15:8] : expected[7:0]);
      expect_ae_output(base, expected);
    end
  endtask

  // FORCED UPSETS
  // A copy is forced with one bit inverted and released at once, so it keeps
  // the wrong value until the next refresh. Path pattern:
  // <regfile>.<register>.g_copy[k].u_copy.stored
  logic [63:0] forced_value[4];

  task automatic upset_gain_copy(int copy_index, int bit_index);
    case (copy_index)
      0: begin
        forced_value[0] = 64'(dut.g_cell[17].u_gain.g_copy[0].u_copy.stored) ^ (64'd1 << bit_index);
        force dut.g_cell[17].u_gain.g_copy[0].u_copy.stored = forced_value[0][GainW-1:0];
      end
      1: begin
        forced_value[0] = 64'(dut.g_cell[17].u_gain.g_copy[1].u_copy.stored) ^ (64'd1 << bit_index);
        force dut.g_cell[17].u_gain.g_copy[1].u_copy.stored = forced_value[0][GainW-1:0];
      end
      default: begin
        forced_value[0] = 64'(dut.g_cell[17].u_gain.g_copy[2].u_copy.stored) ^ (64'd1 << bit_index);
        force dut.g_cell[17].u_gain.g_copy[2].u_copy.stored = forced_value[0][GainW-1:0];
      end
    endcase
    forced_value[1] = 64'(dut_minimal.g_cell[17].u_gain.g_copy[2].u_copy.stored)
        ^ (64'd1 << ((bit_index + 1) % GainW));
    force dut_minimal.g_cell[17].u_gain.g_copy[2].u_copy.stored = forced_value[1][GainW-1:0];
    #1;
    release dut.g_cell[17].u_gain.g_copy[0].u_copy.stored;
    release dut.g_cell[17].u_gain.g_copy[1].u_copy.stored;
    release dut.g_cell[17].u_gain.g_copy[2].u_copy.stored;
    release dut_minimal.g_cell[17].u_gain.g_copy[2].u_copy.stored;
  endtask

  task automatic upset_two_registers();
    forced_value[0] = 64'(dut.u_enable_active.g_copy[0].u_copy.stored) ^ 64'h2;
    forced_value[1] = 64'(dut.g_cell[100].u_threshold.g_copy[2].u_copy.stored) ^ (64'd1 << 21);
    forced_value[2] = 64'(dut_minimal.g_module[2].u_mask.g_copy[1].u_copy.stored) ^ (64'd1 << 40);
    forced_value[3] = 64'(dut_minimal.u_rpt_period.g_copy[0].u_copy.stored) ^ 64'h80;
    force dut.u_enable_active.g_copy[0].u_copy.stored = forced_value[0][MaxModules-1:0];
    force dut.g_cell[100].u_threshold.g_copy[2].u_copy.stored = forced_value[1][ThrW-1:0];
    force dut_minimal.g_module[2].u_mask.g_copy[1].u_copy.stored = forced_value[2][MaxCells-1:0];
    force dut_minimal.u_rpt_period.g_copy[0].u_copy.stored = forced_value[3][7:0];
    #1;
    release dut.u_enable_active.g_copy[0].u_copy.stored;
    release dut.g_cell[100].u_threshold.g_copy[2].u_copy.stored;
    release dut_minimal.g_module[2].u_mask.g_copy[1].u_copy.stored;
    release dut_minimal.u_rpt_period.g_copy[0].u_copy.stored;
  endtask

  // Copy 1 of the weight set with the lowest bit of the first convolution weight and one bit of
  // the last dense bias inverted, two registers at once. The minimal build has no weight set and
  // takes two other registers in the same cycle, so both builds count the same.
  localparam int unsigned AeSetBits = $bits(gdk_ae_weights_t);
  localparam int unsigned AeLastBiasBit = AeSetBits - 5;

  task automatic upset_weight_set();
    logic [AeSetBits-1:0] flipped;
    flipped = dut.g_ae.u_ae.g_copy[1].u_copy.stored;
    flipped[0] = !flipped[0];
    flipped[AeLastBiasBit] = !flipped[AeLastBiasBit];
    forced_value[0] = 64'(dut_minimal.u_enable_active.g_copy[2].u_copy.stored) ^ 64'h1;
    forced_value[1] = 64'(dut_minimal.g_cell[5].u_threshold.g_copy[0].u_copy.stored) ^ 64'h4;
    force dut.g_ae.u_ae.g_copy[1].u_copy.stored = flipped;
    force dut_minimal.u_enable_active.g_copy[2].u_copy.stored = forced_value[0][MaxModules-1:0];
    force dut_minimal.g_cell[5].u_threshold.g_copy[0].u_copy.stored = forced_value[1][ThrW-1:0];
    #1;
    release dut.g_ae.u_ae.g_copy[1].u_copy.stored;
    release dut_minimal.u_enable_active.g_copy[2].u_copy.stored;
    release dut_minimal.g_cell[5].u_threshold.g_copy[0].u_copy.stored;
  endtask

  task automatic test_upset();
    gdk_ae_weights_t weights_before;
    logic [11:0] gain_before;
    tick_enabled = 1'b1;
    traffic = 1'b1;
    write_bytes(RegGain + 16'd34, 64'h5A3, 2);
    idle(6);
    for (int round = 0; round < 6; round++) begin
      gain_before  = gain[0][17];

      // One copy of one bit in each build
      upset_marker = 1;
      upset_gain_copy(round % 3, round);
      expect_value("forced copy differs", 64'(dut.g_cell[17].u_gain.upset), 64'd1);
      expect_value("voted gain during the upset", 64'(gain[0][17]), 64'(gain_before));
      step();
      expect_value("copy repaired", 64'(dut.g_cell[17].u_gain.upset), 64'd0);
      expect_value("copy repaired, minimal", 64'(dut_minimal.g_cell[17].u_gain.upset), 64'd0);
      expect_value("voted gain after the upset", 64'(gain[0][17]), 64'(gain_before));
      idle(5);
      bus_read(RegUpsets);
      expect_value("upset count", 64'(read_data[0]), 64'(round + 1));
      bus_read(RegUpsets + 16'd1);
      idle($urandom_range(1, 20));
    end

    // Two registers upset in one cycle count two
    upset_marker = 2;
    upset_two_registers();
    expect_value("enable during the upset", 64'(ctrl[0].enable), 64'h7);
    step();
    idle(5);
    bus_read(RegUpsets);
    expect_value("upset count after a double upset", 64'(read_data[0]), 64'd8);
    bus_read(RegUpsets + 16'd1);
    idle(20);

    // Two registers of the weight set, outvoted and counted
    weights_before = ae_weights[0];
    upset_marker = 2;
    upset_weight_set();
    expect_value("weights during the upset", 64'(ae_weights[0] == weights_before), 64'd1);
    step();
    expect_value("weights after the upset", 64'(ae_weights[0] == weights_before), 64'd1);
    expect_value("weight copy repaired", 64'(|dut.g_ae.u_ae.upset), 64'd0);
    idle(5);
    bus_read(RegUpsets);
    expect_value("upset count after the weight set upset", 64'(read_data[0]), 64'd10);
    bus_read(RegUpsets + 16'd1);
    idle(20);
    foreach (mapped_addresses[i]) if (mapped_addresses[i] < 16'h0100) bus_read(mapped_addresses[i]);
  endtask

  // A weight or bias commit waits until the one before has reached the weight set and is at
  // least three cycles later. A bias low byte is read instead, because the minimal build
  // ignores it and the shadows of the two builds would then differ.
  function automatic logic ae_writable(logic [15:0] address, int last_commit);
    int base;
    base = ae_register(address);
    if (base < 0) return 1'b1;
    if (ae_is_bias(base) && (int'(address) - 16'h1000 == base)) return 1'b0;
    return (int'(cycle_count) - last_commit >= 3) && (m_ae_pending.size() == 0);
  endfunction

  task automatic test_random(int requests);
    logic [15:0] address;
    int last_cell_commit;
    int last_ae_commit;
    int gap;
    tick_enabled = 1'b1;
    traffic = 1'b1;
    last_cell_commit = -10;
    last_ae_commit = -10;
    for (int request = 0; request < requests; request++) begin
      case ($urandom_range(
          0, 9
      ))
        0: address = 16'($urandom_range(0, 16'h14FF));
        1: address = 16'($urandom);
        default: address = mapped_addresses[$urandom_range(0, mapped_addresses.size()-1)];
      endcase
      gap = $urandom_range(0, 2);
      if ((address inside {[16'h0100 : 16'h021F], [16'h0400 : 16'h063F]})
          && (request - last_cell_commit < 3)) begin
        gap = 2;
      end
      idle(gap);
      if (($urandom_range(0, 1) == 0) && ae_writable(address, last_ae_commit)) begin
        if (address inside {[16'h0100 : 16'h021F], [16'h0400 : 16'h063F]}) begin
          last_cell_commit = request;
        end
        if (ae_register(address) >= 0) last_ae_commit = int'(cycle_count);
        reg_req = '{valid: 1'b1, write: 1'b1, addr: address, wdata: 8'($urandom)};
      end else begin
        reg_req = '{valid: 1'b1, write: 1'b0, addr: address, wdata: '0};
      end
      buffer_apply = ($urandom_range(0, 30) == 0);
      if ($urandom_range(0, 60) == 0) request_link_reset = 1'b1;
      if ($urandom_range(0, 200) == 0) request_counter_reset = 1'b1;
      if ($urandom_range(0, 200) == 0) tick_enabled = 1'b0;
      if ($urandom_range(0, 20) == 0) tick_enabled = 1'b1;
      step();
    end
    idle(4);
  endtask

  task automatic test_midreset();
    for (int round = 0; round < 4; round++) begin
      test_random(1500);

      // Asynchronous assertion away from the clock edge
      #3;
      rst_n = 1'b0;
      tick_enabled = 1'b0;
      tick = '0;
      idle($urandom_range(1, 4));
      rst_n = 1'b1;

      // Access in the first cycle after reset
      read_expect(RegStatus, 8'h00);
      read_expect(RegEnable, 8'h07);
      foreach (mapped_addresses[i]) begin
        if ((mapped_addresses[i] < 16'h0100) || (mapped_addresses[i] >= 16'h0800)) begin
          bus_read(mapped_addresses[i]);
        end
      end
    end
  endtask

  // BUFFER ECC
  // Register image of an injection setting, fields as in the register-field table
  function automatic logic [31:0] inject_image(logic [5:0] index, logic [5:0] first,
                                               logic [5:0] second, logic armed, logic two);
    return {6'b0, two, armed, 2'b0, second, 2'b0, first, 2'b0, index};
  endfunction

  task automatic expect_inject(string what, logic [31:0] image);
    for (int build = 0; build < Builds; build++) begin
      expect_value($sformatf("%s: index, build %0d", what, build), 64'(inject[build].index),
                   64'(image[5:0]));
      expect_value($sformatf("%s: first, build %0d", what, build), 64'(inject[build].first),
                   64'(image[13:8]));
      expect_value($sformatf("%s: second, build %0d", what, build), 64'(inject[build].second),
                   64'(image[21:16]));
      expect_value($sformatf("%s: armed, build %0d", what, build), 64'(inject[build].armed),
                   64'(image[24]));
      expect_value($sformatf("%s: two, build %0d", what, build), 64'(inject[build].two),
                   64'(image[25]));
    end
    for (int b = 0; b < 4; b++) read_expect(RegEccInject + 16'(b), image[8*b+:8]);
  endtask

  task automatic upset_inject_copy(int copy_index, int bit_index);
    case (copy_index)
      0: begin
        forced_value[0] = 64'(dut.u_ecc_inject.g_copy[0].u_copy.stored) ^ (64'd1 << bit_index);
        force dut.u_ecc_inject.g_copy[0].u_copy.stored = forced_value[0][$bits(gdk_inject_t)-1:0];
      end
      1: begin
        forced_value[0] = 64'(dut.u_ecc_inject.g_copy[1].u_copy.stored) ^ (64'd1 << bit_index);
        force dut.u_ecc_inject.g_copy[1].u_copy.stored = forced_value[0][$bits(gdk_inject_t)-1:0];
      end
      default: begin
        forced_value[0] = 64'(dut.u_ecc_inject.g_copy[2].u_copy.stored) ^ (64'd1 << bit_index);
        force dut.u_ecc_inject.g_copy[2].u_copy.stored = forced_value[0][$bits(gdk_inject_t)-1:0];
      end
    endcase
    forced_value[1] = 64'(dut_minimal.u_ecc_inject.g_copy[1].u_copy.stored) ^ (64'd1 << bit_index);
    force dut_minimal.u_ecc_inject.g_copy[1].u_copy.stored = forced_value[1][$bits(
        gdk_inject_t
    )-1:0];
    #1;
    release dut.u_ecc_inject.g_copy[0].u_copy.stored;
    release dut.u_ecc_inject.g_copy[1].u_copy.stored;
    release dut.u_ecc_inject.g_copy[2].u_copy.stored;
    release dut_minimal.u_ecc_inject.g_copy[1].u_copy.stored;
  endtask

  task automatic test_ecc();
    logic [31:0] image;
    logic [31:0] written;
    logic [15:0] corrected;
    logic [15:0] uncorrectable;
    logic [ 3:0] words;
    tick_enabled = 1'b1;
    idle(4);

    // Every field written and read back, bits above the fields dropped
    for (int round = 0; round < 16; round++) begin
      written = $urandom;
      written[24] = round[0];
      write_bytes(RegEccInject, 64'(written), 4);
      image = inject_image(written[5:0], written[13:8], written[21:16], written[24], written[25]);
      expect_inject($sformatf("written 0x%08h", written), image);
    end
    write_bytes(RegEccInject, 64'hFFFF_FFFF, 4);
    expect_inject("every bit written", 32'h033F_3F3F);

    // Lower bytes wait in the shadow until byte 3
    write_bytes(RegEccInject, 64'h0000_0000, 4);
    bus_write(RegEccInject, 8'h29);
    bus_write(RegEccInject + 16'd1, 8'h2F);
    bus_write(RegEccInject + 16'd2, 8'h06);
    expect_inject("three bytes written", 32'h0);
    bus_write(RegEccInject + 16'd3, 8'h03);
    expect_inject("byte 3 committed", inject_image(6'd41, 6'd47, 6'd6, 1'b1, 1'b1));

    // The done pulse clears armed only
    inject_done = 1'b1;
    step();
    expect_inject("done pulse", inject_image(6'd41, 6'd47, 6'd6, 1'b0, 1'b1));
    inject_done = 1'b1;
    step();
    expect_inject("done pulse while disarmed", inject_image(6'd41, 6'd47, 6'd6, 1'b0, 1'b1));

    // A commit in the cycle of the done pulse wins, armed or not
    for (int armed = 0; armed < 2; armed++) begin
      bus_write(RegEccInject, 8'h05);
      bus_write(RegEccInject + 16'd1, 8'h10);
      bus_write(RegEccInject + 16'd2, 8'h20);
      reg_req = '{valid: 1'b1, write: 1'b1, addr: RegEccInject + 16'd3, wdata: 8'(armed)};
      inject_done = 1'b1;
      step();
      expect_inject($sformatf("commit of armed %0d with a done pulse", armed), inject_image(
                    6'd5, 6'd16, 6'd32, 1'(armed), 1'b0));
    end

    // A done pulse between the lower bytes and the commit
    bus_write(RegEccInject, 8'h01);
    bus_write(RegEccInject + 16'd1, 8'h02);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: RegEccInject + 16'd2, wdata: 8'h03};
    inject_done = 1'b1;
    step();
    expect_inject("done pulse before the commit", inject_image(6'd5, 6'd16, 6'd32, 1'b0, 1'b0));
    bus_write(RegEccInject + 16'd3, 8'h01);
    expect_inject("commit after a done pulse", inject_image(6'd1, 6'd2, 6'd3, 1'b1, 1'b0));

    // One upset copy is outvoted and counted
    for (int round = 0; round < 3; round++) begin
      upset_marker = 1;
      upset_inject_copy(round, $urandom_range(0, $bits(gdk_inject_t) - 1));
      expect_value("forced inject copy differs", 64'(dut.u_ecc_inject.upset), 64'd1);
      expect_value("voted inject during the upset", 64'(inject[0]), 64'(inject[1]));
      step();
      expect_value("inject copy repaired", 64'(dut.u_ecc_inject.upset), 64'd0);
      idle(5);
      bus_read(RegUpsets);
      expect_value("upset count", 64'(read_data[0]), 64'(round + 1));
      bus_read(RegUpsets + 16'd1);
    end
    expect_inject("after the upsets", inject_image(6'd1, 6'd2, 6'd3, 1'b1, 1'b0));

    // Status bit 5 is set in the cycle after the event and cleared by writing one
    fmt_status.uncorrectable = 4'd1;
    step();
    for (int build = 0; build < Builds; build++) begin
      expect_value("ecc_error after the event", 64'(ecc_error[build]), 64'd1);
    end
    bus_read(RegStatus);
    expect_value("status bit 5 after the event", 64'(read_data[0][5]), 64'd1);
    bus_write(RegStatus, 8'hDF);
    bus_read(RegStatus);
    expect_value("status bit 5 after writing zero to it", 64'(read_data[0][5]), 64'd1);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: RegStatus, wdata: 8'h20};
    fmt_status.uncorrectable = 4'd12;
    step();
    bus_read(RegStatus);
    expect_value("status bit 5, event with the clear", 64'(read_data[0][5]), 64'd1);
    bus_write(RegStatus, 8'h20);
    bus_read(RegStatus);
    expect_value("status bit 5 cleared", 64'(read_data[0][5]), 64'd0);
    for (int build = 0; build < Builds; build++) begin
      expect_value("ecc_error cleared", 64'(ecc_error[build]), 64'd0);
    end

    // Both counters wrap
    corrected = '0;
    uncorrectable = 16'd13;
    for (int cycle = 0; cycle < 6000; cycle++) begin
      words = 4'($urandom_range(0, MaxOutLanes));
      fmt_status.corrected = words;
      corrected += 16'(words);
      words = 4'($urandom_range(0, MaxOutLanes));
      fmt_status.uncorrectable = words;
      uncorrectable += 16'(words);
      step();
    end
    check_counter("EccCorrected", RegEccCorrected, corrected);
    check_counter("EccUncorrectable", RegEccUncorrectable, uncorrectable);
  endtask

  task automatic check_counter(string what, logic [15:0] address, logic [15:0] expected);
    bus_read(address);
    expect_value($sformatf("%s low byte", what), 64'(read_data[0]), 64'(expected[7:0]));
    bus_read(address + 16'd1);
    expect_value($sformatf("%s high byte", what), 64'(read_data[1]), 64'(expected[15:8]));
  endtask

  // MAIN
  string test_name;
  int    requests;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("REQUESTS=%d", requests)) requests = 20000;
    build_address_list();
    rst_n = 1'b0;
    reg_req = '0;
    buffer_apply = 1'b0;
    upset_marker = 0;
    tick = '0;
    timing_status = '0;
    align_status = '0;
    alloc_status = '0;
    fmt_status = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    checks_enabled = 1'b1;

    case (test_name)
      "reset": test_reset();
      "control": test_control();
      "cells": test_cells();
      "status": test_status();
      "unmapped": test_unmapped();
      "config": test_config();
      "upset": test_upset();
      "random": test_random(requests);
      "midreset": test_midreset();
      "ecc": test_ecc();
      "ae": test_ae();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(4);

    if (model_checks + directed_checks == 0) $fatal(1, "no checks made");
    if (model_errors + directed_errors != 0) begin
      $fatal(1, "TEST FAILED: %s errors=%0d", test_name, model_errors + directed_errors);
    end
    $display("TEST PASSED: %s checks=%0d", test_name, model_checks + directed_checks);
    $finish;
  end

endmodule

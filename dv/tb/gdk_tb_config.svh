class gdk_tb_config;

  int unsigned depth = 384;
  int unsigned lane_limit = 12;

  bit [2:0] enable = 3'b111;
  int unsigned out_lanes = 12;
  int unsigned reservation[3] = '{64, 64, 64};
  int unsigned cap[3] = '{96, 96, 96};
  int unsigned ref_latency = 4;
  int unsigned lock_good = 4;
  int unsigned lock_bad = 4;
  bit [1:0] mode[3] = '{0, 0, 0};
  bit [4:0] bc_count = 16;
  bit [7:0] rpt_period = 1;
  bit modes_built = 1'b1;
  bit [3:0] built = 4'b1111;  // Build register, bit 0 best choice, bit 3 autoencoder
  bit [2:0] ae_select;
  bit [3:0] ae_width = 4;  // AeWidth as written
  bit [3:0] ae_shift1;
  bit [4:0] ae_shift2;
  gdk_tb_ae_weights_t ae_weights;
  bit [35:0] dead_lanes;  // lanes out of delay range, known to the test only
  bit [47:0] mask[3];  // set bit removes the cell
  bit [11:0] gain[3][48];
  bit [21:0] threshold[3][48];

  function new();
    foreach (gain[m, c]) begin
      gain[m][c] = 12'h800;
      threshold[m][c] = 22'h3F_FFFF;
    end
    foreach (mask[m]) mask[m] = '0;
  endfunction

  function gdk_tb_config copy();
    gdk_tb_config other = new();
    other.depth = depth;
    other.lane_limit = lane_limit;
    other.enable = enable;
    other.out_lanes = out_lanes;
    other.reservation = reservation;
    other.cap = cap;
    other.ref_latency = ref_latency;
    other.lock_good = lock_good;
    other.lock_bad = lock_bad;
    other.mode = mode;
    other.bc_count = bc_count;
    other.rpt_period = rpt_period;
    other.modes_built = modes_built;
    other.built = built;
    other.ae_select = ae_select;
    other.ae_width = ae_width;
    other.ae_shift1 = ae_shift1;
    other.ae_shift2 = ae_shift2;
    other.ae_weights = ae_weights;
    other.dead_lanes = dead_lanes;
    other.mask = mask;
    other.gain = gain;
    other.threshold = threshold;
    return other;
  endfunction

  // DERIVED LIMITS
  function int unsigned modules_enabled();
    return enable[0] + enable[1] + enable[2];
  endfunction

  // A lane count out of range is taken as the nearest one built.
  function int unsigned lanes_used();
    if (out_lanes == 0) return 1;
    return (out_lanes > lane_limit) ? lane_limit : out_lanes;
  endfunction

  function int unsigned limit();
    return gdk_tb_format::occupancy_limit(depth, lanes_used());
  endfunction

  function int unsigned headroom();
    return gdk_tb_format::headroom(depth, lanes_used());
  endfunction

  function int pool();
    int reserved = 0;
    for (int m = 0; m < 3; m++) if (enable[m]) reserved += reservation[m];
    return int'(limit()) - reserved;
  endfunction

  function bit lanes_invalid();
    return out_lanes == 0 || out_lanes > lane_limit;
  endfunction

  // Causes in the order of the ConfigError register
  function bit [6:0] error_bits();
    int unsigned claimed = 0;
    bit [6:0] error = '0;
    for (int m = 0; m < 3; m++) begin
      if (enable[m]) begin
        claimed += reservation[m] + headroom();
        if (cap[m] < headroom()) error[0] = 1'b1;
      end
      if (mode[m] != 0 && (!modes_built || !built[mode[m]-1])) error[2] = 1'b1;
      if (ae_select[m] && (!modes_built || !built[3])) error[2] = 1'b1;
    end
    error[1] = claimed > limit();
    error[3] = lanes_invalid();
    error[4] = bc_count == 0 || bc_count > 16;
    error[5] = rpt_period == 0;
    error[6] = ae_width == 0 || ae_width > 8;
    return error;
  endfunction

  function bit config_error();
    return |error_bits();
  endfunction

  function void set_modes(bit [1:0] module0, bit [1:0] module1, bit [1:0] module2);
    mode = '{module0, module1, module2};
  endfunction

  // TRAFFIC SETTINGS
  function void set_threshold_all(bit [21:0] value);
    foreach (threshold[m, c]) threshold[m][c] = value;
  endfunction

  function void set_gain_all(bit [11:0] value);
    foreach (gain[m, c]) gain[m][c] = value;
  endfunction

  function void set_equal_limits(int unsigned reserve, int unsigned pool_cap);
    for (int m = 0; m < 3; m++) begin
      reservation[m] = reserve;
      cap[m] = pool_cap;
    end
  endfunction

  function string describe();
    return $sformatf(
        "enable=%b L=%0d R=%0d/%0d/%0d C=%0d/%0d/%0d D=%0d T=%0d H=%0d",
        enable,
        out_lanes,
        reservation[0],
        reservation[1],
        reservation[2],
        cap[0],
        cap[1],
        cap[2],
        ref_latency,
        limit(),
        headroom()
    );
  endfunction

endclass

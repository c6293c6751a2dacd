class gdk_tb_registers;

  gdk_i2c_bfm i2c;
  bit [6:0] device;
  int unsigned writes;
  int unsigned reads;
  int unsigned bus_bytes;  // device, address and data bytes of every access
  longint unsigned last_value;
  gdk_tb_stimulus stimulus;  // times the commits of the mode and latency registers

  function new(gdk_i2c_bfm i2c, bit [6:0] device);
    this.i2c = i2c;
    this.device = device;
  endfunction

  function void track(gdk_tb_stimulus stimulus);
    this.stimulus = stimulus;
    stimulus.i2c_vif = i2c.vif;
  endfunction

  // COMMIT TIMING
  // The target releases SDA once after each ACK of a write, and the release after the ACK of a
  // data byte is its commit cycle. The bytes after the three address bytes are data.
  function int unsigned expect_commits(bit [15:0] address, logic [7:0] data[$]);
    int unsigned first;
    if (stimulus == null) return 0;
    first = stimulus.releases;
    foreach (data[b]) begin
      bit [15:0] target = address + 16'(b);
      if (target inside {gdk_pkg::RegMode, gdk_pkg::RegBcCount, gdk_pkg::RegRptPeriod,
                         gdk_pkg::RegRefLatency, gdk_pkg::RegEccInject + 16'd3,
                         gdk_pkg::RegStatus, gdk_pkg::RegOutLanes,
                         [gdk_pkg::RegAeSelect : gdk_pkg::RegAeShift2]} ||
          gdk_tb_ae::weight_register(target) || gdk_tb_ae::bias_commit(target)) begin
        gdk_tb_commit entry = new();
        entry.address = target;
        entry.value = data[b];
        // The lower bytes come from the shadow, which the same write has just filled.
        if (target == gdk_pkg::RegEccInject + 16'd3 && b >= 3) begin
          entry.whole = {data[b], data[b-1], data[b-2], data[b-3]};
        end
        if (gdk_tb_ae::bias_commit(target)) begin
          if (b == 0) $error("I2C write: bias %04h committed without its low byte", target);
          else entry.whole = {data[b], data[b-1]};
        end
        stimulus.awaited[first+4+b] = entry;
      end
    end
    return first;
  endfunction

  function void check_commits(int unsigned first, int unsigned bytes);
    bit missed = 1'b0;
    if (stimulus == null) return;
    foreach (stimulus.awaited[release_index]) begin
      if (release_index <= first + 3 + bytes) missed = 1'b1;
    end
    if (i2c.last_acked && (missed || stimulus.releases != first + 3 + bytes)) begin
      $error("I2C write: %0d SDA releases where %0d acknowledges were due, commit cycle unknown",
             stimulus.releases - first, 3 + bytes);
    end
    for (int unsigned index = first + 1; index <= first + 3 + bytes; index++) begin
      if (stimulus.awaited.exists(index)) stimulus.awaited.delete(index);
    end
  endfunction

  // Multi-byte registers are little endian and commit with their last byte.
  task write(bit [15:0] address, longint unsigned value, int unsigned bytes);
    logic [7:0] data[$];
    for (int b = 0; b < bytes; b++) data.push_back(8'(value >> (8 * b)));
    write_bytes(address, data);
  endtask

  task write_bytes(bit [15:0] address, logic [7:0] data[$]);
    int unsigned first = expect_commits(address, data);
    i2c.write(device, address, data);
    check_commits(first, data.size());
    writes++;
    bus_bytes += 3 + data.size();
  endtask

  task read(bit [15:0] address, int unsigned bytes, output longint unsigned value);
    logic [7:0] data[$];
    i2c.read(device, address, bytes, data);
    bus_bytes += 4 + bytes;
    value = 0;
    foreach (data[b]) value |= longint'(data[b]) << (8 * b);
    reads++;
  endtask

  // SETTINGS
  task write_staged(gdk_tb_config settings);
    write(gdk_pkg::RegEnable, settings.enable, 1);
    write(gdk_pkg::RegOutLanes, settings.out_lanes, 1);
    for (int m = 0; m < 3; m++) begin
      write(gdk_pkg::RegReservation + 2 * m, settings.reservation[m], 2);
      write(gdk_pkg::RegCap + 2 * m, settings.cap[m], 2);
    end
  endtask

  task write_link(gdk_tb_config settings);
    write(gdk_pkg::RegRefLatency, settings.ref_latency, 1);
    write(gdk_pkg::RegLockGood, settings.lock_good, 1);
    write(gdk_pkg::RegLockBad, settings.lock_bad, 1);
  endtask

  task write_masks(gdk_tb_config settings);
    for (int m = 0; m < 3; m++) write(gdk_pkg::RegMask + 8 * m, settings.mask[m], 6);
  endtask

  task write_modes(gdk_tb_config settings);
    write(gdk_pkg::RegMode, {settings.mode[2], settings.mode[1], settings.mode[0]}, 1);
    write(gdk_pkg::RegBcCount, settings.bc_count, 1);
    write(gdk_pkg::RegRptPeriod, settings.rpt_period, 1);
  endtask

  // AUTOENCODER
  // The settings that differ go in one write, a byte each, and commit one after another.
  task write_autoencoder(gdk_tb_config settings, gdk_tb_config chip);
    bit [7:0] wanted[4] = '{
        {5'd0, settings.ae_select},
        {4'd0, settings.ae_width},
        {4'd0, settings.ae_shift1},
        {3'd0, settings.ae_shift2}
    };
    bit [7:0] held[4] = '{
        {5'd0, chip.ae_select}, {4'd0, chip.ae_width}, {4'd0, chip.ae_shift1}, {3'd0, chip.ae_shift2}
    };
    int first = -1;
    int last = -1;
    logic [7:0] data[$];
    foreach (wanted[b]) begin
      if (wanted[b] != held[b]) begin
        if (first < 0) first = b;
        last = b;
      end
    end
    if (first < 0) return;
    for (int b = first; b <= last; b++) data.push_back(wanted[b]);
    write_bytes(gdk_pkg::RegAeSelect + 16'(first), data);
  endtask

  // Only the weights and biases that differ from what the chip holds, in runs of consecutive
  // registers, since an I2C byte takes over a hundred crossings
  task write_weights(gdk_tb_config settings, gdk_tb_config chip);
    int unsigned w = 0;
    while (w < 216) begin
      if (gdk_tb_ae::conv_weight(settings.ae_weights, w) != gdk_tb_ae::conv_weight(chip.ae_weights, w)) begin
        logic [7:0] data[$];
        int unsigned first = w;
        while (w < 216 && gdk_tb_ae::conv_weight(settings.ae_weights, w) !=
               gdk_tb_ae::conv_weight(chip.ae_weights, w)) begin
          data.push_back(8'(gdk_tb_ae::conv_weight(settings.ae_weights, w) & 63));
          w++;
        end
        write_bytes(gdk_pkg::RegAeConvWeight + 16'(first), data);
      end else begin
        w++;
      end
    end
    w = 0;
    while (w < 512) begin
      if (gdk_tb_ae::dense_weight(settings.ae_weights, w) != gdk_tb_ae::dense_weight(chip.ae_weights, w)) begin
        logic [7:0] data[$];
        int unsigned first = w;
        while (w < 512 && gdk_tb_ae::dense_weight(settings.ae_weights, w) !=
               gdk_tb_ae::dense_weight(chip.ae_weights, w)) begin
          data.push_back(8'(gdk_tb_ae::dense_weight(settings.ae_weights, w) & 63));
          w++;
        end
        write_bytes(gdk_pkg::RegAeDenseWeight + 16'(first), data);
      end else begin
        w++;
      end
    end
    for (int f = 0; f < 8; f++) begin
      if (settings.ae_weights.conv_bias[f] != chip.ae_weights.conv_bias[f])
        write(gdk_pkg::RegAeConvBias + 16'(2 * f), 16'(settings.ae_weights.conv_bias[f]), 2);
    end
    for (int n = 0; n < 16; n++) begin
      if (settings.ae_weights.dense_bias[n] != chip.ae_weights.dense_bias[n])
        write(gdk_pkg::RegAeDenseBias + 16'(2 * n), 16'(settings.ae_weights.dense_bias[n]), 2);
    end
  endtask

  // Every register that differs from what the chip holds, one write each
  task write_changes(gdk_tb_config settings, gdk_tb_config chip);
    if (settings.enable != chip.enable) write(gdk_pkg::RegEnable, settings.enable, 1);
    if (settings.out_lanes != chip.out_lanes) write(gdk_pkg::RegOutLanes, settings.out_lanes, 1);
    for (int m = 0; m < 3; m++) begin
      if (settings.reservation[m] != chip.reservation[m])
        write(gdk_pkg::RegReservation + 16'(2 * m), settings.reservation[m], 2);
      if (settings.cap[m] != chip.cap[m]) write(gdk_pkg::RegCap + 16'(2 * m), settings.cap[m], 2);
      if (settings.mask[m] != chip.mask[m]) write(gdk_pkg::RegMask + 16'(8 * m), settings.mask[m], 6);
    end
    if (settings.ref_latency != chip.ref_latency)
      write(gdk_pkg::RegRefLatency, settings.ref_latency, 1);
    if (settings.lock_good != chip.lock_good) write(gdk_pkg::RegLockGood, settings.lock_good, 1);
    if (settings.lock_bad != chip.lock_bad) write(gdk_pkg::RegLockBad, settings.lock_bad, 1);
    if (settings.mode != chip.mode)
      write(gdk_pkg::RegMode, {settings.mode[2], settings.mode[1], settings.mode[0]}, 1);
    if (settings.bc_count != chip.bc_count) write(gdk_pkg::RegBcCount, settings.bc_count, 1);
    if (settings.rpt_period != chip.rpt_period) write(gdk_pkg::RegRptPeriod, settings.rpt_period, 1);
    write_cells(settings, chip);
    write_autoencoder(settings, chip);
    write_weights(settings, chip);
  endtask

  // Only the cells that differ from what the chip holds, in runs of consecutive cells
  task write_cells(gdk_tb_config settings, gdk_tb_config chip);
    for (int m = 0; m < 3; m++) begin
      int c = 0;
      while (c < 48) begin
        if (settings.gain[m][c] != chip.gain[m][c]) begin
          logic [7:0] data[$];
          int first = c;
          while (c < 48 && settings.gain[m][c] != chip.gain[m][c]) begin
            data.push_back(settings.gain[m][c][7:0]);
            data.push_back(8'(settings.gain[m][c][11:8]));
            c++;
          end
          write_bytes(gdk_pkg::RegGain + 2 * (48 * m + first), data);
        end else begin
          c++;
        end
      end
      c = 0;
      while (c < 48) begin
        if (settings.threshold[m][c] != chip.threshold[m][c]) begin
          logic [7:0] data[$];
          int first = c;
          while (c < 48 && settings.threshold[m][c] != chip.threshold[m][c]) begin
            for (int b = 0; b < 4; b++)
            data.push_back(8'(32'(settings.threshold[m][c]) >> (8 * b)));
            c++;
          end
          write_bytes(gdk_pkg::RegThreshold + 4 * (48 * m + first), data);
        end else begin
          c++;
        end
      end
    end
  endtask

endclass

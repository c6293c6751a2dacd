class gdk_tb_registers;

  gdk_i2c_bfm i2c;
  bit [6:0] device;
  int unsigned writes;
  int unsigned reads;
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
                         gdk_pkg::RegStatus, gdk_pkg::RegOutLanes}) begin
        gdk_tb_commit entry = new();
        entry.address = target;
        entry.value = data[b];
        // The lower bytes come from the shadow, which the same write has just filled.
        if (target == gdk_pkg::RegEccInject + 16'd3 && b >= 3) begin
          entry.whole = {data[b], data[b-1], data[b-2], data[b-3]};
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
  endtask

  task read(bit [15:0] address, int unsigned bytes, output longint unsigned value);
    logic [7:0] data[$];
    i2c.read(device, address, bytes, data);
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

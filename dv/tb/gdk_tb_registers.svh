class gdk_tb_registers;

  gdk_i2c_bfm i2c;
  bit [6:0] device;
  int unsigned writes;
  int unsigned reads;
  longint unsigned last_value;

  function new(gdk_i2c_bfm i2c, bit [6:0] device);
    this.i2c = i2c;
    this.device = device;
  endfunction

  // Multi-byte registers are little endian and commit with their last byte.
  task write(bit [15:0] address, longint unsigned value, int unsigned bytes);
    logic [7:0] data[$];
    for (int b = 0; b < bytes; b++) data.push_back(8'(value >> (8 * b)));
    i2c.write(device, address, data);
    writes++;
  endtask

  task write_bytes(bit [15:0] address, logic [7:0] data[$]);
    i2c.write(device, address, data);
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

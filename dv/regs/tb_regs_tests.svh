// HELPERS
localparam logic [31:0] InjectFields = 32'h033F_3F3F;  // two, armed, second, first, index
localparam int unsigned InjectBits = 20;  // stored bits of the injection register

task automatic expect_bytes(string what, logic [15:0] addr, logic [7:0] expected[$]);
  logic [7:0] data[$];
  reg_read(addr, expected.size(), data);
  foreach (expected[index]) begin
    if (index < data.size()) begin
      check($sformatf("%s (0x%04h)", what, addr + 16'(index)), 64'(data[index]),
            64'(expected[index]));
    end
  end
endtask

task automatic expect_zero_bytes(string what, logic [15:0] addr, int unsigned count);
  logic [7:0] expected[$];
  for (int unsigned index = 0; index < count; index++) expected.push_back(8'h00);
  expect_bytes(what, addr, expected);
endtask

task automatic wait_cycle();
  @(driver_step);
endtask

function automatic setting_t default_setting();
  setting_t setting;
  setting.enable = 3'b111;
  setting.lanes = 12;
  setting.bc_count = 16;
  setting.rpt_period = 1;
  setting.mode = 8'h00;
  setting.ae_select = '0;
  setting.ae_width = 4;
  for (int m = 0; m < MaxModules; m++) begin
    setting.reservation[m] = 64;
    setting.cap[m] = 96;
  end
  return setting;
endfunction

task automatic expect_config_error(string what, setting_t setting);
  logic [63:0] value;
  logic [ 6:0] expected;
  expected = expected_error(setting);
  read_value(RegStatus, 2, value);
  check($sformatf("%s: RegConfigError", what), 64'(value[15:8]), 64'(expected));
  check($sformatf("%s: RegStatus config error", what), 64'(value[StConfigError]),
        64'(expected != 0));
endtask

task automatic write_setting(setting_t setting);
  logic [7:0] data[$];
  data = {};
  for (int m = 0; m < MaxModules; m++) begin
    data.push_back(setting.reservation[m][7:0]);
    data.push_back(8'(setting.reservation[m] >> 8));
  end
  reg_write(RegReservation, data);
  data = {};
  for (int m = 0; m < MaxModules; m++) begin
    data.push_back(setting.cap[m][7:0]);
    data.push_back(8'(setting.cap[m] >> 8));
  end
  reg_write(RegCap, data);
  reg_write(RegEnable, {8'(setting.enable), 8'(setting.lanes)});
  reg_write(RegMode, {setting.mode, 8'(setting.bc_count), 8'(setting.rpt_period)});
endtask

// Packets framed since a given index, as counts of kept cells
function automatic void count_packets(int unsigned first, output int unsigned total,
                                      output int unsigned with_count[int unsigned]);
  total = 0;
  with_count.delete();
  for (int unsigned index = first; index < packets.size(); index++) begin
    total++;
    if (with_count.exists(packets[index].count)) with_count[packets[index].count]++;
    else with_count[packets[index].count] = 1;
  end
endfunction

// Every packet since first has count 0 or the given count, and some have the given count
task automatic expect_module_count(string what, int unsigned first, int unsigned count);
  int unsigned total;
  int unsigned with_count[int unsigned];
  count_packets(first, total, with_count);
  check_true($sformatf("%s: no packets", what), total > 0);
  foreach (with_count[value]) begin
    check_true($sformatf("%s: %0d packets with count %0d", what, with_count[value], value),
               value == 0 || value == count);
  end
  if (count != 0) begin
    check_true($sformatf("%s: no packet with count %0d", what, count), with_count.exists(count));
  end
endtask

// 1. RESET VALUES
task automatic test_reset_values();
  logic [7:0] build;
  int cells[4] = '{0, 47, 48, 143};

  build = GDK_CFG_BUILD.autoencoder ? 8'h0F : 8'h00;
  expect_bytes("identity", RegChipId, '{ChipIdValue, 8'h03, build, 0, 0, 0, 0, 0});
  expect_bytes("control", RegEnable,
               '{8'h07, 8'd12, 8'd4, 8'd4, 8'd4, 8'd0, 8'd16, 8'd1, 0, 0, 0, 0, 8'h00, 8'd4, 0, 0});
  expect_bytes("reservations and caps", RegReservation,
               '{8'h40, 0, 8'h40, 0, 8'h40, 0, 0, 0, 8'h60, 0, 8'h60, 0, 8'h60, 0, 0, 0});
  expect_zero_bytes("masks", RegMask, 24);
  foreach (cells[index]) begin
    expect_value($sformatf("gain %0d", cells[index]), RegGain + 16'(2 * cells[index]), 2, 'h800);
    expect_value($sformatf("threshold %0d", cells[index]), RegThreshold + 16'(4 * cells[index]), 4,
                 'h3F_FFFF);
  end

  // Status before the first strobe
  expect_zero_bytes("status", RegStatus, 32);
  expect_zero_bytes("ECC counters", RegEccCorrected, 4);
  expect_zero_bytes("module counters", RegModuleCounters, 3 * ModCntStride);
  expect_zero_bytes("snapshot words", RegSnapWord, 16);
  expect_zero_bytes("snapshot counters", RegSnapBunch, 9);

  // Unmapped addresses
  reg_write(16'h0003, {8'hFF});
  reg_write(16'h000E, {8'hA5});
  reg_write(16'h0026, {8'h5A, 8'hC3});
  reg_write(RegGain + 16'(2 * TotalCells), {8'hFF, 8'hFF});
  reg_write(RegThreshold + 16'(4 * TotalCells), {8'hFF, 8'hFF, 8'hFF, 8'hFF});
  reg_write(16'h0A00, {8'h12});
  reg_write(16'hFFFF, {8'h34});
  reg_write(RegChipId, {8'h00, 8'h00, 8'h00});
  expect_bytes("identity after writes", RegChipId, '{ChipIdValue, 8'h03, build, 0});
  expect_bytes("unmapped after writes", 16'h000E, '{0, 0});
  expect_bytes("unmapped after writes", 16'h0026, '{0, 0});
  expect_zero_bytes("unmapped after writes", RegGain + 16'(2 * TotalCells), 2);
  expect_zero_bytes("unmapped after writes", RegThreshold + 16'(4 * TotalCells), 4);
  expect_zero_bytes("unmapped after writes", 16'h0A00, 1);
  expect_zero_bytes("unmapped after writes", 16'hFFFF, 1);
  expect_bytes("control after unmapped writes", RegEnable, '{8'h07, 8'd12, 8'd4, 8'd4});
  expect_zero_bytes("injection register after unmapped writes", RegEccInject, 4);

  // Phase locked once strobes run
  start_traffic(1'b0);
  wait_crossings(4);
  expect_value("status with the phase fixed", RegStatus, 1, 64'(1 << StPhaseLocked));
endtask

// 2. WRITE AND READ BACK
task automatic test_write_read();
  logic [7:0] control[$];
  logic [63:0] old_value;
  logic [63:0] new_value;
  logic [8:0] occupancy[6];
  logic [7:0] bytes[$];
  logic [47:0] mask[MaxModules];
  int cells[8];
  logic [GainW-1:0] gain[8];
  logic [ThrW-1:0] threshold[8];
  logic [31:0] inject;
  int unsigned first;
  int unsigned staged_lanes;
  int sent;

  // Control bytes
  control = {
    8'($urandom_range(7, 0)),
    8'($urandom_range(12, 1)),
    8'($urandom_range(15, 0)),
    8'($urandom_range(15, 1)),
    8'($urandom_range(15, 1)),
    8'($urandom_range(63, 0)),
    8'($urandom_range(16, 1)),
    8'($urandom_range(255, 1))
  };
  reg_write(RegEnable, control);
  expect_bytes("control", RegEnable, control);

  // Reservations and caps in one burst, across the unmapped bytes between them
  bytes = {};
  for (int index = 0; index < 6; index++) begin
    occupancy[index] = 9'($urandom);
    bytes.push_back(occupancy[index][7:0]);
    bytes.push_back(8'(occupancy[index][8]));
    if (index == 2) bytes = {bytes, 8'hFF, 8'hFF};
  end
  reg_write(RegReservation, bytes);
  for (int index = 0; index < 6; index++) begin
    expect_value("reservation or cap",
                 ((index < 3) ? RegReservation : RegCap) + 16'(2 * (index % 3)), 2,
                 64'(occupancy[index]));
  end
  expect_zero_bytes("gap after the reservations", RegReservation + 16'd6, 2);

  // Masks
  for (int m = 0; m < MaxModules; m++) begin
    mask[m] = {16'($urandom), 32'($urandom)};
    write_value(RegMask + 16'(8 * m), 6, 64'(mask[m]));
  end
  for (int m = 0; m < MaxModules; m++) begin
    expect_value($sformatf("mask %0d", m), RegMask + 16'(8 * m), 6, 64'(mask[m]));
  end

  // Injection register, every field random and armed with the crossing phase not yet running
  inject = {$urandom_range(3, 0), 24'($urandom)};
  write_value(RegEccInject, 4, 64'(inject));
  expect_value("injection register", RegEccInject, 4, 64'(inject & InjectFields));

  // Gains and thresholds
  cells = '{0, 47, 48, 143, 0, 0, 0, 0};
  for (int index = 4; index < 8; index++) cells[index] = $urandom_range(142, 1);
  for (int index = 0; index < 8; index++) begin
    gain[index] = GainW'($urandom);
    threshold[index] = ThrW'($urandom);
    write_value(RegGain + 16'(2 * cells[index]), 2, 64'(gain[index]));
    write_value(RegThreshold + 16'(4 * cells[index]), 4, 64'(threshold[index]));
  end
  for (int index = 0; index < 8; index++) begin
    // A later write to the same cell wins
    for (int later = index + 1; later < 8; later++) begin
      if (cells[later] == cells[index]) begin
        gain[index] = gain[later];
        threshold[index] = threshold[later];
      end
    end
    expect_value($sformatf("gain %0d", cells[index]), RegGain + 16'(2 * cells[index]), 2,
                 64'(gain[index]));
    expect_value($sformatf("threshold %0d", cells[index]), RegThreshold + 16'(4 * cells[index]), 4,
                 64'(threshold[index]));
  end

  // Bits above the width read as zero
  reg_write(RegEnable, {8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF});
  expect_bytes("control, every bit written", RegEnable,
               '{8'h07, 8'h0F, 8'h0F, 8'h0F, 8'h0F, 8'h3F, 8'h1F, 8'hFF});
  write_value(RegReservation + 16'd4, 2, 64'hFFFF);
  expect_value("reservation, every bit written", RegReservation + 16'd4, 2, 64'h1FF);
  write_value(RegGain + 16'd286, 2, 64'hFFFF);
  expect_value("gain, every bit written", RegGain + 16'd286, 2, 64'hFFF);
  write_value(RegThreshold + 16'd572, 4, 64'hFFFF_FFFF);
  expect_value("threshold, every bit written", RegThreshold + 16'd572, 4, 64'h3F_FFFF);
  write_value(RegThreshold + 16'd572, 4, 64'hFF00_0000);
  expect_value("threshold, only bits above the width", RegThreshold + 16'd572, 4, 64'h0);
  write_value(RegEccInject, 4, 64'hFFFF_FFFF);
  expect_value("injection register, every bit written", RegEccInject, 4, 64'(InjectFields));
  write_value(RegEccInject, 4, 64'(~InjectFields));
  expect_value("injection register, only bits above the fields", RegEccInject, 4, 64'h0);

  // Multi-byte commit on the highest byte
  read_value(RegCap + 16'd2, 2, old_value);
  new_value = 64'(9'(old_value) ^ 9'h1A5);
  reg_write(RegCap + 16'd2, {new_value[7:0]});
  expect_value("cap after its low byte", RegCap + 16'd2, 2, old_value);
  reg_write(RegCap + 16'd3, {new_value[15:8]});
  expect_value("cap after its high byte", RegCap + 16'd2, 2, new_value);

  read_value(RegThreshold + 16'd20, 4, old_value);
  new_value = 64'(ThrW'(old_value) ^ 22'h2A_5A5A);
  reg_write(RegThreshold + 16'd20, {new_value[7:0], new_value[15:8], new_value[23:16]});
  expect_value("threshold after three bytes", RegThreshold + 16'd20, 4, old_value);
  reg_write(RegThreshold + 16'd23, {new_value[31:24]});
  expect_value("threshold after its last byte", RegThreshold + 16'd20, 4, new_value);

  read_value(RegMask + 16'd8, 6, old_value);
  new_value = old_value ^ 64'h0000_8421_0F0F_F0F0;
  write_value(RegMask + 16'd8, 5, new_value);
  expect_value("mask after five bytes", RegMask + 16'd8, 6, old_value);
  reg_write(RegMask + 16'd13, {new_value[47:40]});
  expect_value("mask after its last byte", RegMask + 16'd8, 6, new_value);

  read_value(RegEccInject, 4, old_value);
  new_value = 64'(InjectFields & (32'(old_value) ^ 32'h0325_1A2C));
  reg_write(RegEccInject, {new_value[7:0], new_value[15:8], new_value[23:16]});
  expect_value("injection register after three bytes", RegEccInject, 4, old_value);
  reg_write(RegEccInject + 16'd3, {new_value[31:24]});
  expect_value("injection register after its last byte", RegEccInject, 4, new_value);

  // Unmapped writes between the bytes of a register leave its shadow alone
  reg_write(RegThreshold + 16'd40, {8'h11, 8'h22, 8'h33});
  reg_write(16'h0A00, {8'h99, 8'h98, 8'h97});
  reg_write(RegChipId + 16'd4, {8'h96});
  reg_write(RegThreshold + 16'd43, {8'h00});
  expect_value("threshold 10 committed across unmapped writes", RegThreshold + 16'd40, 4,
               64'h33_2211);

  // Chip reset restores what was written
  chip_reset();
  expect_bytes("control after a chip reset", RegEnable,
               '{8'h07, 8'd12, 8'd4, 8'd4, 8'd4, 8'd0, 8'd16, 8'd1});
  expect_value("mask 1 after a chip reset", RegMask + 16'd8, 6, 0);
  expect_value("threshold 5 after a chip reset", RegThreshold + 16'd20, 4, 64'h3F_FFFF);
  expect_value("injection register after a chip reset", RegEccInject, 4, 0);

  // Commit seen from the data path
  fixed_codes = 1'b1;
  fixed_code  = 7'h40;  // linear 16384 at unity gain
  start_traffic(1'b1);
  wait_crossings(40);
  first = packets.size();
  wait_crossings(16);
  expect_module_count("default thresholds", first, 0);

  reg_write(RegThreshold + 16'd20, {8'h00, 8'h00, 8'h00});
  wait_crossings(4);
  first = packets.size();
  wait_crossings(16);
  expect_module_count("threshold of cell 5 after three bytes", first, 0);
  reg_write(RegThreshold + 16'd23, {8'h00});
  wait_crossings(8);
  first = packets.size();
  wait_crossings(16);
  expect_module_count("threshold of cell 5 committed", first, 1);

  // Cell 6 sits just above the unity-gain value, so the gain decides
  write_value(RegThreshold + 16'd24, 4, 64'h4001);
  wait_crossings(8);
  first = packets.size();
  wait_crossings(16);
  expect_module_count("threshold of cell 6 above the value", first, 1);
  reg_write(RegGain + 16'd12, {8'h01});
  wait_crossings(4);
  first = packets.size();
  wait_crossings(16);
  expect_module_count("gain of cell 6 after its low byte", first, 1);
  reg_write(RegGain + 16'd13, {8'h08});
  wait_crossings(8);
  first = packets.size();
  wait_crossings(16);
  expect_module_count("gain of cell 6 committed", first, 2);

  // Staged settings read back at once and apply at the buffer switch
  staged_lanes = $urandom_range(11, 6);
  reg_write(RegReservation, {8'd32, 8'd0, 8'd32, 8'd0, 8'd32, 8'd0});
  reg_write(RegEnable, {8'b011, 8'(staged_lanes)});
  expect_bytes("staged enables and lane count", RegEnable, '{8'b011, 8'(staged_lanes)});
  expect_bytes("staged reservations", RegReservation, '{8'd32, 8'd0, 8'd32, 8'd0, 8'd32, 8'd0});
  expect_value("configuration error of the staged setting", RegConfigError, 1, 0);
  wait_crossings(2 * StatusPeriod);
  check("lane count before the buffer reset", 64'(lanes_in_force), 64'd12);
  check("applied rows before the buffer reset", 64'(applied_rows.size()), 64'd0);
  send_command(FcBufferReset, sent);
  wait_crossings(4 * StatusPeriod);
  check("applied rows after the buffer reset", 64'(applied_rows.size()), 64'd1);
  check("lane count after the buffer reset", 64'(lanes_in_force), 64'(staged_lanes));
  first = packets.size();
  wait_crossings(20);
  expect_framing("modules 0 and 1 at the new lane count", first, 2, 2);
endtask

// 3. CONFIGURATION ERROR
task automatic test_config_error();
  setting_t setting;
  int module_index;

  setting = default_setting();
  expect_config_error("reset setting", setting);

  // Reservations of 128 leave no headroom
  for (int m = 0; m < MaxModules; m++) setting.reservation[m] = 128;
  write_setting(setting);
  expect_config_error("reservations 128/128/128", setting);
  setting = default_setting();
  write_setting(setting);
  expect_config_error("back to the reset setting", setting);

  // Caps at and below the headroom at every lane count
  module_index = $urandom_range(MaxModules - 1, 0);
  for (int unsigned cap = Headroom - 1; cap <= Headroom; cap++) begin
    setting.cap[module_index] = cap;
    write_value(RegCap + 16'(2 * module_index), 2, 64'(cap));
    for (int unsigned lanes = 2; lanes <= 12; lanes++) begin
      setting.lanes = lanes;
      reg_write(RegOutLanes, {8'(lanes)});
      expect_config_error($sformatf("cap %0d of module %0d at %0d lanes", cap, module_index, lanes),
                          setting);
    end
  end
  setting = default_setting();
  write_setting(setting);

  // Lane counts out of range or too few for three modules
  foreach (setting.cap[m]) setting.cap[m] = Headroom;
  for (int m = 0; m < MaxModules; m++) setting.reservation[m] = 0;
  write_setting(setting);
  expect_config_error("three modules, no reservation", setting);
  for (int unsigned lanes = 0; lanes <= 15; lanes++) begin
    if (lanes inside {2, [4 : 12]} && ($urandom_range(3, 0) != 0)) continue;
    setting.lanes = lanes;
    reg_write(RegOutLanes, {8'(lanes)});
    expect_config_error($sformatf("three modules at %0d lanes", lanes), setting);
  end

  // One module at two lanes, at and past the limit
  setting.enable = 3'b001 << $urandom_range(MaxModules - 1, 0);
  setting.lanes  = 2;
  for (
      int unsigned reserved = limit_words(2) - Headroom - 1;
      reserved <= limit_words(2) - Headroom + 1;
      reserved++
  ) begin
    for (int m = 0; m < MaxModules; m++) setting.reservation[m] = reserved;
    write_setting(setting);
    expect_config_error($sformatf("one module at two lanes, reservation %0d", reserved), setting);
  end

  // Lane counts 0 and 13 to 15 against the limits of 1 and 12 lanes
  setting = default_setting();
  for (int m = 0; m < MaxModules; m++) begin
    setting.reservation[m] = 0;
    setting.cap[m] = 36;
  end
  setting.lanes = 1;
  write_setting(setting);
  expect_config_error("three modules at one lane, caps 36", setting);
  setting.lanes = 0;
  reg_write(RegOutLanes, {8'd0});
  expect_config_error("three modules at lane count 0, caps 36", setting);
  module_index = $urandom_range(MaxModules - 1, 0);
  setting.cap[module_index] = 10;
  write_value(RegCap + 16'(2 * module_index), 2, 64'd10);
  expect_config_error($sformatf("lane count 0, cap 10 of module %0d", module_index), setting);

  setting.cap[module_index] = 36;
  setting.lanes = 13;
  write_setting(setting);
  expect_config_error("three modules at lane count 13, caps 36", setting);
  for (int unsigned lanes = 14; lanes <= 15; lanes++) begin
    setting.lanes = lanes;
    reg_write(RegOutLanes, {8'(lanes)});
    expect_config_error($sformatf("three modules at lane count %0d, caps 36", lanes), setting);
  end

  for (int m = 0; m < MaxModules; m++) begin
    setting.reservation[m] = 92;
    setting.cap[m] = 40;
  end
  setting.lanes = 13;
  write_setting(setting);
  expect_config_error("reservations 92/92/92 at lane count 13", setting);
  for (int unsigned lanes = 14; lanes <= 15; lanes++) begin
    setting.lanes = lanes;
    reg_write(RegOutLanes, {8'(lanes)});
    expect_config_error($sformatf("reservations 92/92/92 at lane count %0d", lanes), setting);
  end
  setting.lanes = 12;
  reg_write(RegOutLanes, {8'd12});
  expect_config_error("reservations 92/92/92 at 12 lanes", setting);
  setting = default_setting();
  write_setting(setting);
  expect_config_error("reset setting after the clamped lane counts", setting);

  // Best-choice counts and repeater periods
  setting = default_setting();
  write_setting(setting);
  for (int unsigned count = 0; count <= 17; count += 17) begin
    setting.bc_count = count;
    reg_write(RegBcCount, {8'(count)});
    expect_config_error($sformatf("bc count %0d", count), setting);
  end
  setting.bc_count = $urandom_range(16, 1);
  reg_write(RegBcCount, {8'(setting.bc_count)});
  expect_config_error($sformatf("bc count %0d", setting.bc_count), setting);
  setting.rpt_period = 0;
  reg_write(RegRptPeriod, {8'd0});
  expect_config_error("repeat period 0", setting);
  setting.rpt_period = $urandom_range(255, 1);
  reg_write(RegRptPeriod, {8'(setting.rpt_period)});
  expect_config_error($sformatf("repeat period %0d", setting.rpt_period), setting);

  // Modes, an error only where the unit is not built
  for (int mode = 1; mode <= 3; mode++) begin
    setting.mode = 8'(mode << (2 * $urandom_range(MaxModules - 1, 0)));
    reg_write(RegMode, {setting.mode});
    expect_config_error($sformatf("mode 0x%02h", setting.mode), setting);
  end

  // Several causes at once, then a valid setting clears them
  setting.lanes = 3;
  setting.rpt_period = 0;
  setting.bc_count = 0;
  write_setting(setting);
  expect_config_error("several causes", setting);
  start_traffic(1'b0);
  wait_crossings(2 * StatusPeriod);
  check("status word config error", 64'(last_status.config_error), 64'd1);
  setting = default_setting();
  write_setting(setting);
  expect_config_error("valid setting", setting);
  wait_crossings(2 * StatusPeriod);
  check("status word config error cleared", 64'(last_status.config_error), 64'd0);
endtask

// 4. FIRST CYCLE AFTER A RESET
// Queues a command and a snapshot behind it, then starts an I2C write in the first cycle of the
// crossing where the command acts, which is also the crossing that sends the snapshot word.
task automatic access_after(string what, logic [7:0] command, logic [15:0] addr, logic [7:0] value);
  int unsigned target;
  int acts;
  target = fc_sent + fc_queue.size() + 1;
  fc_queue.push_back(command);
  fc_queue.push_back(FcSnapshot);
  while (!(fc_sent >= target && !in_phase)) wait_cycle();
  acts = fc_sent_crossing + 1;
  reg_write(addr, {value});
  check($sformatf("%s: I2C write acknowledged", what), 64'(bfm.last_acked), 64'd1);
  expect_value($sformatf("%s: written value", what), addr, 1, 64'(value));
  expect_snapshot(what, acts + 1, 0);
endtask

// Names the crossing that drove a word, for the error message
function automatic string find_driven(logic [WordW-1:0] word, int lane, int acts);
  for (int back = 0; back < 8 && back <= acts; back++) begin
    if (driven_word(acts - back, lane) == word) begin
      return $sformatf("driven in crossing %0d", acts - back);
    end
  end
  return "not driven lately";
endfunction

// A snapshot that acts in crossing acts holds the words driven in the crossing before it.
// Reading every word costs 150 I2C bytes, so the short check reads four lanes.
task automatic expect_snapshot(string what, int acts, bit every_lane);
  logic [7:0] data[$];
  logic [WordW-1:0] word;
  int lanes[$];
  if (every_lane) begin
    reg_read(RegSnapWord, 4 * MaxLanes, data);
    for (int lane = 0; lane < MaxLanes && 4 * lane + 3 < data.size(); lane++) begin
      word = {data[4*lane+3], data[4*lane+2], data[4*lane+1], data[4*lane]};
      check($sformatf("%s: snapshot word %0d (%s)", what, lane, find_driven(word, lane, acts)),
            64'(word), 64'(driven_word(acts - 1, lane)));
    end
  end else begin
    lanes = {0, MaxLanes - 1, $urandom_range(MaxLanes - 2, 1), $urandom_range(MaxLanes - 2, 1)};
    foreach (lanes[index]) begin
      word = driven_word(acts - 1, lanes[index]);
      expect_value($sformatf("%s: snapshot word %0d", what, lanes[index]),
                   RegSnapWord + 16'(4 * lanes[index]), 4, 64'(word));
    end
  end
  reg_read(RegSnapBunch, 9, data);
  if (data.size() < 9) return;
  check($sformatf("%s: snapshot bunch", what), 64'({data[1], data[0]}), 64'(bunch_history[acts]));
  check($sformatf("%s: snapshot orbit", what), 64'({data[7], data[6], data[5], data[4]}),
        64'(orbit_history[acts]));
  check($sformatf("%s: snapshot xid", what), 64'(data[8]), 64'(xid_history[acts]));
endtask

task automatic test_first_cycle_after_reset();
  logic [63:0] seen;
  int read_crossing;
  int unsigned applied_before;
  logic [7:0] staged_lanes;
  longint unsigned release_cycle;
  int unsigned first;
  bit near;

  // rst_n rises in cycle r and the block runs from r + 2, where the START and the
  // phase-fixing strobe with a snapshot word are placed
  for (int lane = 0; lane < MaxLanes; lane++) begin
    lane_latency[lane] = 0;
    lane_phase[lane]   = 1'($urandom_range(1, 0));
  end
  hold_reset();

  // Nothing is acknowledged in reset
  bfm.check_ack = 1'b0;
  reg_write(RegLockBad, {8'h0A});
  bfm.check_ack = 1'b1;
  check("no acknowledge in reset", 64'(bfm.last_acked), 64'd0);

  // Release
  rst_n <= 1'b1;
  release_cycle = cycle;
  wait_cycle();
  fc_queue   = {FcSnapshot};
  lanes_on   = 1'b1;
  strobes_on = 1'b1;
  reg_write(RegLockBad, {8'h09});
  check("first cycle: phase-fixing strobe", phase_cycle - release_cycle, 2);
  check("first cycle: I2C write acknowledged", 64'(bfm.last_acked), 64'd1);
  expect_value("first cycle: written value", RegLockBad, 1, 'h09);
  expect_snapshot("first crossing", 1, 1);

  // Counter reset, then snapshot and I2C at once
  wait_crossings(40);
  access_after("counter reset", FcCounterReset, RegRptPeriod, 8'h33);
  read_live(RegXid, 1, seen, read_crossing);
  near = xid_near(5'(seen), read_crossing);
  check_true($sformatf("live xid 0x%0h near crossing %0d", seen, read_crossing), near);

  // Orbit reset after at least one orbit
  wait_crossings(BunchesPerOrbit + 10);
  check_true("orbit counted before the orbit reset", orbit_history[$] != 0);
  access_after("orbit reset", FcOrbitReset, RegLockGood, 8'h06);

  // Link reset
  access_after("link reset", FcLinkReset, RegRefLatency, 8'h05);

  // Buffer reset: the staged lane count written in the first cycle misses the switch
  applied_before = applied_rows.size();
  staged_lanes   = 8'($urandom_range(11, 8));
  reg_write(RegReservation, {8'd40, 8'd0, 8'd40, 8'd0, 8'd40, 8'd0});
  access_after("buffer reset", FcBufferReset, RegOutLanes, staged_lanes);
  check("buffer reset: one switch", 64'(applied_rows.size()), 64'(applied_before + 1));
  check("buffer reset: lane count kept", 64'(lanes_in_force), 64'd12);
  access_after("second buffer reset", FcBufferReset, RegBcCount, 8'd12);
  check("second buffer reset: one more switch", 64'(applied_rows.size()), 64'(applied_before + 2));
  check("second buffer reset: lane count applied", 64'(lanes_in_force), 64'(staged_lanes));
  first = packets.size();
  wait_crossings(40);
  expect_framing("after the buffer resets", first, 0);
endtask

// 5. COUNTERS AND SNAPSHOT
task automatic expect_live_counters(string what);
  logic [63:0] seen;
  int read_crossing;
  bit near;
  read_live(RegXid, 1, seen, read_crossing);
  near = xid_near(5'(seen), read_crossing);
  check_true($sformatf("%s: xid 0x%0h near crossing %0d", what, seen, read_crossing), near);
  read_live(RegBunch, 2, seen, read_crossing);
  near = bunch_near(BunchW'(seen), read_crossing);
  check_true($sformatf("%s: bunch %0d near crossing %0d", what, seen, read_crossing), near);
  read_live(RegOrbit, 4, seen, read_crossing);
  near = orbit_near(OrbitW'(seen), read_crossing);
  check_true($sformatf("%s: orbit %0d near crossing %0d", what, seen, read_crossing), near);
endtask

// A counter that grows by one a crossing, read twice some crossings apart
task automatic expect_counter_rate(string what, logic [15:0] addr, int unsigned bytes,
                                   int crossings);
  logic [63:0] start_count;
  logic [63:0] end_count;
  int start_crossing;
  int end_crossing;
  logic [63:0] growth;
  logic [63:0] span;
  read_live(addr, bytes, start_count, start_crossing);
  wait_crossings(crossings);
  read_live(addr, bytes, end_count, end_crossing);
  growth = end_count - start_count;
  span   = 64'(end_crossing - start_crossing);
  check_true($sformatf(
             "%s: %0d over crossings %0d to %0d", what, growth, start_crossing, end_crossing),
             growth + 2 >= span && growth <= span + 2);
endtask

// Clean traffic is never truncated or lost
task automatic expect_packet_counters(int crossings);
  for (int m = 0; m < MaxModules; m++) begin
    expect_counter_rate($sformatf("packets of module %0d", m),
                        RegModuleCounters + 16'(m * ModCntStride + ModCntPackets), 4, crossings);
    expect_zero_bytes($sformatf("truncations, drops and discards of module %0d", m),
                      RegModuleCounters + 16'(m * ModCntStride + ModCntTruncations), 8);
  end
endtask

// Module 0 without reservation or cap drops every packet until a valid setting returns
task automatic expect_overflow();
  int sent;
  int unsigned first;
  int unsigned flagged;
  logic [15:0] drops;
  drops = RegModuleCounters + 16'(ModCntDrops);
  reg_write(RegStatus, {8'(1 << StFcError)});
  reg_write(RegReservation, {8'd0, 8'd0});
  reg_write(RegCap, {8'd0, 8'd0});
  first = packets.size();
  send_command(FcBufferReset, sent);
  wait_crossings(3 * StatusPeriod);
  expect_counter_rate("drops of module 0", drops, 2, 40);
  expect_value("status while dropping", RegStatus, 1,
               64'((1 << StConfigError) | (1 << StOverflow) | (1 << StPhaseLocked)));
  check("status word overflow flag", 64'(last_status.overflow), 64'd1);
  reg_write(RegStatus, {8'(1 << StOverflow)});
  expect_value("overflow bit cleared while dropping", RegStatus, 1,
               64'((1 << StConfigError) | (1 << StOverflow) | (1 << StPhaseLocked)));

  reg_write(RegReservation, {8'd64, 8'd0});
  reg_write(RegCap, {8'd96, 8'd0});
  send_command(FcBufferReset, sent);
  wait_crossings(3 * StatusPeriod);
  reg_write(RegStatus, {8'(1 << StOverflow)});
  expect_value("status after the drops", RegStatus, 1, 64'(1 << StPhaseLocked));
  expect_value("truncations of module 0", RegModuleCounters + 16'(ModCntTruncations), 4, 0);

  // Only the first packet written after the drops carries the error flag
  flagged = 0;
  for (int unsigned index = first; index < packets.size(); index++) begin
    flagged += packets[index].error;
  end
  check("packets with the error flag", 64'(flagged), 64'd1);
endtask

// Sends a word in the crossing whose bunch counter has the given value
task automatic command_at_bunch(logic [7:0] word, int unsigned bunch, output int sent_crossing);
  while (!(in_phase && int'(bunch_history[$]) == (bunch + BunchesPerOrbit - 1) % BunchesPerOrbit))
    wait_cycle();
  send_command(word, sent_crossing);
  check($sformatf("command 0x%02h in bunch %0d", word, bunch), 64'(bunch_history[sent_crossing]),
        64'(bunch));
endtask

task automatic test_counters_and_snapshot();
  logic [7:0] invalid[$];
  int sent;
  int unsigned phase_errors;
  int unsigned first;
  int unsigned first_ack;
  int reset_crossing;
  logic [63:0] seen;
  int read_crossing;

  start_traffic(1'b1);
  wait_crossings(20);
  expect_live_counters("free running");
  expect_packet_counters(100);

  // Counter reset, then past an orbit wrap, then orbit reset
  send_command(FcCounterReset, sent);
  wait_crossings($urandom_range(200, 20));
  expect_live_counters("after a counter reset");
  wait_crossings(BunchesPerOrbit - 100);
  expect_live_counters("after an orbit");
  send_command(FcOrbitReset, sent);
  wait_crossings(30);
  expect_live_counters("after an orbit reset");

  // A counter reset between the two bytes of a bunch read leaves the latched value
  while (bunch_history[$] < 600) wait_crossings(1);
  first_ack = ack_count;
  fork
    read_live(RegBunch, 2, seen, read_crossing);
    begin
      while (ack_count < first_ack + 4) wait_cycle();
      send_command(FcCounterReset, sent);
    end
  join
  check_true($sformatf(
             "bunch %0d read across a counter reset, near crossing %0d", seen, read_crossing),
             bunch_near(BunchW'(seen), read_crossing) && seen >= 600);
  wait_crossings(20);
  expect_live_counters("after the counter reset under a read");

  // Invalid words in phase
  invalid = {8'h00, 8'hFF, 8'h69, 8'h1F, 8'h0E, 8'hF0, 8'h5B};
  invalid.shuffle();
  foreach (invalid[index]) send_command(invalid[index], sent);
  wait_crossings(2);
  expect_value("fast-command errors", RegFcErrors, 2, 64'(invalid.size()));
  expect_value("status after invalid words", RegStatus, 1,
               64'((1 << StFcError) | (1 << StPhaseLocked)));
  reg_write(RegStatus, {8'(1 << StFcError)});
  expect_value("status after clearing", RegStatus, 1, 64'(1 << StPhaseLocked));

  // Missing and off-phase strobes, the off-phase words neither executed nor checked
  first = packets.size();
  phase_errors = 0;
  for (int round = 0; round < 3; round++) begin
    wait_crossings(3);
    fc_skip = $urandom_range(2, 1);
    phase_errors += fc_skip;
    wait (fc_skip == 0);
    wait_crossings(2);
    fc_extra_word = (round == 0) ? FcCounterReset : ((round == 1) ? 8'h00 : FcSnapshot);
    fc_extra = 1'b1;
    phase_errors++;
    wait (!fc_extra);
  end
  wait_crossings(2);
  expect_value("phase errors", RegPhaseErrors, 2, 64'(phase_errors));
  expect_value("status after phase errors", RegStatus, 1,
               64'((1 << StFcError) | (1 << StPhaseLocked)));
  reg_write(RegStatus, {8'h00});
  expect_value("status after writing zero", RegStatus, 1,
               64'((1 << StFcError) | (1 << StPhaseLocked)));
  expect_value("fast-command errors after off-phase words", RegFcErrors, 2, 64'(invalid.size()));
  expect_value("crossing-id mismatches", RegXidMismatch, 2, 0);
  expect_live_counters("after phase errors");
  expect_framing("phase errors", first, 0);

  // Snapshot of the raw lane words
  send_command(FcSnapshot, sent);
  expect_snapshot("snapshot", sent + 1, 1);

  // Counter and orbit resets sent in the last bunch of an orbit
  command_at_bunch(FcCounterReset, BunchesPerOrbit - 1, reset_crossing);
  send_command(FcSnapshot, sent);
  expect_snapshot("counter reset at the wrap", sent + 1, 0);
  check("model: orbit kept by a counter reset at the wrap", 64'(orbit_history[reset_crossing+1]),
        64'(orbit_history[reset_crossing]));
  command_at_bunch(FcOrbitReset, BunchesPerOrbit - 1, reset_crossing);
  send_command(FcSnapshot, sent);
  expect_snapshot("orbit reset at the wrap", sent + 1, 0);

  expect_overflow();
endtask

// 6. FORCED UPSET
task automatic test_forced_upset();
  logic [63:0] upsets_before;
  logic [63:0] upsets_after;
  int unsigned first;
  int unsigned target;
  int unsigned copy_index;
  int unsigned bit_index;

  start_traffic(1'b1);

  // Cells 0 to 3 of module 0 always kept, so its packets take three words
  reg_write(RegThreshold, {0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0});
  reg_write(RegBcCount, {8'd7});
  write_value(RegGain + 16'd200, 2, 64'h05C3);
  write_value(RegMask + 16'd16, 6, 64'h8000_0000_0001);
  write_value(RegEccInject, 4, 64'h0209_0511);
  wait_crossings(30);
  first = packets.size();

  for (int round = 0; round < 3; round++) begin
    read_value(RegUpsets, 2, upsets_before);
    target = $urandom_range(UpsetTargets - 1, 0);
    copy_index = $urandom_range(2, 0);
    bit_index = $urandom_range(47, 0);
    force_upset(target, copy_index, bit_index);
    wait_crossings(StatusPeriod);
    read_value(RegUpsets, 2, upsets_after);
    check($sformatf("upsets counted, target %0d copy %0d bit %0d", target, copy_index, bit_index),
          upsets_after, 64'(16'(upsets_before + 1)));
  end

  expect_value("bc count after the upsets", RegBcCount, 1, 64'd7);
  expect_value("gain 100 after the upsets", RegGain + 16'd200, 2, 64'h05C3);
  expect_value("mask 2 after the upsets", RegMask + 16'd16, 6, 64'h8000_0000_0001);
  expect_value("threshold 0 after the upsets", RegThreshold, 4, 0);
  expect_bytes("control after the upsets", RegEnable, '{8'h07, 8'd12, 8'd4, 8'd4, 8'd4, 8'd0});
  expect_value("cap 1 after the upsets", RegCap + 16'd2, 2, 64'd96);
  expect_value("injection register after the upsets", RegEccInject, 4, 64'h0209_0511);
  expect_framing("upsets", first, 4);
endtask

// One packet a crossing for each of the first modules, in module order with consecutive
// crossing ids, none truncated or flagged, module 0 with the given count and the others with none
task automatic expect_framing(string what, int unsigned first, int unsigned count,
                              int unsigned modules = MaxModules);
  int unsigned index;
  logic [4:0] xid;
  index = first + 1;
  while (index < packets.size() && packets[index].xid == packets[index-1].xid) index++;
  check_true($sformatf("%s: packets framed", what), packets.size() > index + modules * 16);
  check($sformatf("%s: status word overflow flag", what), 64'(last_status.overflow), 64'd0);
  if (index >= packets.size()) return;
  xid = packets[index].xid;
  while (index + modules <= packets.size()) begin
    for (int m = 0; m < modules; m++) begin
      check($sformatf("%s: packet %0d crossing id", what, index + m), 64'(packets[index+m].xid),
            64'(xid));
      check($sformatf("%s: packet %0d count", what, index + m), 64'(packets[index+m].count),
            (m == 0) ? 64'(count) : 64'd0);
      check($sformatf("%s: packet %0d flags", what, index + m), 64'({
            packets[index+m].truncated, packets[index+m].error}), 64'd0);
    end
    index += modules;
    xid++;
  end
endtask

// 7. LANE LOCK
task automatic expect_relocks(string what, int unsigned expected[MaxModules],
                              int unsigned lost[MaxModules]);
  for (int m = 0; m < MaxModules; m++) begin
    expect_value($sformatf("%s: relocks of module %0d", what, m),
                 RegModuleCounters + 16'(m * ModCntStride + ModCntRelock), 2, 64'(expected[m]));
    expect_value($sformatf("%s: lock losses of module %0d", what, m),
                 RegModuleCounters + 16'(m * ModCntStride + ModCntLockLoss), 2, 64'(lost[m]));
  end
endtask

task automatic test_lane_lock_status();
  int unsigned relocks[MaxModules];
  int unsigned losses[MaxModules];
  int sent;
  int quiet_lane;
  logic [63:0] all_lanes;

  all_lanes = (64'd1 << MaxLanes) - 1;
  relocks = '{12, 12, 12};
  losses = '{0, 0, 0};
  start_traffic(1'b1);
  wait_crossings(30);
  expect_value("lane lock after traffic starts", RegLaneLock, 5, all_lanes);
  expect_relocks("first lock", relocks, losses);
  expect_value("status while locked", RegStatus, 1, 64'(1 << StPhaseLocked));
  check("status word unlocked flag while locked", 64'(last_status.unlocked), 64'd0);

  // One lane goes quiet, loses lock and locks again
  quiet_lane = $urandom_range(MaxLanes - 1, 0);
  lane_muted[quiet_lane] = 1'b1;
  wait_crossings(20);
  expect_value("lane lock with a quiet lane", RegLaneLock, 5, all_lanes & ~(64'd1 << quiet_lane));
  check("status word unlocked flag", 64'(last_status.unlocked), 64'd1);
  losses[quiet_lane/LanesPerModule]++;
  relocks[quiet_lane/LanesPerModule]++;
  lane_muted[quiet_lane] = 1'b0;
  wait_crossings(30);
  expect_value("lane lock after the quiet lane", RegLaneLock, 5, all_lanes);
  expect_relocks("quiet lane", relocks, losses);
  expect_value("status after a lock loss", RegStatus, 1,
               64'((1 << StPhaseLocked) | (1 << StLockLost)));
  reg_write(RegStatus, {8'(1 << StLockLost)});
  expect_value("status after clearing the lock loss", RegStatus, 1, 64'(1 << StPhaseLocked));

  // Link reset with every sender stopped from the crossing where it acts
  send_command(FcLinkReset, sent);
  lanes_muted_from = sent + 1;
  wait_crossings(20);
  expect_value("lane lock after a link reset", RegLaneLock, 5, 0);
  lanes_muted_from = -1;
  wait_crossings(30);
  expect_value("lane lock after relocking", RegLaneLock, 5, all_lanes);
  for (int m = 0; m < MaxModules; m++) relocks[m] += LanesPerModule;
  expect_relocks("link reset", relocks, losses);

  // A reference latency of 12 puts every delay out of range, but only from the next link reset
  reg_write(RegRefLatency, {8'd12});
  wait_crossings(10);
  expect_value("lane lock with a new reference latency staged", RegLaneLock, 5, all_lanes);
  send_command(FcLinkReset, sent);
  wait_crossings(40);
  expect_value("lane lock with every delay out of range", RegLaneLock, 5, 0);
  check("status word unlocked flag out of range", 64'(last_status.unlocked), 64'd1);
  expect_relocks("out of range", relocks, losses);
  reg_write(RegRefLatency, {8'd4});
  send_command(FcLinkReset, sent);
  wait_crossings(40);
  expect_value("lane lock back in range", RegLaneLock, 5, all_lanes);
  for (int m = 0; m < MaxModules; m++) relocks[m] += LanesPerModule;
  expect_relocks("back in range", relocks, losses);
endtask

// UPSET INJECTION
// One bit of one copy is inverted just after a clock edge and released at once, so the copy
// holds the wrong value for exactly one cycle until the refresh rewrites it.
`define GDK_REGFILE dut.u_regfile
`define GDK_UPSET(REGISTER, WIDTH) \
  begin \
    upset_value = 64'(`GDK_REGFILE.REGISTER.stored) ^ (64'd1 << (bit_index % WIDTH)); \
    force `GDK_REGFILE.REGISTER.stored = upset_value[WIDTH-1:0]; \
    #1; \
    release `GDK_REGFILE.REGISTER.stored; \
  end

logic [63:0] upset_value;

task automatic force_upset(int unsigned target, int unsigned copy_index, int unsigned bit_index);
  @(posedge clk);
  #1;
  case ({
    4'(target), 4'(copy_index)
  })
    8'h00:   `GDK_UPSET(u_bc_count.g_copy[0].u_copy, 5)
    8'h01:   `GDK_UPSET(u_bc_count.g_copy[1].u_copy, 5)
    8'h02:   `GDK_UPSET(u_bc_count.g_copy[2].u_copy, 5)
    8'h10:   `GDK_UPSET(g_cell[100].u_gain.g_copy[0].u_copy, GainW)
    8'h11:   `GDK_UPSET(g_cell[100].u_gain.g_copy[1].u_copy, GainW)
    8'h12:   `GDK_UPSET(g_cell[100].u_gain.g_copy[2].u_copy, GainW)
    8'h20:   `GDK_UPSET(g_module[2].u_mask.g_copy[0].u_copy, MaxCells)
    8'h21:   `GDK_UPSET(g_module[2].u_mask.g_copy[1].u_copy, MaxCells)
    8'h22:   `GDK_UPSET(g_module[2].u_mask.g_copy[2].u_copy, MaxCells)
    8'h30:   `GDK_UPSET(g_cell[0].u_threshold.g_copy[0].u_copy, ThrW)
    8'h31:   `GDK_UPSET(g_cell[0].u_threshold.g_copy[1].u_copy, ThrW)
    8'h32:   `GDK_UPSET(g_cell[0].u_threshold.g_copy[2].u_copy, ThrW)
    8'h40:   `GDK_UPSET(u_enable_active.g_copy[0].u_copy, MaxModules)
    8'h41:   `GDK_UPSET(u_enable_active.g_copy[1].u_copy, MaxModules)
    8'h42:   `GDK_UPSET(u_enable_active.g_copy[2].u_copy, MaxModules)
    8'h50:   `GDK_UPSET(g_module[1].u_cap_staged.g_copy[0].u_copy, OccW)
    8'h51:   `GDK_UPSET(g_module[1].u_cap_staged.g_copy[1].u_copy, OccW)
    8'h52:   `GDK_UPSET(g_module[1].u_cap_staged.g_copy[2].u_copy, OccW)
    8'h60:   `GDK_UPSET(u_out_lanes_active.g_copy[0].u_copy, LaneCountW)
    8'h61:   `GDK_UPSET(u_out_lanes_active.g_copy[1].u_copy, LaneCountW)
    8'h62:   `GDK_UPSET(u_out_lanes_active.g_copy[2].u_copy, LaneCountW)
    8'h70:   `GDK_UPSET(u_mode.g_copy[0].u_copy, 2 * MaxModules)
    8'h71:   `GDK_UPSET(u_mode.g_copy[1].u_copy, 2 * MaxModules)
    8'h72:   `GDK_UPSET(u_mode.g_copy[2].u_copy, 2 * MaxModules)
    8'h80:   `GDK_UPSET(u_ecc_inject.g_copy[0].u_copy, InjectBits)
    8'h81:   `GDK_UPSET(u_ecc_inject.g_copy[1].u_copy, InjectBits)
    default: `GDK_UPSET(u_ecc_inject.g_copy[2].u_copy, InjectBits)
  endcase
endtask

// 8. ECC INJECTION REGISTER
// An injection armed for word 42 or above never acts, so it stays armed under traffic.
task automatic test_ecc_inject();
  logic [31:0] setting;
  logic [63:0] upsets_before;
  logic [63:0] upsets_after;

  start_traffic(1'b1);
  wait_crossings(20);
  setting = {6'd0, 2'b11, 2'd0, 6'($urandom), 2'd0, 6'($urandom), 2'd0, 6'($urandom_range(63, 42))};
  write_value(RegEccInject, 4, 64'(setting));
  wait_crossings(2 * StatusPeriod);
  expect_value("armed beyond the last word", RegEccInject, 4, 64'(setting));

  // One upset copy of each in turn
  for (int copy_index = 0; copy_index < 3; copy_index++) begin
    read_value(RegUpsets, 2, upsets_before);
    force_upset(8, copy_index, $urandom_range(InjectBits - 1, 0));
    wait_crossings(StatusPeriod);
    read_value(RegUpsets, 2, upsets_after);
    check($sformatf("upset of injection copy %0d counted", copy_index), upsets_after,
          64'(16'(upsets_before + 1)));
    expect_value($sformatf("injection register after an upset of copy %0d", copy_index),
                 RegEccInject, 4, 64'(setting));
  end

  // Chip reset in traffic, then a read in the first cycle after it
  hold_reset();
  rst_n <= 1'b1;
  wait_cycle();
  lanes_on   = 1'b1;
  strobes_on = 1'b1;
  expect_value("first cycle: injection register", RegEccInject, 4, 0);
  expect_value("after the reset: status", RegStatus, 1, 64'(1 << StPhaseLocked));
  expect_zero_bytes("after the reset: ECC counters", RegEccCorrected, 4);

  // A write in the first cycle after a second reset
  hold_reset();
  rst_n <= 1'b1;
  wait_cycle();
  lanes_on = 1'b1;
  strobes_on = 1'b1;
  setting = {
    6'd0, 2'($urandom_range(1, 0) << 1), 2'd0, 6'($urandom), 2'd0, 6'($urandom), 2'd0, 6'($urandom)
  };
  write_value(RegEccInject, 4, 64'(setting));
  check("first cycle: I2C write acknowledged", 64'(bfm.last_acked), 64'd1);
  expect_value("first cycle: written injection register", RegEccInject, 4, 64'(setting));
  wait_crossings(2 * StatusPeriod);
  expect_value("disarmed injection register under traffic", RegEccInject, 4, 64'(setting));
endtask

// 9. ECC STATUS AND COUNTERS
// Without an injection no popped word has an error, so the events are forced at the
// formatter's status output for one cycle.
gdk_fmt_status_t forced_status;

task automatic force_ecc_event(logic [3:0] corrected, logic [3:0] uncorrectable);
  @(posedge clk);
  #1;
  ecc_events = 1'b1;
  force dut.u_regfile.u_status.fmt_corrected = corrected;
  force dut.u_regfile.u_status.fmt_uncorrectable = uncorrectable;
  @(posedge clk);
  #1;
  release dut.u_regfile.u_status.fmt_corrected;
  release dut.u_regfile.u_status.fmt_uncorrectable;
endtask

task automatic test_ecc_status();
  logic [15:0] corrected;
  logic [15:0] uncorrectable;
  logic [ 3:0] words;
  logic [ 3:0] more_words;

  start_traffic(1'b1);
  wait_crossings(20);
  expect_value("status before an event", RegStatus, 1, 64'(1 << StPhaseLocked));
  reg_write(RegStatus, {8'(1 << StEccError)});
  expect_value("status after clearing a clear bit", RegStatus, 1, 64'(1 << StPhaseLocked));
  expect_zero_bytes("ECC counters before an event", RegEccCorrected, 4);

  // Corrected words alone leave the status bit clear
  corrected = 0;
  uncorrectable = 0;
  words = 4'($urandom_range(12, 1));
  force_ecc_event(words, 4'd0);
  corrected += 16'(words);
  expect_value("EccCorrected", RegEccCorrected, 2, 64'(corrected));
  expect_value("EccUncorrectable", RegEccUncorrectable, 2, 64'(uncorrectable));
  expect_value("status after corrected words", RegStatus, 1, 64'(1 << StPhaseLocked));

  for (int round = 0; round < 2; round++) begin
    words = 4'($urandom_range(12, 1));
    force_ecc_event(4'd0, words);
    uncorrectable += 16'(words);
    words = 4'($urandom_range(12, 1));
    more_words = 4'($urandom_range(12, 1));
    force_ecc_event(words, more_words);
    corrected += 16'(words);
    uncorrectable += 16'(more_words);
    expect_value("EccCorrected", RegEccCorrected, 2, 64'(corrected));
    expect_value("EccUncorrectable", RegEccUncorrectable, 2, 64'(uncorrectable));
    expect_value("status after an uncorrectable word", RegStatus, 1,
                 64'((1 << StPhaseLocked) | (1 << StEccError)));
    wait_crossings(2 * StatusPeriod);
    check("status word uncorrectable", 64'(last_status.uncorrectable), 64'd1);

    // Writing 0 leaves the bit, writing 1 clears it
    reg_write(RegStatus, {8'(~(1 << StEccError))});
    expect_value("status after writing 0 to bit 5", RegStatus, 1,
                 64'((1 << StPhaseLocked) | (1 << StEccError)));
    reg_write(RegStatus, {8'(1 << StEccError)});
    expect_value("status after writing 1 to bit 5", RegStatus, 1, 64'(1 << StPhaseLocked));
    wait_crossings(2 * StatusPeriod);
    check("status word uncorrectable after the clear", 64'(last_status.uncorrectable), 64'd0);
    ecc_events = 1'b0;
  end
endtask

// 10. AUTOENCODER REGISTERS
typedef struct {
  logic [15:0] addr;
  logic [7:0]  written[$];
  logic [7:0]  expected[$];  // in the default build
} ae_access_t;

// Each end of each array, from or to an unmapped neighbour where there is one
ae_access_t ae_ends[8] = '{
    '{16'h0FFF, '{8'hFF, 8'hE0}, '{8'h00, 8'h20}},
    '{16'h10D7, '{8'h1F, 8'hFF}, '{8'h1F, 8'h00}},
    '{16'h1100, '{8'h00, 8'h80}, '{8'h00, 8'h80}},
    '{16'h110E, '{8'hFF, 8'h7F, 8'hFF}, '{8'hFF, 8'h7F, 8'h00}},
    '{16'h11FF, '{8'hFF, 8'hA1}, '{8'h00, 8'h21}},
    '{16'h13FF, '{8'h5E}, '{8'h1E}},
    '{16'h1400, '{8'h01, 8'h80}, '{8'h01, 8'h80}},
    '{16'h141E, '{8'hFE, 8'h7F, 8'hFF}, '{8'hFE, 8'h7F, 8'h00}}
};

// The minimal build ignores every write and reads 0
task automatic expect_ae_access(string what, ae_access_t access);
  logic [7:0] expected[$];
  expected = access.expected;
  if (!GDK_CFG_BUILD.autoencoder) foreach (expected[index]) expected[index] = 8'h00;
  expect_bytes(what, access.addr, expected);
endtask

task automatic test_autoencoder();
  setting_t setting;

  // Reset values
  expect_bytes("settings", RegAeSelect, '{8'h00, 8'd4, 8'h00, 8'h00});
  foreach (ae_ends[index]) begin
    expect_zero_bytes("weights and biases", ae_ends[index].addr, ae_ends[index].expected.size());
  end

  // Settings, bits above the fields dropped, and their errors
  setting = default_setting();
  reg_write(RegAeSelect, {8'hFF, 8'hFF, 8'hFF, 8'hFF});
  expect_bytes("settings, every bit written", RegAeSelect, '{8'h07, 8'h0F, 8'h0F, 8'h1F});
  setting.ae_select = 3'h7;
  setting.ae_width  = 15;
  expect_config_error("every setting bit", setting);
  reg_write(RegAeSelect, {8'h00, 8'h00});
  setting.ae_select = 3'h0;
  setting.ae_width  = 0;
  expect_config_error("width 0", setting);
  reg_write(RegAeWidth, {8'd9});
  setting.ae_width = 9;
  expect_config_error("width 9", setting);
  reg_write(RegAeSelect, {8'h02, 8'd8, 8'h05, 8'h0A});
  expect_bytes("settings", RegAeSelect, '{8'h02, 8'd8, 8'h05, 8'h0A});
  setting.ae_select = 3'h2;
  setting.ae_width  = 8;
  expect_config_error("module 1 selected at width 8", setting);
  reg_write(RegAeSelect, {8'h00, 8'd4, 8'h00, 8'h00});
  expect_config_error("settings back at reset", default_setting());

  // Held commits with the crossing phase stopped, then in the weight set once it runs
  foreach (ae_ends[index]) reg_write(ae_ends[index].addr, ae_ends[index].written);
  foreach (ae_ends[index]) expect_ae_access("written without crossings", ae_ends[index]);
  start_traffic(1'b1);
  wait_crossings(8);
  foreach (ae_ends[index]) expect_ae_access("with crossings", ae_ends[index]);

  // Written while crossings run
  ae_ends[0].written  = '{8'h00, 8'h1F};
  ae_ends[0].expected = '{8'h00, 8'h1F};
  ae_ends[7].written  = '{8'h00, 8'h80};
  ae_ends[7].expected = '{8'h00, 8'h80};
  reg_write(ae_ends[0].addr, ae_ends[0].written);
  reg_write(ae_ends[7].addr, ae_ends[7].written);
  expect_ae_access("first convolution weight rewritten", ae_ends[0]);
  expect_ae_access("last dense bias rewritten", ae_ends[7]);
endtask

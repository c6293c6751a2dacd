module tb_top;
  import gdk_pkg::*;
  import gdk_tb_pkg::*;

  localparam int unsigned HalfPeriod = 6;
  localparam longint unsigned WatchdogCycles = 4_000_000;

  logic clk = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  gdk_conc_if conc_if (.clk(clk));
  gdk_i2c_if i2c_if (.clk(clk));
  gdk_upset_if upset_if ();

  // DEVICE UNDER TEST
  // The netlist has no parameter, and GDK_NETLIST leaves the override out.
  gdk_conc
`ifndef GDK_NETLIST
  #(
      .CFG(GDK_CFG_BUILD)
  )
`endif
  dut (
      .clk(clk),
      .rst_n(conc_if.rst_n),
      .i2c_addr(conc_if.i2c_addr),
      .i2c_scl(i2c_if.scl),
      .i2c_sda(i2c_if.sda),
      .i2c_sda_low(i2c_if.target_sda_low),
      .fc_word(conc_if.fc_word),
      .fc_strobe(conc_if.fc_strobe),
      .lane_word(conc_if.lane_word),
      .lane_valid(conc_if.lane_valid),
      .out_word(conc_if.out_word),
      .out_strobe(conc_if.out_strobe)
  );

  // BUFFER PATH INVARIANTS
  // The checker reads signals between the units, which a netlist does not keep.
`ifndef GDK_NETLIST
  logic            watch_request;
  logic            watch_slot;
  logic [LenW-1:0] watch_index;

  gdk_bufpath_watch #(
      .CFG(GDK_CFG_BUILD)
  ) u_bufpath_watch (
      .clk          (clk),
      .watch_request(watch_request),
      .watch_slot   (watch_slot),
      .watch_index  (watch_index)
  );

  gdk_bufpath_check #(
      .CFG(GDK_CFG_BUILD)
  ) u_bufpath_check (
      .clk          (clk),
      .rst_n        (dut.core_rst_n),
      .tick         (dut.tick),
      .ctrl         (dut.ctrl),
      .alloc_req    (dut.alloc_req),
      .alloc_rsp    (dut.alloc_rsp),
      .buf_wr       (dut.buf_wr),
      .rd_req       (dut.rd_req),
      .rd_rsp       (dut.rd_rsp),
      .drain        (dut.drain),
      .flush        (dut.flush),
      .discard      (dut.discard),
      .out_word     (dut.out_word),
      .out_strobe   (dut.out_strobe),
      .occupancy    (dut.u_alloc.occupancy),
      .watch_request(watch_request),
      .watch_slot   (watch_slot),
      .watch_index  (watch_index)
  );
`endif

  // WATCHDOG
  longint unsigned cycle_count = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle_count);
  end

  // FORCED UPSETS
`ifdef GDK_NETLIST
  // The copy flops of a netlist have no RTL names to force, so a test that asks for an upset fails.
  always @(posedge upset_if.request) $fatal(1, "forced upsets need the RTL, not the netlist");
`else
  // One copy flop takes an inverted bit between two clock edges, and the vote must repair it at
  // the next edge. Each target names a triplicated register of the register file.
  logic [MaxCells-1:0] forced_value;

  always @(posedge upset_if.request) begin
    if (upset_if.target < 4) begin
      @(negedge clk);
      case (upset_if.target)
        0: upset_gain(upset_if.copy_index, upset_if.bit_index);
        1: upset_threshold(upset_if.copy_index, upset_if.bit_index);
        2: upset_enable(upset_if.copy_index, upset_if.bit_index);
        default: upset_mask(upset_if.copy_index, upset_if.bit_index);
      endcase
      upset_if.done = upset_if.done + 1;
    end
  end

  // Target 4 flips one bit of the buffer entry in bank copy_index, row entry_row. The bank is
  // forced whole, as its rows are elements of one packed vector, and between two clock edges
  // no row is written, so every other row keeps its value. The flops keep the flipped value
  // after the release until a new word is written.
  localparam int unsigned BankRows = MaxDepth / MaxOutLanes;

  for (genvar bank = 0; bank < MaxOutLanes; bank++) begin : g_flip_bank
    logic [BankRows-1:0][EntryBits-1:0] flipped;

    always @(posedge upset_if.request) begin
      if (upset_if.target == 4 && upset_if.copy_index == bank) begin
        @(negedge clk);
        flipped = dut.u_buffer.g_bank[bank].u_bank.entry;
        flipped[upset_if.entry_row][upset_if.bit_index] = ~flipped[upset_if.entry_row][upset_if.bit_index];
        force dut.u_buffer.g_bank[bank].u_bank.entry = flipped;
        #1 release dut.u_buffer.g_bank[bank].u_bank.entry;
        upset_if.done = upset_if.done + 1;
      end
    end
  end

  // Targets 5 to 8 flip one bit of a convolution weight, a convolution bias, a dense weight or a
  // dense bias in one copy of the autoencoder weight set. Each copy is one vector, forced whole
  // between two clock edges like a buffer bank. The field must hold the voted value before the
  // flip, so an upset that misses its register stops the run instead of passing unseen.
`ifndef GDK_BUILD_MINIMAL
  for (genvar copy = 0; copy < 3; copy++) begin : g_flip_weights
    logic [$bits(gdk_ae_weights_t)-1:0] flipped;
    int unsigned offset;
    logic [AeBiasW-1:0] held;

    always @(posedge upset_if.request) begin
      if (upset_if.target inside {[5 : 8]} && upset_if.copy_index == copy) begin
        @(negedge clk);
        offset  = weight_offset(upset_if.target, upset_if.register_index);
        flipped = dut.u_regfile.g_ae.u_ae.g_copy[copy].u_copy.stored;
        held    = AeBiasW'(flipped >> offset) & weight_mask(upset_if.target);
        if (held != voted_weight(dut.u_regfile.ae_weights, upset_if.target, upset_if.register_index))
          $fatal(1, "weight copy %0d holds %04h at bit %0d, the voted target %0d index %0d is %04h",
                 copy, held, offset, upset_if.target, upset_if.register_index,
                 voted_weight(dut.u_regfile.ae_weights, upset_if.target, upset_if.register_index));
        flipped[offset+upset_if.bit_index] = ~flipped[offset+upset_if.bit_index];
        force dut.u_regfile.g_ae.u_ae.g_copy[copy].u_copy.stored = flipped;
        #1 release dut.u_regfile.g_ae.u_ae.g_copy[copy].u_copy.stored;
        upset_if.done = upset_if.done + 1;
      end
    end
  end
`endif

  // A copy holds the convolution weights from bit 0, then the dense weights, the convolution
  // biases and the dense biases, each group in register order. The voted set is ordered otherwise.
  localparam int unsigned ConvWeightBits = AeFilters * AeChannels * AeKernel * AeKernel * AeWeightW;
  localparam int unsigned DenseWeightBits = AeLatents * AeConvOutputs * AeWeightW;
  localparam int unsigned ConvBiasBits = AeFilters * AeBiasW;

  function automatic int unsigned weight_offset(int unsigned target, int unsigned index);
    case (target)
      5: return AeWeightW * index;
      6: return ConvWeightBits + DenseWeightBits + AeBiasW * index;
      7: return ConvWeightBits + AeWeightW * index;
      default: return ConvWeightBits + DenseWeightBits + ConvBiasBits + AeBiasW * index;
    endcase
  endfunction

  function automatic logic [AeBiasW-1:0] weight_mask(int unsigned target);
    return (target == 6 || target == 8) ? '1 : AeBiasW'((1 << AeWeightW) - 1);
  endfunction

  // Register index as in the register map, w = 27f + 9k + 3i + j and w = 32n + o
  function automatic logic [AeBiasW-1:0] voted_weight(gdk_ae_weights_t weights, int unsigned target,
                                                      int unsigned index);
    case (target)
      5: return AeBiasW'(weights.conv_weight[index/27][index%27/9][index%9/3][index%3]);
      6: return weights.conv_bias[index];
      7: return AeBiasW'(weights.dense_weight[index/32][index%32]);
      default: return weights.dense_bias[index];
    endcase
  endfunction

  task upset_gain(int unsigned copy_index, int unsigned bit_index);
    case (copy_index)
      0: begin
        forced_value = MaxCells'(dut.u_regfile.g_cell[17].u_gain.g_copy[0].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_cell[17].u_gain.g_copy[0].u_copy.stored = forced_value[GainW-1:0];
        #1 release dut.u_regfile.g_cell[17].u_gain.g_copy[0].u_copy.stored;
      end
      1: begin
        forced_value = MaxCells'(dut.u_regfile.g_cell[17].u_gain.g_copy[1].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_cell[17].u_gain.g_copy[1].u_copy.stored = forced_value[GainW-1:0];
        #1 release dut.u_regfile.g_cell[17].u_gain.g_copy[1].u_copy.stored;
      end
      default: begin
        forced_value = MaxCells'(dut.u_regfile.g_cell[17].u_gain.g_copy[2].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_cell[17].u_gain.g_copy[2].u_copy.stored = forced_value[GainW-1:0];
        #1 release dut.u_regfile.g_cell[17].u_gain.g_copy[2].u_copy.stored;
      end
    endcase
  endtask

  task upset_threshold(int unsigned copy_index, int unsigned bit_index);
    case (copy_index)
      0: begin
        forced_value = MaxCells'(dut.u_regfile.g_cell[100].u_threshold.g_copy[0].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_cell[100].u_threshold.g_copy[0].u_copy.stored = forced_value[ThrW-1:0];
        #1 release dut.u_regfile.g_cell[100].u_threshold.g_copy[0].u_copy.stored;
      end
      1: begin
        forced_value = MaxCells'(dut.u_regfile.g_cell[100].u_threshold.g_copy[1].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_cell[100].u_threshold.g_copy[1].u_copy.stored = forced_value[ThrW-1:0];
        #1 release dut.u_regfile.g_cell[100].u_threshold.g_copy[1].u_copy.stored;
      end
      default: begin
        forced_value = MaxCells'(dut.u_regfile.g_cell[100].u_threshold.g_copy[2].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_cell[100].u_threshold.g_copy[2].u_copy.stored = forced_value[ThrW-1:0];
        #1 release dut.u_regfile.g_cell[100].u_threshold.g_copy[2].u_copy.stored;
      end
    endcase
  endtask

  task upset_enable(int unsigned copy_index, int unsigned bit_index);
    case (copy_index)
      0: begin
        forced_value = MaxCells'(dut.u_regfile.u_enable_active.g_copy[0].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.u_enable_active.g_copy[0].u_copy.stored = forced_value[MaxModules-1:0];
        #1 release dut.u_regfile.u_enable_active.g_copy[0].u_copy.stored;
      end
      1: begin
        forced_value = MaxCells'(dut.u_regfile.u_enable_active.g_copy[1].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.u_enable_active.g_copy[1].u_copy.stored = forced_value[MaxModules-1:0];
        #1 release dut.u_regfile.u_enable_active.g_copy[1].u_copy.stored;
      end
      default: begin
        forced_value = MaxCells'(dut.u_regfile.u_enable_active.g_copy[2].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.u_enable_active.g_copy[2].u_copy.stored = forced_value[MaxModules-1:0];
        #1 release dut.u_regfile.u_enable_active.g_copy[2].u_copy.stored;
      end
    endcase
  endtask

  task upset_mask(int unsigned copy_index, int unsigned bit_index);
    case (copy_index)
      0: begin
        forced_value = MaxCells'(dut.u_regfile.g_module[1].u_mask.g_copy[0].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_module[1].u_mask.g_copy[0].u_copy.stored = forced_value[MaxCells-1:0];
        #1 release dut.u_regfile.g_module[1].u_mask.g_copy[0].u_copy.stored;
      end
      1: begin
        forced_value = MaxCells'(dut.u_regfile.g_module[1].u_mask.g_copy[1].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_module[1].u_mask.g_copy[1].u_copy.stored = forced_value[MaxCells-1:0];
        #1 release dut.u_regfile.g_module[1].u_mask.g_copy[1].u_copy.stored;
      end
      default: begin
        forced_value = MaxCells'(dut.u_regfile.g_module[1].u_mask.g_copy[2].u_copy.stored) ^ (MaxCells'(1) << bit_index);
        force dut.u_regfile.g_module[1].u_mask.g_copy[2].u_copy.stored = forced_value[MaxCells-1:0];
        #1 release dut.u_regfile.g_module[1].u_mask.g_copy[2].u_copy.stored;
      end
    endcase
  endtask
`endif

  // TEST
  int pins_file;  // file of +PINS, 0 when off

  initial begin
    gdk_tb_env env;
    gdk_tb_tests tests;
    string name;
    string path;

    if (!$value$plusargs("TEST=%s", name)) name = "profiles";
    // Reset falls after time zero so that the asynchronous reset acts on a random initial state.
    conc_if.rst_n = 1'b1;
    conc_if.i2c_addr = 7'h2A;
    conc_if.fc_word = 8'h0F;
    conc_if.fc_strobe = 1'b0;
    conc_if.lane_word = '0;
    conc_if.lane_valid = '0;
    #1 conc_if.rst_n = 1'b0;
    env   = new(conc_if, i2c_if, upset_if);
    tests = new(env, name);
    if ($value$plusargs("RECORD=%s", path)) begin
      env.collector.record = $fopen(path, "w");
      if (env.collector.record == 0) $fatal(1, "cannot write the record %s", path);
    end
    if ($value$plusargs("PINS=%s", path)) begin
      pins_file = $fopen(path, "w");
      if (pins_file == 0) $fatal(1, "cannot write the pin record %s", path);
    end
    fork
      env.run();
    join_none
    tests.run();
    if (env.collector.record != 0) begin
      $fclose(env.collector.record);
      env.collector.record = 0;
    end
    if (pins_file != 0) begin
      $fclose(pins_file);
      pins_file = 0;
    end
    $finish;
  end

  // PIN RECORD
  // The pins are written at the falling edge, where the flops of the RTL and of the cell models
  // have both settled. This block stays behind the test's initial block, because a process
  // declared before it would change the seed of its random numbers.
  always @(negedge clk) begin
    if (pins_file != 0)
      $fwrite(pins_file, "%0d %b %b %b %b %b %h %h %h %b %h\n", cycle_count, conc_if.rst_n,
              i2c_if.scl, i2c_if.sda, i2c_if.target_sda_low, conc_if.fc_strobe, conc_if.fc_word,
              conc_if.lane_valid, conc_if.lane_word, conc_if.out_strobe, conc_if.out_word);
  end

endmodule

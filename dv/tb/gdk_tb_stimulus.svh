class gdk_tb_lane;

  int unsigned latency;  // crossings
  bit phase;
  int unsigned slip;  // bits
  bit [3:0] corrupt[int unsigned];  // header flips by sender crossing
  bit missing[int unsigned];  // local crossings without a valid word

endclass

class gdk_tb_stimulus;

  virtual gdk_conc_if vif;
  gdk_tb_generator generator;
  gdk_tb_lane lane[36];

  longint unsigned cycle;
  bit running;
  bit phase;
  int unsigned crossing;  // local crossing at the pins
  int unsigned zero_crossing;  // sender crossing that has id 0
  int unsigned snapshot_crossing;
  bit [31:0] snapshot_word[36];  // lane words of the crossing that took the snapshot command
  gdk_tb_crossing history[int unsigned];
  gdk_tb_crossing generated[$];  // handed to the scoreboard

  bit [3:0] command[int unsigned];  // by crossing
  bit [7:0] raw_word[int unsigned];  // invalid words by crossing
  bit missing[int unsigned];
  bit [7:0] off_phase[int unsigned];
  int unsigned missing_sent;
  int unsigned off_phase_sent;
  int unsigned invalid_sent;

  function new(virtual gdk_conc_if vif, gdk_tb_generator generator);
    this.vif = vif;
    this.generator = generator;
    foreach (lane[i]) lane[i] = new();
  endfunction

  function void reset();
    running = 1'b0;
    phase = 1'b0;
    crossing = 0;
    zero_crossing = 0;
    history.delete();
    command.delete();
    raw_word.delete();
    missing.delete();
    off_phase.delete();
    foreach (lane[i]) begin
      lane[i].corrupt.delete();
      lane[i].missing.delete();
    end
  endfunction

  // LANE WORDS
  function bit [31:0] sender_word(int unsigned lane_index, int number);
    bit [31:0] value;
    int unsigned m = lane_index / 12;
    int unsigned base = 4 * (lane_index % 12);
    if (number < 0 || !history.exists(number)) begin
      value = {4'((number - int'(zero_crossing)) & 15), 28'd0};
    end else begin
      gdk_tb_crossing data = history[number];
      value = {
        data.xid[3:0],
        data.code[m][base],
        data.code[m][base+1],
        data.code[m][base+2],
        data.code[m][base+3]
      };
    end
    if (number >= 0 && lane[lane_index].corrupt.exists(number)) begin
      gdk_tb_cover::hit("header_corrupted");
      value[31:28] ^= lane[lane_index].corrupt[number];
    end
    return value;
  endfunction

  function bit [31:0] lane_output(int unsigned lane_index);
    int number = int'(crossing) - int'(lane[lane_index].latency);
    bit [63:0] pair = {sender_word(lane_index, number - 1), sender_word(lane_index, number)};
    return 32'(pair >> lane[lane_index].slip);
  endfunction

  // ONE CYCLE
  function void step();
    cycle++;
    if (!running) begin
      vif.fc_strobe <= 1'b0;
      vif.fc_word <= 8'h0F;
      vif.lane_valid <= '0;
      return;
    end

    if (phase == 1'b0) begin
      gdk_tb_crossing data = generator.next(crossing, 5'(crossing - zero_crossing));
      history[crossing] = data;
      generated.push_back(data);
      if (history.exists(crossing - 24)) history.delete(crossing - 24);

      // Fast command in phase 0
      if (missing.exists(crossing)) begin
        vif.fc_strobe <= 1'b0;
        missing_sent++;
        gdk_tb_cover::hit("strobe_missing");
      end else begin
        bit [3:0] code = command.exists(crossing) ? command[crossing] : 4'h0;
        vif.fc_strobe <= 1'b1;
        if (raw_word.exists(crossing)) begin
          vif.fc_word <= raw_word[crossing];
          invalid_sent++;
          gdk_tb_cover::hit("command_invalid");
        end else begin
          vif.fc_word <= {code, ~code};
          if (code != 0) gdk_tb_cover::hit($sformatf("command_%0d", code));
          if (code == 4'h1) zero_crossing = crossing + 1;
          if (code == 4'h5) snapshot_crossing = crossing;
        end
      end
    end else begin
      if (off_phase.exists(crossing)) begin
        vif.fc_strobe <= 1'b1;
        vif.fc_word   <= off_phase[crossing];
        off_phase_sent++;
        gdk_tb_cover::hit("strobe_off_phase");
      end else begin
        vif.fc_strobe <= 1'b0;
        vif.fc_word   <= 8'h0F;
      end
    end

    // Lanes in their own phase
    for (int i = 0; i < 36; i++) begin
      if (lane[i].phase == phase && !lane[i].missing.exists(crossing)) begin
        int number = int'(crossing) - int'(lane[i].latency);
        vif.lane_word[i] <= lane_output(i);
        if (snapshot_crossing == crossing) snapshot_word[i] = lane_output(i);
        vif.lane_valid[i] <= 1'b1;
        if (crossing % 64 == 0) begin
          gdk_tb_cover::hit($sformatf("lane_latency_%0d_phase_%0d", lane[i].latency, phase));
        end
        if (lane[i].slip != 0 && crossing % 64 == 0) gdk_tb_cover::hit("lane_bit_slip");
        if (number >= 0 && history.exists(number) && history[number].last_word_cycle < cycle) begin
          history[number].last_word_cycle = cycle;
        end
      end else begin
        vif.lane_word[i]  <= $urandom();
        vif.lane_valid[i] <= 1'b0;
      end
    end

    if (phase == 1'b1) crossing++;
    phase = ~phase;
  endfunction

  // REQUESTS FROM THE TEST
  function void send(bit [3:0] code, int unsigned ahead = 1);
    command[crossing+ahead] = code;
  endfunction

  // Repeating the current word delays the lane by one whole word from here on.
  function void repeat_word(int unsigned lane_index);
    gdk_tb_cover::hit("lane_word_repeated");
    lane[lane_index].latency++;
  endfunction

endclass

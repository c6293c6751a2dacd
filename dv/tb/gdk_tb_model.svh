class gdk_tb_model;

  static string mode_name[4] = '{"threshold", "best_choice", "super_cell", "repeater"};

  // A mode that is not built packs as threshold mode.
  static function bit [1:0] mode_used(gdk_tb_crossing data, int unsigned m);
    if (data.mode[m] == 0 || !data.built[data.mode[m]-1]) return 2'd0;
    return data.mode[m];
  endfunction

  // A set AeSelect bit overrides Mode where the autoencoder is built.
  static function bit autoencoder_used(gdk_tb_crossing data, int unsigned m);
    return data.ae_select[m] && data.built[3];
  endfunction

  static function int unsigned best_choice_count(bit [4:0] value);
    if (value == 0) return 1;
    return (value > 16) ? 16 : value;
  endfunction

  // Full packet of one module before the allocator decides its fate
  static function gdk_tb_packet packet(gdk_tb_crossing data, gdk_tb_config settings,
                                       int unsigned m);
    gdk_tb_packet result = new();
    bit [1:0] mode = mode_used(data, m);
    bit [6:0] code[48];
    int unsigned calibrated[48];
    int unsigned sum = 0;
    bit [35:0] unused = settings.dead_lanes | data.unused_lanes;
    result.module_index = m;
    result.crossing = data.number;
    result.xid = data.xid;
    result.error = |unused[12*m+:12];

    // Aligned codes, calibration and module sum
    for (int c = 0; c < 48; c++) begin
      code[c] = unused[12*m+c/4] ? 7'd0 : data.code[m][c];
      calibrated[c] = gdk_tb_format::calibrate(code[c], settings.gain[m][c]);
      if (code[c] != 0 && settings.gain[m][c] == 0) gdk_tb_cover::hit("gain_zero");
      if (code[c] != 0 && settings.gain[m][c] == 12'hFFF) gdk_tb_cover::hit("gain_full_scale");
      if (calibrated[c] == 22'h3F_FFFF) gdk_tb_cover::hit("calibrated_saturated");
      if (settings.mask[m][c] && code[c] != 0) gdk_tb_cover::hit("cell_masked");
      if (!settings.mask[m][c]) sum += calibrated[c] >> 4;
    end

    if (autoencoder_used(data, m)) begin
      autoencoder_fields(result, calibrated, settings.mask[m], data, m);
    end else begin
      case (mode)
        2'd0: threshold_fields(result, calibrated, settings, m);
        2'd1: best_choice_fields(result, calibrated, settings.mask[m], data.bc_count);
        2'd2: super_cell_fields(result, calibrated, settings.mask[m]);
        default: repeater_fields(result, code, data.repeat_count);
      endcase
      gdk_tb_cover::hit($sformatf("mode_%s_module_%0d", mode_name[mode], m));
    end
    result.count = 6'(result.address.size());
    result.sum_code = gdk_tb_format::sum_code(sum);
    result.build();
    return result;
  endfunction

  // THRESHOLD
  static function void threshold_fields(gdk_tb_packet result, int unsigned calibrated[48],
                                         gdk_tb_config settings, int unsigned m);
    for (int c = 0; c < 48; c++) begin
      if (!settings.mask[m][c] && calibrated[c] >= settings.threshold[m][c]) begin
        result.address.push_back(6'(c));
        result.code.push_back(gdk_tb_format::recompress(calibrated[c]));
      end
    end
  endfunction

  // BEST CHOICE
  // Highest recompressed code first, the lower address on equal codes
  static function int best_remaining(bit [6:0] rank_code[48], bit [47:0] excluded);
    int best = -1;
    for (int c = 0; c < 48; c++) begin
      if (!excluded[c] && (best < 0 || rank_code[c] > rank_code[best])) best = c;
    end
    return best;
  endfunction

  static function void best_choice_fields(gdk_tb_packet result, int unsigned calibrated[48],
                                          bit [47:0] mask, bit [4:0] bc_count);
    bit [6:0] rank_code[48];
    bit [47:0] excluded = mask;
    int unsigned fields = best_choice_count(bc_count);
    int last = -1;
    int next;
    foreach (rank_code[c]) rank_code[c] = gdk_tb_format::recompress(calibrated[c]);

    for (int f = 0; f < fields; f++) begin
      int chosen = best_remaining(rank_code, excluded);
      if (chosen < 0) begin
        result.address.push_back(6'd63);
        result.code.push_back(7'd0);
        gdk_tb_cover::hit("best_choice_empty_field");
      end else begin
        excluded[chosen] = 1'b1;
        result.address.push_back(6'(chosen));
        result.code.push_back(rank_code[chosen]);
        if (rank_code[chosen] == 0) gdk_tb_cover::hit("best_choice_zero_code_chosen");
        last = chosen;
      end
    end

    // Tie between the last chosen cell and the first one left out
    next = best_remaining(rank_code, excluded);
    if (last >= 0 && next >= 0 && rank_code[next] == rank_code[last]) begin
      gdk_tb_cover::hit("best_choice_tie_at_n");
    end
  endfunction

  // SUPER TRIGGER CELL
  static function void super_cell_fields(gdk_tb_packet result, int unsigned calibrated[48],
                                         bit [47:0] mask);
    for (int group = 0; group < 12; group++) begin
      int unsigned group_sum = 0;
      int unsigned largest = 0;
      bit [1:0] index = 0;
      bit [12:0] field;
      for (int position = 0; position < 4; position++) begin
        int c = 4 * group + position;
        if (!mask[c]) begin
          group_sum += calibrated[c] >> 4;
          if (calibrated[c] > largest) begin
            largest = calibrated[c];
            index = 2'(position);
          end
        end
      end
      if (group_sum >= (1 << 18)) gdk_tb_cover::hit("super_cell_sum_5bit_exponent");
      field = {gdk_tb_format::sum_code(group_sum), index, 3'b000};
      result.address.push_back(field[12:7]);
      result.code.push_back(field[6:0]);
    end
  endfunction

  // REPEATER
  // The 48 codes and two zero bits are cut into 13-bit fields, so the packet builds as usual.
  static function void repeater_fields(gdk_tb_packet result, bit [6:0] code[48],
                                       int unsigned repeat_count);
    bit [0:337] stream;
    if (repeat_count != 0) begin
      gdk_tb_cover::hit("repeater_not_sending");
      return;
    end
    gdk_tb_cover::hit("repeater_sending");
    stream = '0;
    for (int c = 0; c < 48; c++) stream[7*c+:7] = code[c];
    for (int f = 0; f < 26; f++) begin
      bit [12:0] field = stream[13*f+:13];
      result.address.push_back(field[12:7]);
      result.code.push_back(field[6:0]);
    end
  endfunction

  // AUTOENCODER
  // The network reads recompressed codes. The latent stream is cut into 13-bit fields, so the
  // packet builds as in the other modes.
  static function void autoencoder_fields(gdk_tb_packet result, int unsigned calibrated[48],
                                          bit [47:0] mask, gdk_tb_crossing data, int unsigned m);
    bit [6:0] code[48];
    bit [7:0] latent[16];
    bit [12:0] field[$];
    foreach (code[c]) code[c] = gdk_tb_format::recompress(calibrated[c]);
    gdk_tb_ae::network(code, mask, data.ae_weights, data.ae_shift1, data.ae_shift2, data.ae_width,
                       latent);
    gdk_tb_ae::fields(latent, data.ae_width, field);
    foreach (field[f]) begin
      result.address.push_back(field[f][12:7]);
      result.code.push_back(field[f][6:0]);
    end
    if (data.ae_weights_known) begin
      foreach (latent[n]) begin
        if (latent[n] != 0) gdk_tb_cover::hit("ae_latent_nonzero");
        if (latent[n] == (1 << data.ae_width) - 1) gdk_tb_cover::hit("ae_latent_full_scale");
      end
    end
    gdk_tb_cover::hit($sformatf("mode_autoencoder_module_%0d", m));
    gdk_tb_cover::hit($sformatf("ae_width_%0d", data.ae_width));
    for (int other = 0; other < 3; other++) begin
      if (other != m && !autoencoder_used(data, other)) begin
        gdk_tb_cover::hit($sformatf("ae_next_to_%s", mode_name[mode_used(data, other)]));
      end
    end
  endfunction

endclass

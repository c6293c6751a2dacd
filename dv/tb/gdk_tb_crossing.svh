typedef enum int {
  PROFILE_QUIET,
  PROFILE_POISSON,
  PROFILE_BURST,
  PROFILE_HOT,
  PROFILE_SATURATED,
  PROFILE_FLIP,
  PROFILE_EDGE,
  PROFILE_TIES,
  PROFILE_TOP
} gdk_tb_profile_e;

class gdk_tb_crossing;

  int unsigned number;  // sender crossing since the start of the run
  bit [4:0] xid;
  bit [6:0] code[3][48];
  bit [2:0] loose;  // modules checked by framing and id only
  longint unsigned last_word_cycle;

  // Settings taken in the aligned cycle
  bit aligned;
  bit [1:0] mode[3];
  bit [3:0] built = 4'b1111;  // bit 0 best choice, 1 super trigger cell, 2 repeater, 3 autoencoder
  bit [4:0] bc_count = 16;
  bit [7:0] rpt_period = 1;
  int unsigned repeat_count;
  bit [35:0] unused_lanes;  // lanes whose words the aligner does not use, codes zero
  bit [2:0] ae_select;
  int unsigned ae_width = 4;  // W in use
  int unsigned ae_shift1;
  int unsigned ae_shift2;
  longint unsigned aligned_cycle;
  bit ae_weights_known;  // set once every commit up to a + 3 is known
  gdk_tb_ae_weights_t ae_weights;  // convolution set of a + 1 and dense set of a + 3

  function gdk_tb_crossing copy();
    gdk_tb_crossing other = new();
    other.number = number;
    other.xid = xid;
    other.code = code;
    other.loose = loose;
    other.last_word_cycle = last_word_cycle;
    other.aligned = aligned;
    other.mode = mode;
    other.built = built;
    other.bc_count = bc_count;
    other.rpt_period = rpt_period;
    other.repeat_count = repeat_count;
    other.unused_lanes = unused_lanes;
    other.ae_select = ae_select;
    other.ae_width = ae_width;
    other.ae_shift1 = ae_shift1;
    other.ae_shift2 = ae_shift2;
    other.aligned_cycle = aligned_cycle;
    other.ae_weights_known = ae_weights_known;
    other.ae_weights = ae_weights;
    return other;
  endfunction

endclass

class gdk_tb_generator;

  gdk_tb_profile_e profile[3] = '{PROFILE_QUIET, PROFILE_QUIET, PROFILE_QUIET};
  real mean[3] = '{4.0, 4.0, 4.0};
  int unsigned burst_length = 40;
  int unsigned burst_gap = 60;
  int unsigned hot_cell[3] = '{0, 17, 47};
  int unsigned keep_floor[3][48];  // lowest code kept, 128 when none
  bit [2:0] saturate_at[int unsigned];  // modules with 48 kept cells, by sender crossing
  int fixed_code[3] = '{-1, -1, -1};  // every cell of the module at this code, whatever the profile

  function void set_profile(gdk_tb_profile_e value);
    foreach (profile[m]) profile[m] = value;
  endfunction

  // Calibration is monotonic in the code, so one floor per cell splits kept from dropped codes.
  function void learn(gdk_tb_config settings);
    foreach (keep_floor[m, c]) begin
      keep_floor[m][c] = 128;
      if (!settings.mask[m][c]) begin
        for (int code = 127; code >= 0; code--) begin
          if (gdk_tb_format::calibrate(
                  7'(code), settings.gain[m][c]
              ) >= settings.threshold[m][c]) begin
            keep_floor[m][c] = code;
          end
        end
      end
    end
  endfunction

  function bit [6:0] kept_code(int m, int c);
    if (keep_floor[m][c] > 127) return 7'($urandom_range(127, 0));
    return 7'($urandom_range(127, keep_floor[m][c]));
  endfunction

  function bit [6:0] dropped_code(int m, int c);
    if (keep_floor[m][c] == 0) return 7'($urandom_range(127, 0));
    return 7'($urandom_range(keep_floor[m][c] - 1, 0));
  endfunction

  // Code at the floor or one below
  function bit [6:0] edge_code(int m, int c);
    if (keep_floor[m][c] == 0 || keep_floor[m][c] > 127) return 7'($urandom_range(127, 0));
    gdk_tb_cover::hit("cell_at_threshold");
    return 7'(keep_floor[m][c] - $urandom_range(1, 0));
  endfunction

  // Two neighbouring codes on half the cells, so equal codes meet at every rank
  function bit [6:0] tie_code();
    case ($urandom_range(3, 0))
      0: return 7'h48;
      1: return 7'h49;
      2: return 7'($urandom_range(7'h47, 0));
      default: return 7'h00;
    endcase
  endfunction

  function int unsigned poisson(real value);
    real limit = $exp(-value);
    real product = 1.0;
    int unsigned count = 0;
    forever begin
      product = product * ($urandom() / 4294967296.0);
      if (product <= limit) return count;
      count++;
    end
  endfunction

  function int unsigned wanted(int m, int unsigned number);
    if (saturate_at.exists(number) && saturate_at[number][m]) return 48;
    case (profile[m])
      PROFILE_QUIET: return 0;
      PROFILE_POISSON: return poisson(mean[m]);
      PROFILE_BURST:
      return (number % (burst_length + burst_gap) < burst_length) ? 48 : poisson(mean[m]);
      PROFILE_HOT: return 1 + poisson(mean[m]);
      PROFILE_SATURATED: return 48;
      PROFILE_FLIP: return (number % 2 == 0) ? 48 : 0;
      default: return 0;
    endcase
  endfunction

  function gdk_tb_crossing next(int unsigned number, bit [4:0] xid);
    gdk_tb_crossing crossing = new();
    crossing.number = number;
    crossing.xid = xid;
    for (int m = 0; m < 3; m++) begin
      bit [47:0] keep = '0;
      int unsigned target = wanted(m, number);

      // Kept cells
      if (target >= 48) begin
        keep = '1;
      end else begin
        if (profile[m] == PROFILE_HOT) begin
          keep[hot_cell[m]] = 1'b1;
          target--;
        end
        while (target > 0) begin
          int unsigned cell_index = $urandom_range(47, 0);
          if (!keep[cell_index]) begin
            keep[cell_index] = 1'b1;
            target--;
          end
        end
      end

      // Codes against the programmed floors
      for (int c = 0; c < 48; c++) begin
        if (fixed_code[m] >= 0) begin
          crossing.code[m][c] = 7'(fixed_code[m]);
        end else if (profile[m] == PROFILE_TIES) begin
          crossing.code[m][c] = tie_code();
        end else if (profile[m] == PROFILE_TOP) begin
          crossing.code[m][c] = ($urandom_range(1, 0) == 1) ? 7'h7F : 7'($urandom_range(127, 112));
        end else if (profile[m] == PROFILE_EDGE) begin
          crossing.code[m][c] = edge_code(m, c);
        end else if (keep[c]) begin
          crossing.code[m][c] = kept_code(m, c);
        end else begin
          crossing.code[m][c] = dropped_code(m, c);
        end
      end
      gdk_tb_cover::hit(
          $sformatf("profile_%s", profile[m].name().substr(8, profile[m].name().len() - 1).tolower()
          ));
    end
    return crossing;
  endfunction

endclass

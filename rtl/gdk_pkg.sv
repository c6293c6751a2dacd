// Build configuration, word formats and unit interfaces of the concentrator.
package gdk_pkg;

  // BUILD CONFIGURATION
  typedef struct packed {
    int unsigned modules;
    int unsigned cells;        // trigger cells per module
    int unsigned lanes;        // input lanes per module
    int unsigned out_lanes;
    int unsigned banks;
    int unsigned depth;        // buffer words
    int unsigned max_words;    // largest packet
    bit          best_choice;
    bit          super_cell;
    bit          repeater;
    bit          autoencoder;
  } gdk_cfg_t;

  // A unit laid out alone may be reduced to fewer modules or a smaller buffer
`ifndef GDK_MODULES
  `define GDK_MODULES 3
`endif
`ifndef GDK_DEPTH
  `define GDK_DEPTH 384
`endif

  localparam gdk_cfg_t GDK_CFG_DEFAULT = '{
      modules: `GDK_MODULES,
      cells: 48,
      lanes: 12,
      out_lanes: 12,
      banks: 12,
      depth: `GDK_DEPTH,
      max_words: 21,
      best_choice: 1'b1,
      super_cell: 1'b1,
      repeater: 1'b1,
      autoencoder: 1'b1
  };

  // Builds not selected here are still named by the file lists and the tests
  /* verilator lint_off UNUSEDPARAM */
  localparam gdk_cfg_t GDK_CFG_MINIMAL = '{
      modules: 3,
      cells: 48,
      lanes: 12,
      out_lanes: 12,
      banks: 12,
      depth: 384,
      max_words: 21,
      best_choice: 1'b0,
      super_cell: 1'b0,
      repeater: 1'b0,
      autoencoder: 1'b0
  };

  // Allocator and buffer only, with 12 cells to keep every packet within 6 words
  // Eight lanes bring H down to 7, so both modules fit a valid setting in 16 words.
  localparam gdk_cfg_t GDK_CFG_PROOF = '{
      modules: 2,
      cells: 12,
      lanes: 3,
      out_lanes: 8,
      banks: 8,
      depth: 16,
      max_words: 6,
      best_choice: 1'b0,
      super_cell: 1'b0,
      repeater: 1'b0,
      autoencoder: 1'b0
  };
  /* verilator lint_on UNUSEDPARAM */

  // Build chosen by the file list
`ifdef GDK_BUILD_MINIMAL
  localparam gdk_cfg_t GDK_CFG_BUILD = GDK_CFG_MINIMAL;
`else
  localparam gdk_cfg_t GDK_CFG_BUILD = GDK_CFG_DEFAULT;
`endif

  // WIDTHS AND LIMITS
  localparam int unsigned MaxModules = 3;
  localparam int unsigned MaxCells = 48;
  localparam int unsigned HalfCells = MaxCells / 2;
  localparam int unsigned MaxLanes = 36;
  localparam int unsigned LanesPerModule = 12;
  localparam int unsigned CellsPerLane = 4;
  localparam int unsigned MaxOutLanes = 12;
  localparam int unsigned MaxWords = 21;
  localparam int unsigned MaxDepth = 384;
  localparam int unsigned TotalCells = MaxModules * MaxCells;

  localparam int unsigned WordW = 32;
  localparam int unsigned XidW = 5;
  localparam int unsigned LaneHdrW = 4;
  localparam int unsigned FracW = 4;  // fraction bits of a linear value
  localparam int unsigned CodeW = 7;
  localparam int unsigned ExpW = 4;
  localparam int unsigned MantW = 3;
  localparam int unsigned LinW = 22;
  localparam int unsigned GainW = 12;
  localparam int unsigned CalW = 22;
  localparam int unsigned ThrW = 22;
  localparam int unsigned SumW = 24;
  localparam int unsigned SumCodeW = 8;
  localparam int unsigned CountW = 6;
  localparam int unsigned CellAddrW = 6;
  localparam int unsigned FieldW = CellAddrW + CodeW;
  localparam int unsigned PrefixW = 22;  // header, sum code and count
  localparam int unsigned LenW = 5;
  localparam int unsigned OccW = 9;
  localparam int unsigned LaneCountW = 4;
  localparam int unsigned ModuleW = 2;
  localparam int unsigned BunchW = 12;
  localparam int unsigned OrbitW = 32;
  localparam int unsigned RegAddrW = 16;
  localparam int unsigned RegDataW = 8;
  localparam int unsigned I2cAddrW = 7;
  localparam int unsigned FcCodeW = 4;
  localparam int unsigned FcWordW = 2 * FcCodeW;
  localparam int unsigned LockCountW = 4;
  localparam int unsigned ModuleLaneCountW = $clog2(LanesPerModule + 1);
  localparam int unsigned ChipLaneCountW = $clog2(MaxLanes + 1);
  localparam int unsigned ModeCodeW = 2;
  localparam int unsigned SyncW = 8;
  localparam int unsigned StatusIndexW = 5;

  localparam int unsigned BunchesPerOrbit = 3564;
  localparam int unsigned GainUnity = 'h800;
  localparam int unsigned GainShift = 11;
  localparam int unsigned StatusPeriod = 8;
  localparam int unsigned DrainBoundRows = 33;  // rows of the full-buffer latency bound
  localparam int unsigned AllocLatency = 2;  // request to response, cycles
  localparam int unsigned HeadroomRows = 4;  // rows between a decision and the drain it sees
  localparam int unsigned ResetAgeDepth = 1 << LaneHdrW;  // crossings a counter reset is tracked

  // FIXED-LENGTH MODES
  localparam int unsigned MaxBcCount = 16;
  localparam int unsigned BcCountW = 5;
  localparam int unsigned RptPeriodW = 8;
  localparam int unsigned StcFields = MaxCells / CellsPerLane;
  localparam int unsigned RptFields = 26;  // 48 raw codes and two zero bits
  localparam int unsigned ModeFields = RptFields;
  localparam int unsigned StcIndexW = 2;
  localparam logic [CellAddrW-1:0] EmptyAddress = 6'd63;  // best-choice field with no cell

  // AUTOENCODER
  // Cell c is pixel ((c mod 16) div 4, c mod 4) of channel c div 16. Convolution output
  // 4 * filter + 2 * row + column is dense input of the same number.
  // The minimal build leaves the engine out and with it most of these.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned AeChannels = 3;
  localparam int unsigned AeSide = 4;  // pixels per row and per column of a channel
  localparam int unsigned AeKernel = 3;
  localparam int unsigned AeFilters = 8;
  localparam int unsigned AeConvSide = 2;  // outputs per row and per column of a filter
  localparam int unsigned AeConvOutputs = AeFilters * AeConvSide * AeConvSide;
  localparam int unsigned AeLatents = 16;
  localparam int unsigned AeWeightW = 6;
  localparam int unsigned AeBiasW = 16;
  localparam int unsigned AeConvSumW = 19;  // 27 products and the bias
  localparam int unsigned AeActW = 8;
  localparam int unsigned AeDenseSumW = 20;  // 32 products and the bias
  localparam int unsigned AeShift1W = 4;
  localparam int unsigned AeShift2W = 5;
  localparam int unsigned AeWidthW = 4;
  localparam int unsigned AeMaxWidth = 8;
  localparam int unsigned AeLatentBits = AeLatents * AeMaxWidth;
  localparam int unsigned AeFields = (AeLatentBits + FieldW - 1) / FieldW;
  /* verilator lint_on UNUSEDPARAM */

  // One weight set serves every module
  typedef struct packed {
    logic [AeFilters-1:0][AeChannels-1:0][AeKernel-1:0][AeKernel-1:0][AeWeightW-1:0] conv_weight;
    logic [AeFilters-1:0][AeBiasW-1:0] conv_bias;
    logic [AeLatents-1:0][AeConvOutputs-1:0][AeWeightW-1:0] dense_weight;
    logic [AeLatents-1:0][AeBiasW-1:0] dense_bias;
  } gdk_ae_weights_t;

  // One module's half crossing. The control fields hold for both halves of a crossing.
  typedef struct packed {
    logic                            valid;   // half 0, then half 1 next cycle
    logic                            half;
    logic [HalfCells-1:0][CodeW-1:0] code;
    logic [HalfCells-1:0]            mask;
    logic                            select;  // module in the autoencoder mode
    logic [AeWidthW-1:0]             width;   // W, 1 to 8
    logic [AeShift1W-1:0]            shift1;
    logic [AeShift2W-1:0]            shift2;
  } gdk_ae_in_t;

  // Latent fields of one module, field 0 first, held in a + 8 and a + 9
  typedef struct packed {logic [AeFields-1:0][FieldW-1:0] field;} gdk_ae_out_t;

  localparam logic [AeWidthW-1:0] AeWidthReset = 4'd4;

  // Latent fields of every module
  typedef struct packed {gdk_ae_out_t [MaxModules-1:0] mod;} gdk_ae_fields_t;

  // Latent width in use, 0 taken as 1 and above 8 as 8
  function automatic logic [AeWidthW-1:0] ae_width_used(input logic [AeWidthW-1:0] width);
    if (width == '0) begin
      return AeWidthW'(1);
    end
    return (width > AeWidthW'(AeMaxWidth)) ? AeWidthW'(AeMaxWidth) : width;
  endfunction

  // Packet count of a latent width, ceil(16 W / 13)
  function automatic logic [CountW-1:0] ae_count(input logic [AeWidthW-1:0] width);
    return CountW'((AeLatents * int'(width) + FieldW - 1) / FieldW);
  endfunction

  // FAST COMMANDS
  // A command word is {code, ~code}, so any single-bit error breaks the pair.
  typedef enum logic [FcCodeW-1:0] {
    FC_IDLE          = 4'h0,
    FC_COUNTER_RESET = 4'h1,
    FC_ORBIT_RESET   = 4'h2,
    FC_LINK_RESET    = 4'h3,
    FC_BUFFER_RESET  = 4'h4,
    FC_SNAPSHOT      = 4'h5
  } gdk_fc_e;

  // MODES
  typedef enum logic [ModeCodeW-1:0] {
    MODE_THRESHOLD   = 2'd0,
    MODE_BEST_CHOICE = 2'd1,
    MODE_SUPER_CELL  = 2'd2,
    MODE_REPEATER    = 2'd3
  } gdk_mode_e;

  // OUTPUT WORDS
  localparam logic [CountW-1:0] IdleCount = 6'd63;
  localparam logic [CountW-1:0] StatusCount = 6'd62;
  localparam logic [SyncW-1:0] StatusSync = 8'hBC;
  localparam logic [WordW-1:0] IdleWord = {16'h0000, IdleCount, 10'd0};
  localparam logic [LaneCountW-1:0] NoStartLane = '0;  // lane 0 of a status row is never a start

  // Packet header byte
  typedef struct packed {
    logic [XidW-1:0] xid;
    logic            truncated;
    logic            error;
    logic            spare;
  } gdk_pkt_hdr_t;

  // Status word, slot 0 of every eighth row
  typedef struct packed {
    logic [SyncW-1:0]        sync;
    logic [LaneCountW-1:0]   lanes;
    logic                    overflow;
    logic                    config_error;
    logic                    unlocked;
    logic                    applied;
    logic [CountW-1:0]       count;
    logic                    uncorrectable;  // sticky, Status bit 5
    logic [LaneCountW-1:0]   start_lane;     // first packet start of the row, NoStartLane if none
    logic [StatusIndexW-1:0] index;
  } gdk_status_word_t;

  // TIMING
  typedef struct packed {
    logic              run;            // crossing phase established
    logic              first;          // first cycle of a crossing
    logic [XidW-1:0]   xid;
    logic [BunchW-1:0] bunch;
    logic [OrbitW-1:0] orbit;
    logic              counter_reset;  // soft resets and snapshot pulse with first
    logic              orbit_reset;
    logic              link_reset;
    logic              buffer_reset;
    logic              snapshot;
  } gdk_tick_t;

  typedef struct packed {
    logic fc_error;     // invalid command word
    logic phase_error;  // missing or off-phase strobe
  } gdk_timing_status_t;

  // REGISTER BUS
  typedef struct packed {
    logic                valid;
    logic                write;
    logic [RegAddrW-1:0] addr;
    logic [RegDataW-1:0] wdata;
  } gdk_reg_req_t;

  typedef struct packed {
    logic                valid;
    logic [RegDataW-1:0] rdata;
  } gdk_reg_rsp_t;

  // RUN-TIME CONFIGURATION
  typedef struct packed {
    logic [MaxModules-1:0]               enable;       // applied at the buffer switch
    logic [LaneCountW-1:0]               out_lanes;    // applied at the buffer switch
    logic [MaxModules-1:0][OccW-1:0]     reservation;  // applied at the buffer switch
    logic [MaxModules-1:0][OccW-1:0]     cap;          // applied at the buffer switch
    logic [LaneHdrW-1:0]                 ref_latency;  // applied at a link reset
    logic [LockCountW-1:0]               lock_good;
    logic [LockCountW-1:0]               lock_bad;
    gdk_mode_e [MaxModules-1:0]          mode;         // threshold where a mode is not built
    logic [MaxModules-1:0][MaxCells-1:0] mask;
    logic [BcCountW-1:0]                 bc_count;
    logic [RptPeriodW-1:0]               rpt_period;
    logic [MaxModules-1:0]               ae_select;    // zero where the mode is not built
    logic [AeWidthW-1:0]                 ae_width;     // W in use, 1 to 8
    logic [AeShift1W-1:0]                ae_shift1;
    logic [AeShift2W-1:0]                ae_shift2;
  } gdk_ctrl_t;

  // CROSSING TOKEN AND ALIGNED WORDS
  typedef struct packed {
    logic [XidW-1:0] xid;
    logic restart;  // first crossing after a chip or counter reset
    logic [MaxModules-1:0] error;
    gdk_mode_e [MaxModules-1:0] mode;
    logic [MaxModules-1:0][MaxCells-1:0] mask;
    logic [BcCountW-1:0] bc_count;
    logic [RptPeriodW-1:0] rpt_period;
    logic [MaxModules-1:0] ae_select;
    logic [AeWidthW-1:0] ae_width;
    logic [AeShift1W-1:0] ae_shift1;
    logic [AeShift2W-1:0] ae_shift2;
  } gdk_token_t;

  typedef struct packed {
    logic                           valid;  // pulse; token and words hold for two cycles
    gdk_token_t                     token;
    logic [MaxLanes-1:0][WordW-1:0] word;
  } gdk_aligned_t;

  typedef struct packed {
    logic [MaxLanes-1:0]                         lane_locked;
    logic [MaxModules-1:0][ModuleLaneCountW-1:0] lock_loss;     // lanes that lost lock, pulse
    logic [MaxModules-1:0][ModuleLaneCountW-1:0] relock;        // lanes that locked, pulse
    logic [ChipLaneCountW-1:0]                   xid_mismatch;  // lanes with a mismatched header
    logic                                        snap_valid;
    logic [MaxLanes-1:0][WordW-1:0]              snap_word;
  } gdk_align_status_t;

  // CALIBRATED HALF CROSSING
  typedef struct packed {
    logic                                            valid;  // half 0, then half 1 next cycle
    logic                                            half;
    gdk_token_t                                      token;
    logic [MaxModules-1:0][HalfCells-1:0][CalW-1:0]  value;
    logic [MaxModules-1:0][HalfCells-1:0][CodeW-1:0] code;
    logic [MaxModules-1:0][SumW-1:0]                 sum;    // half 0 only, then the whole module
  } gdk_cal_t;

  // SELECTED MODULE
  typedef struct packed {
    logic [MaxCells-1:0]            keep;
    logic [MaxCells-1:0][CodeW-1:0] code;
    logic [CountW-1:0]              count;
    logic [SumW-1:0]                sum;
    logic [XidW-1:0]                xid;
    logic                           error;
    gdk_mode_e                      mode;
    logic [BcCountW-1:0]            bc_count;
    logic [RptPeriodW-1:0]          rpt_period;
    logic                           ae_select;   // autoencoder packet, whatever mode holds
    logic [AeWidthW-1:0]            ae_width;
  } gdk_sel_module_t;

  typedef struct packed {
    logic                             valid;  // pulse; modules hold for two cycles
    gdk_sel_module_t [MaxModules-1:0] mod;
  } gdk_sel_t;

  // MODE FIELDS
  // Fields of a fixed-length mode, field 0 first. Modules 0 and 1 are valid three cycles
  // after sel.valid and module 2 four cycles after it, when the packer assembles them.
  typedef struct packed {
    logic [MaxModules-1:0][ModeFields-1:0][FieldW-1:0] field;
  } gdk_mode_fields_t;

  // Repeater decision, valid with sel.valid and the cycle after it
  typedef struct packed {logic [MaxModules-1:0] send;} gdk_rpt_send_t;

  // ALLOCATION
  typedef struct packed {
    logic                            valid;  // one per crossing
    logic [MaxModules-1:0][LenW-1:0] words;  // full packet length
  } gdk_alloc_req_t;

  typedef struct packed {
    logic                  valid;
    logic [MaxModules-1:0] write;     // packet goes into the buffer
    logic [MaxModules-1:0] truncate;  // as the 1-word truncated packet
    logic [MaxModules-1:0] error;     // error flag after an overflow drop
  } gdk_alloc_rsp_t;

  typedef struct packed {
    logic [MaxModules-1:0] accepted;   // full packet, pulse
    logic [MaxModules-1:0] truncated;  // truncated packet, pulse
    logic [MaxModules-1:0] dropped;    // truncated packet that did not fit, pulse
    logic [MaxModules-1:0] discarded;  // decided during a buffer flush, pulse
    logic                  overflow;
  } gdk_alloc_status_t;

  // BUFFER ECC
  // A buffer entry holds the data word with the check bits of a SECDED code and three
  // copies of the module tag and the start bit, which every reader votes.
  localparam int unsigned CheckW = 7;
  localparam int unsigned CodeBits = WordW + CheckW;
  localparam int unsigned VoteCopies = 3;
  localparam int unsigned EntryBits = CodeBits + VoteCopies * (ModuleW + 1);
  localparam int unsigned EntryBitW = $clog2(EntryBits);
  localparam int unsigned GroupWordW = $clog2(2 * MaxWords);

  typedef struct packed {
    logic [VoteCopies-1:0]              sop;
    logic [VoteCopies-1:0][ModuleW-1:0] mod;
    logic [CheckW-1:0]                  check;
    logic [WordW-1:0]                   data;
  } gdk_buf_entry_t;

  // Injection of one or two flipped bits into one word of a write group
  typedef struct packed {
    logic                  armed;
    logic                  two;     // flip first and second, code bits only
    logic [GroupWordW-1:0] index;   // word of the group
    logic [EntryBitW-1:0]  first;   // entry bit
    logic [EntryBitW-1:0]  second;  // entry bit
  } gdk_inject_t;

  // BUFFER WRITE GROUP
  typedef struct packed {
    logic                           valid;
    logic [ModuleW-1:0]             mod;
    logic [LenW-1:0]                len;
    logic [MaxWords-1:0][WordW-1:0] word;   // word 0 leaves first
  } gdk_packet_t;

  typedef struct packed {
    gdk_packet_t [1:0] packet;  // packet 0 is written ahead of packet 1
  } gdk_buf_wr_t;

  // BUFFER READ AND DRAIN
  typedef struct packed {
    logic                  valid;
    logic [LaneCountW-1:0] count;  // words to pop from the head
  } gdk_buf_rd_req_t;

  // Data and check bits of an entry, as stored
  typedef struct packed {
    logic [CheckW-1:0] check;
    logic [WordW-1:0]  data;
  } gdk_buf_code_t;

  // The copies are voted once, before the response register, and every reader
  // takes the voted start bits and tags.
  typedef struct packed {
    logic [LaneCountW-1:0]               avail;        // visible words at the head, up to 12
    logic                                after_start;  // word after the window starts a packet or is none
    logic [LaneCountW-1:0]               lead;         // visible words ahead of the first voted start
    logic [MaxOutLanes-1:0]              start;        // voted start bits, zero past the visible words
    logic [MaxOutLanes-1:0][ModuleW-1:0] tag;          // voted module tags
    logic [MaxOutLanes-1:0]              outvoted;     // copies of the entry not all equal
    gdk_buf_code_t [MaxOutLanes-1:0]     code;         // not yet decoded
    logic [MaxModules-1:0][OccW-1:0]     dropped;      // packets dropped by a discard, pulse
  } gdk_buf_rd_rsp_t;

  typedef struct packed {
    logic                                  valid;
    logic [MaxModules-1:0][LaneCountW-1:0] words;
    logic [MaxModules-1:0][OccW-1:0]       discarded;  // packets discarded by a buffer reset, pulse
  } gdk_drain_t;

  typedef struct packed {
    logic                            applied;        // staged settings took effect, pulse
    logic [MaxModules-1:0][OccW-1:0] discarded;      // packets discarded by a buffer reset, pulse
    logic [LaneCountW-1:0]           corrected;      // popped words corrected or outvoted, pulse
    logic [LaneCountW-1:0]           uncorrectable;  // popped words with a double error, pulse
  } gdk_fmt_status_t;

  // NUMBER FORMATS
  function automatic logic [LinW-1:0] decode_code(input logic [CodeW-1:0] code);
    logic [ ExpW-1:0] e;
    logic [MantW-1:0] m;
    logic [ LinW-1:0] value;
    e = code[CodeW-1:MantW];
    m = code[MantW-1:0];
    if (e == '0) begin
      value = LinW'(m);
    end else begin
      value = LinW'({1'b1, m}) << (e - 1);
    end
    return value << FracW;
  endfunction

  // Floor-rounded float of an 18-bit value with a 4-bit exponent
  function automatic logic [CodeW-1:0] compress_code(input logic [CalW-FracW-1:0] value);
    logic [CodeW-1:0] code;
    logic found;
    code  = CodeW'(value);
    found = 1'b0;
    for (int bit_index = CalW - FracW - 1; bit_index >= MantW; bit_index--) begin
      if (value[bit_index] && !found) begin
        code  = {ExpW'(bit_index - 2), value[bit_index-1-:MantW]};
        found = 1'b1;
      end
    end
    return code;
  endfunction

  // Floor-rounded float of a 24-bit value with a 5-bit exponent
  function automatic logic [SumCodeW-1:0] compress_sum(input logic [SumW-1:0] value);
    logic [SumCodeW-1:0] code;
    logic found;
    code  = SumCodeW'(value);
    found = 1'b0;
    for (int bit_index = SumW - 1; bit_index >= MantW; bit_index--) begin
      if (value[bit_index] && !found) begin
        code  = {5'(bit_index - 2), value[bit_index-1-:MantW]};
        found = 1'b1;
      end
    end
    return code;
  endfunction

  // SECDED CODE
  // Data bit j has the j-th 7-bit column of weight three in ascending order, and check
  // bit i the column with bit i alone. Every column is odd, so a double error leaves an
  // even syndrome.
  typedef logic [WordW-1:0][CheckW-1:0] ecc_columns_t;

  function automatic ecc_columns_t ecc_columns();
    ecc_columns_t columns;
    int unsigned  found;
    columns = '0;
    found   = 0;
    for (int unsigned value = 0; value < (1 << CheckW); value++) begin
      if ($countones(CheckW'(value)) == 3 && found < WordW) begin
        columns[found] = CheckW'(value);
        found++;
      end
    end
    return columns;
  endfunction

  localparam ecc_columns_t EccColumns = ecc_columns();

  function automatic logic [CheckW-1:0] ecc_check_bits(input logic [WordW-1:0] data);
    logic [CheckW-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < WordW; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ EccColumns[bit_index];
      end
    end
    return check;
  endfunction

  function automatic gdk_buf_entry_t encode_entry(input logic [WordW-1:0] data,
                                                  input logic [ModuleW-1:0] mod, input logic sop);
    gdk_buf_entry_t entry;
    entry.data  = data;
    entry.check = ecc_check_bits(data);
    entry.mod   = {VoteCopies{mod}};
    entry.sop   = {VoteCopies{sop}};
    return entry;
  endfunction

  // VOTED COPIES
  // Each function reads only the copies it votes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic vote_sop(input gdk_buf_entry_t entry);
    return (entry.sop[0] & entry.sop[1]) | (entry.sop[0] & entry.sop[2])
        | (entry.sop[1] & entry.sop[2]);
  endfunction

  function automatic logic [ModuleW-1:0] vote_module(input gdk_buf_entry_t entry);
    return (entry.mod[0] & entry.mod[1]) | (entry.mod[0] & entry.mod[2])
        | (entry.mod[1] & entry.mod[2]);
  endfunction

  function automatic logic copies_differ(input gdk_buf_entry_t entry);
    return (entry.sop[0] != entry.sop[1]) || (entry.sop[0] != entry.sop[2])
        || (entry.mod[0] != entry.mod[1]) || (entry.mod[0] != entry.mod[2]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Bits an injection flips: one entry bit, or up to two code bits
  // The arming bit and the word index are the buffer's to read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EntryBits-1:0] inject_mask(input gdk_inject_t inject);
    logic [EntryBits-1:0] mask;
    mask = '0;
    if (inject.two) begin
      if (int'(inject.first) < CodeBits) begin
        mask[inject.first] = 1'b1;
      end
      if (int'(inject.second) < CodeBits) begin
        mask[inject.second] = 1'b1;
      end
    end else if (int'(inject.first) < EntryBits) begin
      mask[inject.first] = 1'b1;
    end
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Mode built in the given configuration, where threshold mode always is
  // Only the option flags of the configuration matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic mode_built(input gdk_cfg_t cfg, input gdk_mode_e mode);
    case (mode)
      MODE_BEST_CHOICE: return cfg.best_choice;
      MODE_SUPER_CELL:  return cfg.super_cell;
      MODE_REPEATER:    return cfg.repeater;
      default:          return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Best-choice count in use, 0 taken as 1 and above 16 as 16
  function automatic logic [CountW-1:0] bc_fields(input logic [BcCountW-1:0] bc_count);
    if (bc_count == '0) begin
      return CountW'(1);
    end
    return (bc_count > BcCountW'(MaxBcCount)) ? CountW'(MaxBcCount) : CountW'(bc_count);
  endfunction

  // Repeater period in use, 0 taken as 1
  function automatic logic [RptPeriodW-1:0] rpt_period_used(input logic [RptPeriodW-1:0] period);
    return (period == '0) ? RptPeriodW'(1) : period;
  endfunction

  function automatic logic [LenW-1:0] packet_words(input logic [CountW-1:0] count);
    int unsigned bits;
    bits = PrefixW + FieldW * int'(count);
    return LenW'((bits + WordW - 1) / WordW);
  endfunction

  // Packet length of every count code
  localparam int unsigned CountCodes = 1 << CountW;

  typedef logic [CountCodes-1:0][LenW-1:0] packet_length_table_t;

  function automatic packet_length_table_t packet_length_table();
    packet_length_table_t lengths;
    for (int unsigned count = 0; count < CountCodes; count++) begin
      lengths[count] = packet_words(CountW'(count));
    end
    return lengths;
  endfunction

  // ALLOCATOR LIMITS
  // T(L): words the buffer may hold at lane count L
  // Only the depth of the build matters here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned occupancy_limit(input gdk_cfg_t cfg, input int unsigned lanes);
    int unsigned rows_limit;
    rows_limit = DrainBoundRows * lanes - (DrainBoundRows + StatusPeriod - 1) / StatusPeriod;
    return (lanes == 0) ? 0 : ((cfg.depth < rows_limit) ? cfg.depth : rows_limit);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // K(L): rows that drain T(L) words when the first of them is a status row
  function automatic int unsigned drain_rows(input gdk_cfg_t cfg, input int unsigned lanes);
    int unsigned limit;
    int unsigned rows;
    limit = occupancy_limit(cfg, lanes);
    rows  = 0;
    if (lanes != 0) begin
      for (int unsigned n = 1; n <= 2 * MaxDepth; n++) begin
        if (rows == 0 && (n * lanes - (n + StatusPeriod - 1) / StatusPeriod) >= limit) begin
          rows = n;
        end
      end
    end
    return rows;
  endfunction

  // H(L): truncation headroom
  // A word of module 2 can still count for the K + 3 crossings after its own, because it
  // may wait K rows once visible and decisions see the drains four rows late. H = K + 4
  // leaves room for those words and the next truncated packet.
  function automatic int unsigned headroom(input gdk_cfg_t cfg, input int unsigned lanes);
    int unsigned rows;
    rows = drain_rows(cfg, lanes);
    return (rows == 0) ? 0 : rows + HeadroomRows;
  endfunction

  // Configuration error causes
  typedef struct packed {
    logic ae_width_range;
    logic k_range;
    logic n_range;
    logic lane_range;
    logic mode_not_built;
    logic reservation_over;
    logic cap_under;
  } gdk_cfg_error_t;

  function automatic gdk_cfg_error_t check_limits(
      input gdk_cfg_t cfg, input logic [MaxModules-1:0] enable, input logic [LaneCountW-1:0] lanes,
      input logic [MaxModules-1:0][OccW-1:0] reservation,
      input logic [MaxModules-1:0][OccW-1:0] cap);
    gdk_cfg_error_t error;
    int unsigned used;
    int unsigned limit;
    int unsigned room;
    int unsigned reserved;
    error = '0;

    // Limits of the lane count that the allocator will use
    used = (lanes == 0) ? 1 : ((int'(lanes) > cfg.out_lanes) ? cfg.out_lanes : int'(lanes));
    limit = occupancy_limit(cfg, used);
    room = headroom(cfg, used);
    reserved = 0;
    error.lane_range = (lanes == 0) || (int'(lanes) > cfg.out_lanes);
    for (int unsigned m = 0; m < cfg.modules; m++) begin
      if (enable[m]) begin
        reserved += int'(reservation[m]) + room;
        if (int'(cap[m]) < room) begin
          error.cap_under = 1'b1;
        end
      end
    end
    error.reservation_over = (reserved > limit);
    return error;
  endfunction

  // REGISTER MAP
  // Address inside a register of the given byte count
  function automatic logic register_hit(input logic [RegAddrW-1:0] address,
                                        input logic [RegAddrW-1:0] base, input int unsigned bytes);
    return (32'(address) >= 32'(base)) && (32'(address) < 32'(base) + bytes);
  endfunction

  localparam logic [RegAddrW-1:0] RegChipId = 16'h0000;
  localparam logic [RegAddrW-1:0] RegRevision = 16'h0001;
  localparam logic [RegAddrW-1:0] RegBuild = 16'h0002;
  localparam logic [RegAddrW-1:0] RegEnable = 16'h0010;
  localparam logic [RegAddrW-1:0] RegOutLanes = 16'h0011;
  localparam logic [RegAddrW-1:0] RegRefLatency = 16'h0012;
  localparam logic [RegAddrW-1:0] RegLockGood = 16'h0013;
  localparam logic [RegAddrW-1:0] RegLockBad = 16'h0014;
  localparam logic [RegAddrW-1:0] RegMode = 16'h0015;
  localparam logic [RegAddrW-1:0] RegBcCount = 16'h0016;
  localparam logic [RegAddrW-1:0] RegRptPeriod = 16'h0017;
  localparam logic [RegAddrW-1:0] RegEccInject = 16'h0018;  // 4 bytes
  localparam logic [RegAddrW-1:0] RegAeSelect = 16'h001C;
  localparam logic [RegAddrW-1:0] RegAeWidth = 16'h001D;
  localparam logic [RegAddrW-1:0] RegAeShift1 = 16'h001E;
  localparam logic [RegAddrW-1:0] RegAeShift2 = 16'h001F;
  localparam logic [RegAddrW-1:0] RegReservation = 16'h0020;  // 2 bytes a module
  localparam logic [RegAddrW-1:0] RegCap = 16'h0028;  // 2 bytes a module
  localparam logic [RegAddrW-1:0] RegMask = 16'h0030;  // 6 bytes a module, 8 apart
  localparam logic [RegAddrW-1:0] RegGain = 16'h0100;  // 2 bytes a cell
  localparam logic [RegAddrW-1:0] RegThreshold = 16'h0400;  // 4 bytes a cell
  localparam logic [RegAddrW-1:0] RegStatus = 16'h0800;
  localparam logic [RegAddrW-1:0] RegConfigError = 16'h0801;
  localparam logic [RegAddrW-1:0] RegUpsets = 16'h0802;
  localparam logic [RegAddrW-1:0] RegLaneLock = 16'h0808;  // 5 bytes
  localparam logic [RegAddrW-1:0] RegXid = 16'h0810;
  localparam logic [RegAddrW-1:0] RegBunch = 16'h0812;
  localparam logic [RegAddrW-1:0] RegOrbit = 16'h0814;
  localparam logic [RegAddrW-1:0] RegFcErrors = 16'h0818;
  localparam logic [RegAddrW-1:0] RegPhaseErrors = 16'h081A;
  localparam logic [RegAddrW-1:0] RegXidMismatch = 16'h081C;
  localparam logic [RegAddrW-1:0] RegEccCorrected = 16'h0820;
  localparam logic [RegAddrW-1:0] RegEccUncorrectable = 16'h0822;
  localparam logic [RegAddrW-1:0] RegModuleCounters = 16'h0840;  // 32 bytes a module
  localparam logic [RegAddrW-1:0] RegSnapWord = 16'h0900;  // 4 bytes a lane
  localparam logic [RegAddrW-1:0] RegSnapBunch = 16'h0990;
  localparam logic [RegAddrW-1:0] RegSnapOrbit = 16'h0994;
  localparam logic [RegAddrW-1:0] RegSnapXid = 16'h0998;
  localparam logic [RegAddrW-1:0] RegAeConvWeight = 16'h1000;  // 1 byte, 27 f + 9 k + 3 i + j
  localparam logic [RegAddrW-1:0] RegAeConvBias = 16'h1100;  // 2 bytes a filter
  localparam logic [RegAddrW-1:0] RegAeDenseWeight = 16'h1200;  // 1 byte, 32 n + o
  localparam logic [RegAddrW-1:0] RegAeDenseBias = 16'h1400;  // 2 bytes a latent

  // Offsets kept for software and the testbench
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned ModCntPackets = 'h00;
  localparam int unsigned ModCntTruncations = 'h04;
  localparam int unsigned ModCntDrops = 'h08;
  localparam int unsigned ModCntDiscards = 'h0A;
  localparam int unsigned ModCntLockLoss = 'h0C;
  localparam int unsigned ModCntRelock = 'h0E;
  localparam int unsigned ModCntStride = 'h20;
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [RegDataW-1:0] ChipIdValue = 8'h47;
  localparam logic [RegDataW-1:0] RevisionValue = 8'h03;

endpackage

module tb_gdk_bufpath;
  import gdk_pkg::*;
  import bufpath_model_pkg::*;

`ifdef GDK_BUFPATH_PROOF
  localparam gdk_cfg_t CFG = GDK_CFG_PROOF;
`else
  localparam gdk_cfg_t CFG = GDK_CFG_DEFAULT;
`endif
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned DrainRows = 120;
  localparam int SettleCrossings = 2 * DrainBoundRows;  // before the buffer counts as full

  typedef enum {
    PROFILE_SIZES,
    PROFILE_QUIET,
    PROFILE_POISSON,
    PROFILE_BURST,
    PROFILE_HOT,
    PROFILE_SATURATED
  } profile_e;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICE UNDER TEST
  gdk_tick_t                                      tick;
  gdk_ctrl_t                                      ctrl;
  gdk_ctrl_t                                      staged;
  gdk_alloc_req_t                                 alloc_req;
  gdk_alloc_rsp_t                                 alloc_rsp;
  gdk_alloc_status_t                              alloc_status;
  gdk_buf_wr_t                                    buf_wr;
  gdk_buf_rd_req_t                                rd_req;
  gdk_buf_rd_rsp_t                                rd_rsp;
  gdk_drain_t                                     drain;
  gdk_fmt_status_t                                fmt_status;
  logic                                           discard;
  logic                                           flush;
  logic                                           buffer_apply;
  logic                                           config_error;
  logic                                           overflow;
  logic                                           unlocked;
  logic                                           ecc_error;
  gdk_inject_t                                    inject;
  logic                                           inject_done;
  logic              [MaxOutLanes-1:0][WordW-1:0] out_word;
  logic                                           out_strobe;

  gdk_bufpath_wrap #(
      .CFG(CFG)
  ) u_bufpath (
      .clk         (clk),
      .rst_n       (rst_n),
      .tick        (tick),
      .ctrl        (ctrl),
      .config_error(config_error),
      .overflow    (overflow),
      .unlocked    (unlocked),
      .ecc_error   (ecc_error),
      .inject      (inject),
      .inject_done (inject_done),
      .alloc_req   (alloc_req),
      .alloc_rsp   (alloc_rsp),
      .alloc_status(alloc_status),
      .buf_wr      (buf_wr),
      .rd_req      (rd_req),
      .rd_rsp      (rd_rsp),
      .drain       (drain),
      .discard     (discard),
      .flush       (flush),
      .buffer_apply(buffer_apply),
      .fmt_status  (fmt_status),
      .out_word    (out_word),
      .out_strobe  (out_strobe)
  );

  // BUFFER PATH INVARIANTS
  logic            watch_request;
  logic            watch_slot;
  logic [LenW-1:0] watch_index;

  gdk_bufpath_watch #(
      .CFG(CFG)
  ) u_watch (
      .clk          (clk),
      .watch_request(watch_request),
      .watch_slot   (watch_slot),
      .watch_index  (watch_index)
  );

  gdk_bufpath_check #(
      .CFG(CFG)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick         (tick),
      .ctrl         (ctrl),
      .alloc_req    (alloc_req),
      .alloc_rsp    (alloc_rsp),
      .buf_wr       (buf_wr),
      .rd_req       (rd_req),
      .rd_rsp       (rd_rsp),
      .drain        (drain),
      .flush        (flush),
      .discard      (discard),
      .out_word     (out_word),
      .out_strobe   (out_strobe),
      .occupancy    (u_bufpath.u_alloc.occupancy),
      .watch_request(watch_request),
      .watch_slot   (watch_slot),
      .watch_index  (watch_index)
  );

  // Register file stand-in: staged settings become active after buffer_apply
  gdk_ctrl_t reset_settings;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= reset_settings;
    end else if (buffer_apply) begin
      ctrl.enable      <= staged.enable;
      ctrl.out_lanes   <= staged.out_lanes;
      ctrl.reservation <= staged.reservation;
      ctrl.cap         <= staged.cap;
    end
  end

  // FINISH AT A FULL READ WINDOW
  // The module 1 packet of crossing finish_crossing starts in the row before the
  // reset row and has exactly a row of words left, the last of them the last
  // word written when behind is 0.
  int behind;  // packet behind it: 0 none, 1 written before row B, 2 just after
  int finish_row;  // reset row B
  int finish_crossing;
  int finish_switch;  // first status row after B
  int short_count;  // count of the module 0 packet ahead of it
  int words_written;
  int finish_last;  // words written before the last word of the finished packet
  bit stale_written;
  bit stale_sop;
  logic stale_hold;
  int stale_address;
  bit [47:0] stale_entry;
  bit after_seen;
  bit after_sop;
  int written_at_reset;
  bit shadow_written[];  // by buffer address
  bit [47:0] shadow_entry[];

  // FLAG AT A DISCARD
  // One case per reset offset: a drop of flag_module, its next packet granted
  // with the error flag, then a buffer reset that discards that packet, or in
  // the last case just misses it.
  typedef struct {
    int drop;        // crossing of the first drop
    int grant;       // crossing of the flagged packet
    int carry_row;   // row that would carry its first word without the reset
    int reset_row;   // row B
    int switch_row;
    bit discard;     // reset row not after the carry row
  } flag_case_t;

  localparam int PlanRows = 160;  // rows looked ahead by the planning model
  localparam int TailRows = 16;
  localparam int MaxOffsets = 64;

  int         flag_module;
  row_input_t planned_row [$];
  flag_case_t flag_case   [$];

  // STALE ENTRY
  // The write port also stores entries past the last word of a write group, and
  // an empty group stores one with its start bit set at the write address. So
  // the directed finish puts back the word written a lap earlier at the address
  // after the read window and holds it there until row B has been read.
  for (genvar bank = 0; bank < CFG.banks; bank++) begin : g_stale_bank
    for (genvar row = 0; row < CFG.depth / CFG.banks; row++) begin : g_stale_row
      always @(stale_hold) begin
        if (stale_address == row * CFG.banks + bank) begin
          if (stale_hold) force u_bufpath.u_buffer.g_bank[bank].u_bank.entry[row] = stale_entry;
          else release u_bufpath.u_buffer.g_bank[bank].u_bank.entry[row];
        end
      end
    end
  end

  // PROOF BUILD
  gdk_alloc_req_t    proof_req;
  gdk_alloc_rsp_t    proof_rsp;
  gdk_alloc_status_t proof_status;
  gdk_buf_wr_t       proof_wr;
  gdk_buf_rd_req_t   proof_rd_req;
  gdk_buf_rd_rsp_t   proof_rd_rsp;
  gdk_ctrl_t         proof_ctrl;

  gdk_alloc #(
      .CFG(GDK_CFG_PROOF)
  ) u_proof_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .tick        ('0),
      .ctrl        (proof_ctrl),
      .flush       (1'b0),
      .buffer_apply(1'b0),
      .alloc_req   (proof_req),
      .alloc_rsp   (proof_rsp),
      .drain       ('0),
      .status      (proof_status)
  );

  gdk_buffer #(
      .CFG(GDK_CFG_PROOF)
  ) u_proof_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .buf_wr     (proof_wr),
      .rd_req     (proof_rd_req),
      .rd_rsp     (proof_rd_rsp),
      .discard    (1'b0),
      .inject     ('0),
      .inject_done()
  );

  // TEST SETTINGS
  string          test_name;
  profile_e       profile;
  int             ecc_flips;  // bits an injection flips, 0 for none
  int             crossings;
  bit       [2:0] hot_mask;
  int             reset_every;  // mean crossings between buffer resets, 0 for none
  bit             invalid_settings;
  bit             write_under_traffic;
  int             checks;
  int             failures;
  int             truncating;  // module at reservation 0 and cap H

  function automatic settings_t make_settings(int lanes, bit [2:0] enable, int reservation,
                                              int cap);
    settings_t settings;
    settings.enable = enable;
    settings.lanes  = lanes;
    for (int m = 0; m < 3; m++) begin
      settings.reservation[m] = enable[m] ? reservation : 0;
      settings.cap[m] = cap;
    end
    return settings;
  endfunction

  // A valid setting for a lane count, with the largest equal reservation when
  // asked for, else a random one below it
  function automatic settings_t valid_settings(int lanes, bit [2:0] enable, bit largest);
    int limit;
    int room;
    int enabled;
    int reservation;
    limit = total_limit(CFG.depth, lanes);
    room = headroom_rows(CFG.depth, lanes);
    enabled = $countones(enable);
    reservation = (limit - enabled * room) / enabled;
    if (!largest) reservation = $urandom_range(reservation, 0);
    return make_settings(lanes, enable, reservation, room + $urandom_range(64, 0));
  endfunction

  function automatic settings_t random_settings();
    bit [2:0] enable;
    int lanes;
    enable = 3'($urandom_range(7, 1));
    lanes  = $urandom_range(12, ($countones(enable) == 1) ? 2 : 4);
    if (invalid_settings && $urandom_range(2, 0) == 0) begin
      unique case ($urandom_range(
          4, 0
      ))
        0: return make_settings(12, 3'b111, 200, 64);
        1: return make_settings(3, 3'b111, 0, 40);
        2: return make_settings(lanes, enable, 20, 8);
        3: return make_settings($urandom_range(1, 0) ? 0 : 15, enable, 30, 60);
        default: return make_settings(1, enable, 0, 31);
      endcase
    end
    return valid_settings(lanes, enable, $urandom_range(3, 0) == 0);
  endfunction

  function automatic gdk_ctrl_t to_ctrl(settings_t settings);
    gdk_ctrl_t value;
    value = '0;
    value.enable = settings.enable;
    value.out_lanes = LaneCountW'(settings.lanes);
    for (int m = 0; m < 3; m++) begin
      value.reservation[m] = OccW'(settings.reservation[m]);
      value.cap[m] = OccW'(settings.cap[m]);
    end
    return value;
  endfunction

  // PACKET SIZES
  int burst_left[3];
  bit burst_on  [3];

  function automatic int binomial(int mean);
    int count;
    count = 0;
    for (int index = 0; index < 48; index++) begin
      if ($urandom_range(47, 0) < mean) count++;
    end
    return count;
  endfunction

  function automatic int next_count(int m);
    int count;
    count = profile_count(m);
    return (count > CFG.cells) ? CFG.cells : count;
  endfunction

  function automatic int profile_count(int m);
    unique case (profile)
      PROFILE_SIZES: return $urandom_range(48, 0);
      PROFILE_QUIET: return ($urandom_range(9, 0) == 0) ? $urandom_range(3, 0) : 0;
      PROFILE_POISSON: return binomial(4);
      PROFILE_BURST: begin
        if (burst_left[m] == 0) begin
          burst_on[m]   = !burst_on[m];
          burst_left[m] = $urandom_range(60, 10);
        end
        burst_left[m]--;
        return burst_on[m] ? $urandom_range(48, 36) : binomial(2);
      end
      PROFILE_HOT: return hot_mask[m] ? 48 : binomial(2);
      default: return 48;
    endcase
  endfunction

  // RECORDS
  row_input_t        row_input           [$];
  bit         [31:0] observed_row        [$]                               [12];
  decision_t         observed_decision   [int];
  int                observed_switch     [$];
  int                pulse_accepted      [3];
  int                pulse_truncated     [3];
  int                pulse_dropped       [3];
  int                pulse_discarded     [3];
  int                pulse_fmt_discarded [3];
  int                pulse_applied;
  int                pulse_corrected;
  int                pulse_uncorrectable;
  injection_t        injected            [int];  // by crossing * 2 + group
  bit                inject_expected;
  bit                inject_seen;
  bit                uncorrectable_seen;
  int                group_crossing;
  int                group_number;
  int                group_words;
  bit         [47:0] inject_flips;
  int                armed_cycles;

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 10) $error("%s", text);
    end
  endfunction

  // STIMULUS
  // Cycle c_j = FirstSample + 2j samples row j and launches crossing j. The
  // request comes in c_j + 2, a sample cycle as from the packer in the core, the
  // response in c_j + 4, modules 0 and 1 are written in c_j + 5 and module 2 in
  // c_j + 6.
  localparam int FirstSample = 4;

  int        cycle;
  int        launch_rows;
  int        total_rows;
  int        next_reset;
  settings_t staged_settings;

  task automatic drive_cycle();
    int offset;
    int row;
    offset = cycle - FirstSample;

    // register file stand-in: sticky Status bit 5, and armed cleared when the injection acted
    if (uncorrectable_seen) ecc_error = 1'b1;
    if (inject_seen) inject.armed = 1'b0;
    group_words = 0;

    tick.run = offset >= -1;
    tick.first = offset >= 0 && offset % 2 == 0;
    tick.buffer_reset = 1'b0;
    alloc_req = '0;
    buf_wr = '0;

    // new row in a sample cycle
    if (tick.first) begin
      row_input_t entry;
      row = offset / 2;
      entry = '{default: '0};
      entry.launched = row < launch_rows;
      if (entry.launched) begin
        for (int m = 0; m < 3; m++) entry.count[m] = next_count(m);
      end
      if (test_name == "finish_window") begin
        schedule_finish(row, entry);
        if (row == finish_row) written_at_reset = words_written;
      end
      if (planned_row.size() != 0) begin
        entry = '{default: '0};
        if (row < planned_row.size()) entry = planned_row[row];
      end
      if (reset_every != 0 && row == next_reset && row < launch_rows) begin
        entry.buffer_reset = 1'b1;
        next_reset = row + ($urandom_range(3, 0) == 0 ? 1 : $urandom_range(2 * reset_every, 2));
      end
      tick.buffer_reset = entry.buffer_reset;
      if ($urandom_range(15, 0) == 0) begin
        {overflow, config_error, unlocked} = 3'($urandom_range(7, 0));
      end
      entry.flags  = {overflow, config_error, unlocked};
      entry.staged = staged_settings;
      row_input.push_back(entry);
      tick.xid = XidW'(row);
    end

    // staged writes between sample cycles
    if (!tick.first && offset > 0 && write_under_traffic && $urandom_range(39, 0) == 0) begin
      staged_settings = random_settings();
      staged = to_ctrl(staged_settings);
    end

    // request
    if (offset >= 2 && offset % 2 == 0 && (offset - 2) / 2 < row_input.size()) begin
      row = (offset - 2) / 2;
      if (row_input[row].launched) begin
        alloc_req.valid = 1'b1;
        for (int m = 0; m < 3; m++) begin
          alloc_req.words[m] = LenW'(packet_length(row_input[row].count[m], 1'b0));
        end
      end
    end

    // response
    if (offset >= 4 && offset % 2 == 0) begin
      row = (offset - 4) / 2;
      if (row < row_input.size() && row_input[row].launched) begin
        decision_t seen;
        check(alloc_rsp.valid, $sformatf(
              "crossing %0d: no response two cycles after the request", row));
        seen = '{default: '0};
        seen.write = alloc_rsp.write;
        seen.truncate = alloc_rsp.truncate;
        seen.error = alloc_rsp.error;
        observed_decision[row] = seen;
      end else begin
        check(!alloc_rsp.valid, $sformatf("cycle %0d: response without a request", cycle));
      end
    end

    // write groups
    if (offset >= 5 && offset % 2 == 1) begin
      row = (offset - 5) / 2;
      group_crossing = row;
      group_number = 0;
      if (row_input[row].launched) begin
        for (int m = 0; m < 2; m++) begin
          if (observed_decision[row].write[m]) begin
            write_packet(m, row, m);
          end
        end
      end
    end
    if (offset >= 6 && offset % 2 == 0) begin
      row = (offset - 6) / 2;
      group_crossing = row;
      group_number = 1;
      if (row_input[row].launched && observed_decision[row].write[2]) begin
        write_packet(0, row, 2);
      end
    end

    // stale entry held until row B is read
    if (test_name == "finish_window" && behind != 1) begin
      if (offset == 2 * finish_crossing + 6) stale_hold = 1'b1;
      if (offset == 2 * finish_row + 1) stale_hold = 1'b0;
    end

    // injection
    // An index past every group of the profile would never act, so software
    // rewrites the register when it has waited too long.
    armed_cycles = inject.armed ? armed_cycles + 1 : 0;
    if (ecc_flips != 0 && offset > 0 && (inject.armed ? armed_cycles > 40 : $urandom_range(
            3, 0
        ) == 0)) begin
      arm_injection();
      armed_cycles = 0;
    end
    inject_expected = inject.armed && !discard && group_words > int'(inject.index);
    if (inject_expected) begin
      injection_t record;
      record.index = int'(inject.index);
      record.mask = inject_flips;
      injected[group_crossing*2+group_number] = record;
    end
  endtask

  // One entry bit, or two code bits outside the count and truncation flag of
  // a first word, so the framing by count stays intact
  task automatic arm_injection();
    int first;
    int second;
    inject       = '0;
    inject.armed = 1'b1;
    inject.index = GroupWordW'($urandom_range(11, 0));
    if (ecc_flips == 1) begin
      first  = $urandom_range(EntryBits - 1, 0);
      second = first;
    end else begin
      inject.two = 1'b1;
      do first = $urandom_range(CodeBits - 1, 0); while (framing_bit(first));
      do second = $urandom_range(CodeBits - 1, 0); while (framing_bit(second) || second == first);
    end
    inject.first = EntryBitW'(first);
    inject.second = EntryBitW'(second);
    inject_flips = '0;
    inject_flips[first] = 1'b1;
    inject_flips[second] = 1'b1;
  endtask

  function automatic bit framing_bit(int index);
    return (index >= 10 && index <= 15) || index == 26;
  endfunction

  task automatic write_packet(int slot, int row, int m);
    packet_t packet;
    packet = build_packet(
        row,
        m,
        row_input[row].count[m],
        observed_decision[row].truncate[m],
        observed_decision[row].error[m]
    );
    group_words += packet.word.size();
    if (row == finish_crossing && m == 1) begin
      finish_last = words_written + packet.word.size() - 1;
      stale_address = (finish_last + 1) % CFG.depth;
      stale_written = shadow_written[stale_address];
      stale_entry = shadow_entry[stale_address];
      stale_sop = majority(stale_entry[45], stale_entry[46], stale_entry[47]);
    end
    for (int index = 0; index < packet.word.size(); index++) begin
      if (finish_last >= 0 && words_written == finish_last + 1) begin
        after_seen = 1'b1;
        after_sop  = index == 0;
      end
      shadow_written[words_written%CFG.depth] = 1'b1;
      shadow_entry[words_written%CFG.depth]   = encode(packet.word[index], m, index == 0);
      words_written++;
    end
    buf_wr.packet[slot].valid = 1'b1;
    buf_wr.packet[slot].mod   = ModuleW'(m);
    buf_wr.packet[slot].len   = LenW'(packet.word.size());
    for (int index = 0; index < packet.word.size(); index++) begin
      buf_wr.packet[slot].word[index] = packet.word[index];
    end
  endtask

  // Long packets of modules 0 and 1 every fourth row for more than a lap of the
  // buffer, a gap that empties it, then the crossing of the finished packet.
  // Rows after the switch carry random packets again.
  task automatic schedule_finish(int row, ref row_input_t entry);
    entry.launched = 1'b0;
    entry.count = '{0, 0, 0};
    if (row < finish_crossing - 40 && row % 4 == 0) begin
      entry.launched = 1'b1;
      entry.count = '{CFG.cells, CFG.cells, 0};
    end
    if (row == finish_crossing) begin
      entry.launched = 1'b1;
      entry.count = '{short_count, CFG.cells, 0};
    end
    if (behind != 0 && row == finish_crossing + behind) begin
      entry.launched = 1'b1;
      entry.count = '{CFG.cells, $urandom_range(CFG.cells, 0), 0};
    end
    if (row > finish_switch && row < launch_rows) begin
      entry.launched = 1'b1;
      entry.count = '{$urandom_range(CFG.cells, 0), $urandom_range(CFG.cells, 0), 0};
    end
    entry.buffer_reset = row == finish_row;
  endtask

  // Rows B - 1 and B against the packets as built, and the buffer contents
  // around the finished packet as written
  task automatic check_finish_window(int lanes);
    packet_t finished;
    packet_t ahead;
    int      carried;
    int      lane;

    check(observed_decision.exists(finish_crossing
          ) && observed_decision[finish_crossing].write == 3'b011 &&
              observed_decision[finish_crossing].truncate == 3'b000,
          "crossing of the finished packet not written in full");
    ahead = build_packet(finish_crossing, 0, short_count, 1'b0,
                         observed_decision[finish_crossing].error[0]);
    finished = build_packet(finish_crossing, 1, CFG.cells, 1'b0,
                            observed_decision[finish_crossing].error[1]);

    // row B - 1
    carried = finished.word.size() - lanes;
    lane = lanes - carried - ahead.word.size();
    check(lane == ((finish_row - 1) % 8 == 0 ? 1 : 0),
          "row B - 1 does not start with the short packet");
    foreach (ahead.word[index]) begin
      check(observed_row[finish_row-1][lane] == ahead.word[index], $sformatf(
            "row %0d lane %0d: not word %0d of the short packet", finish_row - 1, lane, index));
      lane++;
    end
    for (int index = 0; index < carried; index++) begin
      check(observed_row[finish_row-1][lane] == finished.word[index], $sformatf(
            "row %0d lane %0d: not word %0d of the finished packet", finish_row - 1, lane, index));
      lane++;
    end

    // row B, every lane
    for (lane = 0; lane < lanes; lane++) begin
      check(
          observed_row[finish_row][lane] == finished.word[carried+lane], $sformatf(
          "row %0d lane %0d: not word %0d of the finished packet", finish_row, lane, carried + lane
          ));
    end

    // buffer contents at row B
    if (behind == 1) begin
      check(written_at_reset > finish_last + 1, "no word buffered behind the finished packet");
      check(after_seen && after_sop, "the word after the finished packet is not a first word");
    end else begin
      check(written_at_reset == finish_last + 1, $sformatf(
            "%0d words written at row B, expected %0d", written_at_reset, finish_last + 1));
      check(stale_written && !stale_sop, $sformatf(
            "address %0d after the window does not hold an earlier word with a clear start bit",
            (finish_last + 1) % CFG.depth
            ));
    end
    if (behind == 2) check(after_seen && after_sop, "the packet behind was not written");

    $display("reset row %0d, switch row %0d, packet behind %0d, address after the window %0d",
             finish_row, finish_switch, behind, (finish_last + 1) % CFG.depth);

    // switch row
    check(observed_switch.size() == 1 && observed_switch[0] == finish_switch, $sformatf(
          "switch in row %0d, expected row %0d",
          observed_switch.size() ? observed_switch[0] : -1,
          finish_switch
          ));
  endtask

  task automatic monitor_cycle();
    if (out_strobe) begin
      bit [31:0] words[12];
      for (int lane = 0; lane < 12; lane++) words[lane] = out_word[lane];
      observed_row.push_back(words);
    end
    if (buffer_apply) begin
      observed_switch.push_back((cycle - FirstSample) / 2);
      check((cycle - FirstSample) % 2 == 0, "buffer_apply outside a sample cycle");
    end
    for (int m = 0; m < 3; m++) begin
      pulse_accepted[m] += int'(alloc_status.accepted[m]);
      pulse_truncated[m] += int'(alloc_status.truncated[m]);
      pulse_dropped[m] += int'(alloc_status.dropped[m]);
      pulse_discarded[m] += int'(alloc_status.discarded[m]);
      pulse_fmt_discarded[m] += int'(fmt_status.discarded[m]);
    end
    pulse_applied += int'(fmt_status.applied);
    pulse_corrected += int'(fmt_status.corrected);
    pulse_uncorrectable += int'(fmt_status.uncorrectable);
    uncorrectable_seen = fmt_status.uncorrectable != '0;
    inject_seen = inject_done;
    check(inject_done == inject_expected, $sformatf(
          "cycle %0d: inject_done %b, expected %b", cycle, inject_done, inject_expected));
    if (alloc_status.overflow) begin
      check(|alloc_status.dropped, "overflow pulse without a drop");
    end
  endtask

  // PROOF BUILD SMOKE TEST
  // Response offset against a word written once, with equal copies
  function automatic bit read_as(gdk_buf_rd_rsp_t rsp, int offset, bit [31:0] data, int module_id,
                                 bit sop);
    bit [47:0] entry;
    entry = encode(data, module_id, sop);
    return rsp.code[offset] == entry[38:0] && rsp.start[offset] == sop
        && rsp.tag[offset] == 2'(module_id) && !rsp.outvoted[offset];
  endfunction

  task automatic run_proof();
    proof_ctrl = '0;
    proof_ctrl.enable = 3'b011;
    proof_ctrl.out_lanes = 4'd4;
    proof_ctrl.reservation[0] = 9'd4;
    proof_ctrl.reservation[1] = 9'd0;
    proof_ctrl.cap[0] = 9'd4;
    proof_ctrl.cap[1] = 9'd4;
    repeat (3) @(negedge clk);

    // module 0 fits its reservation, module 1 is truncated by its cap
    proof_req.valid = 1'b1;
    proof_req.words[0] = 5'd3;
    proof_req.words[1] = 5'd6;
    @(negedge clk);
    proof_req = '0;
    @(negedge clk);
    check(proof_rsp.valid, "proof build: no response");
    check(proof_rsp.write[0] && !proof_rsp.truncate[0], "proof build: module 0 not accepted");
    check(proof_rsp.write[1] && proof_rsp.truncate[1],
          "proof build: module 1 not truncated by its cap");
    check(!proof_rsp.write[2], "proof build: unbuilt module written");

    // one 6-word packet through the buffer
    proof_wr.packet[0].valid = 1'b1;
    proof_wr.packet[0].mod   = 2'd1;
    proof_wr.packet[0].len   = 5'd6;
    for (int index = 0; index < 6; index++) proof_wr.packet[0].word[index] = 32'hA000 + index;
    @(negedge clk);
    proof_wr = '0;
    @(negedge clk);
    check(proof_rd_rsp.avail == 4'd6, "proof build: six words not visible");
    for (int index = 0; index < 6; index++) begin
      check(read_as(proof_rd_rsp, index, 32'hA000 + index, 1, index == 0), $sformatf(
            "proof build: entry %0d read as %h", index, proof_rd_rsp.code[index]));
    end
    proof_rd_req.valid = 1'b1;
    proof_rd_req.count = 4'd4;
    @(negedge clk);
    proof_rd_req = '0;
    @(negedge clk);
    check(proof_rd_rsp.avail == 4'd2, "proof build: two words left");
    check(read_as(proof_rd_rsp, 0, 32'hA004, 1, 0) && read_as(proof_rd_rsp, 1, 32'hA005, 1, 0),
          "proof build: wrong tail words");
  endtask

  // FLAG AT A DISCARD, PLAN
  // At one lane the module is enabled alone with room for one full packet and
  // two truncated ones, so its fourth packet drops before a word has drained.
  // At more lanes it is truncated at a cap of 2 behind the saturated packets of
  // the other modules, which also delay its words.
  function automatic settings_t flag_settings(int lanes, int m);
    settings_t settings;
    if (lanes == 1) begin
      return make_settings(1, 3'b001 << m, packet_length(CFG.cells, 1'b0) + 2, 0);
    end
    settings = make_settings(lanes, 3'((1 << CFG.modules) - 1), 150, 40);
    settings.reservation[m] = 0;
    settings.cap[m] = 2;
    return settings;
  endfunction

  function automatic row_input_t plan_entry(bit launched, settings_t settings);
    row_input_t entry;
    entry = '{default: '0};
    entry.launched = launched;
    entry.staged = settings;
    if (launched) entry.count = '{CFG.cells, CFG.cells, CFG.cells};
    return entry;
  endfunction

  function automatic bufpath_model plan_model(settings_t settings, row_input_t rows[$]);
    bufpath_model model;
    model = new(CFG.depth, CFG.out_lanes, CFG.modules, settings);
    model.run(rows);
    return model;
  endfunction

  function automatic int find_packet(bufpath_model model, int crossing, int m);
    foreach (model.sent[index]) begin
      if (model.sent[index].crossing == crossing && model.sent[index].module_id == m) return index;
    end
    return -1;
  endfunction

  // Each case starts at the chip reset or at the switch of the case before. The
  // model finds the drop and the flagged grant under saturated packets, then the
  // row that would carry that packet when no crossing follows. Rows between the
  // grant and row B - 1 launch nothing, so the module can not drop again, and the
  // rows from B - 1 to the switch launch crossings that are flushed.
  task automatic plan_flag_discard(settings_t settings);
    row_input_t   rows      [$];
    bufpath_model model;
    int           first_row;
    int           offset;
    bit           done;

    first_row = 0;
    offset = 0;
    done = 0;
    while (!done) begin
      flag_case_t flag;
      int packet_index;

      if (offset > MaxOffsets)
        $fatal(1, "flag_discard: every reset up to offset %0d discarded", MaxOffsets);

      // drop and flagged grant
      rows = planned_row;
      repeat (PlanRows) rows.push_back(plan_entry(1'b1, settings));
      model = plan_model(settings, rows);
      flag.drop = -1;
      flag.grant = -1;
      for (int row = first_row; row + 1 < rows.size() && flag.grant < 0; row++) begin
        if (model.decision.exists(row)) begin
          if (flag.drop < 0 && model.decision[row].drop[flag_module]) flag.drop = row;
          else if (flag.drop >= 0 && model.decision[row].write[flag_module]) flag.grant = row;
        end
      end
      if (flag.grant < 0) $fatal(1, "flag_discard: no grant after a drop from row %0d", first_row);
      while (rows.size() > flag.grant + 1) void'(rows.pop_back());
      planned_row = rows;

      // carrying row without a reset
      repeat (PlanRows) rows.push_back(plan_entry(1'b0, settings));
      model = plan_model(settings, rows);
      packet_index = find_packet(model, flag.grant, flag_module);
      if (packet_index < 0 || model.sent[packet_index].first_row < 0)
        $fatal(1, "flag_discard: packet of crossing %0d never carried", flag.grant);
      flag.carry_row = model.sent[packet_index].first_row;

      // reset at row B, switch
      flag.reset_row = flag.grant + 2 + offset;
      flag.discard = flag.reset_row <= flag.carry_row;
      rows = planned_row;
      while (rows.size() < flag.reset_row - 1) rows.push_back(plan_entry(1'b0, settings));
      repeat (PlanRows) rows.push_back(plan_entry(1'b1, settings));
      rows[flag.reset_row].buffer_reset = 1'b1;
      model = plan_model(settings, rows);
      flag.switch_row = -1;
      foreach (model.switch_row[index]) begin
        if (flag.switch_row < 0 && model.switch_row[index] > flag.reset_row)
          flag.switch_row = model.switch_row[index];
      end
      if (flag.switch_row < 0) $fatal(1, "flag_discard: no switch after row %0d", flag.reset_row);
      while (rows.size() > flag.switch_row) void'(rows.pop_back());
      planned_row = rows;

      flag_case.push_back(flag);
      first_row = flag.switch_row;
      done = !flag.discard;
      offset++;
    end
    repeat (TailRows) planned_row.push_back(plan_entry(1'b1, settings));
  endtask

  // FLAG AT A DISCARD, CHECK
  // Each case must have happened as planned. The module's next written packet
  // carries the flag when the flagged packet was discarded, and only then. No
  // drop may come between, or the flag would not tell the discard apart.
  task automatic check_flag_cases(bufpath_model model);
    int m;
    m = flag_module;
    check(flag_case.size() >= 3, $sformatf("%0d reset offsets", flag_case.size()));
    foreach (flag_case[index]) begin
      flag_case_t flag;
      int         packet_index;
      int         next;
      bit         flagged;
      bit         dropped;
      bit         seen;
      string      name;

      flag = flag_case[index];
      name = $sformatf("offset %0d (grant %0d, reset row %0d)", index, flag.grant, flag.reset_row);
      check(flag.discard == (index + 1 < flag_case.size()), $sformatf(
            "%s: discard %b in the sweep", name, flag.discard));
      check(model.decision.exists(flag.drop) && model.decision[flag.drop].drop[m], $sformatf(
            "%s: no drop in crossing %0d", name, flag.drop));
      flagged = 0;
      if (model.decision.exists(flag.grant)) begin
        flagged = model.decision[flag.grant].write[m] && model.decision[flag.grant].error[m];
      end
      check(flagged, $sformatf("%s: packet not granted with the flag", name));
      check(observed_decision.exists(flag.grant) && observed_decision[flag.grant].error[m],
            $sformatf("%s: design granted the packet without the flag", name));

      packet_index = find_packet(model, flag.grant, m);
      check(packet_index >= 0, $sformatf("%s: flagged packet not written", name));
      if (packet_index >= 0) begin
        check(model.sent[packet_index].discarded == flag.discard, $sformatf(
              "%s: flagged packet discarded %b, expected %b",
              name,
              model.sent[packet_index].discarded,
              flag.discard
              ));
        if (!flag.discard) begin
          check(model.sent[packet_index].first_row == flag.carry_row, $sformatf(
                "%s: flagged packet carried in row %0d, planned row %0d",
                name,
                model.sent[packet_index].first_row,
                flag.carry_row
                ));
        end
      end

      next = -1;
      dropped = 0;
      for (int row = flag.grant + 1; row < launch_rows && next < 0; row++) begin
        if (model.decision.exists(row)) begin
          if (model.decision[row].drop[m]) dropped = 1;
          if (model.decision[row].write[m]) next = row;
        end
      end
      check(!dropped, $sformatf("%s: module %0d dropped again before its next packet", name, m));
      check(next >= flag.switch_row, $sformatf(
            "%s: next packet in crossing %0d, before the switch in row %0d",
            name,
            next,
            flag.switch_row
            ));
      if (next >= 0) begin
        check(model.decision[next].error[m] == flag.discard, $sformatf(
              "%s: model flag %b on the next packet", name, model.decision[next].error[m]));
        seen = observed_decision.exists(next) && observed_decision[next].error[m];
        check(seen == flag.discard, $sformatf(
              "%s: next packet of module %0d (crossing %0d) has error flag %b, expected %b",
              name,
              m,
              next,
              seen,
              flag.discard
              ));
      end
      $display("%s: drop %0d, carry row %0d, switch %0d, %s, next packet %0d flag %b", name,
               flag.drop, flag.carry_row, flag.switch_row, flag.discard ? "discarded" : "sent",
               next, seen);
    end
  endtask

  // LIMIT RULE
  // The package function behind ConfigError bits 0 and 1 against the model, at the
  // setting of the run, at the largest valid reservations and one word past the rule.
  function automatic bit [1:0] design_limit_error(settings_t settings);
    gdk_ctrl_t      value;
    gdk_cfg_error_t error;
    value = to_ctrl(settings);
    error = check_limits(CFG, value.enable, value.out_lanes, value.reservation, value.cap);
    return {error.reservation_over, error.cap_under};
  endfunction

  task automatic check_limit_rule(settings_t settings);
    settings_t       largest;
    settings_t       over;
    settings_t       short_cap;
    int              spare;
    int              room;
    int              first_saturated;
    bit        [1:0] error;

    check(limit_error(settings, CFG.depth, CFG.modules) == 2'b00, $sformatf(
          "%0d lanes: the setting of the run is not valid", settings.lanes));
    check(design_limit_error(settings) == 2'b00, "valid setting flagged");

    // reservations up to the rule
    largest = settings;
    spare = total_limit(CFG.depth, settings.lanes);
    room = headroom_rows(CFG.depth, settings.lanes);
    first_saturated = -1;
    for (int m = 0; m < CFG.modules; m++) begin
      if (largest.enable[m]) spare -= largest.reservation[m] + room;
      if (largest.enable[m] && m != truncating && first_saturated < 0) first_saturated = m;
    end
    largest.reservation[first_saturated] += spare;
    check(limit_error(largest, CFG.depth, CFG.modules) == 2'b00, "largest reservations not valid");
    check(design_limit_error(largest) == 2'b00, "largest valid reservations flagged");

    // one word past it
    over = largest;
    over.reservation[truncating] += 1;
    error = design_limit_error(over);
    check(limit_error(over, CFG.depth, CFG.modules) == 2'b10, "model misses the extra word");
    check(error == 2'b10, $sformatf("one reserved word past the rule gives error %b", error));

    short_cap = settings;
    short_cap.cap[truncating] -= 1;
    error = design_limit_error(short_cap);
    check(limit_error(short_cap, CFG.depth, CFG.modules) == 2'b01, "model misses the short cap");
    check(error == 2'b01, $sformatf("cap of H - 1 gives error %b", error));
  endtask

  // RESULTS
  task automatic compare_results();
    bufpath_model     model;
    bufpath_collector collector;
    settings_t        first_settings;
    int               rows;
    int               mismatches;

    first_settings = settings_from_ctrl(reset_settings);
    model = new(CFG.depth, CFG.out_lanes, CFG.modules, first_settings);
    foreach (injected[key]) model.inject(key / 2, key % 2, injected[key].index, injected[key].mask);
    model.run(row_input);
    rows = model.row_word.size();
    check(observed_row.size() >= rows, $sformatf(
          "%0d rows seen, %0d expected", observed_row.size(), rows));

    // rows, word for word
    mismatches = 0;
    for (int row = 0; row < rows && row < observed_row.size(); row++) begin
      for (int lane = 0; lane < 12; lane++) begin
        checks++;
        if (observed_row[row][lane] != model.row_word[row][lane]) begin
          mismatches++;
          if (mismatches <= 8) begin
            $error("row %0d lane %0d: seen %h, expected %h", row, lane, observed_row[row][lane],
                   model.row_word[row][lane]);
          end
        end
      end
    end
    failures += mismatches;

    // decisions
    foreach (model.decision[row]) begin
      decision_t expected;
      expected = model.decision[row];
      check(observed_decision.exists(row), $sformatf("crossing %0d: no decision seen", row));
      if (observed_decision.exists(row)) begin
        check(
            observed_decision[row].write == expected.write
                  && observed_decision[row].truncate == expected.truncate
                  && observed_decision[row].error == expected.error,
            $sformatf(
            "crossing %0d: write/truncate/error %b/%b/%b, expected %b/%b/%b",
            row,
            observed_decision[row].write,
            observed_decision[row].truncate,
            observed_decision[row].error,
            expected.write,
            expected.truncate,
            expected.error
            ));
      end
    end

    // switches and counters
    check(observed_switch.size() == model.switch_row.size(), $sformatf(
          "%0d switches, expected %0d", observed_switch.size(), model.switch_row.size()));
    for (
        int index = 0; index < observed_switch.size() && index < model.switch_row.size(); index++
    ) begin
      check(observed_switch[index] == model.switch_row[index], $sformatf(
            "switch in row %0d, expected row %0d", observed_switch[index], model.switch_row[index]
            ));
    end
    check(pulse_applied == model.switch_row.size(), "applied pulses");
    check(pulse_corrected == model.corrected, $sformatf(
          "%0d words corrected, expected %0d", pulse_corrected, model.corrected));
    check(pulse_uncorrectable == model.uncorrectable, $sformatf(
          "%0d words uncorrectable, expected %0d", pulse_uncorrectable, model.uncorrectable));
    if (ecc_flips != 0) begin
      check(injected.num() > 0, "no injection acted");
      check(model.corrected + model.uncorrectable > 0, "no injected word was popped");
    end
    if (ecc_flips == 2) begin
      check(model.uncorrectable > 0, "no double error was popped");
    end
    for (int m = 0; m < 3; m++) begin
      check(pulse_accepted[m] == model.accepted[m], $sformatf(
            "module %0d: %0d accepted, expected %0d", m, pulse_accepted[m], model.accepted[m]));
      check(pulse_truncated[m] == model.truncated[m], $sformatf(
            "module %0d: %0d truncated, expected %0d", m, pulse_truncated[m], model.truncated[m]));
      check(pulse_dropped[m] == model.dropped[m], $sformatf(
            "module %0d: %0d dropped, expected %0d", m, pulse_dropped[m], model.dropped[m]));
      check(pulse_discarded[m] == model.flushed[m], $sformatf(
            "module %0d: %0d flushed, expected %0d", m, pulse_discarded[m], model.flushed[m]));
      check(pulse_fmt_discarded[m] == model.discarded_packets[m], $sformatf(
            "module %0d: %0d discarded from the buffer, expected %0d",
            m,
            pulse_fmt_discarded[m],
            model.discarded_packets[m]
            ));
    end

    // packets reassembled from the rows
    collector = new(clamp_lanes(first_settings.lanes, CFG.out_lanes));
    for (int row = 0; row < observed_row.size(); row++) begin
      collector.take_row(row, observed_row[row], CFG.out_lanes);
    end
    check(collector.errors == 0, $sformatf("collector: %s", collector.first_error));
    check(collector.remaining == 0, "collector: a packet was left unfinished");
    check(collector.packet.size() == model.emitted.size(), $sformatf(
          "collector: %0d packets, expected %0d", collector.packet.size(), model.emitted.size()));
    for (
        int index = 0; index < collector.packet.size() && index < model.emitted.size(); index++
    ) begin
      check(same_words(collector.packet[index], model.emitted[index]), $sformatf(
            "packet %0d (crossing %0d module %0d) differs",
            index,
            model.emitted[index].crossing,
            model.emitted[index].module_id
            ));
    end

    // every enabled module's packet is sent, flushed, discarded or dropped
    begin
      int launched;
      int accounted;
      launched = 0;
      foreach (model.decision[row])
      launched += $countones(
          model.decision[row].write | model.decision[row].drop | model.decision[row].discard
      );
      accounted = model.emitted.size();
      for (int m = 0; m < 3; m++) begin
        accounted += model.dropped[m] + model.flushed[m] + model.discarded_packets[m];
      end
      check(launched == accounted, "packets lost or duplicated in the model");
    end

    // targets of the profiles
    if (test_name == "saturated" || test_name == "edge" || test_name == "headroom"
        || test_name == "behind" || test_name == "finish_window") begin
      for (int m = 0; m < 3; m++) check(model.dropped[m] == 0, "drop under a valid setting");
    end
    if (test_name == "behind") begin
      int open_crossings;
      open_crossings = 0;
      for (int row = SettleCrossings; row < launch_rows; row++) begin
        if ((model.decision[row].truncate & hot_mask) == '0) open_crossings++;
      end
      check(open_crossings == 0, $sformatf(
            "buffer not full: %0d crossings took every saturated packet in full", open_crossings));
      check(model.truncated[truncating] > 0, "the module at cap H was never truncated");
      $display("lanes %0d, T %0d, H %0d", first_settings.lanes, total_limit(
               CFG.depth, first_settings.lanes), headroom_rows(CFG.depth, first_settings.lanes));
      $display("module %0d at cap H: peak occupancy %0d, peak total %0d", truncating,
               model.peak_occupancy[truncating], model.peak_total);
    end
    if (test_name == "finish_window") begin
      for (int m = 0; m < 3; m++) check(model.truncated[m] == 0, "truncation in the directed rows");
      check(model.finished_packets == 1, "the buffer reset did not meet the packet on the wire");
      check_finish_window(clamp_lanes(first_settings.lanes, CFG.out_lanes));
    end
    if (test_name == "flag_discard") check_flag_cases(model);
    if (test_name == "hot") begin
      check(model.truncated[1] == 0 && model.truncated[2] == 0,
            "module inside its reservation was truncated");
    end
    if (test_name == "resets" || test_name == "lanes" || test_name == "ecc_resets") begin
      check(model.finished_packets > 0, "no buffer reset met a packet on the wire");
      check(model.switch_row.size() > 0, "no switch");
    end
    if (test_name == "negpool") begin
      check(model.accepted[0] == 0 && model.accepted[2] == 0,
            "full packet accepted against a negative pool limit");
    end
    if (test_name == "truncated") begin
      for (int m = 0; m < 3; m++) begin
        check(model.accepted[m] == 0 && model.truncated[m] > 0, "full packet without a pool");
      end
    end
    $display("rows %0d, packets %0d, switches %0d, resets in a packet %0d", rows,
             model.emitted.size(), model.switch_row.size(), model.finished_packets);
    $display("accepted %p, truncated %p, dropped %p, flushed %p, discarded %p", model.accepted,
             model.truncated, model.dropped, model.flushed, model.discarded_packets);
    $display("injections %0d, words corrected %0d, uncorrectable %0d", injected.num(),
             model.corrected, model.uncorrectable);
    $display("error flags left pending by a discard %p", model.rearmed);
  endtask

  function automatic bit same_words(packet_t seen, packet_t expected);
    if (seen.word.size() != expected.word.size()) return 0;
    foreach (seen.word[index]) begin
      if (seen.word[index] != expected.word[index]) return 0;
    end
    return 1;
  endfunction

  function automatic settings_t settings_from_ctrl(gdk_ctrl_t value);
    settings_t settings;
    settings.enable = value.enable;
    settings.lanes  = int'(value.out_lanes);
    for (int m = 0; m < 3; m++) begin
      settings.reservation[m] = int'(value.reservation[m]);
      settings.cap[m] = int'(value.cap[m]);
    end
    return settings;
  endfunction

  // MAIN
  initial begin
    settings_t first;
    checks = 0;
    failures = 0;
    cycle = 0;
    hot_mask = 3'b001;
    reset_every = 0;
    invalid_settings = 1'b0;
    write_under_traffic = 1'b0;
    crossings = 2000;
    profile = PROFILE_SIZES;
    tick = '0;
    alloc_req = '0;
    buf_wr = '0;
    overflow = 1'b0;
    config_error = 1'b0;
    unlocked = 1'b0;
    proof_req = '0;
    proof_wr = '0;
    proof_rd_req = '0;
    proof_ctrl = '0;
    foreach (burst_left[m]) begin
      burst_left[m] = $urandom_range(30, 1);
      burst_on[m]   = 1'b0;
    end
    for (int m = 0; m < 3; m++) begin
      pulse_accepted[m] = 0;
      pulse_truncated[m] = 0;
      pulse_dropped[m] = 0;
      pulse_discarded[m] = 0;
      pulse_fmt_discarded[m] = 0;
    end
    pulse_applied = 0;
    pulse_corrected = 0;
    pulse_uncorrectable = 0;
    ecc_flips = 0;
    ecc_error = 1'b0;
    inject = '0;
    inject_expected = 1'b0;
    inject_seen = 1'b0;
    uncorrectable_seen = 1'b0;
    group_crossing = 0;
    group_number = 0;
    group_words = 0;
    inject_flips = '0;
    armed_cycles = 0;
    behind = 0;
    finish_row = -1;
    finish_crossing = -1;
    finish_switch = -1;
    short_count = 0;
    words_written = 0;
    shadow_written = new[CFG.depth];
    shadow_entry = new[CFG.depth];
    stale_address = -1;
    stale_entry = '0;
    finish_last = -1;
    stale_written = 1'b0;
    stale_sop = 1'b0;
    stale_hold = 1'b0;
    after_seen = 1'b0;
    after_sop = 1'b0;
    written_at_reset = -1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sizes";

    first = make_settings(12, 3'b111, 64, 96);
    unique case (test_name)
      "sizes":   profile = PROFILE_SIZES;
      "quiet":   profile = PROFILE_QUIET;
      "poisson": profile = PROFILE_POISSON;
      "burst": begin
        profile = PROFILE_BURST;
        first   = make_settings(8, 3'b111, 50, 80);
      end
      "hot": begin
        profile = PROFILE_HOT;
        first   = make_settings(12, 3'b111, 96, 32);
      end
      "pool": begin
        profile = PROFILE_HOT;
        hot_mask = 3'b110;
        first = make_settings(2, 3'b111, 0, 100);
        first.reservation[0] = 10;
      end
      "edge": begin
        profile = PROFILE_HOT;
        hot_mask = 3'b111;
        first = make_settings(12, 3'b111, 144, 32);
        first.reservation[2] = 0;
      end
      "negpool": begin
        profile = PROFILE_QUIET;
        first = make_settings(12, 3'b111, 0, 96);
        first.reservation[1] = 291;
      end
      "headroom": begin
        profile = PROFILE_HOT;
        hot_mask = 3'b110;
        first = make_settings(12, 3'b111, 0, 300);
        first.cap[0] = headroom_rows(CFG.depth, 12);
        crossings = 4000;
      end
      "poolfull": begin
        profile = PROFILE_HOT;
        hot_mask = 3'b110;
        first = make_settings(12, 3'b111, 0, 300);
        first.reservation[0] = 100;
      end
      "saturated": begin
        profile = PROFILE_SATURATED;
        first   = make_settings(12, 3'b111, 96, 32);
      end
      "truncated": begin
        profile = PROFILE_SIZES;
        first   = make_settings(12, 3'b111, 0, 32);
      end
      "lanes": begin
        profile = PROFILE_SIZES;
        first = make_settings(4, 3'b111, 10, 40);
        reset_every = 100;
        write_under_traffic = 1'b1;
        crossings = 3000;
      end
      "invalid": begin
        profile = PROFILE_SATURATED;
        first = make_settings(15, 3'b111, 128, 64);
        reset_every = 120;
        invalid_settings = 1'b1;
        write_under_traffic = 1'b1;
        crossings = 3000;
      end
      "resets": begin
        profile = PROFILE_SIZES;
        first = make_settings(2, 3'b001, 20, 40);
        reset_every = 30;
        write_under_traffic = 1'b1;
        crossings = 3000;
      end
      "writes": begin
        profile = PROFILE_POISSON;
        write_under_traffic = 1'b1;
      end
      "behind": begin
        int lanes;
        int limit;
        bit [2:0] built;
        profile = PROFILE_HOT;
        built   = 3'((1 << CFG.modules) - 1);
        if (!$value$plusargs("LANES=%d", lanes)) lanes = CFG.out_lanes;
        if (!$value$plusargs("MODULE=%d", truncating)) truncating = CFG.modules - 1;
        limit = total_limit(CFG.depth, lanes);
        hot_mask = built & ~(3'b001 << truncating);
        first = make_settings(lanes, built, 0, limit);
        first.cap[truncating] = headroom_rows(CFG.depth, lanes);
        check_limit_rule(first);
        crossings = 4000;
      end
      "ecc": begin
        profile   = PROFILE_SIZES;
        ecc_flips = 1;
      end
      "ecc_resets": begin
        profile = PROFILE_SIZES;
        first = make_settings(4, 3'b111, 10, 40);
        reset_every = 30;
        write_under_traffic = 1'b1;
        crossings = 3000;
        ecc_flips = 1;
      end
      "ecc_double": begin
        profile   = PROFILE_POISSON;
        ecc_flips = 2;
      end
      "finish_window": begin
        int lanes;
        int carried;
        int slots;
        int offset;  // row B modulo 8
        lanes = CFG.out_lanes;
        first = make_settings(lanes, 3'b011, 64, 96);
        if (!$value$plusargs("BEHIND=%d", behind)) behind = 0;
        carried = packet_length(CFG.cells, 1'b0) - lanes;
        if (carried < 1)
          $fatal(1, "a packet of this build is too short to fill a row of %0d lanes", lanes);
        if (!$value$plusargs("OFFSET=%d", offset)) offset = 7;
        if (offset < 1 || offset > 7) $fatal(1, "row B must not be a status row");
        finish_row = 8 * ((CFG.depth / 42 + 2) * 4 / 8 + 6) + offset;
        finish_crossing = finish_row - 4;
        finish_switch = 8 * (finish_row / 8 + 1);
        slots = ((finish_row - 1) % 8 == 0) ? lanes - 1 : lanes;
        short_count = -1;
        for (int count = CFG.cells; count >= 0; count--) begin
          if (packet_length(count, 1'b0) == slots - carried) short_count = count;
        end
        if (short_count < 0) $fatal(1, "no packet of %0d words", slots - carried);
        crossings = finish_switch + 10;
      end
      "flag_discard": begin
        int lanes;
        if (!$value$plusargs("LANES=%d", lanes)) lanes = CFG.out_lanes;
        if (!$value$plusargs("MODULE=%d", flag_module)) flag_module = CFG.modules - 1;
        first = flag_settings(lanes, flag_module);
        plan_flag_discard(first);
        crossings = planned_row.size();
      end
      "proof":   crossings = 200;
      default:   $fatal(1, "unknown test %s", test_name);
    endcase

    reset_settings = to_ctrl(first);
    staged_settings = first;
    staged = reset_settings;
    launch_rows = crossings;
    total_rows = crossings + DrainRows;
    next_reset = (reset_every != 0) ? $urandom_range(reset_every, 10) : -1;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "proof") begin
      run_proof();
    end

    while ((cycle - FirstSample) / 2 < total_rows + 2) begin
      @(negedge clk);
      cycle++;
      drive_cycle();
      #1;
      monitor_cycle();
    end

    compare_results();
    if (checks == 0) $fatal(1, "no checks made");
    if (failures != 0)
      $fatal(1, "TEST FAILED: %s failures=%0d checks=%0d", test_name, failures, checks);
    $display("TEST PASSED: %s checks=%0d", test_name, checks);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles * 4) @(posedge clk);
    $fatal(1, "watchdog: run did not finish");
  end

endmodule

package bufpath_model_pkg;

  `include "gdk_tb_secded.svh"

  // SETTINGS AND RECORDS
  typedef struct {
    bit [2:0] enable;
    int       reservation[3];
    int       cap[3];
    int       lanes;
  } settings_t;

  typedef struct {
    bit launched;
    int count[3];  // selected cells per module
    bit buffer_reset;
    settings_t staged;  // staged settings in the sample cycle
    bit [2:0] flags;  // overflow, config error, unlocked
  } row_input_t;

  typedef struct {
    bit [2:0] write;
    bit [2:0] truncate;
    bit [2:0] error;
    bit [2:0] drop;
    bit [2:0] discard;
  } decision_t;

  typedef struct {
    int        crossing;
    int        module_id;
    bit        truncated;
    bit        error;
    int        count;
    bit [31:0] word[$];
    bit        discarded;  // by a buffer reset, from the buffer or as a late write group
    int        first_row;  // row that carried its first word, -1 if none
  } packet_t;


  typedef struct {
    bit [31:0]  word;          // as the formatter sends it
    int         module_id;     // voted
    bit         sop;           // voted
    gdk_tb_ecc_e ecc_event;
    int         visible_row;
    int         packet_index;
  } entry_t;

  // Flipped entry bits of one word of a write group
  typedef struct {
    int        index;
    bit [47:0] mask;
  } injection_t;

  typedef enum {
    MODEL_RUN,
    MODEL_FINISH,
    MODEL_DISCARD
  } model_mode_e;

  localparam bit [31:0] Idle = 32'h0000_FC00;

  // PACKET FORMAT
  function automatic bit [31:0] mix(bit [31:0] value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb_352d;
    value = value ^ (value >> 15);
    value = value * 32'h846c_a68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic int packet_length(int count, bit truncated);
    return truncated ? 1 : (22 + 13 * count + 31) / 32;
  endfunction

  function automatic packet_t build_packet(int crossing, int module_id, int count, bit truncated,
                                           bit error);
    packet_t packet;
    bit [31:0] seed;
    bit [31:0] first;
    seed = mix(crossing * 4 + module_id + 32'h1234_0000);
    packet.crossing = crossing;
    packet.module_id = module_id;
    packet.truncated = truncated;
    packet.error = error;
    packet.count = count;
    first = {crossing[4:0], truncated, error, 1'b0, seed[7:0], count[5:0], 10'd0};
    if (!truncated) begin
      first[9:0] = seed[17:8];
    end
    packet.word.push_back(first);
    for (int index = 1; index < packet_length(count, truncated); index++) begin
      packet.word.push_back(mix(seed + index));
    end
    return packet;
  endfunction

  // BUFFER ENTRY
  function automatic bit [47:0] encode(bit [31:0] data, int module_id, bit sop);
    bit [1:0] tag;
    tag = 2'(module_id);
    return {sop, sop, sop, tag, tag, tag, gdk_tb_secded::encode(data)};
  endfunction

  function automatic bit majority(bit a, bit b, bit c);
    return (a && b) || (a && c) || (b && c);
  endfunction

  // Data sent, voted tag and start bit, and the event of a stored entry
  function automatic entry_t read_entry(bit [47:0] stored);
    entry_t       entry;
    bit           differ;
    entry.ecc_event = gdk_tb_secded::decode(stored[38:0], entry.word);
    entry.module_id = {
      majority(stored[40], stored[42], stored[44]), majority(stored[39], stored[41], stored[43])
    };
    entry.sop = majority(stored[45], stored[46], stored[47]);
    differ = stored[40:39] != stored[42:41] || stored[40:39] != stored[44:43]
        || stored[45] != stored[46] || stored[45] != stored[47];
    if (entry.ecc_event == ECC_CLEAN && differ) entry.ecc_event = ECC_CORRECTED;
    return entry;
  endfunction

  // LIMITS
  function automatic int clamp_lanes(int lanes, int built);
    if (lanes < 1) return 1;
    if (lanes > built) return built;
    return lanes;
  endfunction

  function automatic int total_limit(int depth, int lanes);
    int rows_limit;
    rows_limit = 33 * lanes - 5;
    return (rows_limit < depth) ? rows_limit : depth;
  endfunction

  // K(L): fewest rows, the first a status row, that carry T words
  function automatic int drain_rows(int depth, int lanes);
    int limit;
    limit = total_limit(depth, lanes);
    for (int rows = 1; rows < 1000; rows++) begin
      if (rows * lanes - (rows + 7) / 8 >= limit) return rows;
    end
    return 0;
  endfunction

  // H(L) = K + 4
  function automatic int headroom_rows(int depth, int lanes);
    return drain_rows(depth, lanes) + 4;
  endfunction

  // Configuration error bits 1 (reservations) and 0 (caps) for a lane count from 1 up
  function automatic bit [1:0] limit_error(settings_t settings, int depth, int modules);
    int room;
    int claimed;
    bit cap_under;
    room = headroom_rows(depth, settings.lanes);
    claimed = 0;
    cap_under = 0;
    for (int m = 0; m < modules; m++) begin
      if (settings.enable[m]) begin
        claimed += settings.reservation[m] + room;
        if (settings.cap[m] < room) cap_under = 1;
      end
    end
    return {claimed > total_limit(depth, settings.lanes), cap_under};
  endfunction

  // MODEL
  class bufpath_model;
    int                 depth;
    int                 built_lanes;
    int                 modules;

    settings_t          active;
    int                 occupancy                                                        [3];
    int                 start;
    bit                 error_pending                                                    [3];
    int                 rearmed                                                          [3];
    entry_t             queue                                                            [$];
    model_mode_e        mode;

    decision_t          decision[int];
    bit          [31:0] row_word                                                         [$] [12];
    int                 switch_row                                                       [$];
    packet_t            sent                                                             [$];
    packet_t            emitted                                                          [$];
    int                 discarded_packets                                                [3];
    int                 accepted                                                         [3];
    int                 truncated                                                        [3];
    int                 dropped                                                          [3];
    int                 flushed                                                          [3];
    int                 finished_packets;  // buffer resets that met a packet on the wire
    int                 peak_occupancy                                                   [3];
    int                 peak_total;
    injection_t         injection[int];  // by crossing * 2 + group
    int                 corrected;
    int                 uncorrectable;
    bit                 ecc_error;  // sticky, from the words of earlier rows

    function new(int depth, int built_lanes, int modules, settings_t initial_settings);
      this.depth = depth;
      this.built_lanes = built_lanes;
      this.modules = modules;
      active = initial_settings;
      mode = MODEL_RUN;
      start = 0;
      finished_packets = 0;
      peak_total = 0;
      corrected = 0;
      uncorrectable = 0;
      ecc_error = 0;
      for (int m = 0; m < 3; m++) begin
        peak_occupancy[m] = 0;
        occupancy[m] = 0;
        error_pending[m] = 0;
        rearmed[m] = 0;
        discarded_packets[m] = 0;
        accepted[m] = 0;
        truncated[m] = 0;
        dropped[m] = 0;
        flushed[m] = 0;
      end
    endfunction

    // Allocation of one crossing, in grant order
    function void decide(int crossing, int count[3], bit flush);
      decision_t result;
      int lanes;
      int limit;
      int room;
      int enabled;
      int reserved;
      int pool;
      int total;
      int pool_total;

      result = '{default: '0};
      lanes = clamp_lanes(active.lanes, built_lanes);
      limit = total_limit(depth, lanes);
      room = headroom_rows(depth, lanes);
      enabled = 0;
      reserved = 0;
      total = 0;
      pool_total = 0;
      for (int m = 0; m < modules; m++) begin
        total += occupancy[m];
        if (active.enable[m]) begin
          enabled++;
          reserved += active.reservation[m];
          if (occupancy[m] > active.reservation[m]) begin
            pool_total += occupancy[m] - active.reservation[m];
          end
        end
      end
      pool = limit - reserved;
      if (!flush && total > peak_total) peak_total = total;

      for (int step = 0; step < modules; step++) begin
        int m;
        int words;
        int use_now;
        int use_full;
        int use_truncated;
        bit full_fits;
        bit truncated_fits;
        m = (start + step) % modules;
        if (!active.enable[m]) continue;
        if (flush) begin
          result.discard[m] = 1;
          flushed[m]++;
          continue;
        end
        if (occupancy[m] > peak_occupancy[m]) peak_occupancy[m] = occupancy[m];
        words = packet_length(count[m], 0);
        use_now = occupancy[m] > active.reservation[m] ? occupancy[m] - active.reservation[m] : 0;
        use_full = occupancy[m] + words > active.reservation[m] ?
            occupancy[m] + words - active.reservation[m] : 0;
        use_truncated = occupancy[m] + 1 > active.reservation[m] ?
            occupancy[m] + 1 - active.reservation[m] : 0;
        full_fits = (total + words <= limit) && ((occupancy[m] + words <= active.reservation[m])
            || (use_full <= active.cap[m] - room
                && pool_total - use_now + use_full <= pool - enabled * room));
        truncated_fits = (total + 1 <= limit) && ((occupancy[m] + 1 <= active.reservation[m])
            || (use_truncated <= active.cap[m] && pool_total - use_now + use_truncated <= pool));
        if (full_fits || truncated_fits) begin
          int added;
          packet_t packet;
          added = full_fits ? words : 1;
          result.write[m] = 1;
          result.truncate[m] = !full_fits;
          result.error[m] = error_pending[m];
          error_pending[m] = 0;
          occupancy[m] += added;
          total += added;
          pool_total += (full_fits ? use_full : use_truncated) - use_now;
          if (full_fits) accepted[m]++;
          else truncated[m]++;
        end else begin
          result.drop[m]   = 1;
          error_pending[m] = 1;
          dropped[m]++;
        end
      end

      if (!flush) begin
        start = (start + 1) % modules;
      end
      decision[crossing] = result;
    endfunction

    // A discarded packet that carried the error flag of a drop leaves the flag
    // pending for the module's next written packet. Every buffered packet goes
    // whole, because the finish has sent the one on the wire.
    function void discard_packets();
      int last;
      last = -1;
      foreach (queue[index]) begin
        int packet_index;
        packet_index = queue[index].packet_index;
        if (packet_index != last) begin
          packet_t packet;
          last = packet_index;
          sent[packet_index].discarded = 1;
          packet = sent[packet_index];
          if (packet.error) begin
            error_pending[packet.module_id] = 1;
            rearmed[packet.module_id]++;
          end
        end
      end
    endfunction

    // Injection acting on a write group, group 1 being the packet of module 2
    function void inject(int crossing, int group, int index, bit [47:0] mask);
      injection_t record;
      record.index = index;
      record.mask = mask;
      injection[crossing*2+group] = record;
    endfunction

    // Packets of a decided crossing enter the buffer in module order, each
    // word as the formatter will read it
    function void enqueue(int crossing, int count[3]);
      int group_word[2];
      group_word = '{0, 0};
      for (int m = 0; m < modules; m++) begin
        if (decision[crossing].write[m]) begin
          packet_t packet;
          int group;
          group = (m == 2) ? 1 : 0;
          packet = build_packet(crossing, m, count[m], decision[crossing].truncate[m],
                                decision[crossing].error[m]);
          for (int index = 0; index < packet.word.size(); index++) begin
            entry_t entry;
            bit [47:0] stored;
            stored = encode(packet.word[index], m, index == 0);
            if (injection.exists(
                    crossing * 2 + group
                ) && injection[crossing*2+group].index == group_word[group]) begin
              stored ^= injection[crossing*2+group].mask;
            end
            group_word[group]++;
            entry = read_entry(stored);
            entry.visible_row = crossing + ((m == 2) ? 4 : 3);
            entry.packet_index = sent.size();
            packet.word[index] = entry.word;
            queue.push_back(entry);
          end
          packet.first_row = -1;
          sent.push_back(packet);
        end
      end
    endfunction

    function bit [31:0] status_word(int row, bit applied, bit [2:0] flags, int start_lane);
      bit [31:0] word;
      word = {
        8'hBC,
        4'(active.lanes),
        flags[2],
        flags[1],
        flags[0],
        applied,
        6'd62,
        ecc_error,
        4'(start_lane),
        5'(row / 8)
      };
      return word;
    endfunction

    // Every row in order, with the crossing launched in the same sample cycle
    function void run(ref row_input_t row_input[$]);
      for (int row = 0; row + 1 < row_input.size(); row++) begin
        bit        is_switch;
        bit        status;
        bit        flush;
        int        lanes;
        int        slots;
        int        take;
        int        drain        [ 3];
        bit [31:0] words        [12];
        int        start_lane;
        bit        popped_error;

        if (row_input[row].buffer_reset && mode == MODEL_RUN) begin
          mode = MODEL_FINISH;
          if (queue.size() != 0 && !queue[0].sop) finished_packets++;
        end
        is_switch = mode == MODEL_DISCARD && row % 8 == 0 && !row_input[row].buffer_reset;
        if (is_switch) begin
          active = row_input[row].staged;
          for (int m = 0; m < 3; m++) begin
            occupancy[m] = 0;
          end
          start = 0;
          foreach (queue[index]) begin
            if (queue[index].sop) discarded_packets[queue[index].module_id]++;
          end
          discard_packets();
          queue.delete();
          switch_row.push_back(row);
        end

        flush = row_input[row+1].buffer_reset || (mode != MODEL_RUN && !is_switch);
        if (row_input[row].launched) begin
          decide(row, row_input[row].count, flush);
          enqueue(row, row_input[row].count);
        end

        status = row % 8 == 0;
        lanes  = clamp_lanes(active.lanes, built_lanes);
        slots  = lanes - (status ? 1 : 0);
        take   = 0;
        if (is_switch) begin
          take = 0;
        end else if (mode == MODEL_RUN) begin
          while (take < slots && take < queue.size() && queue[take].visible_row <= row) take++;
        end else if (mode == MODEL_FINISH) begin
          int rest;
          rest = 0;
          while (rest < queue.size() && !queue[rest].sop) rest++;
          take = (rest < slots) ? rest : slots;
          if (rest <= slots) mode = MODEL_DISCARD;
        end

        for (int lane = 0; lane < 12; lane++) words[lane] = Idle;
        for (int m = 0; m < 3; m++) drain[m] = 0;
        start_lane   = 0;
        popped_error = 0;
        for (int index = 0; index < take; index++) begin
          entry_t entry;
          entry = queue.pop_front();
          if (entry.sop) begin
            sent[entry.packet_index].first_row = row;
            emitted.push_back(sent[entry.packet_index]);
          end
          if (entry.sop && start_lane == 0) start_lane = index + (status ? 1 : 0);
          words[index+(status?1 : 0)] = entry.word;
          drain[entry.module_id]++;
          if (entry.ecc_event == ECC_CORRECTED) corrected++;
          if (entry.ecc_event == ECC_UNCORRECTABLE) begin
            uncorrectable++;
            popped_error = 1;
          end
        end
        if (status) words[0] = status_word(row, is_switch, row_input[row].flags, start_lane);
        if (popped_error) ecc_error = 1;
        for (int m = 0; m < 3; m++) begin
          occupancy[m] -= drain[m];
          if (occupancy[m] < 0) $fatal(1, "model occupancy below zero in row %0d", row);
        end
        if (is_switch) mode = MODEL_RUN;
        row_word.push_back(words);
      end
    endfunction
  endclass

  // COLLECTOR
  // Frames the output stream by position and count alone.
  class bufpath_collector;
    int      lanes;
    packet_t packet      [$];
    int      remaining;
    packet_t current;
    packet_t empty;
    int      errors;
    string   first_error;

    function new(int initial_lanes);
      lanes = initial_lanes;
      remaining = 0;
      errors = 0;
    endfunction

    function void fail(string text);
      if (errors == 0) first_error = text;
      errors++;
    endfunction

    function void take_row(int row, bit [31:0] words[12], int built_lanes);
      int first_slot;
      int row_lanes;
      int next_lanes;
      int start_lane;
      start_lane = 0;
      row_lanes  = lanes;
      next_lanes = lanes;
      first_slot = 0;
      if (row % 8 == 0) begin
        if (words[0][31:24] != 8'hBC || words[0][15:10] != 6'd62 || words[0][4:0] != 5'(row / 8))
          fail($sformatf("row %0d: bad status word %h", row, words[0]));
        if (words[0][16]) next_lanes = clamp_lanes(int'(words[0][23:20]), built_lanes);
        first_slot = 1;
      end
      for (int lane = row_lanes; lane < 12; lane++) begin
        if (words[lane] != Idle) fail($sformatf("row %0d: lane %0d above L not idle", row, lane));
      end
      for (int lane = first_slot; lane < row_lanes; lane++) begin
        bit [31:0] word;
        word = words[lane];
        if (remaining == 0) begin
          if (word[15:10] == 6'd63) begin
            if (word != Idle) fail($sformatf("row %0d: malformed idle word %h", row, word));
            continue;
          end
          if (start_lane == 0) start_lane = lane;
          current = empty;
          current.truncated = word[26];
          current.error = word[25];
          current.count = word[15:10];
          remaining = packet_length(current.count, current.truncated);
        end
        current.word.push_back(word);
        remaining--;
        if (remaining == 0) packet.push_back(current);
      end
      if (row % 8 == 0 && int'(words[0][8:5]) != start_lane) begin
        fail($sformatf(
             "row %0d: start lane %0d, framing starts at lane %0d", row, words[0][8:5], start_lane
             ));
      end
      lanes = next_lanes;
    endfunction
  endclass

endpackage

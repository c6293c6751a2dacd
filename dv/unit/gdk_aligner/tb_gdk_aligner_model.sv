// Lane channel and crossing-level reference model for the aligner testbench.
package tb_gdk_aligner_model;

  localparam int Lanes = 36;
  localparam int ModuleLanes = 12;
  localparam int Modules = 3;
  localparam int MaxDelay = 7;
  localparam int MaxCrossings = 4096;
  localparam int MaxLagBits = 8 * 32 - 1;  // latency 0..7 crossings plus a bit slip

  // SENDER AND CHANNEL
  // Bits of the sender stream pass the channel with a lag of lag_bits, so the last bit of
  // sender crossing s arrives in crossing s + (lag_bits + 31) / 32.
  class lane_channel;
    int lag_bits;
    bit [31:0] sent[MaxCrossings];

    function new();
      lag_bits = 0;
    endfunction

    function void send(input int crossing, input int xid, input bit corrupt);
      bit [ 3:0] header;
      bit [27:0] payload;
      header  = 4'(xid);
      payload = 28'($urandom);
      // Four zero codes would look like a zeroed lane
      if (payload == '0) begin
        payload = 28'h1;
      end
      if (corrupt) begin
        header ^= 4'($urandom_range(15, 1));
      end
      sent[crossing] = {header, payload};
    endfunction

    function automatic bit stream_bit(input int position);
      int word_index;
      if (position < 0) begin
        return 1'b0;
      end
      word_index = position / 32;
      return sent[word_index][31-(position%32)];
    endfunction

    function automatic bit [31:0] receive(input int crossing);
      bit [31:0] word;
      for (int b = 0; b < 32; b++) begin
        word[31-b] = stream_bit(32 * crossing - lag_bits + b);
      end
      return word;
    endfunction

    // Crossings from sending a word to the arrival of its last bit
    function automatic int latency();
      return (lag_bits + 31) / 32;
    endfunction

    function void set_lag(input int bits);
      lag_bits = (bits < 0) ? 0 : ((bits > MaxLagBits) ? MaxLagBits : bits);
    endfunction
  endclass

  // REFERENCE MODEL
  typedef struct {
    bit searching;
    int offset;
    int run;
    int latency;
    int delay;
    bit in_range;
    bit mismatch;
    int locked_at;
    int count[32];
  } lane_state_t;

  typedef struct {
    int crossing;
    int ref_latency;
    bit [31:0] word[Lanes];
    bit usable[Lanes];
    bit mismatch[Lanes];
    int xid;
    bit [Modules-1:0] error;
    bit locked[Lanes];
    int relock[Modules];
    int lock_loss[Modules];
    int mismatches;
  } expect_t;

  class aligner_model;
    bit [31:0] received[Lanes][MaxCrossings];
    bit seen[Lanes][MaxCrossings];
    bit [31:0] candidate[Lanes][MaxCrossings];
    bit candidate_good[Lanes][MaxCrossings];
    lane_state_t lane[Lanes];
    int ref_latency;
    int aligned_xid;
    bit counter_reset_in[MaxCrossings];  // crossings in which a counter reset acts
    expect_t pending;

    function new();
      ref_latency = 0;
      aligned_xid = 0;
      for (int i = 0; i < Lanes; i++) begin
        drop_lane(i, -1);
      end
    endfunction

    function void drop_lane(input int i, input int crossing);
      lane[i].searching = 1'b1;
      lane[i].offset = 0;
      lane[i].run = 0;
      lane[i].latency = 0;
      lane[i].delay = 0;
      lane[i].in_range = 1'b0;
      lane[i].mismatch = 1'b0;
      lane[i].locked_at = crossing;
      for (int o = 0; o < 32; o++) begin
        lane[i].count[o] = 0;
      end
    endfunction

    function automatic bit [31:0] cut(input bit [31:0] earlier, input bit [31:0] later,
                                      input int offset);
      bit [63:0] pair;
      pair = {earlier, later} >> offset;
      return pair[31:0];
    endfunction

    function automatic bit reset_in(input int crossing);
      return crossing >= 0 && counter_reset_in[crossing];
    endfunction

    function automatic bit word_present(input int i, input int crossing);
      return crossing >= 0 && seen[i][crossing];
    endfunction

    // Header of the candidate whose newer word came in the given crossing
    function automatic bit [31:0] candidate_at(input int i, input int crossing, input int offset);
      bit [31:0] earlier;
      earlier = (crossing > 0) ? received[i][crossing-1] : '0;
      return cut(earlier, received[i][crossing], offset);
    endfunction

    function automatic int header_at(input int i, input int crossing, input int offset);
      bit [31:0] word;
      word = candidate_at(i, crossing, offset);
      return int'(word[31:28]);
    endfunction

    function automatic bit header_steps(input int i, input int crossing, input int offset);
      if (!word_present(i, crossing) || !word_present(i, crossing - 1)) begin
        return 1'b0;
      end
      if (offset != 0 && !word_present(i, crossing - 2)) begin
        return 1'b0;
      end
      return header_at(i, crossing, offset) == (header_at(i, crossing - 1, offset) + 1) % 16;
    endfunction

    // A locked lane expects its header to step back to 0 where a counter reset reaches it
    function automatic bit restart_expected(input int i, input int crossing);
      if (lane[i].searching || !reset_in(crossing - lane[i].latency)) begin
        return 1'b0;
      end
      if (!word_present(i, crossing) || !word_present(i, crossing - 1)) begin
        return 1'b0;
      end
      if (lane[i].offset != 0 && !word_present(i, crossing - 2)) begin
        return 1'b0;
      end
      return header_at(i, crossing, lane[i].offset) == 0;
    endfunction

    // Words of the crossing that just ended, seen in the first cycle of the next one
    function void first_cycle(input int crossing, input int xid, input bit link_reset,
                              input int lock_good, input int lock_bad, ref expect_t result);
      int good_need;
      int bad_need;
      bit in_flight;
      good_need = (lock_good == 0) ? 1 : lock_good;
      bad_need  = (lock_bad == 0) ? 1 : lock_bad;
      for (int m = 0; m < Modules; m++) begin
        result.relock[m] = 0;
        result.lock_loss[m] = 0;
      end

      // The crossing aligned in crossing + 2 restarts at 0 when a counter reset acted D crossings
      // before this one, and otherwise counts up when one acted in this crossing or the D - 1
      // before it.
      in_flight = 1'b0;
      for (int k = 0; k < ref_latency; k++) begin
        in_flight |= reset_in(crossing - k);
      end
      if (reset_in(crossing - ref_latency)) begin
        aligned_xid = 0;
      end else if (in_flight) begin
        aligned_xid = (aligned_xid + 1) % 32;
      end else begin
        aligned_xid = (xid - ref_latency + 64) % 32;
      end
      result.xid = aligned_xid;
      result.crossing = crossing;
      result.ref_latency = ref_latency;

      for (int i = 0; i < Lanes; i++) begin
        bit good;
        int module_index;
        module_index = i / ModuleLanes;
        good = header_steps(i, crossing, lane[i].offset);
        if (restart_expected(i, crossing)) begin
          good = 1'b1;
        end
        candidate[i][crossing] = candidate_at(i, crossing, lane[i].offset);
        candidate_good[i][crossing] = !lane[i].searching && good;

        if (link_reset) begin
          drop_lane(i, crossing);
        end else if (lane[i].searching) begin
          int lowest;
          bit held;
          lowest = -1;
          held = 1'b0;
          for (int age = 0; age < 16; age++) begin
            if (reset_in(crossing - age)) held = 1'b1;
          end
          for (int o = 31; o >= 0; o--) begin
            lane[i].count[o] = (header_steps(i, crossing, o) && !held) ? lane[i].count[o] + 1 : 0;
            if (lane[i].count[o] >= good_need) begin
              lowest = o;
            end
          end
          if (lowest >= 0) begin
            for (int o = 0; o < 32; o++) begin
              lane[i].count[o] = 0;
            end
            lane[i].searching = 1'b0;
            lane[i].offset = lowest;
            lane[i].run = 0;
            lane[i].locked_at = crossing;
            lane[i].latency = (xid - header_at(i, crossing, lowest) + 32) % 16;
            lane[i].delay = (ref_latency - lane[i].latency + 16) % 16;
            lane[i].in_range = lane[i].delay <= MaxDelay;
            if (lane[i].in_range) begin
              result.relock[module_index]++;
            end
          end
        end else begin
          int events;
          events = int'(!good) + int'(lane[i].mismatch);
          lane[i].run = (events == 0) ? 0 : ((lane[i].run + events > 15) ? 15 : lane[i].run + events);
          if (lane[i].run >= bad_need) begin
            if (lane[i].in_range) begin
              result.lock_loss[module_index]++;
            end
            lane[i].searching = 1'b1;
            lane[i].run = 0;
          end
        end
        result.locked[i] = !lane[i].searching && lane[i].in_range;
      end
    endfunction

    // Delay line and crossing check in the second cycle
    function void second_cycle(input int crossing, ref expect_t result);
      result.error = '0;
      result.mismatches = 0;
      for (int i = 0; i < Lanes; i++) begin
        int source;
        bit entry_good;
        bit [31:0] entry;
        bit header_match;
        source = crossing - lane[i].delay;
        entry_good = 1'b0;
        entry = '0;
        if (source >= 0 && source > lane[i].locked_at) begin
          entry_good = candidate_good[i][source];
          entry = candidate[i][source];
        end
        header_match = int'(entry[31:28]) == aligned_xid % 16;
        result.usable[i] = result.locked[i] && entry_good && header_match;
        result.mismatch[i] = result.locked[i] && entry_good && !header_match;
        lane[i].mismatch = result.mismatch[i];
        result.word[i] = result.usable[i] ? entry : {4'(aligned_xid), 28'h0};
        if (!result.usable[i]) begin
          result.error[i/ModuleLanes] = 1'b1;
        end
        result.mismatches += int'(result.mismatch[i]);
      end
    endfunction
  endclass

endpackage

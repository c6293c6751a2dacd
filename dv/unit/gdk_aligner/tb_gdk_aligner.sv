// Aligner unit test with its own lane channels and a crossing-level reference model.
module tb_gdk_aligner;
  import gdk_pkg::*;
  import tb_gdk_aligner_model::*;

  localparam int unsigned WatchdogCycles = 2 * MaxCrossings + 100;
  localparam int Never = MaxCrossings + 100;
  // A lane may first lock at a wrong offset whose headers happen to step, so clean
  // stretches begin this many crossings after a link reset.
  localparam int Settle = 60;

  logic                                        clk = 1'b0;
  logic                                        rst_n;
  gdk_tick_t                                   tick;
  gdk_ctrl_t                                   ctrl;
  logic              [MaxLanes-1:0][WordW-1:0] lane_word;
  logic              [MaxLanes-1:0]            lane_valid;
  gdk_aligned_t                                aligned;
  gdk_align_status_t                           status;

  always #5 clk = ~clk;

  gdk_aligner dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick      (tick),
      .ctrl      (ctrl),
      .lane_word (lane_word),
      .lane_valid(lane_valid),
      .aligned   (aligned),
      .status    (status)
  );

  // TEST STATE
  lane_channel channel[Lanes];
  aligner_model model;
  expect_t expected[$];
  int xid_of[MaxCrossings];
  int crossing;
  int unsigned checks;
  int unsigned errors;
  string test_name;

  bit [31:0] last_word[Lanes];
  bit [31:0] snap_expected[Lanes];
  bit snap_requested;
  int lock_good_before;  // thresholds of the cycle before a first cycle
  int lock_bad_before;
  int last_link_reset;
  int last_counter_reset;

  // Impairment rates, per thousand lane crossings
  int rate_missing;
  int rate_corrupt;
  int rate_slip;
  int rate_repeat;
  int rate_drop;
  int rate_double;
  int rate_ctrl;

  // Directed expectations
  int quiet_from;
  int quiet_until;
  bit no_loss;
  bit out_of_range[Lanes];
  bit check_range;
  int previous_xid;
  bit step_checks;
  bit step_to_zero[MaxCrossings];  // source crossings whose aligned id restarts at 0

  int unsigned total_relock;
  int unsigned total_loss;
  int unsigned total_mismatch;
  int unsigned total_zeroed;
  int unsigned total_snapshots;

  // CHECK HELPERS
  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $error("crossing %0d: %s", crossing, what);
      end
    end
  endfunction

  // Only the token fields change here, so other writes to ctrl in the same cycle stay
  task automatic randomize_ctrl();
    for (int m = 0; m < MaxModules; m++) begin
      ctrl.mode[m] <= gdk_mode_e'($urandom_range(3));
      ctrl.mask[m] <= {$urandom, $urandom};
    end
    ctrl.bc_count   <= 5'($urandom);
    ctrl.rpt_period <= 8'($urandom);
  endtask

  function automatic int lag_for(input int latency);
    return (latency == 0) ? 0 : 32 * (latency - 1) + $urandom_range(32, 1);
  endfunction

  // OBSERVE THE FIRST CYCLE
  // Aligned words, token and lock status of the crossing two before this one
  task automatic observe_first();
    expect_t e;
    int source_crossing;
    int latency_used;
    bit quiet;
    if (expected.size() == 0) begin
      check(!aligned.valid, "valid before the first crossing");
      return;
    end
    e = expected[0];
    source_crossing = e.crossing;
    latency_used = e.ref_latency;
    check(source_crossing == crossing - 2, "expectation out of step");
    check(status.xid_mismatch == '0, "mismatch count in the first cycle");
    quiet = source_crossing >= quiet_from && source_crossing < quiet_until &&
        source_crossing >= latency_used;

    check(aligned.valid, "valid missing in the first cycle");
    check(aligned.token.xid == XidW'(e.xid), $sformatf(
          "token xid %0d, expected %0d", aligned.token.xid, e.xid));
    check(aligned.token.error == e.error, $sformatf(
          "token error %b, expected %b", aligned.token.error, e.error));
    for (int i = 0; i < Lanes; i++) begin
      check(aligned.word[i] == e.word[i], $sformatf(
            "lane %0d word %h, expected %h", i, aligned.word[i], e.word[i]));
      check(status.lane_locked[i] == e.locked[i], $sformatf(
            "lane %0d locked %b, expected %b", i, status.lane_locked[i], e.locked[i]));
    end
    for (int m = 0; m < Modules; m++) begin
      check(status.relock[m] == 4'(e.relock[m]), $sformatf(
            "module %0d relock %0d, expected %0d", m, status.relock[m], e.relock[m]));
      check(status.lock_loss[m] == 4'(e.lock_loss[m]), $sformatf(
            "module %0d lock loss %0d, expected %0d", m, status.lock_loss[m], e.lock_loss[m]));
      total_relock += status.relock[m];
      total_loss += status.lock_loss[m];
    end

    // Ground truth from the senders, independent of the model
    if (source_crossing - latency_used >= 0) begin
      if (!(source_crossing - last_counter_reset < 16 && source_crossing - last_link_reset < 16))
      begin
        check(int'(aligned.token.xid) == xid_of[source_crossing-latency_used], $sformatf(
              "token xid %0d, sender crossing id %0d",
              aligned.token.xid,
              xid_of[source_crossing-latency_used]
              ));
      end
    end

    // Words of a clean stretch must be the sender's own
    for (int i = 0; i < Lanes; i++) begin
      if (aligned.word[i][27:0] == '0) begin
        total_zeroed++;
      end
      if (quiet && !out_of_range[i]) begin
        check(aligned.word[i] == channel[i].sent[source_crossing-latency_used], $sformatf(
              "lane %0d word %h, sender word %h",
              i,
              aligned.word[i],
              channel[i].sent[source_crossing-latency_used]
              ));
      end
    end

    // Directed expectations of the scenario
    if (quiet) begin
      bit [Modules-1:0] flagged;
      flagged = '0;
      for (int i = 0; i < Lanes; i++) begin
        flagged[i/ModuleLanes] |= out_of_range[i];
      end
      check(aligned.token.error == flagged, $sformatf(
            "error %b in a clean stretch, expected %b", aligned.token.error, flagged));
    end
    if (no_loss && quiet) begin
      check(status.lock_loss == '0, "lock lost in a clean stretch");
    end
    if (check_range && quiet) begin
      for (int i = 0; i < Lanes; i++) begin
        check(status.lane_locked[i] == !out_of_range[i], $sformatf(
              "lane %0d locked %b with a delay out of range %b",
              i,
              status.lane_locked[i],
              out_of_range[i]
              ));
        if (out_of_range[i]) begin
          check(aligned.token.error[i/ModuleLanes], $sformatf("module of lane %0d without error", i
                ));
        end
      end
    end
    if (step_checks) begin
      if (step_to_zero[source_crossing]) begin
        check(aligned.token.xid == '0, $sformatf(
              "aligned id %0d at the counter reset step", aligned.token.xid));
      end else if (previous_xid >= 0) begin
        check(int'(aligned.token.xid) == (previous_xid + 1) % 32, $sformatf(
              "aligned id %0d after %0d", aligned.token.xid, previous_xid));
      end
    end
    previous_xid = int'(aligned.token.xid);
  endtask

  // OBSERVE THE SECOND CYCLE
  task automatic observe_second();
    check(!aligned.valid, "valid in the second cycle");
    check(status.relock == '0 && status.lock_loss == '0, "lock counts in the second cycle");
    if (expected.size() != 0 && expected[0].crossing == crossing - 2) begin
      expect_t e;
      e = expected.pop_front();
      check(status.xid_mismatch == 6'(e.mismatches), $sformatf(
            "mismatch count %0d, expected %0d", status.xid_mismatch, e.mismatches));
      total_mismatch += status.xid_mismatch;
    end else begin
      check(status.xid_mismatch == '0, "mismatch count outside its cycle");
    end
    check(status.snap_valid == snap_requested, "snapshot pulse");
    if (snap_requested) begin
      total_snapshots++;
      for (int i = 0; i < Lanes; i++) begin
        check(status.snap_word[i] == snap_expected[i], $sformatf(
              "lane %0d snapshot %h, expected %h", i, status.snap_word[i], snap_expected[i]));
      end
    end
  endtask

  // ONE CROSSING
  task automatic run_crossing(input bit counter_reset, input bit link_reset, input bit snapshot);
    bit      [31:0] word   [Lanes];
    bit             present[Lanes];
    bit             doubled[Lanes];  // an extra word first, the real one second
    int             phase  [Lanes];
    expect_t        e;

    crossing++;
    xid_of[crossing] = counter_reset ? 0 : (xid_of[crossing-1] + 1) % 32;

    // Senders and channels
    for (int i = 0; i < Lanes; i++) begin
      channel[i].send(crossing, xid_of[crossing], $urandom_range(999) < rate_corrupt);
      if ($urandom_range(999) < rate_slip) begin
        int step;
        step = $urandom_range(31, 1);
        channel[i].set_lag(channel[i].lag_bits + ($urandom_range(1) ? step : -step));
      end
      if ($urandom_range(999) < rate_repeat) begin
        channel[i].set_lag(channel[i].lag_bits + 32);
      end
      if ($urandom_range(999) < rate_drop) begin
        channel[i].set_lag(channel[i].lag_bits - 32);
      end
      word[i] = channel[i].receive(crossing);
      present[i] = $urandom_range(999) >= rate_missing;
      phase[i] = $urandom_range(1);
      doubled[i] = present[i] && $urandom_range(999) < rate_double;
      if (doubled[i]) begin
        phase[i] = 1;
      end
      model.received[i][crossing] = word[i];
      model.seen[i][crossing] = present[i];
    end

    // First cycle
    tick.first         <= 1'b1;
    tick.xid           <= XidW'(xid_of[crossing]);
    tick.counter_reset <= counter_reset;
    tick.link_reset    <= link_reset;
    tick.snapshot      <= snapshot;
    snap_requested = snapshot;
    for (int i = 0; i < Lanes; i++) begin
      snap_expected[i] = last_word[i];
      lane_valid[i] <= (present[i] && phase[i] == 0) || doubled[i];
      lane_word[i]  <= (present[i] && phase[i] == 0) ? word[i] : $urandom;
      if (present[i] && phase[i] == 0) begin
        last_word[i] = word[i];
      end
    end
    if ($urandom_range(999) < rate_ctrl) begin
      randomize_ctrl();
    end
    @(posedge clk);
    observe_first();
    model.first_cycle(crossing - 1, xid_of[crossing-1], link_reset, lock_good_before,
                      lock_bad_before, e);
    if (counter_reset) begin
      model.counter_reset_in[crossing] = 1'b1;
      last_counter_reset = crossing;
    end
    if (link_reset) begin
      last_link_reset = crossing;
    end

    // Second cycle
    tick.first         <= 1'b0;
    tick.counter_reset <= 1'b0;
    tick.link_reset    <= 1'b0;
    tick.snapshot      <= 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      lane_valid[i] <= present[i] && phase[i] == 1;
      lane_word[i]  <= (present[i] && phase[i] == 1) ? word[i] : $urandom;
      if (present[i] && phase[i] == 1) begin
        last_word[i] = word[i];
      end
    end
    if ($urandom_range(999) < rate_ctrl) begin
      randomize_ctrl();
    end
    @(posedge clk);
    observe_second();
    lock_good_before = int'(ctrl.lock_good);
    lock_bad_before  = int'(ctrl.lock_bad);
    model.second_cycle(crossing - 1, e);
    expected.push_back(e);
    if (link_reset) begin
      model.ref_latency = int'(ctrl.ref_latency);
    end
  endtask

  // START-UP
  task automatic start(input int ref_latency, input int lock_good, input int lock_bad);
    rst_n = 1'b0;
    tick = '0;
    ctrl = '0;
    ctrl.ref_latency = LaneHdrW'(ref_latency);
    ctrl.lock_good = 4'(lock_good);
    ctrl.lock_bad = 4'(lock_bad);
    randomize_ctrl();
    #1;
    lane_word = '0;
    lane_valid = '0;
    model = new();
    model.ref_latency = ref_latency;
    lock_good_before = lock_good;
    lock_bad_before = lock_bad;
    crossing = 0;
    xid_of[0] = 0;
    for (int i = 0; i < Lanes; i++) begin
      last_word[i] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    tick.run <= 1'b1;
  endtask

  function automatic void set_latency(input int i, input int latency, input int ref_latency);
    channel[i].set_lag(lag_for(latency));
    out_of_range[i] = ((ref_latency - latency + 16) % 16) > MaxDelay;
  endfunction

  // Latencies spread from low to high, both ends present
  function automatic void spread_latencies(input int ref_latency, input int low, input int high);
    for (int i = 0; i < Lanes; i++) begin
      set_latency(i, $urandom_range(high, low), ref_latency);
    end
    set_latency(0, low, ref_latency);
    set_latency(Lanes - 1, high, ref_latency);
  endfunction

  task automatic link_latency(input int ref_latency);
    ctrl.ref_latency <= LaneHdrW'(ref_latency);
    for (int i = 0; i < Lanes; i++) begin
      out_of_range[i] = ((ref_latency - channel[i].latency() + 16) % 16) > MaxDelay;
    end
  endtask

  // SCENARIOS
  // Every test is a plan of events per crossing, so the crossing task has one caller.
  int crossings_total;
  int ref_latency_start;
  int good_need;
  int slipped[5] = '{3, 17, 30, 8, 25};

  // Pairs of counter resets 1 to D + 1 crossings apart, one pair every PairGap crossings, then
  // link resets that change D while a counter reset still counts up
  localparam int PairStart = 100;
  localparam int PairGap = 30;
  localparam int ShiftStart = 400;

  task automatic prepare();
    case (test_name)
      "lock": begin
        ref_latency_start = $urandom_range(8);
        start(ref_latency_start, $urandom_range(6, 2), 4);
        spread_latencies(ref_latency_start, (ref_latency_start > 7) ? ref_latency_start - 7 : 0,
                         ref_latency_start);
        crossings_total = 421;
      end
      "impair": begin
        start(8, 4, 4);
        spread_latencies(8, 1, 8);
        rate_missing = 8;
        rate_corrupt = 8;
        rate_slip = 2;
        rate_repeat = 2;
        rate_drop = 2;
        rate_double = 5;
        crossings_total = 1222;
      end
      "range": begin
        start(4, 4, 4);
        spread_latencies(4, 0, 8);
        set_latency(1, 6, 4);
        check_range = 1'b1;
        crossings_total = 382;
      end
      "creset": begin
        ref_latency_start = $urandom_range(8);
        start(ref_latency_start, 4, 1);
        spread_latencies(ref_latency_start, (ref_latency_start > 7) ? ref_latency_start - 7 : 0,
                         ref_latency_start);
        crossings_total = 330;
      end
      "cpair": begin
        ref_latency_start = $urandom_range(8, 3);
        start(ref_latency_start, 4, 1);
        spread_latencies(ref_latency_start, (ref_latency_start > 7) ? ref_latency_start - 7 : 0,
                         ref_latency_start);
        crossings_total = ShiftStart + 120;
      end
      "slip": begin
        start(8, 3, 2);
        spread_latencies(8, 2, 7);
        crossings_total = 291;
      end
      "linkreset": begin
        start(5, 4, 4);
        spread_latencies(5, 1, 5);
        quiet_from = 40;
        quiet_until = 120;
        crossings_total = 328;
      end
      "snapshot": begin
        start(6, 2, 3);
        spread_latencies(6, 0, 6);
        rate_missing = 50;
        rate_double = 20;
        crossings_total = 420;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    good_need = (ctrl.lock_good == 0) ? 1 : int'(ctrl.lock_good);
  endtask

  // Events of crossing k, decided before it starts
  task automatic plan(input int k, output bit counter_reset, output bit link_reset,
                      output bit snapshot);
    int spacing;
    counter_reset = 1'b0;
    link_reset = (k == 21);
    snapshot = 1'b0;
    case (test_name)
      "impair": begin
        link_reset = (k == 21) || (k == 741);
        if (k >= 22 && (k - 22) % 240 == 0) begin
          ctrl.lock_good <= 4'($urandom_range(6));
          ctrl.lock_bad  <= 4'($urandom_range(6));
        end
      end
      "range": begin
        if (k == 202) begin
          link_latency(12);
          link_reset = 1'b1;
        end
      end
      "creset": begin
        if (k == 102 || k == 180 || k == 260) begin
          counter_reset = 1'b1;
          step_checks = 1'b1;
          step_to_zero[k+ref_latency_start] = 1'b1;
          previous_xid = -1;
        end
      end
      "cpair": begin
        spacing = (k - PairStart) / PairGap + 1;
        if (k >= PairStart && spacing <= ref_latency_start + 1 &&
            ((k - PairStart) % PairGap == 0 || (k - PairStart) % PairGap == spacing)) begin
          counter_reset = 1'b1;
          step_checks = 1'b1;
          step_to_zero[k+ref_latency_start] = 1'b1;
        end

        // D raised two crossings after a counter reset, then lowered again before the
        // restart that the lower D would have given
        counter_reset = counter_reset || k == ShiftStart || k == ShiftStart + 40;
        if (k == ShiftStart + 2) begin
          link_latency(ref_latency_start + 2);
          link_reset = 1'b1;
        end
        if (k == ShiftStart + 40 + ref_latency_start + 1) begin
          link_latency(ref_latency_start);
          link_reset = 1'b1;
        end
      end
      "slip": begin
        if (k == 152) begin
          total_loss   = 0;
          total_relock = 0;
          channel[slipped[0]].set_lag(channel[slipped[0]].lag_bits + 32);
          channel[slipped[1]].set_lag(channel[slipped[1]].lag_bits + 32);
          channel[slipped[2]].set_lag(channel[slipped[2]].lag_bits + 32);
          channel[slipped[3]].set_lag(channel[slipped[3]].lag_bits + 5);
          channel[slipped[4]].set_lag(channel[slipped[4]].lag_bits - 32);
        end
      end
      "linkreset": begin
        link_reset = (k == 121) || (k == 225) || (k == 228);
        if (k == 81) begin
          ctrl.ref_latency <= 4'd8;
        end
        if (k == 225) begin
          ctrl.ref_latency <= 4'd7;
        end
      end
      "snapshot": begin
        snapshot = (k > 20) && ($urandom_range(5) == 0);
      end
      default: ;
    endcase
  endtask

  // Expectations that start once crossing k has run
  task automatic after(input int k);
    case (test_name)
      "lock": begin
        if (k == 21) begin
          total_relock = 0;
          total_loss = 0;
          quiet_from = k + good_need + Settle;
          no_loss = 1'b1;
        end
      end
      "range": begin
        if (k == 21) begin
          quiet_from  = k + Settle;
          quiet_until = k + 170;
        end
        if (k == 202) begin
          quiet_from  = k + Settle;
          quiet_until = Never;
        end
      end
      "creset": begin
        if (k == 21) begin
          quiet_from = k + Settle;
          no_loss = 1'b1;
        end
      end
      "cpair": begin
        if (k == 21) begin
          quiet_from  = k + Settle;
          quiet_until = ShiftStart;
          no_loss     = 1'b1;
        end
        if (k == ShiftStart - 1) begin
          check(total_mismatch == 0, "crossing id mismatch around a pair of counter resets");
          step_checks = 1'b0;
        end
      end
      "slip": begin
        if (k == 21) begin
          quiet_from  = k + Settle;
          quiet_until = k + 130;
        end
        if (k == 191) begin
          quiet_from  = k;
          quiet_until = Never;
          check(total_loss >= 5, $sformatf("%0d lanes lost lock after the slips", total_loss));
          check(total_relock == total_loss, $sformatf(
                "%0d relocks after %0d losses", total_relock, total_loss));
          check(status.lane_locked == '1, "every lane locked again after the slips");
        end
      end
      "linkreset": begin
        if (k >= 122 && k <= 124) begin
          check(expected[$].error == '1, "lanes still locked right after a link reset");
        end
        if (k == 121 + good_need) begin
          check(expected[$].relock.sum() == Lanes, $sformatf(
                "%0d lanes locked on crossing %0d", expected[$].relock.sum(), k - 1));
        end
        if (k == 124) begin
          quiet_from  = k + Settle;
          quiet_until = k + 100;
        end
        if (k == 228) begin
          quiet_from  = k + Settle;
          quiet_until = Never;
        end
      end
      default: ;
    endcase
  endtask

  task automatic final_checks();
    case (test_name)
      "lock": begin
        check(total_relock == Lanes + total_loss, $sformatf(
              "%0d relocks and %0d losses after the link reset", total_relock, total_loss));
        check(status.lane_locked == '1, "every lane locked at the end");
      end
      "impair": begin
        check(total_loss > 0, "no lock loss seen");
        check(total_relock > Lanes + total_loss / 2, "too few relocks seen");
        check(total_mismatch > 0, "no crossing id mismatch seen");
        check(total_zeroed > 0, "no zeroed word seen");
      end
      "creset": begin
        check(total_mismatch == 0, "crossing id mismatch around a counter reset");
      end
      "snapshot": begin
        check(total_snapshots > 30, "too few snapshots");
      end
      default: ;
    endcase
  endtask

  // MAIN
  initial begin
    checks = 0;
    errors = 0;
    rate_missing = 0;
    rate_corrupt = 0;
    rate_slip = 0;
    rate_repeat = 0;
    rate_drop = 0;
    rate_double = 0;
    rate_ctrl = 300;
    quiet_from = Never;
    quiet_until = Never;
    no_loss = 1'b0;
    check_range = 1'b0;
    previous_xid = -1;
    step_checks = 1'b0;
    last_link_reset = -Never;
    last_counter_reset = -Never;
    total_relock = 0;
    total_loss = 0;
    total_mismatch = 0;
    total_zeroed = 0;
    total_snapshots = 0;
    for (int i = 0; i < Lanes; i++) begin
      channel[i] = new();
      out_of_range[i] = 1'b0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "lock";
    end

    prepare();
    for (int k = 1; k <= crossings_total; k++) begin
      bit counter_reset;
      bit link_reset;
      bit snapshot;
      plan(k, counter_reset, link_reset, snapshot);
      run_crossing(counter_reset, link_reset, snapshot);
      after(k);
    end
    final_checks();

    $display("%s: relocks %0d, losses %0d, mismatches %0d, zeroed words %0d, snapshots %0d",
             test_name, total_relock, total_loss, total_mismatch, total_zeroed, total_snapshots);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %s errors=%0d checks=%0d", test_name, errors, checks);
    end
    if (checks == 0) begin
      $fatal(1, "TEST FAILED: %s made no checks", test_name);
    end
    $display("TEST PASSED: %s checks=%0d", test_name, checks);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %s still running after %0d cycles", test_name, WatchdogCycles);
  end

endmodule

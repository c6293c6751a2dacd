module tb_gdk_packer;
  import gdk_pkg::*;
  `include "gdk_tb_cover.svh"
  `include "gdk_tb_ae.svh"

  localparam int unsigned RequestDelay = 1;
  localparam int unsigned FirstGroupDelay = 4;
  localparam int unsigned SecondGroupDelay = 5;
  localparam int unsigned ResponseDelay = 2;
  localparam int unsigned WatchdogCycles = 1000000;
  localparam int unsigned Latents = 16;

  logic             clk;
  logic             rst_n;
  gdk_sel_t         sel;
  gdk_alloc_req_t   alloc_req;
  gdk_alloc_rsp_t   alloc_rsp;
  gdk_buf_wr_t      buf_wr;
  gdk_mode_fields_t best_fields;
  gdk_mode_fields_t super_fields;
  gdk_mode_fields_t repeat_fields;
  gdk_rpt_send_t    rpt_send;
  gdk_ae_fields_t   ae_fields;

  gdk_packer #(
      .CFG(GDK_CFG_DEFAULT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sel(sel),
      .best_fields(best_fields),
      .super_fields(super_fields),
      .repeat_fields(repeat_fields),
      .rpt_send(rpt_send),
      .ae_fields(ae_fields),
      .alloc_req(alloc_req),
      .alloc_rsp(alloc_rsp),
      .buf_wr(buf_wr)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // CROSSINGS
  typedef struct {
    gdk_sel_module_t [MaxModules-1:0] mod;
    logic [MaxModules-1:0]            write;
    logic [MaxModules-1:0]            truncate;
    logic [MaxModules-1:0]            error;
    logic [MaxModules-1:0]            send;
    gdk_mode_fields_t                 best;
    gdk_mode_fields_t                 super_cell;
    gdk_mode_fields_t                 repeated;
    bit [7:0]                         latent[MaxModules][Latents];
    gdk_ae_fields_t                   ae;
  } crossing_t;

  crossing_t   crossings      [$];
  int unsigned started_at     [int unsigned];  // cycle of sel.valid to crossing number
  int unsigned requests       [$];  // cycles of the requests seen
  int unsigned decided;
  string       profile;
  int unsigned crossing_count;

  // REFERENCE PACKETS
  function automatic int unsigned full_words(input int unsigned count);
    return (22 + 13 * count + 31) / 32;
  endfunction

  function automatic logic [7:0] sum_code(input logic [23:0] sum);
    int unsigned exponent;
    exponent = 0;
    for (int unsigned candidate = 1; candidate < 32; candidate++) begin
      if ((64'd8 << (candidate - 1)) <= 64'(sum)) begin
        exponent = candidate;
      end
    end
    if (exponent == 0) begin
      return sum[7:0];
    end
    return {5'(exponent), 3'((64'(sum) >> (exponent - 1)) - 8)};
  endfunction

  function automatic void push_bits(ref bit stream[$], input logic [31:0] value,
                                    input int unsigned width);
    for (int bit_index = int'(width) - 1; bit_index >= 0; bit_index--) begin
      stream.push_back(value[bit_index]);
    end
  endfunction

  function automatic int unsigned latent_count(input int unsigned width);
    return (Latents * width + 12) / 13;
  endfunction

  // Count and fields of a fixed-length mode, from the rules of the packet formats
  function automatic int unsigned mode_count(input crossing_t crossing, input int unsigned m);
    if (crossing.mod[m].ae_select) begin
      return latent_count(crossing.mod[m].ae_width);
    end
    case (crossing.mod[m].mode)
      MODE_BEST_CHOICE: begin
        if (crossing.mod[m].bc_count == 0) return 1;
        return (crossing.mod[m].bc_count > 16) ? 16 : int'(crossing.mod[m].bc_count);
      end
      MODE_SUPER_CELL: return 12;
      MODE_REPEATER: return crossing.send[m] ? 26 : 0;
      default: return $countones(crossing.mod[m].keep);
    endcase
  endfunction

  function automatic logic [FieldW-1:0] mode_field(input crossing_t crossing, input int unsigned m,
                                                   input int unsigned index);
    case (crossing.mod[m].mode)
      MODE_BEST_CHOICE: return crossing.best.field[m][index];
      MODE_SUPER_CELL: return crossing.super_cell.field[m][index];
      default: return crossing.repeated.field[m][index];
    endcase
  endfunction

  function automatic gdk_packet_t build_packet(input crossing_t crossing,
                                               input int unsigned module_index, input bit truncated,
                                               input bit error_flag);
    bit              stream    [$];
    gdk_packet_t     packet;
    gdk_sel_module_t module_in;
    int unsigned     kept;
    module_in = crossing.mod[module_index];
    kept = mode_count(crossing, module_index);
    push_bits(stream, 32'(module_in.xid), 5);
    push_bits(stream, 32'(truncated), 1);
    push_bits(stream, 32'(module_in.error | error_flag), 1);
    push_bits(stream, 0, 1);
    push_bits(stream, 32'(sum_code(module_in.sum)), 8);
    push_bits(stream, kept, 6);
    if (!truncated && module_in.ae_select) begin
      for (int unsigned n = 0; n < Latents; n++) begin
        push_bits(stream, 32'(crossing.latent[module_index][n]), module_in.ae_width);
      end
      while (stream.size() < 22 + 13 * kept) begin
        stream.push_back(1'b0);
      end
    end else if (!truncated && module_in.mode != MODE_THRESHOLD) begin
      for (int unsigned index = 0; index < kept; index++) begin
        push_bits(stream, 32'(mode_field(crossing, module_index, index)), FieldW);
      end
    end else if (!truncated) begin
      for (int unsigned index = 0; index < MaxCells; index++) begin
        if (module_in.keep[index]) begin
          push_bits(stream, index, 6);
          push_bits(stream, 32'(module_in.code[index]), 7);
        end
      end
    end
    while (stream.size() % 32 != 0) begin
      stream.push_back(1'b0);
    end

    packet = '0;
    packet.valid = 1'b1;
    packet.mod = ModuleW'(module_index);
    packet.len = LenW'(stream.size() / 32);
    for (int unsigned word_index = 0; word_index < stream.size() / 32; word_index++) begin
      for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
        packet.word[word_index][31-bit_index] = stream[32*word_index+bit_index];
      end
    end
    return packet;
  endfunction

  // STIMULUS
  function automatic logic [MaxCells-1:0] module_keep();
    logic [MaxCells-1:0] mask;
    int unsigned percent;
    if (profile == "full") begin
      return '1;
    end
    case ($urandom_range(
        6
    ))
      0: return '0;
      1: return '1;
      2: percent = 8;
      3: percent = 50;
      4: percent = 92;
      default: percent = $urandom_range(100);
    endcase
    for (int unsigned index = 0; index < MaxCells; index++) begin
      mask[index] = ($urandom_range(99) < percent);
    end
    return mask;
  endfunction

  function automatic gdk_sel_module_t random_module();
    gdk_sel_module_t module_out;
    module_out.keep = module_keep();
    for (int unsigned index = 0; index < MaxCells; index++) begin
      module_out.code[index] = CodeW'($urandom());
    end
    module_out.count = CountW'($countones(module_out.keep));
    module_out.sum = SumW'($urandom() & ((32'd1 << $urandom_range(24)) - 1));
    module_out.xid = XidW'($urandom());
    module_out.error = ($urandom_range(9) == 0);
    module_out.mode = gdk_mode_e'($urandom_range(3));
    module_out.bc_count = 5'($urandom());
    module_out.rpt_period = 8'($urandom());
    module_out.ae_select = ($urandom_range(99) < 30);
    module_out.ae_width = module_out.ae_select ? 4'($urandom_range(1, 8)) : 4'($urandom());
    return module_out;
  endfunction

  function automatic gdk_mode_fields_t random_fields();
    gdk_mode_fields_t fields;
    for (int unsigned m = 0; m < MaxModules; m++) begin
      for (int unsigned f = 0; f < ModeFields; f++) begin
        fields.field[m][f] = FieldW'($urandom());
      end
    end
    return fields;
  endfunction

  function automatic gdk_ae_fields_t random_ae_fields();
    gdk_ae_fields_t fields;
    for (int unsigned m = 0; m < MaxModules; m++) begin
      for (int unsigned f = 0; f < AeFields; f++) begin
        fields.mod[m].field[f] = FieldW'($urandom());
      end
    end
    return fields;
  endfunction

  // Latents of W bits with the extreme values drawn often
  function automatic logic [7:0] random_latent(input int unsigned width);
    if ($urandom_range(3) == 0) begin
      return '0;
    end
    if ($urandom_range(2) == 0) begin
      return 8'((1 << width) - 1);
    end
    return 8'($urandom_range((1 << width) - 1));
  endfunction

  // Fields as the engine's model packs them, with random bits past the count, which the packer
  // must clear
  function automatic void place_latents(ref crossing_t crossing, input int unsigned m);
    bit [FieldW-1:0] field[$];
    for (int unsigned n = 0; n < Latents; n++) begin
      crossing.latent[m][n] = random_latent(crossing.mod[m].ae_width);
    end
    gdk_tb_ae::fields(crossing.latent[m], crossing.mod[m].ae_width, field);
    foreach (field[f]) begin
      crossing.ae.mod[m].field[f] = field[f];
    end
  endfunction

  function automatic crossing_t random_crossing();
    crossing_t crossing;
    crossing.ae = random_ae_fields();
    for (int unsigned m = 0; m < MaxModules; m++) begin
      crossing.mod[m] = random_module();
      crossing.write[m] = (profile == "full") || ($urandom_range(99) < 85);
      crossing.truncate[m] = (profile != "full") && ($urandom_range(99) < 25);
      crossing.error[m] = ($urandom_range(99) < 15);
      crossing.send[m] = ($urandom_range(1) == 0);
      if (crossing.mod[m].ae_select) begin
        place_latents(crossing, m);
      end
    end
    crossing.best = random_fields();
    crossing.super_cell = random_fields();
    crossing.repeated = random_fields();
    return crossing;
  endfunction

  // SCOREBOARD
  int unsigned checks;
  int unsigned failures;
  int unsigned packets;
  int unsigned truncated_packets;
  int unsigned mode_packets[4];
  int unsigned latent_packets[9];  // by W, full packets
  int unsigned latent_truncated[9];

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic void count_packet(input crossing_t crossing, input int unsigned m);
    truncated_packets += crossing.truncate[m];
    if (!crossing.mod[m].ae_select) begin
      mode_packets[crossing.mod[m].mode]++;
    end else if (crossing.truncate[m]) begin
      latent_truncated[crossing.mod[m].ae_width]++;
    end else begin
      latent_packets[crossing.mod[m].ae_width]++;
    end
  endfunction

  function automatic void check_request();
    int unsigned number;
    if (!started_at.exists(cycle - RequestDelay)) begin
      if (alloc_req.valid) begin
        fail($sformatf("request without a crossing at cycle %0d", cycle));
      end
      return;
    end
    number = started_at[cycle-RequestDelay];
    checks++;
    if (!alloc_req.valid) begin
      fail($sformatf("crossing %0d: no request at cycle %0d", number, cycle));
      return;
    end
    requests.push_back(cycle);
    for (int unsigned m = 0; m < MaxModules; m++) begin
      if (int'(alloc_req.words[m]) != full_words(mode_count(crossings[number], m))) begin
        fail($sformatf(
             "crossing %0d module %0d: request of %0d words", number, m, alloc_req.words[m]));
      end
    end
  endfunction

  function automatic void check_packet(input gdk_packet_t seen, input gdk_packet_t expected,
                                       input string where);
    checks++;
    if (seen.valid !== expected.valid) begin
      fail($sformatf("%s: valid %b, expected %b", where, seen.valid, expected.valid));
      return;
    end
    if (!expected.valid) begin
      return;
    end
    packets++;
    if (seen.mod !== expected.mod || seen.len !== expected.len) begin
      fail($sformatf(
           "%s: module %0d length %0d, expected module %0d length %0d",
           where,
           seen.mod,
           seen.len,
           expected.mod,
           expected.len
           ));
      return;
    end
    for (int unsigned word_index = 0; word_index < expected.len; word_index++) begin
      if (seen.word[word_index] !== expected.word[word_index]) begin
        fail($sformatf(
             "%s: word %0d %h, expected %h",
             where,
             word_index,
             seen.word[word_index],
             expected.word[word_index]
             ));
      end
    end
  endfunction

  function automatic void check_group();
    gdk_buf_wr_t expected;
    crossing_t   crossing;
    int unsigned number;
    string       where;
    expected = '0;
    where = $sformatf("cycle %0d", cycle);
    if (started_at.exists(cycle - FirstGroupDelay)) begin
      number = started_at[cycle-FirstGroupDelay];
      crossing = crossings[number];
      where = $sformatf("crossing %0d group 1", number);
      for (int unsigned m = 0; m < 2; m++) begin
        if (crossing.write[m]) begin
          expected.packet[m] = build_packet(crossing, m, crossing.truncate[m], crossing.error[m]);
          count_packet(crossing, m);
        end
      end
    end else if (started_at.exists(cycle - SecondGroupDelay)) begin
      number = started_at[cycle-SecondGroupDelay];
      crossing = crossings[number];
      where = $sformatf("crossing %0d group 2", number);
      if (crossing.write[2]) begin
        expected.packet[0] = build_packet(crossing, 2, crossing.truncate[2], crossing.error[2]);
        count_packet(crossing, 2);
      end
    end
    check_packet(buf_wr.packet[0], expected.packet[0], {where, " packet 0"});
    check_packet(buf_wr.packet[1], expected.packet[1], {where, " packet 1"});
  endfunction

  // ALLOCATOR MODEL
  // Answers each request exactly two cycles later with the decisions drawn for
  // its crossing, and drives random bits while no answer is due.
  function automatic void drive_response();
    alloc_rsp.valid = 1'b0;
    alloc_rsp.write = MaxModules'($urandom());
    alloc_rsp.truncate = MaxModules'($urandom());
    alloc_rsp.error = MaxModules'($urandom());
    if (requests.size() != 0 && requests[0] + ResponseDelay == cycle) begin
      void'(requests.pop_front());
      alloc_rsp.valid = 1'b1;
      alloc_rsp.write = crossings[decided].write;
      alloc_rsp.truncate = crossings[decided].truncate;
      alloc_rsp.error = crossings[decided].error;
      decided++;
    end
  endfunction

  // MODE UNITS
  // The repeater decision holds with the selected crossing, and the fields are due three cycles
  // later for modules 0 and 1 and four cycles later for module 2. Random bits fill the rest.
  function automatic void drive_modes();
    best_fields   = random_fields();
    super_fields  = random_fields();
    repeat_fields = random_fields();
    ae_fields     = random_ae_fields();
    rpt_send.send = MaxModules'($urandom());
    if (started_at.exists(cycle)) begin
      rpt_send.send = crossings[started_at[cycle]].send;
    end else if (started_at.exists(cycle - 1)) begin
      rpt_send.send = crossings[started_at[cycle-1]].send;
    end
    if (started_at.exists(cycle - 3)) begin
      for (int unsigned m = 0; m < 2; m++) begin
        best_fields.field[m]   = crossings[started_at[cycle-3]].best.field[m];
        super_fields.field[m]  = crossings[started_at[cycle-3]].super_cell.field[m];
        repeat_fields.field[m] = crossings[started_at[cycle-3]].repeated.field[m];
        ae_fields.mod[m]       = crossings[started_at[cycle-3]].ae.mod[m];
      end
    end
    if (started_at.exists(cycle - 4)) begin
      best_fields.field[2]   = crossings[started_at[cycle-4]].best.field[2];
      super_fields.field[2]  = crossings[started_at[cycle-4]].super_cell.field[2];
      repeat_fields.field[2] = crossings[started_at[cycle-4]].repeated.field[2];
      ae_fields.mod[2]       = crossings[started_at[cycle-4]].ae.mod[2];
    end
  endfunction

  // MAIN
  int unsigned hold;
  int unsigned last_start;

  initial begin
    if (!$value$plusargs("CROSSINGS=%d", crossing_count)) begin
      crossing_count = 2000;
    end
    if (!$value$plusargs("PROFILE=%s", profile)) begin
      profile = "mixed";
    end
    checks = 0;
    failures = 0;
    packets = 0;
    truncated_packets = 0;
    decided = 0;
    hold = 0;
    last_start = 0;
    rst_n = 1'b0;
    sel = '0;
    alloc_rsp = '0;
    drive_modes();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (crossings.size() < crossing_count || cycle < last_start + SecondGroupDelay + 2) begin
      @(negedge clk);
      check_request();
      check_group();
      drive_response();

      sel.valid = 1'b0;
      if (hold != 0) begin
        hold--;
      end else begin
        for (int unsigned m = 0; m < MaxModules; m++) begin
          sel.mod[m] = random_module();
        end
        if (crossings.size() < crossing_count && $urandom_range(99) < 85) begin
          crossings.push_back(random_crossing());
          started_at[cycle] = crossings.size() - 1;
          last_start = cycle;
          sel.valid = 1'b1;
          sel.mod = crossings[$].mod;
          hold = 1;
        end
      end
      drive_modes();
    end

    if (decided != crossings.size()) begin
      fail($sformatf("%0d crossings answered of %0d", decided, crossings.size()));
    end
    if (checks == 0 || packets == 0) begin
      $fatal(1, "no checks made");
    end
    for (int mode = 0; mode < 4; mode++) begin
      if (mode_packets[mode] == 0) begin
        fail($sformatf("no packet in mode %0d", mode));
      end
    end
    for (int unsigned width = 1; width <= 8; width++) begin
      if (latent_packets[width] == 0) begin
        fail($sformatf("no full autoencoder packet of width %0d", width));
      end
      if (profile != "full" && latent_truncated[width] == 0) begin
        fail($sformatf("no truncated autoencoder packet of width %0d", width));
      end
    end
    if (failures != 0) begin
      $fatal(1, "%0d failures", failures);
    end
    $display(
        "packets %0d, truncated %0d, by mode %0d/%0d/%0d/%0d, autoencoder %0d full %0d truncated",
        packets, truncated_packets, mode_packets[0], mode_packets[1], mode_packets[2],
        mode_packets[3], latent_packets.sum(), latent_truncated.sum());
    $display("TEST PASSED: gdk_packer_%s checks=%0d", profile, checks);
    $finish;
  end

endmodule

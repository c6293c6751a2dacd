// Packet builder for the three modules of a crossing on two compaction pipelines.
module gdk_packer
  import gdk_pkg::*;
#(
    parameter gdk_cfg_t CFG = GDK_CFG_DEFAULT,
    parameter type in_t = gdk_sel_t,
    parameter type req_t = gdk_alloc_req_t,
    parameter type rsp_t = gdk_alloc_rsp_t,
    parameter type wr_t = gdk_buf_wr_t,
    parameter type fields_t = gdk_mode_fields_t,
    parameter type send_t = gdk_rpt_send_t,
    parameter type ae_t = gdk_ae_fields_t
) (
    input  logic    clk,
    // The assertions read the reset in disable iff, which is not a second reset path.
    // verilator lint_off SYNCASYNCNET
    input  logic    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  in_t     sel,
    // Fields of a mode that is not built are never selected
    // verilator lint_off UNUSEDSIGNAL
    input  fields_t best_fields,
    input  fields_t super_fields,
    input  fields_t repeat_fields,
    input  send_t   rpt_send,
    input  ae_t     ae_fields,
    // verilator lint_on UNUSEDSIGNAL
    output req_t    alloc_req,
    input  rsp_t    alloc_rsp,
    output wr_t     buf_wr
);

  localparam int unsigned Pipes = 2;
  localparam packet_length_table_t PacketWords = packet_length_table();

  typedef struct packed {
    logic [ModuleW-1:0]  module_index;
    gdk_mode_e           mode;
    logic                autoencoder;   // latent fields, whatever mode holds
    logic [XidW-1:0]     xid;
    logic                error;
    logic [SumCodeW-1:0] sum_code;
    logic [CountW-1:0]   count;
    logic [LenW-1:0]     words;
  } packet_head_t;

  if (CFG.modules != MaxModules) begin : g_modules_check
    $error("gdk_packer: two pipelines serve exactly %0d modules", MaxModules);
  end

  // The period itself is used by the repeater only
  logic unused_period;
  assign unused_period = ^{sel.mod[0].rpt_period, sel.mod[1].rpt_period, sel.mod[2].rpt_period};

  // PACKET COUNT
  gdk_mode_e [MaxModules-1:0]             module_mode;
  logic      [MaxModules-1:0]             module_autoencoder;
  logic      [MaxModules-1:0][CountW-1:0] module_count;

  always_comb begin
    for (int unsigned m = 0; m < MaxModules; m++) begin
      module_autoencoder[m] = CFG.autoencoder && sel.mod[m].ae_select;
      // The register file already maps a mode that is not built to threshold. Folding it again
      // here lets synthesis drop the unused paths.
      module_mode[m] = mode_built(CFG, sel.mod[m].mode) ? sel.mod[m].mode : MODE_THRESHOLD;
      case (module_mode[m])
        MODE_BEST_CHOICE: module_count[m] = bc_fields(sel.mod[m].bc_count);
        MODE_SUPER_CELL:  module_count[m] = CountW'(StcFields);
        MODE_REPEATER:    module_count[m] = rpt_send.send[m] ? CountW'(RptFields) : '0;
        default:          module_count[m] = sel.mod[m].count;
      endcase
      if (module_autoencoder[m]) begin
        module_count[m] = ae_count(sel.mod[m].ae_width);
      end
    end
  end

  // CROSSING PHASE
  logic second;  // second cycle of the selected crossing

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else begin
      second <= sel.valid;
    end
  end

  // ALLOCATION REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_req <= '0;
    end else begin
      alloc_req.valid <= sel.valid;
      for (int unsigned m = 0; m < MaxModules; m++) begin
        alloc_req.words[m] <= PacketWords[module_count[m]];
      end
    end
  end

  // PIPELINE INPUTS
  // Pipeline A takes module 0 in the first cycle and module 2 in the second,
  // pipeline B takes module 1.
  logic            [Pipes-1:0]             pipe_valid;
  gdk_sel_module_t [Pipes-1:0]             pipe_module;
  gdk_mode_e       [Pipes-1:0]             pipe_mode;
  logic            [Pipes-1:0][CountW-1:0] pipe_count;
  packet_head_t    [Pipes-1:0]             pipe_head;

  always_comb begin
    pipe_valid[0] = sel.valid || second;
    pipe_module[0] = second ? sel.mod[2] : sel.mod[0];
    pipe_mode[0] = second ? module_mode[2] : module_mode[0];
    pipe_head[0].autoencoder = second ? module_autoencoder[2] : module_autoencoder[0];
    pipe_count[0] = second ? module_count[2] : module_count[0];
    pipe_head[0].module_index = second ? ModuleW'(2) : ModuleW'(0);
    pipe_valid[1] = sel.valid;
    pipe_module[1] = sel.mod[1];
    pipe_mode[1] = module_mode[1];
    pipe_head[1].autoencoder = module_autoencoder[1];
    pipe_count[1] = module_count[1];
    pipe_head[1].module_index = ModuleW'(1);

    for (int unsigned pipe = 0; pipe < Pipes; pipe++) begin
      pipe_head[pipe].mode = pipe_mode[pipe];
      pipe_head[pipe].xid = pipe_module[pipe].xid;
      pipe_head[pipe].error = pipe_module[pipe].error;
      pipe_head[pipe].sum_code = compress_sum(pipe_module[pipe].sum);
      pipe_head[pipe].count = pipe_count[pipe];
      pipe_head[pipe].words = PacketWords[pipe_count[pipe]];
    end
  end

  // COMPACTION
  logic         [Pipes-1:0]                           compact_valid;
  packet_head_t [Pipes-1:0]                           compact_head;
  logic         [Pipes-1:0][MaxCells-1:0][FieldW-1:0] compact_field;

  for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_pipe
    gdk_compact #(
        .CFG(CFG),
        .side_t(packet_head_t)
    ) u_compact (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(pipe_valid[pipe]),
        .keep(pipe_module[pipe].keep),
        .code(pipe_module[pipe].code),
        .side_in(pipe_head[pipe]),
        .out_valid(compact_valid[pipe]),
        .field(compact_field[pipe]),
        .side_out(compact_head[pipe])
    );
  end

  // DECISION FOR MODULE 2
  logic late_valid;  // module 2 leaves pipeline A this cycle
  logic late_write;
  logic late_truncate;
  logic late_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid <= 1'b0;
      late_write <= 1'b0;
      late_truncate <= 1'b0;
      late_error <= 1'b0;
    end else begin
      late_valid <= alloc_rsp.valid;
      if (alloc_rsp.valid) begin
        late_write <= alloc_rsp.write[2];
        late_truncate <= alloc_rsp.truncate[2];
        late_error <= alloc_rsp.error[2];
      end
    end
  end

  // WORD ASSEMBLY
  logic [Pipes-1:0]                          pack_write;
  logic [Pipes-1:0]                          pack_truncate;
  logic [Pipes-1:0]                          pack_error;
  logic [Pipes-1:0][    LenW-1:0]            pack_len;
  logic [Pipes-1:0][MaxWords-1:0][WordW-1:0] pack_word;

  always_comb begin
    if (alloc_rsp.valid) begin
      pack_write[0] = alloc_rsp.write[0];
      pack_truncate[0] = alloc_rsp.truncate[0];
      pack_error[0] = alloc_rsp.error[0];
    end else begin
      pack_write[0] = late_valid && late_write;
      pack_truncate[0] = late_truncate;
      pack_error[0] = late_error;
    end
    pack_write[1] = alloc_rsp.valid && alloc_rsp.write[1];
    pack_truncate[1] = alloc_rsp.truncate[1];
    pack_error[1] = alloc_rsp.error[1];
  end

  // MODE FIELDS
  // Module 2 leaves pipeline A a cycle after module 0, when the mode units hold its fields.
  logic [Pipes-1:0][MaxCells-1:0][FieldW-1:0] pack_field;

  always_comb begin
    for (int unsigned pipe = 0; pipe < Pipes; pipe++) begin
      logic [ModeFields-1:0][FieldW-1:0] mode_field;
      case (compact_head[pipe].mode)
        MODE_BEST_CHOICE: mode_field = best_fields.field[compact_head[pipe].module_index];
        MODE_SUPER_CELL:  mode_field = super_fields.field[compact_head[pipe].module_index];
        default:          mode_field = repeat_fields.field[compact_head[pipe].module_index];
      endcase
      if (CFG.autoencoder && compact_head[pipe].autoencoder) begin
        mode_field = '0;
        for (int unsigned f = 0; f < AeFields; f++) begin
          mode_field[f] = ae_fields.mod[compact_head[pipe].module_index].field[f];
        end
      end

      // Fields past the count are cleared here, so a mode unit need not clear them itself.
      pack_field[pipe] = compact_field[pipe];
      if (compact_head[pipe].mode != MODE_THRESHOLD || compact_head[pipe].autoencoder) begin
        pack_field[pipe] = '0;
        for (int unsigned f = 0; f < ModeFields; f++) begin
          if (CountW'(f) < compact_head[pipe].count) begin
            pack_field[pipe][f] = mode_field[f];
          end
        end
      end
    end
  end

  for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_words
    gdk_pack_words u_pack_words (
        .xid(compact_head[pipe].xid),
        .truncated(pack_truncate[pipe]),
        .error(compact_head[pipe].error || pack_error[pipe]),
        .sum_code(compact_head[pipe].sum_code),
        .count(compact_head[pipe].count),
        .full_len(compact_head[pipe].words),
        .field(pack_field[pipe]),
        .len(pack_len[pipe]),
        .word(pack_word[pipe])
    );
  end

  // BUFFER WRITE GROUP
  logic [Pipes-1:0]                          write_valid;
  logic [Pipes-1:0][ ModuleW-1:0]            write_module;
  logic [Pipes-1:0][    LenW-1:0]            write_len;
  logic [Pipes-1:0][MaxWords-1:0][WordW-1:0] write_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid  <= '0;
      write_module <= '0;
      write_len    <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < Pipes; pipe++) begin
        write_valid[pipe]  <= compact_valid[pipe] && pack_write[pipe];
        write_module[pipe] <= compact_head[pipe].module_index;
        write_len[pipe]    <= pack_len[pipe];
      end
    end
  end

  always_ff @(posedge clk) begin
    write_word <= pack_word;
  end

  always_comb begin
    buf_wr = '0;
    for (int unsigned pipe = 0; pipe < Pipes; pipe++) begin
      buf_wr.packet[pipe].valid = write_valid[pipe];
      buf_wr.packet[pipe].mod   = write_module[pipe];
      buf_wr.packet[pipe].len   = write_len[pipe];
      buf_wr.packet[pipe].word  = write_word[pipe];
    end
  end

  // ASSERTIONS
  gdk_pkt_hdr_t [     Pipes-1:0]             written_header;
  logic         [     Pipes-1:0][CountW-1:0] written_count;
  logic         [MaxModules-1:0][CountW-1:0] kept_count;
  logic         [           5:1]             select_history;  // sel.valid one to five cycles ago
  logic         [AllocLatency:1]             request_history;

  always_comb begin
    for (int unsigned pipe = 0; pipe < Pipes; pipe++) begin
      written_header[pipe] = write_word[pipe][0][WordW-1-:$bits(gdk_pkt_hdr_t)];
      written_count[pipe]  = write_word[pipe][0][WordW-PrefixW+CountW-1-:CountW];
    end
    for (int unsigned m = 0; m < MaxModules; m++) begin
      kept_count[m] = CountW'($countones(sel.mod[m].keep));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_history  <= '0;
      request_history <= '0;
    end else begin
      select_history  <= {select_history[4:1], sel.valid};
      request_history <= {request_history[AllocLatency-1:1], alloc_req.valid};
    end
  end

  crossing_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) sel.valid |=> !sel.valid);

  for (genvar m = 0; m < MaxModules; m++) begin : g_count_check
    count_matches_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
      sel.valid |-> sel.mod[m].count == kept_count[m]);
  end

  one_request_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req.valid |=> !alloc_req.valid);

  request_after_select :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req.valid == select_history[1]);

  response_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_rsp.valid == request_history[AllocLatency]);

  first_group_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_rsp.valid |-> compact_valid == 2'b11
      && compact_head[0].module_index == 0 && compact_head[1].module_index == 1);

  second_group_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_valid |-> compact_valid[0] && compact_head[0].module_index == 2);

  group_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid != '0 |-> select_history[4] || select_history[5]);

  second_packet_is_module_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid[1] |-> write_module[1] == 1 && select_history[4]);

  group_words_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_valid[0] ? int'(write_len[0]) : 0) + (write_valid[1] ? int'(write_len[1]) : 0)
      <= 2 * MaxWords);

  if (CFG.autoencoder) begin : g_autoencoder_check
    logic [MaxModules-1:0] request_autoencoder;  // modules in the mode of the request

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_autoencoder <= '0;
      end else begin
        request_autoencoder <= sel.valid ? module_autoencoder : '0;
      end
    end

    for (genvar m = 0; m < MaxModules; m++) begin : g_module
      autoencoder_width_used :
      assert property (@(posedge clk) disable iff (!rst_n)
        sel.valid && module_autoencoder[m] |->
          sel.mod[m].ae_width >= 1 && sel.mod[m].ae_width <= AeWidthW'(AeMaxWidth));

      autoencoder_request_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
        alloc_req.valid && request_autoencoder[m] |->
          alloc_req.words[m] <= PacketWords[AeFields]);
    end

    for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_pipe
      autoencoder_count_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
        compact_valid[pipe] && compact_head[pipe].autoencoder |->
          compact_head[pipe].count <= CountW'(AeFields));
    end
  end

  for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_len_check
    length_matches_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_valid[pipe] |-> write_len[pipe] ==
        (written_header[pipe].truncated ? LenW'(1) : PacketWords[written_count[pipe]]));
  end

endmodule

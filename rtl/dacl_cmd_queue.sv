// ============================================================================
// dacl_cmd_queue.sv : command and completion queues with SECDED
// ============================================================================

module dacl_cmd_queue
  import dacl_pkg::*;
#(
    parameter int unsigned CmdQueueWords = CmdWords
) (
    input logic clk,
    input logic rst_n,

    // Register block, command side
    input  logic                         regs_queue_push,
    input  cmd_image_t                   regs_queue_cmd,
    output logic                         queue_regs_cmd_full,
    output logic       [QueueLevelW-1:0] queue_regs_cmd_level,

    // Update engine
    output logic       queue_engine_cmd_valid,
    output cmd_image_t queue_engine_cmd,
    output logic       queue_engine_cmd_uncorrectable,
    input  logic       engine_queue_cmd_pop,
    input  logic       engine_queue_cpl_push,
    input  cpl_image_t engine_queue_cpl,
    output logic       queue_engine_cpl_full,

    // Register block, completion side
    input  logic                         regs_queue_cpl_pop,
    output logic                         queue_regs_cpl_valid,
    output cpl_image_t                   queue_regs_cpl,
    output logic       [QueueLevelW-1:0] queue_regs_cpl_level,

    // Errors and injection
    input  err_inject_t regs_unit_inject,
    output logic        queue_regs_inject_done,
    output err_report_t queue_regs_err,

    // Scrubber
    input  scrub_req_t scrub_queue_req,
    output scrub_rsp_t queue_scrub_rsp
);

  localparam int unsigned Queues = 2;
  localparam int unsigned QueueCmd = 0;
  localparam int unsigned QueueCpl = 1;
  localparam int unsigned SliceW = 64;
  localparam int unsigned CheckW = secded_check_w(SliceW);
  localparam int unsigned CodeSliceW = SliceW + CheckW;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned BufferDepth = 2;
  localparam int unsigned CmdQueueW = CmdQueueWords * 32;
  localparam int unsigned MaxSlices = ((CmdQueueW > CplW) ? CmdQueueW : CplW) / SliceW;
  localparam int unsigned SliceIdxW = $clog2(MaxSlices);

  typedef enum logic [1:0] {
    SCRUB_IDLE  = 2'd0,
    SCRUB_CHECK = 2'd1,
    SCRUB_WRITE = 2'd2
  } scrub_state_e;

  // Layout runs store fewer command words. The words above them are dropped
  // on push and read back as zero.
  if (CmdQueueWords == 0 || CmdQueueWords > CmdWords ||
      CmdQueueW % SliceW != 0) begin : g_cmd_words_check
    $error("CmdQueueWords must be a nonzero even count of at most CmdWords");
  end

  if (CmdQueueWords < CmdWords) begin : g_cmd_words_unused
    logic unused_cmd_words;

    assign unused_cmd_words = ^regs_queue_cmd.word[CmdWords-1:CmdQueueWords];
  end

  // ==========================================================================
  // Nets
  // ==========================================================================

  logic        [Queues-1:0]                  queue_push_req;
  logic        [Queues-1:0]                  queue_pop_req;
  logic        [Queues-1:0]                  queue_push;
  logic        [Queues-1:0]                  queue_pop;
  logic        [Queues-1:0]                  queue_full;
  logic        [Queues-1:0]                  queue_head_valid;
  logic        [Queues-1:0]                  queue_head_uncorrectable;
  logic        [Queues-1:0]                  queue_inject_hit;
  logic        [Queues-1:0][QueueLevelW-1:0] queue_level;
  err_report_t [Queues-1:0]                  queue_report;
  cmd_image_t                                cmd_head;
  cpl_image_t                                cpl_head;

  err_report_t                               cpl_report_pending_q;
  err_report_t                               report_select;
  err_report_t                               report_q;
  logic                                      cmd_report_valid;
  logic                                      cpl_report_valid;
  logic                                      pending_valid;

  // Scrub port, per queue
  logic        [Queues-1:0]                  queue_scrub_select;
  logic        [Queues-1:0]                  queue_scrub_occupied;
  logic        [Queues-1:0]                  queue_scrub_fetched;
  logic        [Queues-1:0]                  queue_scrub_pushed;
  logic        [Queues-1:0]                  queue_scrub_read;
  logic        [Queues-1:0]                  queue_scrub_write;
  logic        [Queues-1:0]                  queue_known_bad;
  logic        [Queues-1:0]                  queue_any_single;
  logic        [Queues-1:0]                  queue_many_single;
  logic        [Queues-1:0]                  queue_any_double;
  logic        [Queues-1:0][ SliceIdxW-1:0] queue_single_slice;
  logic        [Queues-1:0][    SliceW-1:0] queue_single_data;
  logic                                      scrub_queue_q;
  logic        [  PtrW-1:0]                  scrub_addr_q;
  logic        [  PtrW-1:0]                  scrub_addr;
  logic                                      scrub_queue;
  logic                                      scrub_req;
  scrub_state_e                              scrub_state_q;
  logic                                      scrub_stale_q;
  logic                                      scrub_bad_known_q;
  logic                                      scrub_double_q;
  logic                                      scrub_single_q;
  logic                                      scrub_more_q;
  logic        [ SliceIdxW-1:0]              scrub_slice_q;
  logic        [    SliceW-1:0]              scrub_slice_data_q;
  logic        [    CheckW-1:0]              scrub_slice_check;
  logic        [ErrReportCountW-1:0]         scrub_corrected_q;
  logic                                      scrub_empty_done;
  logic                                      scrub_write;
  logic                                      scrub_done;
  logic                                      scrub_report_single;
  logic                                      scrub_report_double;
  logic                                      scrub_stale_now;

  // The queues are not tile tables
  logic                                      unused_inject_tile;

  assign unused_inject_tile = ^{regs_unit_inject.tile, scrub_queue_req.address[15:PtrW]};

  assign scrub_req   = scrub_queue_req.valid &&
                       (scrub_queue_req.table_id == TBL_CMD_QUEUE ||
                        scrub_queue_req.table_id == TBL_CPL_QUEUE);
  assign scrub_queue = scrub_queue_req.table_id == TBL_CPL_QUEUE;
  assign scrub_addr  = PtrW'(scrub_queue_req.address);

  assign queue_push_req[QueueCmd] = regs_queue_push;
  assign queue_push_req[QueueCpl] = engine_queue_cpl_push;
  assign queue_pop_req[QueueCmd] = engine_queue_cmd_pop;
  assign queue_pop_req[QueueCpl] = regs_queue_cpl_pop;

  // ==========================================================================
  // Queues
  // ==========================================================================

  // Every word is written to the RAM and prefetched, corrected, into a
  // two-entry head buffer. A push into an empty queue is also copied into
  // the buffer, so the head is valid in the cycle after the push.
  for (genvar q = 0; q < Queues; q++) begin : g_queue
    localparam int unsigned DataW = (q == QueueCmd) ? CmdQueueW : CplW;
    localparam int unsigned Slices = DataW / SliceW;
    localparam int unsigned CodeW = Slices * CodeSliceW;
    localparam table_e TableId = (q == QueueCmd) ? TBL_CMD_QUEUE : TBL_CPL_QUEUE;

    logic [      DataW-1:0]            push_data;
    logic [      CodeW-1:0]            push_code;
    logic [      CodeW-1:0]            ram_rd_code;
    logic [      DataW-1:0]            fetch_data;
    logic [     Slices-1:0]            fetch_single;
    logic [     Slices-1:0]            fetch_double;
    logic [      DataW-1:0]            head_data;
    logic [     SliceW-1:0]            flip_correction;
    logic                              flip_single;
    logic                              flip_double;
    logic [      DataW-1:0]            bypass_data;

    logic [       PtrW-1:0]            wr_ptr_q;
    logic [       PtrW-1:0]            fetch_ptr_q;
    logic [       PtrW-1:0]            fetch_addr_q;
    logic                              fetch_q;
    logic [QueueLevelW-1:0]            level_q;
    logic [QueueLevelW-1:0]            stored_q;
    logic [            1:0]            buffer_count_q;
    logic                              buffer_head_q;
    logic [BufferDepth-1:0][DataW-1:0] buffer_data_q;
    logic [BufferDepth-1:0]            buffer_single_q;
    logic [BufferDepth-1:0]            buffer_double_q;
    logic [BufferDepth-1:0][ PtrW-1:0] buffer_addr_q;

    logic                              push;
    logic                              pop;
    logic                              bypass;
    logic                              fetch;
    logic                              buffer_write;
    logic                              buffer_tail;
    logic [            1:0]            buffer_kept;
    logic [QueueDepth-1:0]             known_bad_q;
    logic [       PtrW-1:0]            scrub_offset;
    logic [       PtrW-1:0]            ram_wr_addr;
    logic [      CodeW-1:0]            ram_wr_data;
    logic [      CodeW-1:0]            ram_wr_mask;

    if (q == QueueCmd) begin : g_cmd_data
      assign push_data = DataW'(regs_queue_cmd);
    end else begin : g_cpl_data
      assign push_data = engine_queue_cpl;
    end

    // ------------------------------------------------------------------------
    // Push and pop
    // ------------------------------------------------------------------------

    assign queue_full[q]  = level_q == QueueLevelW'(QueueDepth);
    assign queue_push[q]  = queue_push_req[q] && !queue_full[q];
    assign queue_pop[q]   = queue_pop_req[q] && (buffer_count_q != '0);
    assign push           = queue_push[q];
    assign pop            = queue_pop[q];
    assign queue_level[q] = level_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level_q <= '0;
      end else if (push != pop) begin
        level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Encode and inject
    // ------------------------------------------------------------------------

    assign queue_inject_hit[q] = push && regs_unit_inject.armed &&
                                 (regs_unit_inject.table_id == TableId);

    for (genvar s = 0; s < Slices; s++) begin : g_encode
      logic [CheckW-1:0] check;
      logic [CheckW-1:0] flip;

      dacl_secded_enc #(
          .DataW(SliceW)
      ) u_enc (
          .data (push_data[s*SliceW+:SliceW]),
          .check(check)
      );

      // The flip goes into the first slice only, so one word carries one
      // correctable or uncorrectable codeword. With data set it goes to
      // bits 7:0 of that slice.
      logic [SliceW-1:0] data_flip;

      if (s == 0) begin : g_flip
        assign flip = (queue_inject_hit[q] && !regs_unit_inject.data) ?
                      regs_unit_inject.flip_mask : '0;
        assign data_flip = (queue_inject_hit[q] && regs_unit_inject.data) ?
                           SliceW'(regs_unit_inject.flip_mask) : '0;
      end else begin : g_no_flip
        assign flip = '0;
        assign data_flip = '0;
      end

      assign push_code[s*CodeSliceW+:CodeSliceW] = {
        check ^ flip, push_data[s*SliceW+:SliceW] ^ data_flip
      };
    end

    // ------------------------------------------------------------------------
    // RAM and prefetch
    // ------------------------------------------------------------------------

    // Fetch and bypass exclude each other, since a bypass needs no stored
    // words. A fetch never reads the word being written, because stored_q
    // is nonzero and the queue is not full.
    assign bypass = push && (stored_q == '0) && !fetch_q &&
                    ((buffer_count_q - 2'(pop)) < 2'(BufferDepth));
    assign fetch = (stored_q != '0) && ((buffer_count_q - 2'(pop) + 2'(fetch_q)) < 2'(BufferDepth));

    // A scrub write-back replaces one slice, in a cycle without a push
    assign ram_wr_addr = push ? wr_ptr_q : scrub_addr_q;
    assign ram_wr_data = push ? push_code : CodeW'({scrub_slice_check, scrub_slice_data_q}) <<
                         (32'(scrub_slice_q) * CodeSliceW);
    assign ram_wr_mask = push ? '1 : CodeW'({CodeSliceW{1'b1}}) << (32'(scrub_slice_q) * CodeSliceW);

    dacl_ram_1r1w #(
        .Width(CodeW),
        .Depth(QueueDepth)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push || queue_scrub_write[q]),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data),
        .wr_mask(ram_wr_mask),
        .rd_en  (fetch || queue_scrub_read[q]),
        .rd_addr(queue_scrub_read[q] ? scrub_addr : fetch_ptr_q),
        .rd_data(ram_rd_code)
    );

    // ------------------------------------------------------------------------
    // Scrub port
    // ------------------------------------------------------------------------

    // A stored word lies between the fetch pointer and the write pointer.
    // Other addresses hold no word and are answered without a read.
    assign scrub_offset = scrub_addr - fetch_ptr_q;
    assign queue_scrub_select[q] = scrub_queue == 1'(q);
    assign queue_scrub_occupied[q] = QueueLevelW'(scrub_offset) < stored_q;
    assign queue_scrub_fetched[q] = fetch && fetch_ptr_q == scrub_addr_q;
    assign queue_scrub_pushed[q] = push;
    assign queue_known_bad[q] = known_bad_q[scrub_addr_q];
    assign queue_scrub_write[q] = scrub_write && scrub_queue_q == 1'(q);
    assign queue_scrub_read[q] = scrub_state_q == SCRUB_IDLE && scrub_req && !queue_scrub_rsp.done &&
                                 queue_scrub_select[q] && queue_scrub_occupied[q] && !fetch;

    always_comb begin
      queue_any_single[q]   = 1'b0;
      queue_many_single[q]  = 1'b0;
      queue_any_double[q]   = |fetch_double;
      queue_single_slice[q] = '0;
      queue_single_data[q]  = '0;
      for (int i = Slices - 1; i >= 0; i--) begin
        if (fetch_single[i]) begin
          queue_many_single[q]  = queue_any_single[q];
          queue_any_single[q]   = 1'b1;
          queue_single_slice[q] = SliceIdxW'(i);
          queue_single_data[q]  = fetch_data[i*SliceW+:SliceW];
        end
      end
    end

    // Words the scrubber found uncorrectable are not reported again when
    // they leave the queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        known_bad_q <= '0;
      end else begin
        if (push) begin
          known_bad_q[wr_ptr_q] <= 1'b0;
        end
        if (scrub_report_double && scrub_queue_q == 1'(q)) begin
          known_bad_q[scrub_addr_q] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_ptr_q  <= '0;
        fetch_addr_q <= '0;
        fetch_q      <= 1'b0;
      end else begin
        fetch_q <= fetch;
        if (fetch || bypass) begin
          fetch_ptr_q <= fetch_ptr_q + 1'b1;
        end
        if (fetch) begin
          fetch_addr_q <= fetch_ptr_q;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q <= '0;
      end else if ((push && !bypass) != fetch) begin
        stored_q <= fetch ? stored_q - 1'b1 : stored_q + 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Fetch decode
    // ------------------------------------------------------------------------

    for (genvar s = 0; s < Slices; s++) begin : g_decode
      logic [CodeSliceW-1:0] fetch_slice;

      assign fetch_slice = ram_rd_code[s*CodeSliceW+:CodeSliceW];

      dacl_secded_dec #(
          .DataW(SliceW)
      ) u_dec (
          .data          (fetch_slice[SliceW-1:0]),
          .check         (fetch_slice[CodeSliceW-1:SliceW]),
          .data_corrected(fetch_data[s*SliceW+:SliceW]),
          .single_error  (fetch_single[s]),
          .double_error  (fetch_double[s])
      );
    end

    // A copied word with an injected flip takes the decode of the flip alone.
    // The code is linear, so this equals the decode of the flipped codeword
    // and keeps the long encode path out of the buffer load.
    dacl_secded_dec #(
        .DataW(SliceW)
    ) u_flip_dec (
        .data          (regs_unit_inject.data ? SliceW'(regs_unit_inject.flip_mask) : '0),
        .check         (regs_unit_inject.data ? '0 : regs_unit_inject.flip_mask),
        .data_corrected(flip_correction),
        .single_error  (flip_single),
        .double_error  (flip_double)
    );

    assign bypass_data  = push_data ^ DataW'(queue_inject_hit[q] ? flip_correction : '0);

    // ------------------------------------------------------------------------
    // Head buffer
    // ------------------------------------------------------------------------

    assign buffer_write = fetch_q || bypass;
    assign buffer_tail  = buffer_head_q ^ buffer_count_q[0];
    assign buffer_kept  = buffer_count_q - 2'(pop);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_count_q <= '0;
        buffer_head_q  <= 1'b0;
      end else begin
        buffer_count_q <= buffer_kept + 2'(buffer_write);
        if (pop) begin
          buffer_head_q <= !buffer_head_q;
        end
      end
    end

    // Data flops carry no reset, buffer_count_q marks the valid entries
    always_ff @(posedge clk) begin
      if (buffer_write) begin
        buffer_data_q[buffer_tail] <= fetch_q ? fetch_data : bypass_data;
        buffer_single_q[buffer_tail] <= fetch_q ? |fetch_single : queue_inject_hit[q] && flip_single;
        buffer_double_q[buffer_tail] <= fetch_q ? |fetch_double : queue_inject_hit[q] && flip_double;
        buffer_addr_q[buffer_tail] <= fetch_q ? fetch_addr_q : wr_ptr_q;
      end
    end

    assign head_data                   = buffer_data_q[buffer_head_q];
    assign queue_head_valid[q]         = buffer_count_q != '0;
    assign queue_head_uncorrectable[q] = queue_head_valid[q] && buffer_double_q[buffer_head_q];

    // Each word is reported once, when it leaves the queue
    always_comb begin
      queue_report[q] = '0;
      queue_report[q].table_id = TableId;
      queue_report[q].address = 16'(buffer_addr_q[buffer_head_q]);
      queue_report[q].uncorrectable = pop && buffer_double_q[buffer_head_q] &&
                                      !known_bad_q[buffer_addr_q[buffer_head_q]];
      queue_report[q].correctable   = pop && buffer_single_q[buffer_head_q] &&
                                      !buffer_double_q[buffer_head_q];
      queue_report[q].corrected_count     = ErrReportCountW'(queue_report[q].correctable);
      queue_report[q].uncorrectable_count = ErrReportCountW'(queue_report[q].uncorrectable);
    end

    if (q == QueueCmd) begin : g_cmd_head
      assign cmd_head = cmd_image_t'(CmdW'(head_data));
    end else begin : g_cpl_head
      assign cpl_head = cpl_image_t'(head_data);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign queue_regs_cmd_full = queue_full[QueueCmd];
  assign queue_regs_cmd_level = queue_level[QueueCmd];
  assign queue_engine_cmd_valid = queue_head_valid[QueueCmd];
  assign queue_engine_cmd = cmd_head;
  assign queue_engine_cmd_uncorrectable = queue_head_uncorrectable[QueueCmd];

  assign queue_engine_cpl_full = queue_full[QueueCpl];
  assign queue_regs_cpl_valid = queue_head_valid[QueueCpl];
  assign queue_regs_cpl = cpl_head;
  assign queue_regs_cpl_level = queue_level[QueueCpl];

  assign queue_regs_inject_done = |queue_inject_hit;

  // ==========================================================================
  // Scrub sequence
  // ==========================================================================

  // One correctable slice is rewritten per read. A word with more of them is
  // read again before the request is answered. A word fetched into the head
  // buffer after the scrub read is left to the fetch path, which reports it.
  assign scrub_empty_done = scrub_state_q == SCRUB_IDLE && scrub_req && !queue_scrub_rsp.done &&
                            !queue_scrub_occupied[scrub_queue];
  assign scrub_stale_now = scrub_stale_q || queue_scrub_fetched[scrub_queue_q];
  assign scrub_write = scrub_state_q == SCRUB_WRITE && scrub_single_q && !scrub_double_q &&
                       !scrub_stale_now && !queue_scrub_pushed[scrub_queue_q];
  assign scrub_done = scrub_empty_done ||
                      (scrub_state_q == SCRUB_WRITE &&
                       (scrub_stale_now || scrub_double_q || !scrub_single_q ||
                        (scrub_write && !scrub_more_q)));
  assign scrub_report_single = scrub_write;
  assign scrub_report_double = scrub_state_q == SCRUB_WRITE && scrub_double_q && !scrub_stale_now &&
                               !scrub_bad_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state_q <= SCRUB_IDLE;
      scrub_queue_q <= 1'b0;
      scrub_addr_q  <= '0;
      scrub_stale_q <= 1'b0;
    end else begin
      case (scrub_state_q)
        SCRUB_IDLE: begin
          if (|queue_scrub_read) begin
            scrub_state_q <= SCRUB_CHECK;
            scrub_queue_q <= scrub_queue;
            scrub_addr_q  <= scrub_addr;
            scrub_stale_q <= 1'b0;
          end
        end
        SCRUB_CHECK: begin
          scrub_state_q <= SCRUB_WRITE;
          scrub_stale_q <= queue_scrub_fetched[scrub_queue_q];
        end
        default: begin
          scrub_stale_q <= scrub_stale_now;
          if (scrub_done || scrub_write) begin
            scrub_state_q <= SCRUB_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_single_q     <= 1'b0;
      scrub_more_q       <= 1'b0;
      scrub_double_q     <= 1'b0;
      scrub_bad_known_q  <= 1'b0;
      scrub_slice_q      <= '0;
      scrub_slice_data_q <= '0;
    end else if (scrub_state_q == SCRUB_CHECK) begin
      scrub_single_q     <= queue_any_single[scrub_queue_q];
      scrub_more_q       <= queue_many_single[scrub_queue_q];
      scrub_double_q     <= queue_any_double[scrub_queue_q];
      scrub_bad_known_q  <= queue_known_bad[scrub_queue_q];
      scrub_slice_q      <= queue_single_slice[scrub_queue_q];
      scrub_slice_data_q <= queue_single_data[scrub_queue_q];
    end
  end

  dacl_secded_enc #(
      .DataW(SliceW)
  ) u_scrub_enc (
      .data (scrub_slice_data_q),
      .check(scrub_slice_check)
  );

  // Corrections of one request add up over its reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_corrected_q <= '0;
    end else if (queue_scrub_rsp.done) begin
      scrub_corrected_q <= '0;
    end else if (scrub_report_single) begin
      scrub_corrected_q <= scrub_corrected_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_scrub_rsp <= '0;
    end else begin
      queue_scrub_rsp.done          <= scrub_done;
      queue_scrub_rsp.corrected     <= scrub_corrected_q + ErrReportCountW'(scrub_report_single);
      queue_scrub_rsp.uncorrectable <= ErrReportCountW'(scrub_report_double);
    end
  end

  // ==========================================================================
  // Error report merge
  // ==========================================================================

  // The command queue wins a same-cycle collision and the completion report
  // waits one cycle in cpl_report_pending_q
  assign cmd_report_valid = queue_report[QueueCmd].correctable ||
                            queue_report[QueueCmd].uncorrectable;
  assign cpl_report_valid = queue_report[QueueCpl].correctable ||
                            queue_report[QueueCpl].uncorrectable;
  assign pending_valid = cpl_report_pending_q.correctable || cpl_report_pending_q.uncorrectable;

  always_comb begin
    if (cmd_report_valid) begin
      report_select = queue_report[QueueCmd];
    end else if (pending_valid) begin
      report_select = cpl_report_pending_q;
    end else begin
      report_select = queue_report[QueueCpl];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_report_pending_q <= '0;
    end else if (cmd_report_valid) begin
      if (cpl_report_valid) begin
        cpl_report_pending_q <= queue_report[QueueCpl];
      end
    end else if (pending_valid) begin
      cpl_report_pending_q <= queue_report[QueueCpl];
    end
  end

  // A scrub finding is counted in the same report, logged only when no pop
  // report goes out in that cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= report_select;
      if (scrub_report_single || scrub_report_double) begin
        report_q.correctable <= report_select.correctable || scrub_report_single;
        report_q.uncorrectable <= report_select.uncorrectable || scrub_report_double;
        report_q.corrected_count <= report_select.corrected_count +
                                    ErrReportCountW'(scrub_report_single);
        report_q.uncorrectable_count <= report_select.uncorrectable_count +
                                        ErrReportCountW'(scrub_report_double);
        if (!(report_select.correctable || report_select.uncorrectable)) begin
          report_q.table_id <= scrub_queue_q ? TBL_CPL_QUEUE : TBL_CMD_QUEUE;
          report_q.address  <= 16'(scrub_addr_q);
        end
      end
    end
  end

  assign queue_regs_err = report_q;

endmodule

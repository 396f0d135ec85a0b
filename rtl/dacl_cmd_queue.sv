// ============================================================================
// dacl_cmd_queue.sv : command and completion queues with SECDED
// ============================================================================

module dacl_cmd_queue
  import dacl_pkg::*;
(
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
    output err_report_t queue_regs_err
);

  localparam int unsigned Queues = 2;
  localparam int unsigned QueueCmd = 0;
  localparam int unsigned QueueCpl = 1;
  localparam int unsigned SliceW = 64;
  localparam int unsigned CheckW = secded_check_w(SliceW);
  localparam int unsigned CodeSliceW = SliceW + CheckW;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned BufferDepth = 2;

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

  // The queues are not tile tables
  logic                                      unused_inject_tile;

  assign unused_inject_tile = ^{regs_unit_inject.tile, regs_unit_inject.data};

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
    localparam int unsigned DataW = (q == QueueCmd) ? CmdW : CplW;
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

    if (q == QueueCmd) begin : g_cmd_data
      assign push_data = regs_queue_cmd;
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
      // correctable or uncorrectable codeword
      if (s == 0) begin : g_flip
        assign flip = queue_inject_hit[q] ? regs_unit_inject.flip_mask : '0;
      end else begin : g_no_flip
        assign flip = '0;
      end

      assign push_code[s*CodeSliceW+:CodeSliceW] = {check ^ flip, push_data[s*SliceW+:SliceW]};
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

    dacl_ram_1r1w #(
        .Width(CodeW),
        .Depth(QueueDepth)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push),
        .wr_addr(wr_ptr_q),
        .wr_data(push_code),
        .wr_mask('1),
        .rd_en  (fetch),
        .rd_addr(fetch_ptr_q),
        .rd_data(ram_rd_code)
    );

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
        .data          ('0),
        .check         (regs_unit_inject.flip_mask),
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
      queue_report[q].uncorrectable = pop && buffer_double_q[buffer_head_q];
      queue_report[q].correctable   = pop && buffer_single_q[buffer_head_q] &&
                                      !buffer_double_q[buffer_head_q];
      queue_report[q].corrected_count     = ErrReportCountW'(queue_report[q].correctable);
      queue_report[q].uncorrectable_count = ErrReportCountW'(queue_report[q].uncorrectable);
    end

    if (q == QueueCmd) begin : g_cmd_head
      assign cmd_head = cmd_image_t'(head_data);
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= report_select;
    end
  end

  assign queue_regs_err = report_q;

endmodule

// ============================================================================
// dacl_cmd_queue_checker.sv : command and completion queue assertions
// ============================================================================

module dacl_cmd_queue_checker
  import dacl_pkg::*;
#(
    parameter int unsigned Queues        = 2,
    parameter int unsigned CmdQueueWords = CmdWords
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic       [Queues-1:0]                  queue_push_req,
    input logic       [Queues-1:0]                  queue_pop_req,
    input logic       [Queues-1:0]                  queue_push,
    input logic       [Queues-1:0]                  queue_pop,
    input logic       [Queues-1:0]                  queue_full,
    input logic       [Queues-1:0]                  queue_head_valid,
    input logic       [Queues-1:0]                  queue_head_uncorrectable,
    input logic       [Queues-1:0][QueueLevelW-1:0] queue_level,
    input cmd_image_t                               regs_queue_cmd,
    input cmd_image_t                               queue_engine_cmd,
    input cpl_image_t                               engine_queue_cpl,
    input cpl_image_t                               queue_regs_cpl,
    input logic                                     cmd_report_valid,
    input logic                                     cpl_report_valid,
    input logic                                     pending_valid
);

  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned CmdQueueW = CmdQueueWords * 32;

  logic check_en_q;

  // Checks start one cycle after reset, because Verilator rejects rst_n in
  // both an asynchronous reset and a disable clause
  // The initial value covers a clock edge seen at time zero, when random
  // initial state can hold this flop set before any reset
  initial begin
    check_en_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_en_q <= 1'b0;
    end else begin
      check_en_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Signatures
  // ==========================================================================

  function automatic logic [31:0] signature(input logic [CmdW-1:0] image);
    logic [31:0] hash;
    hash = '0;
    for (int i = 0; i < CmdWords; i++) begin
      hash = {hash[26:0], hash[31:27]} ^ image[32*i+:32];
    end
    return hash;
  endfunction

  logic [Queues-1:0][31:0] push_signature;
  logic [Queues-1:0][31:0] head_signature;

  // Only the stored command words come back out of the queue
  assign push_signature[0] = signature(CmdW'(CmdQueueW'(regs_queue_cmd)));
  assign push_signature[1] = signature(CmdW'(engine_queue_cpl));
  assign head_signature[0] = signature(CmdW'(queue_engine_cmd));
  assign head_signature[1] = signature(CmdW'(queue_regs_cpl));

  if (CmdQueueWords < CmdWords) begin : g_cmd_words_unused
    logic unused_cmd_words;

    assign unused_cmd_words = ^regs_queue_cmd.word[CmdWords-1:CmdQueueWords];
  end

  // ==========================================================================
  // Per-queue checks
  // ==========================================================================

  for (genvar q = 0; q < Queues; q++) begin : g_queue
    logic [31:0] shadow_q[QueueDepth];
    logic [PtrW-1:0] shadow_wr_q;
    logic [PtrW-1:0] shadow_rd_q;

    // Words are compared by signature in push order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_wr_q <= '0;
        shadow_rd_q <= '0;
      end else begin
        if (queue_push[q]) begin
          shadow_wr_q <= shadow_wr_q + 1'b1;
        end
        if (queue_pop[q]) begin
          shadow_rd_q <= shadow_rd_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (queue_push[q]) begin
        shadow_q[shadow_wr_q] <= push_signature[q];
      end
    end

    a_order :
    assert property (@(posedge clk) disable iff (!check_en_q)
      queue_pop[q] && !queue_head_uncorrectable[q] |-> head_signature[q] == shadow_q[shadow_rd_q])
    else $error("queue %0d head out of order or corrupted", q);

    a_no_push_when_full :
    assert property (@(posedge clk) disable iff (!check_en_q) queue_push_req[q] |-> !queue_full[q])
    else $error("queue %0d push while full", q);

    a_no_pop_when_empty :
    assert property (@(posedge clk) disable iff (!check_en_q)
      queue_pop_req[q] |-> queue_head_valid[q])
    else $error("queue %0d pop while empty", q);

    a_level_bound :
    assert property (@(posedge clk) disable iff (!check_en_q)
      queue_level[q] <= QueueLevelW'(QueueDepth));

    a_head_valid_level :
    assert property (@(posedge clk) disable iff (!check_en_q)
      queue_head_valid[q] == (queue_level[q] != '0));

    a_level_step :
    assert property (@(posedge clk) disable iff (!check_en_q) ##1 queue_level[q] == $past(
        queue_level[q]
    ) + QueueLevelW'($past(
        queue_push[q]
    )) - QueueLevelW'($past(
        queue_pop[q]
    )));
  end

  // ==========================================================================
  // Error reports
  // ==========================================================================

  a_report_kept :
  assert property (@(posedge clk) disable iff (!check_en_q)
    !(cmd_report_valid && cpl_report_valid && pending_valid))
  else $error("completion queue error report overwritten");

endmodule

bind dacl_cmd_queue dacl_cmd_queue_checker #(
    .Queues       (Queues),
    .CmdQueueWords(CmdQueueWords)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .queue_push_req          (queue_push_req),
    .queue_pop_req           (queue_pop_req),
    .queue_push              (queue_push),
    .queue_pop               (queue_pop),
    .queue_full              (queue_full),
    .queue_head_valid        (queue_head_valid),
    .queue_head_uncorrectable(queue_head_uncorrectable),
    .queue_level             (queue_level),
    .regs_queue_cmd          (regs_queue_cmd),
    .queue_engine_cmd        (queue_engine_cmd),
    .engine_queue_cpl        (engine_queue_cpl),
    .queue_regs_cpl          (queue_regs_cpl),
    .cmd_report_valid        (cmd_report_valid),
    .cpl_report_valid        (cpl_report_valid),
    .pending_valid           (pending_valid)
);

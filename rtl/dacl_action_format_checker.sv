// ============================================================================
// dacl_action_format_checker.sv : result queue and stream assertions
// ============================================================================

module dacl_action_format_checker
  import dacl_pkg::*;
#(
    parameter int unsigned QueueSlots  = 4,
    parameter int unsigned QueueCountW = 3,
    parameter int unsigned ActionWordW = 39
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     pipe_en,
    input logic                     m_axis_res_tvalid,
    input logic                     m_axis_res_tready,
    input logic [      ResultW-1:0] m_axis_res_tdata,
    input logic                     action_epoch_retire,
    input logic                     action_engine_wr_take,
    input logic                     maint_valid_p19,
    input logic                     hdr_valid_p19,
    input logic                     action_top_init_done,
    input logic                     push,
    input logic                     pop,
    input logic [  QueueCountW-1:0] queue_count_q,
    input logic [2*ActionWordW-1:0] default_words,
    input logic                     engine_action_default_wr,
    input logic                     epoch_unit_resync,
    input logic                     scrub_default_take
);

  // Properties start one cycle after reset, where $past is defined. Gating
  // on this flop instead of disable iff keeps rst_n an asynchronous net. The
  // initial value covers a clock edge seen at time zero before any reset.
  logic past_valid_q;

  initial begin
    past_valid_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  assert_queue_bound :
  assert property (@(posedge clk) past_valid_q |-> 32'(queue_count_q) <= QueueSlots);

  assert_no_drop :
  assert property (@(posedge clk) past_valid_q && push |-> 32'(queue_count_q) < QueueSlots || pop);

  assert_stall_when_full :
  assert property (@(posedge clk) past_valid_q && 32'(queue_count_q) == QueueSlots |-> !pipe_en);

  // ==========================================================================
  // Result stream
  // ==========================================================================

  assert_tvalid_held :
  assert property (@(posedge clk)
    past_valid_q && m_axis_res_tvalid && !m_axis_res_tready |=>
      !past_valid_q || (m_axis_res_tvalid && $stable(
      m_axis_res_tdata
  )));

  assert_retire_handshake :
  assert property (@(posedge clk)
    past_valid_q |-> action_epoch_retire == (m_axis_res_tvalid && m_axis_res_tready));

  // ==========================================================================
  // Engine and initialization
  // ==========================================================================

  assert_take_slot :
  assert property (@(posedge clk)
    past_valid_q && action_engine_wr_take |-> pipe_en && maint_valid_p19 && !hdr_valid_p19);

  assert_init_done_held :
  assert property (@(posedge clk)
    past_valid_q && action_top_init_done |=> !past_valid_q || action_top_init_done);

  // ==========================================================================
  // Default action
  // ==========================================================================

  // Only a write, a resync or a scrub step changes a word
  assert_default_held :
  assert property (@(posedge clk)
    past_valid_q && !engine_action_default_wr && !epoch_unit_resync && !scrub_default_take |=>
      !past_valid_q || $stable(
      default_words
  ));

endmodule

bind dacl_action_format dacl_action_format_checker #(
    .QueueSlots (QueueSlots),
    .QueueCountW(QueueCountW),
    .ActionWordW(ActionWordW)
) u_action_format_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_en                 (pipe_en),
    .m_axis_res_tvalid       (m_axis_res_tvalid),
    .m_axis_res_tready       (m_axis_res_tready),
    .m_axis_res_tdata        (m_axis_res_tdata),
    .action_epoch_retire     (action_epoch_retire),
    .action_engine_wr_take   (action_engine_wr_take),
    .maint_valid_p19         (resolve_action_tag_p19.maint_valid),
    .hdr_valid_p19           (resolve_action_tag_p19.hdr_valid),
    .action_top_init_done    (action_top_init_done),
    .push                    (push),
    .pop                     (pop),
    .queue_count_q           (queue_count_q),
    .default_words           (default_q),
    .engine_action_default_wr(engine_action_default_wr),
    .epoch_unit_resync       (epoch_unit_resync),
    .scrub_default_take      (scrub_default_take)
);

// ============================================================================
// dacl_action_format_formal.sv : result order proof harness
// ============================================================================

module dacl_action_format_formal
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles    = 1,
    parameter int unsigned TcamEntries = 1
) (
    input logic        clk,
    input logic        rst_n,
    input winner_t     resolve_action_winner_p19,
    input pipe_tag_t   free_tag_p19,
    input logic        mark_pick,
    input logic        m_axis_res_tready,
    input action_wr_t  engine_action_wr,
    input logic        engine_action_default_wr,
    input action_t     engine_action_default,
    input logic        epoch_unit_resync,
    input logic        epoch_unit_shadow_bank,
    input err_inject_t regs_unit_inject
);

  localparam int unsigned HeldW = 4;
  localparam int unsigned MaxHeld = 6;
  localparam int unsigned ReadyW = 4;
  localparam int unsigned MaxReady = 5;
  localparam int unsigned MarkBit = EpochW - 1;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                      pipe_en;
  pipe_tag_t                 tag_p19;
  logic                      m_axis_res_tvalid;
  logic        [ResultW-1:0] m_axis_res_tdata;
  result_t                   result_out;
  logic                      action_epoch_retire;
  logic                      action_epoch_retire_bank;
  logic                      action_engine_wr_take;
  logic                      action_top_init_done;
  logic                      action_regs_lookup_error;
  logic                      action_regs_inject_done;
  err_report_t               action_regs_err;

  dacl_action_format #(
      .NumTiles   (NumTiles),
      .TcamEntries(TcamEntries)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_en                  (pipe_en),
      .resolve_action_winner_p19(resolve_action_winner_p19),
      .resolve_action_tag_p19   (tag_p19),
      .m_axis_res_tvalid        (m_axis_res_tvalid),
      .m_axis_res_tready        (m_axis_res_tready),
      .m_axis_res_tdata         (m_axis_res_tdata),
      .action_unit_pipe_en      (pipe_en),
      .action_epoch_retire      (action_epoch_retire),
      .action_epoch_retire_bank (action_epoch_retire_bank),
      .engine_action_wr         (engine_action_wr),
      .action_engine_wr_take    (action_engine_wr_take),
      .engine_action_default_wr (engine_action_default_wr),
      .engine_action_default    (engine_action_default),
      .epoch_unit_resync        (epoch_unit_resync),
      .epoch_unit_shadow_bank   (epoch_unit_shadow_bank),
      .action_top_init_done     (action_top_init_done),
      .action_regs_lookup_error (action_regs_lookup_error),
      .regs_unit_inject         (regs_unit_inject),
      .action_regs_inject_done  (action_regs_inject_done),
      .action_regs_err          (action_regs_err)
  );

  // ==========================================================================
  // Reset at the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Token marking
  // ==========================================================================

  // At most one header in the unit carries the mark bit in its epoch. The
  // solver picks which one, so every header is the token in some trace.
  logic enter;
  logic leave;
  logic mark;
  logic token_q;

  assign enter = pipe_en && free_tag_p19.hdr_valid;
  assign mark  = enter && mark_pick && !token_q;

  always_comb begin
    tag_p19                = free_tag_p19;
    tag_p19.epoch[MarkBit] = mark;
  end

  assign result_out = result_t'(m_axis_res_tdata);
  assign leave      = m_axis_res_tvalid && m_axis_res_tready;

  // ==========================================================================
  // Headers held and token position
  // ==========================================================================

  logic [ HeldW-1:0] held_q;
  logic [ HeldW-1:0] held_d;
  logic [ HeldW-1:0] ahead_q;
  logic [ HeldW-1:0] ahead_at_mark_q;
  logic [ReadyW-1:0] ready_cycles_q;
  logic              leave_token;
  logic [ HeldW-1:0] held_in_unit;

  assign leave_token = leave && result_out.epoch[MarkBit];
  assign held_d      = held_q + HeldW'(enter) - HeldW'(leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q          <= '0;
      token_q         <= 1'b0;
      ahead_q         <= '0;
      ahead_at_mark_q <= '0;
      ready_cycles_q  <= '0;
    end else begin
      held_q <= held_d;
      if (mark) begin
        token_q         <= 1'b1;
        ahead_q         <= held_q - HeldW'(leave);
        ahead_at_mark_q <= held_q - HeldW'(leave);
        ready_cycles_q  <= '0;
      end else if (token_q) begin
        if (leave_token) begin
          token_q <= 1'b0;
        end
        if (leave && !leave_token && ahead_q != '0) begin
          ahead_q <= ahead_q - HeldW'(1);
        end
        if (m_axis_res_tready && ready_cycles_q != '1) begin
          ready_cycles_q <= ready_cycles_q + ReadyW'(1);
        end
      end
    end
  end

  assign held_in_unit = HeldW'(dut.tag_p20.hdr_valid) + HeldW'(dut.tag_p21.hdr_valid) +
                        HeldW'(dut.queue_count_q);

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic check;
  assign check = started_q && rst_n;

  // A result leaves only if a header entered for it
  always_comb begin
    if (check) begin
      a_no_phantom : assert (!leave || held_q != '0);
    end
  end

  // The token leaves after every earlier header and before every later one
  always_comb begin
    if (check) begin
      a_token_in_turn :
      assert (!leave || (result_out.epoch[MarkBit] == (token_q && ahead_q == '0)));
    end
  end

  // Every header entered and not yet out is held in a stage or the queue
  always_comb begin
    if (check) begin
      a_none_lost : assert (held_in_unit == held_q);
    end
  end

  always_comb begin
    if (check) begin
      a_held_bound : assert (held_q <= HeldW'(MaxHeld));
    end
  end

  // The token leaves by its sixth cycle of asserted tready after entry
  always_comb begin
    if (check) begin
      a_token_progress : assert (!token_q || ready_cycles_q <= ReadyW'(MaxReady));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (check) begin
      c_token_leaves : cover (leave_token && ahead_at_mark_q == HeldW'(MaxHeld - 1));
      c_unit_full : cover (held_q == HeldW'(MaxHeld) && !pipe_en);
    end
  end

endmodule

// ============================================================================
// dacl_formal_sva.sv : concurrent twins of the formal properties
// ============================================================================

// ============================================================================
// Result order
// ============================================================================

// Bit 7 of the tag epoch marks the tracked header. The environment marks at
// most one header in the unit at a time.
module dacl_action_format_order_sva
  import dacl_pkg::*;
#(
    parameter int unsigned QueueCountW = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pipe_en,
    input pipe_tag_t                   tag_p19,
    input pipe_tag_t                   tag_p20,
    input pipe_tag_t                   tag_p21,
    input logic      [QueueCountW-1:0] queue_count_q,
    input logic                        m_axis_res_tvalid,
    input logic                        m_axis_res_tready,
    input logic      [    ResultW-1:0] m_axis_res_tdata
);

  localparam int unsigned HeldW = 4;
  localparam int unsigned MaxHeld = 6;
  localparam int unsigned ReadyW = 4;
  localparam int unsigned MaxReady = 5;
  localparam int unsigned MarkBit = EpochW - 1;

  logic                 check_en_q;
  logic                 enter;
  logic                 mark;
  logic                 leave;
  logic                 leave_token;
  result_t              result_out;
  logic                 token_q;
  logic    [ HeldW-1:0] held_q;
  logic    [ HeldW-1:0] ahead_q;
  logic    [ReadyW-1:0] ready_cycles_q;
  logic    [ HeldW-1:0] held_in_unit;

  assign enter = pipe_en && tag_p19.hdr_valid;
  assign mark = enter && tag_p19.epoch[MarkBit];
  assign result_out = result_t'(m_axis_res_tdata);
  assign leave = m_axis_res_tvalid && m_axis_res_tready;
  assign leave_token = leave && result_out.epoch[MarkBit];
  assign held_in_unit = HeldW'(tag_p20.hdr_valid) + HeldW'(tag_p21.hdr_valid) +
                        HeldW'(queue_count_q);

  // Checks start one cycle after reset. The initial value covers a clock
  // edge at time zero, before any reset, under random initial state.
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
  // Token tracking
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      token_q        <= 1'b0;
      ahead_q        <= '0;
      ready_cycles_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(enter) - HeldW'(leave);
      if (mark && !token_q) begin
        token_q        <= 1'b1;
        ahead_q        <= held_q - HeldW'(leave);
        ready_cycles_q <= '0;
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

  // ==========================================================================
  // Environment
  // ==========================================================================

  m_single_token :
  assume property (@(posedge clk) disable iff (!check_en_q) mark |-> !token_q);

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_no_phantom :
  assert property (@(posedge clk) disable iff (!check_en_q) leave |-> held_q != '0);

  a_token_in_turn :
  assert property (@(posedge clk) disable iff (!check_en_q)
    leave |-> result_out.epoch[MarkBit] == (token_q && ahead_q == '0));

  a_none_lost :
  assert property (@(posedge clk) disable iff (!check_en_q) held_in_unit == held_q);

  a_held_bound :
  assert property (@(posedge clk) disable iff (!check_en_q) held_q <= HeldW'(MaxHeld));

  a_token_progress :
  assert property (@(posedge clk) disable iff (!check_en_q)
    token_q && m_axis_res_tready && ready_cycles_q == ReadyW'(MaxReady) |-> leave_token);

endmodule

bind dacl_action_format dacl_action_format_order_sva #(
    .QueueCountW(QueueCountW)
) u_order_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .pipe_en          (pipe_en),
    .tag_p19          (resolve_action_tag_p19),
    .tag_p20          (tag_p20),
    .tag_p21          (tag_p21),
    .queue_count_q    (queue_count_q),
    .m_axis_res_tvalid(m_axis_res_tvalid),
    .m_axis_res_tready(m_axis_res_tready),
    .m_axis_res_tdata (m_axis_res_tdata)
);

// ============================================================================
// Drain before resync and commit progress
// ============================================================================

module dacl_epoch_ctrl_drain_sva
  import dacl_pkg::*;
#(
    parameter int unsigned Depth       = 64,
    parameter int unsigned ResyncLimit = 300
) (
    input logic clk,
    input logic rst_n,
    input logic epoch_ingress_flip,
    input logic ingress_epoch_accept,
    input logic ingress_epoch_accept_bank,
    input logic action_epoch_retire,
    input logic action_epoch_retire_bank,
    input logic epoch_engine_resync_start,
    input logic engine_epoch_resync_done,
    input logic epoch_unit_resync,
    input logic epoch_unit_shadow_bank,
    input logic epoch_engine_commit_done,
    input logic epoch_regs_busy
);

  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned AgeW = $clog2(ResyncLimit + 8);

  logic             check_en_q;
  logic [Depth-1:0] flight_bank_q;
  logic [FillW-1:0] flight_fill_q;
  logic [Depth-1:0] old_bank_held;
  logic             resync_owed_q;
  logic             resync_pending_q;
  logic [ AgeW-1:0] resync_age_q;
  logic [ AgeW-1:0] busy_age_q;
  logic             slow_commit_q;
  logic             outside_wait;
  logic [      2:0] own_cycles_q;

  assign outside_wait = old_bank_held != '0 && !epoch_ingress_flip || resync_pending_q;

  // Checks start one cycle after reset. The initial value covers a clock
  // edge at time zero, before any reset, under random initial state.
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
  // Headers in flight
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_bank_q <= '0;
      flight_fill_q <= '0;
    end else begin
      unique case ({
        ingress_epoch_accept, action_epoch_retire
      })
        2'b10: begin
          flight_bank_q[IndexW'(flight_fill_q)] <= ingress_epoch_accept_bank;
          flight_fill_q                         <= flight_fill_q + FillW'(1);
        end
        2'b01: begin
          flight_bank_q <= flight_bank_q >> 1;
          flight_fill_q <= flight_fill_q - FillW'(1);
        end
        2'b11: begin
          flight_bank_q                                   <= flight_bank_q >> 1;
          flight_bank_q[IndexW'(flight_fill_q-FillW'(1))] <= ingress_epoch_accept_bank;
        end
        default: begin
        end
      endcase
    end
  end

  for (genvar entry = 0; entry < Depth; entry++) begin : g_held
    assign old_bank_held[entry] = FillW'(entry) < flight_fill_q &&
                                  flight_bank_q[entry] == epoch_unit_shadow_bank;
  end

  // ==========================================================================
  // Commit tracking
  // ==========================================================================

  // A commit is slow when old-bank headers are still in flight after the
  // flip or the engine takes longer than ResyncLimit to answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_owed_q    <= 1'b0;
      resync_pending_q <= 1'b0;
      resync_age_q     <= '0;
      busy_age_q       <= '0;
      slow_commit_q    <= 1'b0;
      own_cycles_q     <= '0;
    end else begin
      if (epoch_ingress_flip) begin
        resync_owed_q <= 1'b1;
      end else if (engine_epoch_resync_done) begin
        resync_owed_q <= 1'b0;
      end
      if (epoch_engine_resync_start) begin
        resync_pending_q <= 1'b1;
        resync_age_q     <= AgeW'(1);
      end else if (engine_epoch_resync_done) begin
        resync_pending_q <= 1'b0;
      end else if (resync_pending_q && resync_age_q != '1) begin
        resync_age_q <= resync_age_q + AgeW'(1);
      end
      if (!epoch_regs_busy) begin
        busy_age_q    <= '0;
        slow_commit_q <= 1'b0;
        own_cycles_q  <= '0;
      end else begin
        if (!outside_wait && own_cycles_q != '1) begin
          own_cycles_q <= own_cycles_q + 3'd1;
        end
        if (busy_age_q != '1) begin
          busy_age_q <= busy_age_q + AgeW'(1);
        end
        if (old_bank_held != '0 && !epoch_ingress_flip ||
            resync_pending_q && resync_age_q >= AgeW'(ResyncLimit)) begin
          slow_commit_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  m_retire_in_order :
  assume property (@(posedge clk) disable iff (!check_en_q)
    action_epoch_retire |-> flight_fill_q != '0 && action_epoch_retire_bank == flight_bank_q[0]);

  m_flight_depth :
  assume property (@(posedge clk) disable iff (!check_en_q)
    ingress_epoch_accept && !action_epoch_retire |-> flight_fill_q != FillW'(Depth));

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_resync_after_drain :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_engine_resync_start |-> old_bank_held == '0);

  a_resync_pulses_agree :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_unit_resync == epoch_engine_resync_start);

  a_flip_after_resync :
  assert property (@(posedge clk) disable iff (!check_en_q) epoch_ingress_flip |-> !resync_owed_q);

  a_resync_owed_busy :
  assert property (@(posedge clk) disable iff (!check_en_q) resync_owed_q |-> epoch_regs_busy);

  a_own_cycles :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_regs_busy && !outside_wait |-> own_cycles_q <= 3'd3);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_engine_commit_done |-> busy_age_q == AgeW'(1));

  a_idle_in_time :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_regs_busy && !slow_commit_q |-> busy_age_q <= AgeW'(ResyncLimit + 3));

endmodule

bind dacl_epoch_ctrl dacl_epoch_ctrl_drain_sva u_drain_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .epoch_ingress_flip       (epoch_ingress_flip),
    .ingress_epoch_accept     (ingress_epoch_accept),
    .ingress_epoch_accept_bank(ingress_epoch_accept_bank),
    .action_epoch_retire      (action_epoch_retire),
    .action_epoch_retire_bank (action_epoch_retire_bank),
    .epoch_engine_resync_start(epoch_engine_resync_start),
    .engine_epoch_resync_done (engine_epoch_resync_done),
    .epoch_unit_resync        (epoch_unit_resync),
    .epoch_unit_shadow_bank   (epoch_unit_shadow_bank),
    .epoch_engine_commit_done (epoch_engine_commit_done),
    .epoch_regs_busy          (epoch_regs_busy)
);

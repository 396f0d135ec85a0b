// ============================================================================
// dacl_epoch_ctrl.sv : epoch commit, drain tracking and bank resync
// ============================================================================

module dacl_epoch_ctrl
  import dacl_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              engine_epoch_commit_req,
    output logic              epoch_engine_commit_done,
    output logic [EpochW-1:0] epoch_engine_commit_epoch,
    output logic [  SeqW-1:0] epoch_engine_commit_seq,
    output logic [EpochW-1:0] epoch_ingress_active,
    output logic              epoch_ingress_flip,
    input  logic              ingress_epoch_flip_done,
    input  logic [  SeqW-1:0] ingress_epoch_flip_seq,
    input  logic              ingress_epoch_accept,
    input  logic              ingress_epoch_accept_bank,
    input  logic              action_epoch_retire,
    input  logic              action_epoch_retire_bank,
    output logic              epoch_engine_resync_start,
    input  logic              engine_epoch_resync_done,
    input  logic              resolve_epoch_resync_busy,
    output logic              epoch_unit_resync,
    output logic              epoch_unit_resync_busy,
    output logic              epoch_unit_shadow_bank,
    output logic              epoch_regs_busy
);

  localparam int unsigned CountW = 7;

  typedef enum logic [1:0] {
    EPOCH_IDLE   = 2'd0,
    EPOCH_FLIP   = 2'd1,
    EPOCH_DRAIN  = 2'd2,
    EPOCH_RESYNC = 2'd3
  } epoch_state_e;

  epoch_state_e                          state_q;
  epoch_state_e                          state_d;
  logic         [EpochW-1:0]             active_q;
  logic                                  flip_q;
  logic                                  resync_q;
  logic                                  engine_resync_done_q;
  logic         [       1:0][CountW-1:0] bank_count_q;
  logic                                  old_bank;
  logic                                  old_bank_drained;

  // ==========================================================================
  // Headers in flight per bank
  // ==========================================================================

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_count
    logic count_up;
    logic count_down;

    assign count_up   = ingress_epoch_accept && (ingress_epoch_accept_bank == 1'(bank));
    assign count_down = action_epoch_retire && (action_epoch_retire_bank == 1'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_count_q[bank] <= '0;
      end else if (count_up != count_down) begin
        bank_count_q[bank] <= count_up ? bank_count_q[bank] + 1'b1 : bank_count_q[bank] - 1'b1;
      end
    end
  end

  // After the flip the previous active bank is the shadow bank
  assign old_bank         = ~active_q[0];
  assign old_bank_drained = bank_count_q[old_bank] == '0;

  // ==========================================================================
  // Commit sequence
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      EPOCH_IDLE: begin
        if (engine_epoch_commit_req) begin
          state_d = EPOCH_FLIP;
        end
      end
      EPOCH_FLIP: begin
        if (ingress_epoch_flip_done && !flip_q) begin
          state_d = EPOCH_DRAIN;
        end
      end
      EPOCH_DRAIN: begin
        if (old_bank_drained) begin
          state_d = EPOCH_RESYNC;
        end
      end
      EPOCH_RESYNC: begin
        if ((engine_epoch_resync_done || engine_resync_done_q) && !resync_q &&
            !resolve_epoch_resync_busy) begin
          state_d = EPOCH_IDLE;
        end
      end
      default: begin
        state_d = EPOCH_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= EPOCH_IDLE;
      flip_q   <= 1'b0;
      resync_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      flip_q   <= (state_q == EPOCH_IDLE) && (state_d == EPOCH_FLIP);
      resync_q <= (state_q == EPOCH_DRAIN) && (state_d == EPOCH_RESYNC);
    end
  end

  // The engine and the resolver end their resyncs independently
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_resync_done_q <= 1'b0;
    end else if (state_q != EPOCH_RESYNC) begin
      engine_resync_done_q <= 1'b0;
    end else if (engine_epoch_resync_done) begin
      engine_resync_done_q <= 1'b1;
    end
  end

  // The new epoch takes effect at the end of the flip cycle, so a header
  // accepted during the flip is still tagged with the old epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (flip_q) begin
      active_q <= active_q + 1'b1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign epoch_ingress_active      = active_q;
  assign epoch_ingress_flip        = flip_q;
  assign epoch_unit_shadow_bank    = ~active_q[0];
  assign epoch_unit_resync         = resync_q;
  assign epoch_unit_resync_busy    = state_q == EPOCH_RESYNC;
  assign epoch_engine_resync_start = resync_q;
  assign epoch_regs_busy           = state_q != EPOCH_IDLE;

  // Completion passes the ingress sequence number straight through in the
  // cycle after the flip, when the active epoch already holds the new value.
  assign epoch_engine_commit_done  = (state_q == EPOCH_FLIP) && !flip_q && ingress_epoch_flip_done;
  assign epoch_engine_commit_epoch = active_q;
  assign epoch_engine_commit_seq   = ingress_epoch_flip_seq;

endmodule

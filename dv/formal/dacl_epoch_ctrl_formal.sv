// ============================================================================
// dacl_epoch_ctrl_formal.sv : epoch drain and commit progress harness
// ============================================================================

module dacl_epoch_ctrl_formal
  import dacl_pkg::*;
#(
    parameter bit          Progress    = 1'b0,
    parameter int unsigned Depth       = 4,
    parameter int unsigned ResyncLimit = 300
) (
    input logic            clk,
    input logic            rst_n,
    input logic            engine_epoch_commit_req,
    input logic [SeqW-1:0] ingress_epoch_flip_seq,
    input logic            accept_pick,
    input logic            retire_pick,
    input logic            resync_done_pick
);

  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned AgeW = $clog2(ResyncLimit + 8);

  // Controller state encoding
  localparam logic [1:0] StateFlip = 2'd1;
  localparam logic [1:0] StateDrain = 2'd2;
  localparam logic [1:0] StateResync = 2'd3;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic              epoch_engine_commit_done;
  logic [EpochW-1:0] epoch_engine_commit_epoch;
  logic [  SeqW-1:0] epoch_engine_commit_seq;
  logic [EpochW-1:0] epoch_ingress_active;
  logic              epoch_ingress_flip;
  logic              ingress_epoch_flip_done;
  logic              ingress_epoch_accept;
  logic              ingress_epoch_accept_bank;
  logic              action_epoch_retire;
  logic              action_epoch_retire_bank;
  logic              epoch_engine_resync_start;
  logic              engine_epoch_resync_done;
  logic              epoch_unit_resync;
  logic              epoch_unit_shadow_bank;
  logic              epoch_regs_busy;

  dacl_epoch_ctrl dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_epoch_commit_req  (engine_epoch_commit_req),
      .epoch_engine_commit_done (epoch_engine_commit_done),
      .epoch_engine_commit_epoch(epoch_engine_commit_epoch),
      .epoch_engine_commit_seq  (epoch_engine_commit_seq),
      .epoch_ingress_active     (epoch_ingress_active),
      .epoch_ingress_flip       (epoch_ingress_flip),
      .ingress_epoch_flip_done  (ingress_epoch_flip_done),
      .ingress_epoch_flip_seq   (ingress_epoch_flip_seq),
      .ingress_epoch_accept     (ingress_epoch_accept),
      .ingress_epoch_accept_bank(ingress_epoch_accept_bank),
      .action_epoch_retire      (action_epoch_retire),
      .action_epoch_retire_bank (action_epoch_retire_bank),
      .epoch_engine_resync_start(epoch_engine_resync_start),
      .engine_epoch_resync_done (engine_epoch_resync_done),
      .resolve_epoch_resync_busy(1'b0),
      .epoch_unit_resync        (epoch_unit_resync),
      .epoch_unit_resync_busy   (),
      .epoch_unit_shadow_bank   (epoch_unit_shadow_bank),
      .epoch_regs_busy          (epoch_regs_busy)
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
  // Headers in flight
  // ==========================================================================

  // Headers retire in acceptance order after any delay, so the pipeline is a
  // queue of bank bits. Each header takes the active bank on acceptance.
  logic [Depth-1:0] flight_bank_q;
  logic [FillW-1:0] flight_fill_q;
  logic [Depth-1:0] old_bank_held;

  assign ingress_epoch_accept = Progress ? 1'b0 : accept_pick && flight_fill_q != FillW'(Depth);
  assign ingress_epoch_accept_bank = epoch_ingress_active[0];
  assign action_epoch_retire = retire_pick && flight_fill_q != '0;
  assign action_epoch_retire_bank = flight_bank_q[0];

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
  // Ingress and engine responses
  // ==========================================================================

  logic            resync_pending_q;
  logic [AgeW-1:0] resync_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_epoch_flip_done <= 1'b0;
    end else begin
      ingress_epoch_flip_done <= epoch_ingress_flip;
    end
  end

  // The engine answers a resync no earlier than the next cycle. In the
  // progress proof it answers at the latest ResyncLimit cycles after start.
  assign engine_epoch_resync_done = resync_pending_q &&
      (resync_done_pick || (Progress && resync_age_q == AgeW'(ResyncLimit)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_pending_q <= 1'b0;
      resync_age_q     <= '0;
    end else if (epoch_engine_resync_start) begin
      resync_pending_q <= 1'b1;
      resync_age_q     <= AgeW'(1);
    end else if (engine_epoch_resync_done) begin
      resync_pending_q <= 1'b0;
      resync_age_q     <= '0;
    end else if (resync_pending_q) begin
      resync_age_q <= resync_age_q + AgeW'(1);
    end
  end

  // The engine holds a commit request until it completes
  logic commit_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_wait_q <= 1'b0;
    end else begin
      commit_wait_q <= engine_epoch_commit_req && !epoch_engine_commit_done;
    end
  end

  always_comb begin
    if (started_q && rst_n && commit_wait_q) begin
      assume (engine_epoch_commit_req);
    end
  end

  // ==========================================================================
  // Commit tracking
  // ==========================================================================

  logic            resync_owed_q;
  logic [AgeW-1:0] busy_age_q;
  logic            done_seen_q;
  logic            outside_wait;
  logic [     2:0] own_cycles_q;

  // Cycles spent waiting for old-bank headers or for the engine's resync are
  // outside the controller's own share of a commit
  assign outside_wait = old_bank_held != '0 && !epoch_ingress_flip || resync_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_owed_q <= 1'b0;
      busy_age_q    <= '0;
      done_seen_q   <= 1'b0;
      own_cycles_q  <= '0;
    end else begin
      if (epoch_ingress_flip) begin
        resync_owed_q <= 1'b1;
      end else if (engine_epoch_resync_done) begin
        resync_owed_q <= 1'b0;
      end
      if (!epoch_regs_busy) begin
        busy_age_q   <= '0;
        done_seen_q  <= 1'b0;
        own_cycles_q <= '0;
      end else begin
        if (!outside_wait && own_cycles_q != '1) begin
          own_cycles_q <= own_cycles_q + 3'd1;
        end
        if (busy_age_q != '1) begin
          busy_age_q <= busy_age_q + AgeW'(1);
        end
        if (epoch_engine_commit_done) begin
          done_seen_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic check;
  assign check = started_q && rst_n;

  // No header of the bank about to be overwritten is still in flight
  always_comb begin
    if (check) begin
      a_resync_after_drain : assert (!epoch_engine_resync_start || old_bank_held == '0);
    end
  end

  always_comb begin
    if (check) begin
      a_resync_pulses_agree : assert (epoch_unit_resync == epoch_engine_resync_start);
    end
  end

  // A flip waits for the resync of the previous commit
  always_comb begin
    if (check) begin
      a_flip_after_resync : assert (!epoch_ingress_flip || !resync_owed_q);
    end
  end

  // Busy from the flip until the resync ends
  always_comb begin
    if (check) begin
      a_resync_owed_busy : assert (!resync_owed_q || epoch_regs_busy);
    end
  end

  // At most four busy cycles of a commit are the controller's own
  always_comb begin
    if (check) begin
      a_own_cycles : assert (!epoch_regs_busy || outside_wait || own_cycles_q <= 3'd3);
    end
  end

  // Commit done in the second busy cycle, idle after at most
  // ResyncLimit + 4 busy cycles
  if (Progress) begin : g_progress
    always_comb begin
      if (check) begin
        a_done_in_time : assert (!epoch_engine_commit_done || busy_age_q == AgeW'(1));
        a_done_before_drain : assert (!epoch_regs_busy || busy_age_q <= AgeW'(1) || done_seen_q);
        a_idle_in_time : assert (!epoch_regs_busy || busy_age_q <= AgeW'(ResyncLimit + 3));
      end
    end

    // Step lemmas for the age counters
    always_comb begin
      if (check) begin
        a_flip_age : assert (dut.state_q != StateFlip || busy_age_q <= AgeW'(1));
        a_drain_age : assert (dut.state_q != StateDrain || busy_age_q == AgeW'(2));
        a_pending_state :
        assert (resync_pending_q == (dut.state_q == StateResync && !dut.resync_q));
        a_resync_age : assert (dut.state_q != StateResync || busy_age_q == resync_age_q + AgeW'(3));
        a_resync_limit : assert (resync_age_q <= AgeW'(ResyncLimit));
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (check) begin
      c_resync_after_traffic : cover (epoch_engine_resync_start && flight_fill_q == FillW'(Depth));
      c_second_commit : cover (epoch_ingress_flip && epoch_ingress_active == EpochW'(1));
      c_long_resync : cover (engine_epoch_resync_done && resync_age_q == AgeW'(ResyncLimit));
    end
  end

endmodule

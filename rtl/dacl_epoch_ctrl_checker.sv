// ============================================================================
// dacl_epoch_ctrl_checker.sv : epoch controller assertions
// ============================================================================

module dacl_epoch_ctrl_checker
  import dacl_pkg::*;
#(
    parameter int unsigned CountW = 7
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          engine_epoch_commit_req,
    input logic                          epoch_engine_commit_done,
    input logic [EpochW-1:0]             epoch_ingress_active,
    input logic                          epoch_ingress_flip,
    input logic                          ingress_epoch_flip_done,
    input logic                          ingress_epoch_accept,
    input logic                          ingress_epoch_accept_bank,
    input logic                          action_epoch_retire,
    input logic                          action_epoch_retire_bank,
    input logic                          epoch_engine_resync_start,
    input logic                          engine_epoch_resync_done,
    input logic                          epoch_unit_resync,
    input logic                          epoch_unit_resync_busy,
    input logic                          epoch_unit_shadow_bank,
    input logic                          epoch_regs_busy,
    input logic [       1:0][CountW-1:0] bank_count_q
);

  logic check_en_q;

  // Checks are gated by a flop released after reset, because Verilator
  // rejects rst_n used both asynchronously and in a disable clause.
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
  // In-flight counters
  // ==========================================================================

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic count_up;
    logic count_down;

    assign count_up   = ingress_epoch_accept && (ingress_epoch_accept_bank == 1'(bank));
    assign count_down = action_epoch_retire && (action_epoch_retire_bank == 1'(bank));

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!check_en_q)
      !(count_down && !count_up && (bank_count_q[bank] == '0)))
    else $error("epoch bank %0d retire with no header in flight", bank);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!check_en_q)
      !(count_up && !count_down && (bank_count_q[bank] == '1)))
    else $error("epoch bank %0d in-flight count overflow", bank);
  end

  // Headers are accepted into the active bank only
  a_accept_active_bank :
  assert property (@(posedge clk) disable iff (!check_en_q)
    ingress_epoch_accept |-> (ingress_epoch_accept_bank == epoch_ingress_active[0]));

  // ==========================================================================
  // Commit sequence
  // ==========================================================================

  a_flip_when_idle :
  assert property (@(posedge clk) disable iff (!check_en_q) epoch_ingress_flip |-> $past(
      !epoch_regs_busy && engine_epoch_commit_req
  ));

  a_flip_one_cycle :
  assert property (@(posedge clk) disable iff (!check_en_q) epoch_ingress_flip |=> !epoch_ingress_flip);

  a_epoch_steps_on_flip :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_ingress_flip |=> (epoch_ingress_active == $past(
      epoch_ingress_active
  ) + 1'b1));

  a_epoch_holds :
  assert property (@(posedge clk) disable iff (!check_en_q) !epoch_ingress_flip |=> $stable(
      epoch_ingress_active
  ));

  a_flip_done_follows_flip :
  assert property (@(posedge clk) disable iff (!check_en_q) ingress_epoch_flip_done |-> $past(
      epoch_ingress_flip
  ));

  a_commit_done_follows_flip :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_ingress_flip ##1 ingress_epoch_flip_done |-> epoch_engine_commit_done);

  a_commit_done_after_flip :
  assert property (@(posedge clk) disable iff (!check_en_q) epoch_engine_commit_done |-> $past(
      epoch_ingress_flip
  ) && ingress_epoch_flip_done);

  a_busy_through_commit :
  assert property (@(posedge clk) disable iff (!check_en_q) epoch_ingress_flip |-> epoch_regs_busy);

  // ==========================================================================
  // Drain and resync
  // ==========================================================================

  a_resync_pulses_agree :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_unit_resync == epoch_engine_resync_start);

  a_resync_after_drain :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_engine_resync_start |-> (bank_count_q[epoch_unit_shadow_bank] == '0));

  a_resync_when_busy :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_engine_resync_start |-> epoch_regs_busy);

  a_resync_busy_from_pulse :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_unit_resync |-> epoch_unit_resync_busy);

  a_resync_busy_in_commit :
  assert property (@(posedge clk) disable iff (!check_en_q)
    epoch_unit_resync_busy |-> epoch_regs_busy);

  a_resync_done_when_busy :
  assert property (@(posedge clk) disable iff (!check_en_q)
    engine_epoch_resync_done |-> epoch_regs_busy);

  a_commit_req_held :
  assert property (@(posedge clk) disable iff (!check_en_q)
    engine_epoch_commit_req && !epoch_engine_commit_done |=> engine_epoch_commit_req);

endmodule

bind dacl_epoch_ctrl dacl_epoch_ctrl_checker #(
    .CountW(CountW)
) u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .engine_epoch_commit_req  (engine_epoch_commit_req),
    .epoch_engine_commit_done (epoch_engine_commit_done),
    .epoch_ingress_active     (epoch_ingress_active),
    .epoch_ingress_flip       (epoch_ingress_flip),
    .ingress_epoch_flip_done  (ingress_epoch_flip_done),
    .ingress_epoch_accept     (ingress_epoch_accept),
    .ingress_epoch_accept_bank(ingress_epoch_accept_bank),
    .action_epoch_retire      (action_epoch_retire),
    .action_epoch_retire_bank (action_epoch_retire_bank),
    .epoch_engine_resync_start(epoch_engine_resync_start),
    .engine_epoch_resync_done (engine_epoch_resync_done),
    .epoch_unit_resync        (epoch_unit_resync),
    .epoch_unit_resync_busy   (epoch_unit_resync_busy),
    .epoch_unit_shadow_bank   (epoch_unit_shadow_bank),
    .epoch_regs_busy          (epoch_regs_busy),
    .bank_count_q             (bank_count_q)
);

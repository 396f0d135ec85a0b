// ============================================================================
// dacl_prio_resolve_checker.sv : record port and winner assertions
// ============================================================================

module dacl_prio_resolve_checker
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               record_wr_en,
    input logic [TileIdW-1:0] record_wr_tile,
    input logic               record_rd_en,
    input logic [TileIdW-1:0] record_rd_tile,
    input logic               record_rsp_valid,
    input logic               epoch_unit_resync,
    input logic               records_resync_busy,
    input logic               init_done,
    input logic               winner_hit,
    input logic               winner_error,
    input logic [RuleIdW-1:0] winner_rule_id,
    input logic               resolve_regs_inject_done,
    input logic               report_correctable,
    input logic               report_uncorrectable
);

  logic checks_on;

  // Properties are gated by a flop so that rst_n stays a pure asynchronous
  // reset. The first cycle after reset goes unchecked.
  // The initial value covers a clock edge seen at time zero, when random
  // initial state can hold this flop set before any reset
  initial begin
    checks_on = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // ==========================================================================
  // Engine side
  // ==========================================================================

  assume_write_tile :
  assume property (@(posedge clk) disable iff (!checks_on)
    record_wr_en |-> 32'(record_wr_tile) < NumTiles);

  assume_read_tile :
  assume property (@(posedge clk) disable iff (!checks_on)
    record_rd_en |-> 32'(record_rd_tile) < NumTiles);

  // A record write or read while the master copy is initialized or resynced
  // would be lost to the resync, so the engine must wait for both to end
  assert_no_write_in_resync :
  assert property (@(posedge clk) disable iff (!checks_on) epoch_unit_resync |-> !record_wr_en);

  assert_no_access_in_master_resync :
  assert property (@(posedge clk) disable iff (!checks_on)
    (records_resync_busy || !init_done) |-> !record_wr_en && !record_rd_en);

  // ==========================================================================
  // Resolver side
  // ==========================================================================

  assert_read_latency :
  assert property (@(posedge clk) disable iff (!checks_on) record_rsp_valid == $past(record_rd_en));

  assert_winner_rule :
  assert property (@(posedge clk) disable iff (!checks_on)
    winner_hit |->
      (32'(winner_rule_id) < NumTiles * Slots) ||
      (32'(winner_rule_id) >= TcamRuleBase));

  assert_error_is_miss :
  assert property (@(posedge clk) disable iff (!checks_on)
    winner_error |->
      !winner_hit &&
      (winner_rule_id == RuleIdW'(DefaultRuleId)));

  assert_inject_done_pulse :
  assert property (@(posedge clk) disable iff (!checks_on)
    resolve_regs_inject_done |=> !resolve_regs_inject_done);

  assert_report_one_kind :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(report_correctable && report_uncorrectable));

endmodule

bind dacl_prio_resolve dacl_prio_resolve_checker #(
    .NumTiles(NumTiles)
) u_prio_resolve_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .record_wr_en            (engine_resolve_record_wr.wr_en),
    .record_wr_tile          (engine_resolve_record_wr.tile),
    .record_rd_en            (engine_resolve_record_rd.rd_en),
    .record_rd_tile          (engine_resolve_record_rd.tile),
    .record_rsp_valid        (resolve_engine_record_rsp.valid),
    .epoch_unit_resync       (epoch_unit_resync),
    .records_resync_busy     (resolve_epoch_resync_busy),
    .init_done               (resolve_top_init_done),
    .winner_hit              (resolve_action_winner_p19.hit),
    .winner_error            (resolve_action_winner_p19.error),
    .winner_rule_id          (resolve_action_winner_p19.rule_id),
    .resolve_regs_inject_done(resolve_regs_inject_done),
    .report_correctable      (resolve_regs_err.correctable),
    .report_uncorrectable    (resolve_regs_err.uncorrectable)
);

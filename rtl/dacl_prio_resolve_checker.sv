// ============================================================================
// dacl_prio_resolve_checker.sv : record port, winner and report assertions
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
    input logic [  SlotW-1:0] record_rd_slot,
    input logic               record_rsp_valid,
    input logic               epoch_unit_resync,
    input logic               records_resync_busy,
    input logic               init_done,
    input logic               winner_hit,
    input logic               winner_error,
    input logic [RuleIdW-1:0] winner_rule_id,
    input logic               resolve_regs_inject_done,

    // Error sources and the two reports
    input logic                                  read_valid,
    input logic        [         1:0]            read_single_error,
    input logic        [         1:0]            read_double_error,
    input logic        [NumTiles-1:0][      2:0] slice_corrected,
    input logic        [NumTiles-1:0][      2:0] slice_uncorrectable,
    input logic        [NumTiles-1:0]            slice_corrected_lookup,
    input logic        [NumTiles-1:0]            slice_corrected_bank,
    input logic        [NumTiles-1:0][SlotW-1:0] slice_corrected_slot,
    input logic        [NumTiles-1:0]            slice_uncorrectable_bank,
    input logic        [NumTiles-1:0][SlotW-1:0] slice_uncorrectable_slot,
    input err_report_t                           report_corrected,
    input err_report_t                           report_uncorrectable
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

  // ==========================================================================
  // Error reports
  // ==========================================================================

  logic   [TileIdW-1:0] read_tile_q;
  logic   [  SlotW-1:0] read_slot_q;
  logic   [        6:0] corrected_total;
  logic   [        6:0] uncorrectable_total;
  logic                 corrected_found;
  logic                 uncorrectable_found;
  table_e               corrected_table;
  table_e               uncorrectable_table;
  logic   [       15:0] corrected_address;
  logic   [       15:0] uncorrectable_address;
  logic   [        6:0] corrected_total_q;
  logic   [        6:0] uncorrectable_total_q;
  table_e               corrected_table_q;
  table_e               uncorrectable_table_q;
  logic   [       15:0] corrected_address_q;
  logic   [       15:0] uncorrectable_address_q;

  always @(posedge clk) begin
    if (record_rd_en) begin
      read_tile_q <= record_rd_tile;
      read_slot_q <= record_rd_slot;
    end
  end

  // Errors of the cycle in the order of the logs: the engine read by bank,
  // then the slices by tile
  always_comb begin
    corrected_total       = '0;
    uncorrectable_total   = '0;
    corrected_found       = 1'b0;
    uncorrectable_found   = 1'b0;
    corrected_table       = TBL_SLOT_RECORD;
    uncorrectable_table   = TBL_SLOT_RECORD;
    corrected_address     = '0;
    uncorrectable_address = '0;
    for (int bank = 0; bank < 2; bank++) begin
      if (read_valid && read_double_error[bank]) begin
        uncorrectable_total += 7'd1;
        if (!uncorrectable_found) begin
          uncorrectable_found   = 1'b1;
          uncorrectable_address = {3'b000, 1'(bank), read_tile_q, read_slot_q};
        end
      end else if (read_valid && read_single_error[bank]) begin
        corrected_total += 7'd1;
        if (!corrected_found) begin
          corrected_found   = 1'b1;
          corrected_address = {3'b000, 1'(bank), read_tile_q, read_slot_q};
        end
      end
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      corrected_total += 7'(slice_corrected[tile]);
      uncorrectable_total += 7'(slice_uncorrectable[tile]);
      if (!corrected_found && (slice_corrected[tile] != '0)) begin
        corrected_found = 1'b1;
        corrected_table = slice_corrected_lookup[tile] ? TBL_SLOT_LOOKUP : TBL_SLOT_RECORD;
        corrected_address = {
          3'b000, slice_corrected_bank[tile], TileIdW'(tile), slice_corrected_slot[tile]
        };
      end
      if (!uncorrectable_found && (slice_uncorrectable[tile] != '0)) begin
        uncorrectable_found = 1'b1;
        uncorrectable_address = {
          3'b000, slice_uncorrectable_bank[tile], TileIdW'(tile), slice_uncorrectable_slot[tile]
        };
      end
    end
  end

  always @(posedge clk) begin
    corrected_total_q       <= corrected_total;
    uncorrectable_total_q   <= uncorrectable_total;
    corrected_table_q       <= corrected_table;
    uncorrectable_table_q   <= uncorrectable_table;
    corrected_address_q     <= corrected_address;
    uncorrectable_address_q <= uncorrectable_address;
  end

  // Errors that meet in one cycle are all counted
  assert_corrected_counted :
  assert property (@(posedge clk) disable iff (!checks_on)
    32'(report_corrected.corrected_count) == 32'(corrected_total_q));

  assert_uncorrectable_counted :
  assert property (@(posedge clk) disable iff (!checks_on)
    32'(report_uncorrectable.uncorrectable_count) == 32'(uncorrectable_total_q));

  // Each report carries its own kind only
  assert_corrected_report_kind :
  assert property (@(posedge clk) disable iff (!checks_on)
    (report_corrected.correctable == (report_corrected.corrected_count != '0)) &&
      !report_corrected.uncorrectable && (report_corrected.uncorrectable_count == '0));

  assert_uncorrectable_report_kind :
  assert property (@(posedge clk) disable iff (!checks_on)
    (report_uncorrectable.uncorrectable == (report_uncorrectable.uncorrectable_count != '0)) &&
      !report_uncorrectable.correctable && (report_uncorrectable.corrected_count == '0));

  // Each kind names its first error
  assert_corrected_logged :
  assert property (@(posedge clk) disable iff (!checks_on)
    report_corrected.correctable |->
      (report_corrected.table_id == corrected_table_q) &&
      (report_corrected.address == corrected_address_q));

  assert_uncorrectable_logged :
  assert property (@(posedge clk) disable iff (!checks_on)
    report_uncorrectable.uncorrectable |->
      (report_uncorrectable.table_id == uncorrectable_table_q) &&
      (report_uncorrectable.address == uncorrectable_address_q));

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
    .record_rd_slot          (engine_resolve_record_rd.slot),
    .record_rsp_valid        (resolve_engine_record_rsp.valid),
    .epoch_unit_resync       (epoch_unit_resync),
    .records_resync_busy     (resolve_epoch_resync_busy),
    .init_done               (resolve_top_init_done),
    .winner_hit              (resolve_action_winner_p19.hit),
    .winner_error            (resolve_action_winner_p19.error),
    .winner_rule_id          (resolve_action_winner_p19.rule_id),
    .resolve_regs_inject_done(resolve_regs_inject_done),
    .read_valid              (resolve_engine_record_rsp.valid),
    .read_single_error       (u_merge.read_single_error),
    .read_double_error       (u_merge.read_double_error),
    .slice_corrected         (slice_corrected),
    .slice_uncorrectable     (slice_uncorrectable),
    .slice_corrected_lookup  (slice_corrected_lookup),
    .slice_corrected_bank    (slice_corrected_bank),
    .slice_corrected_slot    (slice_corrected_slot),
    .slice_uncorrectable_bank(slice_uncorrectable_bank),
    .slice_uncorrectable_slot(slice_uncorrectable_slot),
    .report_corrected        (resolve_regs_err[0]),
    .report_uncorrectable    (resolve_regs_err[1])
);

// ============================================================================
// dacl_slot_records_checker.sv : slot record copy assertions
// ============================================================================

module dacl_slot_records_checker #(
    parameter int unsigned MasterWords = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic       hold,
    input logic       init_q,
    input logic       engine_wr_en,
    input logic       engine_rd_en,
    input logic       resync_read_q,
    input logic       repair_wr_en,
    input logic       fix_wr_en,
    input logic       rebuild_wr_en,
    input logic       poison_set,
    input logic       rebuild_poison,
    input logic       rebuild_req,
    input logic       rebuild_taken,
    input logic       rebuild_rsp_valid,
    input logic [1:0] rebuild_state_q,
    input logic       records_resync_busy
);

  logic checks_on;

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
  // Write-backs
  // ==========================================================================

  assert_no_repair_in_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
    hold |-> !repair_wr_en && !fix_wr_en && !rebuild_wr_en && !poison_set && !rebuild_poison);

  assert_engine_owns_lookup_port :
  assert property (@(posedge clk) disable iff (!checks_on) engine_wr_en |-> !repair_wr_en);

  assert_one_master_writer :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(fix_wr_en && rebuild_wr_en) && !((fix_wr_en || rebuild_wr_en) && engine_wr_en));

  // ==========================================================================
  // Master port and rebuild
  // ==========================================================================

  assert_no_engine_in_resync :
  assert property (@(posedge clk) disable iff (!checks_on)
    (records_resync_busy || init_q) |-> !engine_wr_en && !engine_rd_en);

  assert_resync_length :
  assert property (@(posedge clk) disable iff (!checks_on) $rose(
      resync_read_q
  ) |-> resync_read_q [* MasterWords] ##1 !resync_read_q);

  assert_taken_when_asked :
  assert property (@(posedge clk) disable iff (!checks_on) rebuild_taken |-> rebuild_req);

  // The response of a lent tree slot only comes back to a waiting rebuild
  assert_response_in_flight :
  assert property (@(posedge clk) disable iff (!checks_on)
    rebuild_rsp_valid |-> (rebuild_state_q == 2'd2));

endmodule

bind dacl_slot_records dacl_slot_records_checker #(
    .MasterWords(MasterWords)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .hold               (hold),
    .init_q             (init_q),
    .engine_wr_en       (engine_wr_en),
    .engine_rd_en       (engine_rd_en),
    .resync_read_q      (resync_read_q),
    .repair_wr_en       (repair_wr_en),
    .fix_wr_en          (fix_wr_en),
    .rebuild_wr_en      (rebuild_wr_en),
    .poison_set         (poison_set),
    .rebuild_poison     (rebuild_poison),
    .rebuild_req        (rebuild_req),
    .rebuild_taken      (rebuild_taken),
    .rebuild_rsp_valid  (rebuild_rsp_valid),
    .rebuild_state_q    (rebuild_state_q),
    .records_resync_busy(records_resync_busy)
);

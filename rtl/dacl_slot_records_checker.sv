// ============================================================================
// dacl_slot_records_checker.sv : slot record copy assertions
// ============================================================================

module dacl_slot_records_checker #(
    parameter int unsigned MasterWords = 64,
    parameter int unsigned SliceSlotW  = 8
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
    input logic       records_resync_busy,

    // Jobs, rebuild and reports
    input logic                  job_c_drop,
    input logic                  job_c_repair,
    input logic                  job_c_single,
    input logic                  job_c_double,
    input logic                  job_c_poisoned,
    input logic [SliceSlotW-1:0] job_c_slot,
    input logic                  job_c_bank,
    input logic                  rebuild_start,
    input logic [SliceSlotW-1:0] rebuild_slot,
    input logic                  rebuild_bank,
    input logic [           2:0] report_corrected,
    input logic [           2:0] report_uncorrectable,
    input logic                  report_corrected_lookup,
    input logic [SliceSlotW-1:0] report_corrected_slot,
    input logic                  report_corrected_bank,
    input logic [SliceSlotW-1:0] report_uncorrectable_slot,
    input logic                  report_uncorrectable_bank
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

  // ==========================================================================
  // Reports
  // ==========================================================================

  logic job_corrects;
  logic sweep_deferred;
  logic job_poisons;

  // A write-back that corrects the lookup record or the master code counts
  // one error each. A sweep that finds an uncorrectable master word while
  // another record is rebuilt leaves it to a later pass and counts it once.
  assign job_corrects = repair_wr_en && (job_c_repair || job_c_single);
  assign sweep_deferred = !job_c_drop && job_c_double && !job_c_repair && !job_c_poisoned &&
                          !rebuild_start;
  assign job_poisons = poison_set || sweep_deferred;

  assert_corrections_counted :
  assert property (@(posedge clk) disable iff (!checks_on) report_corrected == $past(
      3'(repair_wr_en && job_c_repair) + 3'(fix_wr_en) + 3'(rebuild_wr_en)
  ));

  assert_uncorrectable_counted :
  assert property (@(posedge clk) disable iff (!checks_on) report_uncorrectable == $past(
      (poison_set ? 3'd2 : 3'd0) + (rebuild_poison ? 3'd2 : 3'd0) + 3'(sweep_deferred)
  ));

  // Each kind names the job's record ahead of the rebuild's
  assert_corrected_names_job :
  assert property (@(posedge clk) disable iff (!checks_on)
    job_corrects |=>
      (report_corrected_slot == $past(
      job_c_slot
  )) && (report_corrected_bank == $past(
      job_c_bank
  )) && (report_corrected_lookup == $past(
      job_c_repair && !job_c_single
  )));

  assert_corrected_names_rebuild :
  assert property (@(posedge clk) disable iff (!checks_on)
    rebuild_wr_en && !job_corrects |=>
      (report_corrected_slot == $past(
      rebuild_slot
  )) && (report_corrected_bank == $past(
      rebuild_bank
  )) && !report_corrected_lookup);

  assert_uncorrectable_names_job :
  assert property (@(posedge clk) disable iff (!checks_on)
    job_poisons |=>
      (report_uncorrectable_slot == $past(
      job_c_slot
  )) && (report_uncorrectable_bank == $past(
      job_c_bank
  )));

  assert_uncorrectable_names_rebuild :
  assert property (@(posedge clk) disable iff (!checks_on)
    rebuild_poison && !job_poisons |=>
      (report_uncorrectable_slot == $past(
      rebuild_slot
  )) && (report_uncorrectable_bank == $past(
      rebuild_bank
  )));

endmodule

bind dacl_slot_records dacl_slot_records_checker #(
    .MasterWords(MasterWords),
    .SliceSlotW (SliceSlotW)
) u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .hold                     (hold),
    .init_q                   (init_q),
    .engine_wr_en             (engine_wr_en),
    .engine_rd_en             (engine_rd_en),
    .resync_read_q            (resync_read_q),
    .repair_wr_en             (repair_wr_en),
    .fix_wr_en                (fix_wr_en),
    .rebuild_wr_en            (rebuild_wr_en),
    .poison_set               (poison_set),
    .rebuild_poison           (rebuild_poison),
    .rebuild_req              (rebuild_req),
    .rebuild_taken            (rebuild_taken),
    .rebuild_rsp_valid        (rebuild_rsp_valid),
    .rebuild_state_q          (rebuild_state_q),
    .records_resync_busy      (records_resync_busy),
    .job_c_drop               (job_c_drop),
    .job_c_repair             (job_c_q.repair),
    .job_c_single             (job_c_single_q),
    .job_c_double             (job_c_double_q),
    .job_c_poisoned           (job_c_poisoned),
    .job_c_slot               (job_c_q.slot),
    .job_c_bank               (job_c_q.bank),
    .rebuild_start            (rebuild_start),
    .rebuild_slot             (rebuild_slot_q),
    .rebuild_bank             (rebuild_bank_q),
    .report_corrected         (report_corrected),
    .report_uncorrectable     (report_uncorrectable),
    .report_corrected_lookup  (report_corrected_lookup),
    .report_corrected_slot    (report_corrected_slot),
    .report_corrected_bank    (report_corrected_bank),
    .report_uncorrectable_slot(report_uncorrectable_slot),
    .report_uncorrectable_bank(report_uncorrectable_bank)
);

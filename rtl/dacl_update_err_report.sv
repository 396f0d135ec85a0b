// ============================================================================
// dacl_update_err_report.sv : lane metadata and profile error report
// ============================================================================

module dacl_update_err_report
  import dacl_pkg::*;
(
    input  logic        [GangTiles-1:0][TileChunks-1:0] lane_report_corrected,
    input  logic        [GangTiles-1:0][TileChunks-1:0] lane_report_uncorrectable,
    input  err_report_t                                 profile_report_err,
    output err_report_t                                 engine_regs_err
);

  // ==========================================================================
  // Lane metadata
  // ==========================================================================

  err_report_t lane_err;

  always_comb begin
    lane_err          = '0;
    lane_err.table_id = TBL_LANE_META;
    for (int position = 0; position < GangTiles; position++) begin
      for (int chunk = 0; chunk < TileChunks; chunk++) begin
        if (lane_report_corrected[position][chunk] ||
            lane_report_uncorrectable[position][chunk]) begin
          lane_err.address = 16'(position * TileChunks + chunk);
        end
      end
    end
    lane_err.correctable         = |lane_report_corrected;
    lane_err.uncorrectable       = |lane_report_uncorrectable;
    lane_err.corrected_count     = ErrReportCountW'($countones(lane_report_corrected));
    lane_err.uncorrectable_count = ErrReportCountW'($countones(lane_report_uncorrectable));
  end

  // ==========================================================================
  // Merge with profiles
  // ==========================================================================

  // The counts add, and the table and address name the lane error when both
  // find one in a cycle
  always_comb begin
    engine_regs_err = (lane_err.correctable || lane_err.uncorrectable) ?
        lane_err : profile_report_err;
    engine_regs_err.correctable         = lane_err.correctable ||
                                          profile_report_err.correctable;
    engine_regs_err.uncorrectable       = lane_err.uncorrectable ||
                                          profile_report_err.uncorrectable;
    engine_regs_err.corrected_count     = lane_err.corrected_count +
                                          profile_report_err.corrected_count;
    engine_regs_err.uncorrectable_count = lane_err.uncorrectable_count +
                                          profile_report_err.uncorrectable_count;
  end

endmodule

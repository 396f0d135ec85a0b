// ============================================================================
// dacl_regs_errors.sv : error logs, error counts and injection
// ============================================================================

module dacl_regs_errors
  import dacl_pkg::*;
#(
    parameter int unsigned TileSources = 12,
    parameter int unsigned ErrSources  = TileSources + 7,
    parameter int unsigned ScrubCountW = 10
) (
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic                 regs_errors_counts_clear,
    input logic                 regs_errors_scrub_clear,
    input logic                 regs_errors_inject_write,
    input logic [AxilDataW-1:0] regs_errors_write_data,

    // Reports from the units
    input  logic                                          action_regs_lookup_error,
    input  tile_err_report_t [           TileSources-1:0] tile_regs_err,
    input  err_report_t      [ErrSources-TileSources-1:0] unit_regs_err,
    output err_inject_t                                   regs_unit_inject,
    input  logic             [            ErrSources-1:0] unit_regs_inject_done,

    input logic                   scrub_regs_pass_done,
    input logic [ScrubCountW-1:0] scrub_regs_corrected,
    input logic [ScrubCountW-1:0] scrub_regs_uncorrectable,

    // Register values and interrupt causes
    output logic [AxilDataW-1:0] errors_regs_corr_log,
    output logic [AxilDataW-1:0] errors_regs_uncorr_log,
    output logic [AxilDataW-1:0] errors_regs_counts,
    output logic [AxilDataW-1:0] errors_regs_inject,
    output logic [AxilDataW-1:0] errors_regs_scrub_passes,
    output logic [AxilDataW-1:0] errors_regs_scrub_errors,
    output logic                 errors_regs_uncorrectable,
    output logic                 errors_regs_correctable
);

  localparam int unsigned ErrCountW = 16;
  localparam int unsigned ErrSumW = TileErrCountW + $clog2(ErrSources + 1);
  localparam int unsigned ScrubPassW = 32;

  // Error log word layout
  typedef struct packed {
    logic        valid;
    logic [10:0] reserved;
    table_e      table_id;
    logic [15:0] address;
  } err_log_t;

  function automatic logic [ErrCountW-1:0] saturating_add(input logic [ErrCountW-1:0] count,
                                                          input logic [ErrCountW-1:0] added);
    logic [ErrCountW:0] sum;
    sum = {1'b0, count} + {1'b0, added};
    return sum[ErrCountW] ? '1 : sum[ErrCountW-1:0];
  endfunction

  // ==========================================================================
  // Nets
  // ==========================================================================

  err_log_t                                              corr_log_q;
  err_log_t                                              uncorr_log_q;
  logic             [  ErrCountW-1:0]                    corr_count_q;
  logic             [  ErrCountW-1:0]                    uncorr_count_q;
  err_inject_t                                           inject_q;
  logic                                                  inject_both_copies_q;
  logic             [ ScrubPassW-1:0]                    scrub_passes_q;
  logic             [  ErrCountW-1:0]                    scrub_corr_q;
  logic             [  ErrCountW-1:0]                    scrub_uncorr_q;
  logic             [ScrubCountW-1:0]                    scrub_corr_added_q;
  logic             [ScrubCountW-1:0]                    scrub_uncorr_added_q;
  logic                                                  scrub_pass_q;
  logic             [ ErrSources-1:0]                    corr_hit;
  logic             [ ErrSources-1:0]                    uncorr_hit;
  err_log_t                                              corr_first;
  err_log_t                                              uncorr_first;
  logic             [ ErrSources-1:0]                    corr_hit_q;
  logic             [ ErrSources-1:0]                    uncorr_hit_q;
  logic             [ ErrSources-1:0][TileErrCountW-1:0] corr_counts_q;
  logic             [ ErrSources-1:0][TileErrCountW-1:0] uncorr_counts_q;
  tile_err_report_t [ ErrSources-1:0]                    source_err;
  logic                                                  lookup_error_q;
  err_log_t                                              corr_first_q;
  err_log_t                                              uncorr_first_q;
  logic             [    ErrSumW-1:0]                    corr_sum;
  logic             [    ErrSumW-1:0]                    uncorr_sum;
  logic             [    ErrSumW-1:0]                    corr_added_q;
  logic             [    ErrSumW-1:0]                    uncorr_added_q;

  // ==========================================================================
  // Error report capture
  // ==========================================================================

  // Tiles come first, then the other units in the order of their ports. A
  // unit names one error for both kinds, or gives one report per kind.
  always_comb begin
    for (int i = 0; i < ErrSources; i++) begin
      if (i < TileSources) begin
        source_err[i] = tile_regs_err[i];
      end else begin
        source_err[i] = '{
            corrected_count: TileErrCountW'(unit_regs_err[i-TileSources].corrected_count),
            uncorrectable_count: TileErrCountW'(unit_regs_err[i-TileSources].uncorrectable_count),
            correctable: unit_regs_err[i-TileSources].correctable,
            uncorrectable: unit_regs_err[i-TileSources].uncorrectable,
            corrected_table_id: unit_regs_err[i-TileSources].table_id,
            corrected_address: unit_regs_err[i-TileSources].address,
            uncorrectable_table_id: unit_regs_err[i-TileSources].table_id,
            uncorrectable_address: unit_regs_err[i-TileSources].address
        };
      end
    end
  end

  always_comb begin
    corr_first   = '0;
    uncorr_first = '0;
    for (int i = ErrSources - 1; i >= 0; i--) begin
      corr_hit[i]   = source_err[i].correctable;
      uncorr_hit[i] = source_err[i].uncorrectable;
      if (source_err[i].correctable) begin
        corr_first = '{
            valid: 1'b1,
            reserved: '0,
            table_id: source_err[i].corrected_table_id,
            address: source_err[i].corrected_address
        };
      end
      if (source_err[i].uncorrectable) begin
        uncorr_first = '{
            valid: 1'b1,
            reserved: '0,
            table_id: source_err[i].uncorrectable_table_id,
            address: source_err[i].uncorrectable_address
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_hit_q      <= '0;
      uncorr_hit_q    <= '0;
      corr_counts_q   <= '0;
      uncorr_counts_q <= '0;
      corr_first_q    <= '0;
      uncorr_first_q  <= '0;
      lookup_error_q  <= 1'b0;
    end else begin
      corr_hit_q   <= corr_hit;
      uncorr_hit_q <= uncorr_hit;
      for (int i = 0; i < ErrSources; i++) begin
        corr_counts_q[i]   <= source_err[i].corrected_count;
        uncorr_counts_q[i] <= source_err[i].uncorrectable_count;
      end
      corr_first_q   <= corr_first;
      uncorr_first_q <= uncorr_first;
      lookup_error_q <= action_regs_lookup_error;
    end
  end

  // Per-cycle sums of the reported counts, one register stage ahead of the
  // counters
  always_comb begin
    corr_sum   = '0;
    uncorr_sum = '0;
    for (int i = 0; i < ErrSources; i++) begin
      corr_sum   = corr_sum + ErrSumW'(corr_counts_q[i]);
      uncorr_sum = uncorr_sum + ErrSumW'(uncorr_counts_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_added_q   <= '0;
      uncorr_added_q <= '0;
    end else begin
      corr_added_q   <= corr_sum;
      uncorr_added_q <= uncorr_sum;
    end
  end

  // ==========================================================================
  // Error logs and counts
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_log_q <= '0;
    end else if (corr_first_q.valid) begin
      corr_log_q <= corr_first_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorr_log_q <= '0;
    end else if (uncorr_first_q.valid) begin
      uncorr_log_q <= uncorr_first_q;
    end
  end

  // A write clears both counts, and reports of the same cycle are counted
  // from zero so none is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_count_q   <= '0;
      uncorr_count_q <= '0;
    end else if (regs_errors_counts_clear || (corr_added_q != '0) || (uncorr_added_q != '0)) begin
      corr_count_q <= saturating_add(
          regs_errors_counts_clear ? '0 : corr_count_q, 16'(corr_added_q)
      );
      uncorr_count_q <= saturating_add(
          regs_errors_counts_clear ? '0 : uncorr_count_q, 16'(uncorr_added_q)
      );
    end
  end

  // ==========================================================================
  // Scrub counts
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pass_q         <= 1'b0;
      scrub_corr_added_q   <= '0;
      scrub_uncorr_added_q <= '0;
    end else begin
      scrub_pass_q         <= scrub_regs_pass_done;
      scrub_corr_added_q   <= scrub_regs_corrected;
      scrub_uncorr_added_q <= scrub_regs_uncorrectable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_passes_q <= '0;
    end else if (scrub_pass_q) begin
      scrub_passes_q <= scrub_passes_q + 1'b1;
    end
  end

  // Same clear rule as ERR_COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_corr_q   <= '0;
      scrub_uncorr_q <= '0;
    end else if (regs_errors_scrub_clear || (scrub_corr_added_q != '0) ||
                 (scrub_uncorr_added_q != '0)) begin
      scrub_corr_q <= saturating_add(
          regs_errors_scrub_clear ? '0 : scrub_corr_q, 16'(scrub_corr_added_q)
      );
      scrub_uncorr_q <= saturating_add(
          regs_errors_scrub_clear ? '0 : scrub_uncorr_q, 16'(scrub_uncorr_added_q)
      );
    end
  end

  // ==========================================================================
  // Error injection
  // ==========================================================================

  logic unused_write_data;
  assign unused_write_data = ^{regs_errors_write_data[31:24], regs_errors_write_data[15:12],
                               regs_errors_write_data[3]};

  // A new request written in the cycle of a done pulse is kept armed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_q             <= '0;
      inject_both_copies_q <= 1'b0;
    end else if (regs_errors_inject_write) begin
      inject_both_copies_q <= regs_errors_write_data[2];
      inject_q <= '{
          data: regs_errors_write_data[1],
          armed: regs_errors_write_data[0],
          table_id: table_e'(regs_errors_write_data[7:4]),
          tile: regs_errors_write_data[11:8],
          flip_mask: regs_errors_write_data[23:16]
      };
    end else if (|unit_regs_inject_done) begin
      inject_q.armed <= 1'b0;
    end
  end

  // ==========================================================================
  // Register values and interrupt causes
  // ==========================================================================

  // Both chunk-table copies are named to the tiles by a table code of their
  // own, so the other units never see the request
  always_comb begin
    regs_unit_inject = inject_q;
    if (inject_both_copies_q &&
        ((inject_q.table_id == TBL_CHUNK_L) || (inject_q.table_id == TBL_CHUNK_E))) begin
      regs_unit_inject.table_id = TBL_CHUNK_BOTH;
    end
  end

  assign errors_regs_corr_log = corr_log_q;
  assign errors_regs_uncorr_log = uncorr_log_q;
  assign errors_regs_counts = {uncorr_count_q, corr_count_q};
  assign errors_regs_inject = {
    8'd0,
    inject_q.flip_mask,
    4'd0,
    inject_q.tile,
    inject_q.table_id,
    1'b0,
    inject_both_copies_q,
    inject_q.data,
    inject_q.armed
  };
  assign errors_regs_scrub_passes = scrub_passes_q;
  assign errors_regs_scrub_errors = {scrub_uncorr_q, scrub_corr_q};
  assign errors_regs_uncorrectable = |uncorr_hit_q || lookup_error_q;
  assign errors_regs_correctable = |corr_hit_q;

endmodule

// ============================================================================
// dacl_tile_report.sv : error report and scrub counts of a tile
// ============================================================================

module dacl_tile_report
  import dacl_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [TileIdW-1:0] tile_index,
    input logic               stage_advance,
    input logic               tag_p8_hdr_valid,
    input logic               tag_p10_hdr_valid,

    // Lookup copy reads at p8
    input logic [TileChunks-1:0][ChunkW-1:0] chunk_value_p8,
    input logic [TileChunks-1:0]             chunk_single_error_p8,
    input logic [TileChunks-1:0]             chunk_double_error_p8,

    // Vector reads at p10
    input logic [TileChunks-1:0]             vec_single_error_p10,
    input logic [TileChunks-1:0]             vec_double_error_p10,
    input logic [TileChunks-1:0][VecIdW-1:0] vec_id_p10,
    input logic [TileChunks-1:0]             vec_engine_read_p10,
    input logic                              vec_scrub_report,

    // Engine reads of E
    input chunk_req_t [TileChunks-1:0]           engine_tile_chunk_req,
    input chunk_rsp_t [TileChunks-1:0]           tile_engine_chunk_rsp,
    input logic       [TileChunks-1:0][1:0][1:0] engine_single_error,

    // Repair and scrub reads of the chunk tables
    input logic [TileChunks-1:0][       2:0] repair_single_count,
    input logic [TileChunks-1:0][       2:0] repair_double_count,
    input logic [TileChunks-1:0]             repair_engine_copy,
    input logic [TileChunks-1:0][ChunkW-1:0] repair_address,
    input logic [TileChunks-1:0]             repair_scrub,

    // Counts of one scrub request, cleared when it is taken
    input  logic                       scrub_clear,
    output logic [ErrReportCountW-1:0] scrub_corrected,
    output logic [ErrReportCountW-1:0] scrub_uncorrectable,

    output err_report_t tile_regs_err
);

  localparam int unsigned ErrSources = 4 * TileChunks;
  localparam int unsigned SourceCountW = 3;
  localparam int unsigned ErrTotalW = 8;
  localparam int unsigned CountMax = (1 << ErrReportCountW) - 1;

  typedef logic [ErrReportCountW-1:0] err_count_t;

  function automatic err_count_t saturate_count(input logic [ErrTotalW-1:0] total);
    return (total > ErrTotalW'(CountMax)) ? err_count_t'(CountMax) : err_count_t'(total);
  endfunction

  // ==========================================================================
  // Error sources
  // ==========================================================================

  // Sources per chunk: lookup copy at p8, vector at p10, engine read of E,
  // repair reads. Every error of the cycle is counted, and the first
  // uncorrectable source, else the first correctable one, names the address.
  logic        [ErrSources-1:0][SourceCountW-1:0] source_single;
  logic        [ErrSources-1:0][SourceCountW-1:0] source_double;
  err_report_t [ErrSources-1:0]                   source_report;
  err_report_t                                    report_next;
  logic        [ ErrTotalW-1:0]                   single_total;
  logic        [ ErrTotalW-1:0]                   double_total;
  logic        [ ErrTotalW-1:0]                   scrub_single_total;
  logic        [ ErrTotalW-1:0]                   scrub_double_total;
  logic        [TileChunks-1:0][  TableAddrW-1:0] engine_rd_addr_q;
  logic                                           lookup_fresh_p8;
  logic                                           vector_fresh_p10;
  logic        [TileChunks-1:0]                   vector_read_p10;

  assign lookup_fresh_p8  = stage_advance && tag_p8_hdr_valid;
  assign vector_fresh_p10 = stage_advance && tag_p10_hdr_valid;

  // Header, scrub and engine reads of a vector word
  for (genvar c = 0; c < TileChunks; c++) begin : g_vector_read
    assign vector_read_p10[c] = vector_fresh_p10 || vec_scrub_report || vec_engine_read_p10[c];
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < TileChunks; c++) begin
      if (engine_tile_chunk_req[c].rd_en) begin
        engine_rd_addr_q[c] <= engine_tile_chunk_req[c].rd_addr;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < TileChunks; c++) begin
      logic [3:0] engine_single;
      logic [3:0] engine_double;
      engine_single = engine_single_error[c];
      engine_double = tile_engine_chunk_rsp[c].rd_uncorrectable;

      source_single[c] = SourceCountW'(lookup_fresh_p8 && chunk_single_error_p8[c]);
      source_double[c] = SourceCountW'(lookup_fresh_p8 && chunk_double_error_p8[c]);
      source_report[c] = '{
          corrected_count: '0,
          uncorrectable_count: '0,
          correctable: 1'b0,
          uncorrectable: 1'b0,
          table_id: TBL_CHUNK_L,
          address: {tile_index, ChunkIdxW'(c), chunk_value_p8[c]}
      };

      source_single[TileChunks+c] = SourceCountW'(vector_read_p10[c] && vec_single_error_p10[c]);
      source_double[TileChunks+c] = SourceCountW'(vector_read_p10[c] && vec_double_error_p10[c]);
      source_report[TileChunks+c] = '{
          corrected_count: '0,
          uncorrectable_count: '0,
          correctable: 1'b0,
          uncorrectable: 1'b0,
          table_id: TBL_VECTOR,
          address: {tile_index, ChunkIdxW'(c), 2'b00, vec_id_p10[c]}
      };

      source_single[2*TileChunks+c] = tile_engine_chunk_rsp[c].rd_valid ?
          SourceCountW'($countones(engine_single)) : '0;
      source_double[2*TileChunks+c] = tile_engine_chunk_rsp[c].rd_valid ?
          SourceCountW'($countones(engine_double)) : '0;
      source_report[2*TileChunks+c] = '{
          corrected_count: '0,
          uncorrectable_count: '0,
          correctable: 1'b0,
          uncorrectable: 1'b0,
          table_id: TBL_CHUNK_E,
          address: {tile_index, ChunkIdxW'(c), 1'b0, engine_rd_addr_q[c]}
      };

      source_single[3*TileChunks+c] = repair_single_count[c];
      source_double[3*TileChunks+c] = repair_double_count[c];
      source_report[3*TileChunks+c] = '{
          corrected_count: '0,
          uncorrectable_count: '0,
          correctable: 1'b0,
          uncorrectable: 1'b0,
          table_id: repair_engine_copy[c] ? TBL_CHUNK_E : TBL_CHUNK_L,
          address: {tile_index, ChunkIdxW'(c), repair_address[c]}
      };
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  always_comb begin
    report_next  = '0;
    single_total = '0;
    double_total = '0;
    for (int source = ErrSources - 1; source >= 0; source--) begin
      if (source_single[source] != '0) begin
        report_next = source_report[source];
      end
    end
    for (int source = ErrSources - 1; source >= 0; source--) begin
      if (source_double[source] != '0) begin
        report_next = source_report[source];
      end
    end
    for (int source = 0; source < ErrSources; source++) begin
      single_total += ErrTotalW'(source_single[source]);
      double_total += ErrTotalW'(source_double[source]);
    end
    report_next.corrected_count     = saturate_count(single_total);
    report_next.uncorrectable_count = saturate_count(double_total);
    report_next.correctable         = single_total != '0;
    report_next.uncorrectable       = double_total != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_regs_err <= '0;
    end else begin
      tile_regs_err <= report_next;
    end
  end

  // ==========================================================================
  // Scrub counts
  // ==========================================================================

  always_comb begin
    scrub_single_total = '0;
    scrub_double_total = '0;
    for (int c = 0; c < TileChunks; c++) begin
      if (repair_scrub[c]) begin
        scrub_single_total += ErrTotalW'(repair_single_count[c]);
        scrub_double_total += ErrTotalW'(repair_double_count[c]);
      end
      if (vec_scrub_report) begin
        scrub_single_total += ErrTotalW'(vec_single_error_p10[c]);
        scrub_double_total += ErrTotalW'(vec_double_error_p10[c]);
      end
    end
  end

  // Saturating, as the count of one report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_corrected     <= '0;
      scrub_uncorrectable <= '0;
    end else if (scrub_clear) begin
      scrub_corrected     <= '0;
      scrub_uncorrectable <= '0;
    end else begin
      scrub_corrected <= saturate_count(
          ErrTotalW'(scrub_corrected) + ErrTotalW'(saturate_count(scrub_single_total))
      );
      scrub_uncorrectable <= saturate_count(
          ErrTotalW'(scrub_uncorrectable) + ErrTotalW'(saturate_count(scrub_double_total))
      );
    end
  end

endmodule

// ============================================================================
// dacl_tile_report.sv : error report and scrub counts of a tile
// ============================================================================

module dacl_tile_report
  import dacl_pkg::*;
#(
    parameter int unsigned VectorChunks = TileChunks
) (
    input logic               clk,
    input logic               rst_n,
    input logic [TileIdW-1:0] tile_index,
    input logic               stage_advance,
    input logic               tag_p8_hdr_valid,
    input logic               tag_p10_hdr_valid,

    // Lookup copy reads at p8
    input logic [VectorChunks-1:0][ChunkW-1:0] chunk_value_p8,
    input logic [VectorChunks-1:0]             chunk_single_error_p8,
    input logic [VectorChunks-1:0]             chunk_double_error_p8,

    // Vector reads at p10
    input logic [VectorChunks-1:0]             vec_single_error_p10,
    input logic [VectorChunks-1:0]             vec_double_error_p10,
    input logic [VectorChunks-1:0][VecIdW-1:0] vec_id_p10,
    input logic [VectorChunks-1:0]             vec_engine_read_p10,
    input logic                                vec_scrub_report,

    // Engine reads of E
    input chunk_req_t [VectorChunks-1:0]           engine_tile_chunk_req,
    input chunk_rsp_t [VectorChunks-1:0]           tile_engine_chunk_rsp,
    input logic       [VectorChunks-1:0][1:0][1:0] engine_single_error,

    // Repair and scrub reads of the chunk tables
    input logic [VectorChunks-1:0][       2:0] repair_single_count,
    input logic [VectorChunks-1:0][       2:0] repair_double_count,
    input logic [VectorChunks-1:0]             repair_engine_copy,
    input logic [VectorChunks-1:0][ChunkW-1:0] repair_address,
    input logic [VectorChunks-1:0]             repair_scrub,

    // Counts of one scrub request, cleared when it is taken
    input  logic                     scrub_clear,
    output logic [TileErrCountW-1:0] scrub_corrected,
    output logic [TileErrCountW-1:0] scrub_uncorrectable,

    output tile_err_report_t tile_regs_err
);

  localparam int unsigned ErrSources = 4 * VectorChunks;
  localparam int unsigned SourceCountW = 3;
  localparam int unsigned CountMax = (1 << TileErrCountW) - 1;

  typedef logic [TileErrCountW-1:0] err_count_t;

  typedef struct packed {
    table_e      table_id;
    logic [15:0] address;
  } source_addr_t;

  // The totals cannot wrap: 13 chunks of at most 1 + 1 + 7 + 7 errors
  if (VectorChunks * (2 + 2 * ((1 << SourceCountW) - 1)) > CountMax) begin : g_count_width_check
    $error("TileErrCountW cannot hold the errors of one cycle");
  end

  function automatic err_count_t saturating_add(input err_count_t count, input err_count_t added);
    logic [TileErrCountW:0] sum;
    sum = {1'b0, count} + {1'b0, added};
    return sum[TileErrCountW] ? err_count_t'(CountMax) : sum[TileErrCountW-1:0];
  endfunction

  // ==========================================================================
  // Error sources
  // ==========================================================================

  // Sources per chunk: lookup copy at p8, vector at p10, engine read of E,
  // repair reads. Every error of the cycle is counted, and the lowest source
  // of each kind names the address logged for that kind.
  logic             [  ErrSources-1:0][SourceCountW-1:0] source_single;
  logic             [  ErrSources-1:0][SourceCountW-1:0] source_double;
  source_addr_t     [  ErrSources-1:0]                   source_addr;
  tile_err_report_t                                      report_next;
  source_addr_t                                          single_first;
  source_addr_t                                          double_first;
  err_count_t                                            single_total;
  err_count_t                                            double_total;
  logic             [VectorChunks-1:0][  TableAddrW-1:0] engine_rd_addr_q;
  logic                                                  lookup_fresh_p8;
  logic                                                  vector_fresh_p10;
  logic             [VectorChunks-1:0]                   vector_read_p10;

  assign lookup_fresh_p8  = stage_advance && tag_p8_hdr_valid;
  assign vector_fresh_p10 = stage_advance && tag_p10_hdr_valid;

  // Header, scrub and engine reads of a vector word
  for (genvar c = 0; c < VectorChunks; c++) begin : g_vector_read
    assign vector_read_p10[c] = vector_fresh_p10 || vec_scrub_report || vec_engine_read_p10[c];
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < VectorChunks; c++) begin
      if (engine_tile_chunk_req[c].rd_en) begin
        engine_rd_addr_q[c] <= engine_tile_chunk_req[c].rd_addr;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < VectorChunks; c++) begin
      logic [3:0] engine_single;
      logic [3:0] engine_double;
      engine_single = engine_single_error[c];
      engine_double = tile_engine_chunk_rsp[c].rd_uncorrectable;

      source_single[c] = SourceCountW'(lookup_fresh_p8 && chunk_single_error_p8[c]);
      source_double[c] = SourceCountW'(lookup_fresh_p8 && chunk_double_error_p8[c]);
      source_addr[c] = '{
          table_id: TBL_CHUNK_L,
          address: {tile_index, ChunkIdxW'(c), chunk_value_p8[c]}
      };

      source_single[VectorChunks+c] = SourceCountW'(vector_read_p10[c] && vec_single_error_p10[c]);
      source_double[VectorChunks+c] = SourceCountW'(vector_read_p10[c] && vec_double_error_p10[c]);
      source_addr[VectorChunks+c] = '{
          table_id: TBL_VECTOR,
          address: {tile_index, ChunkIdxW'(c), 2'b00, vec_id_p10[c]}
      };

      source_single[2*VectorChunks+c] = tile_engine_chunk_rsp[c].rd_valid ?
          SourceCountW'($countones(engine_single)) : '0;
      source_double[2*VectorChunks+c] = tile_engine_chunk_rsp[c].rd_valid ?
          SourceCountW'($countones(engine_double)) : '0;
      source_addr[2*VectorChunks+c] = '{
          table_id: TBL_CHUNK_E,
          address: {tile_index, ChunkIdxW'(c), 1'b0, engine_rd_addr_q[c]}
      };

      source_single[3*VectorChunks+c] = repair_single_count[c];
      source_double[3*VectorChunks+c] = repair_double_count[c];
      source_addr[3*VectorChunks+c] = '{
          table_id: repair_engine_copy[c] ? TBL_CHUNK_E : TBL_CHUNK_L,
          address: {tile_index, ChunkIdxW'(c), repair_address[c]}
      };
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  always_comb begin
    single_first = '0;
    double_first = '0;
    single_total = '0;
    double_total = '0;
    for (int source = ErrSources - 1; source >= 0; source--) begin
      if (source_single[source] != '0) begin
        single_first = source_addr[source];
      end
      if (source_double[source] != '0) begin
        double_first = source_addr[source];
      end
    end
    for (int source = 0; source < ErrSources; source++) begin
      single_total += err_count_t'(source_single[source]);
      double_total += err_count_t'(source_double[source]);
    end
    report_next = '{
        corrected_count: single_total,
        uncorrectable_count: double_total,
        correctable: single_total != '0,
        uncorrectable: double_total != '0,
        corrected_table_id: single_first.table_id,
        corrected_address: single_first.address,
        uncorrectable_table_id: double_first.table_id,
        uncorrectable_address: double_first.address
    };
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

  err_count_t scrub_single_total;
  err_count_t scrub_double_total;
  err_count_t scrub_single_q;
  err_count_t scrub_double_q;
  err_count_t scrub_corrected_q;
  err_count_t scrub_uncorrectable_q;

  always_comb begin
    scrub_single_total = '0;
    scrub_double_total = '0;
    for (int c = 0; c < VectorChunks; c++) begin
      if (repair_scrub[c]) begin
        scrub_single_total += err_count_t'(repair_single_count[c]);
        scrub_double_total += err_count_t'(repair_double_count[c]);
      end
      if (vec_scrub_report) begin
        scrub_single_total += err_count_t'(vec_single_error_p10[c]);
        scrub_double_total += err_count_t'(vec_double_error_p10[c]);
      end
    end
  end

  // The sums of a cycle are registered before they are added up, to keep the
  // 26-term adder off the accumulator. The clear also drops the sums of its
  // own cycle, as the accumulator did before the stage was added.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_single_q <= '0;
      scrub_double_q <= '0;
    end else begin
      scrub_single_q <= scrub_clear ? '0 : scrub_single_total;
      scrub_double_q <= scrub_clear ? '0 : scrub_double_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_corrected_q     <= '0;
      scrub_uncorrectable_q <= '0;
    end else if (scrub_clear) begin
      scrub_corrected_q     <= '0;
      scrub_uncorrectable_q <= '0;
    end else begin
      scrub_corrected_q     <= saturating_add(scrub_corrected_q, scrub_single_q);
      scrub_uncorrectable_q <= saturating_add(scrub_uncorrectable_q, scrub_double_q);
    end
  end

  // Counts up to the previous cycle, so the response keeps its cycle
  assign scrub_corrected     = saturating_add(scrub_corrected_q, scrub_single_q);
  assign scrub_uncorrectable = saturating_add(scrub_uncorrectable_q, scrub_double_q);

endmodule

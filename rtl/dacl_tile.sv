// ============================================================================
// dacl_tile.sv : bit-vector tile with chunk tables and vector memories
// ============================================================================

module dacl_tile
  import dacl_pkg::*;
#(
    parameter int unsigned VectorChunks = TileChunks
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pipe_en,
    input logic [TileIdW-1:0] tile_index,

    // Lookup path
    input  lookup_key_t             range_tile_key_p6,
    input  pipe_tag_t               range_tile_tag_p6,
    input  profile_e    [      1:0] engine_tile_profile,
    output logic        [Slots-1:0] tile_resolve_vector_p11,
    output logic                    tile_resolve_error_p11,
    output pipe_tag_t               tile_resolve_tag_p11,

    // Engine ports
    input  chunk_req_t [VectorChunks-1:0] engine_tile_chunk_req,
    output chunk_rsp_t [VectorChunks-1:0] tile_engine_chunk_rsp,
    input  vec_req_t   [VectorChunks-1:0] engine_tile_vec_req,
    input  logic                          engine_tile_vec_go,
    output logic                          tile_engine_vec_slot,
    output logic       [VectorChunks-1:0] tile_engine_vec_busy,
    output vec_rsp_t   [VectorChunks-1:0] tile_engine_vec_rsp,

    output logic tile_top_init_done,

    // Scrub
    input  scrub_req_t      scrub_tile_req,
    output tile_scrub_rsp_t tile_scrub_rsp,
    input  logic            epoch_unit_resync_busy,

    // Error injection and reporting
    input  err_inject_t      regs_unit_inject,
    output logic             tile_regs_inject_done,
    output tile_err_report_t tile_regs_err
);

  // ==========================================================================
  // Slot tags
  // ==========================================================================

  pipe_tag_t tag_p7;
  pipe_tag_t tag_p8;
  pipe_tag_t tag_p9;
  pipe_tag_t tag_p10;
  logic      stage_advance_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p7               <= '0;
      tag_p8               <= '0;
      tag_p9               <= '0;
      tag_p10              <= '0;
      tile_resolve_tag_p11 <= '0;
    end else if (pipe_en) begin
      tag_p7               <= range_tile_tag_p6;
      tag_p8               <= tag_p7;
      tag_p9               <= tag_p8;
      tag_p10              <= tag_p9;
      tile_resolve_tag_p11 <= tag_p10;
    end
  end

  // Stage registers hold new contents in the cycle after an enabled edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_advance_q <= 1'b0;
    end else begin
      stage_advance_q <= pipe_en;
    end
  end

  // ==========================================================================
  // Chunk select
  // ==========================================================================

  profile_e                                profile_p6;
  logic     [             1:0]             gang_position;
  logic     [VectorChunks-1:0][ChunkW-1:0] chunk_value_p6;
  logic     [VectorChunks-1:0][ChunkW-1:0] chunk_value_p7;
  logic     [VectorChunks-1:0][ChunkW-1:0] chunk_value_p8;

  assign profile_p6 = engine_tile_profile[range_tile_tag_p6.epoch[0]];

  // Position of the tile in its IPv6 gang
  always_comb begin
    unique case (tile_index)
      4'd0, 4'd3, 4'd6, 4'd9:  gang_position = 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10: gang_position = 2'd1;
      4'd2, 4'd5, 4'd8, 4'd11: gang_position = 2'd2;
      default:                 gang_position = 2'd0;
    endcase
  end

  always_comb begin
    for (int c = 0; c < VectorChunks; c++) begin
      if (profile_p6 != PROFILE_IPV6) begin
        chunk_value_p6[c] = range_tile_key_p6.v4_chunk[c];
      end else if (gang_position == 2'd2) begin
        chunk_value_p6[c] = range_tile_key_p6.v6_chunk[2*TileChunks+c];
      end else if (gang_position == 2'd1) begin
        chunk_value_p6[c] = range_tile_key_p6.v6_chunk[TileChunks+c];
      end else begin
        chunk_value_p6[c] = range_tile_key_p6.v6_chunk[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      chunk_value_p7 <= chunk_value_p6;
      chunk_value_p8 <= chunk_value_p7;
    end
  end

  // ==========================================================================
  // Error injection
  // ==========================================================================

  logic                    inject_used_q;
  logic                    inject_ready;
  logic [VectorChunks-1:0] chunk_write;
  logic [VectorChunks-1:0] chunk_inject_sel;
  logic                    inject_chunk_lookup;
  logic                    inject_chunk_engine;
  logic                    inject_vector;
  logic                    vec_inject_applied;
  logic                    inject_applied;

  assign inject_ready = regs_unit_inject.armed && !inject_used_q && tile_top_init_done &&
                        (regs_unit_inject.tile == tile_index);
  assign inject_chunk_lookup = inject_ready && ((regs_unit_inject.table_id == TBL_CHUNK_L) ||
                                                (regs_unit_inject.table_id == TBL_CHUNK_BOTH));
  assign inject_chunk_engine = inject_ready && ((regs_unit_inject.table_id == TBL_CHUNK_E) ||
                                                (regs_unit_inject.table_id == TBL_CHUNK_BOTH));
  assign inject_vector = inject_ready && (regs_unit_inject.table_id == TBL_VECTOR);

  // A lane sweep writes every word, most with an empty half mask, and such a
  // write stores nothing, so it must not use up the injection
  always_comb begin
    for (int c = 0; c < VectorChunks; c++) begin
      chunk_write[c] = engine_tile_chunk_req[c].wr_en && (engine_tile_chunk_req[c].wr_mask != '0);
    end
  end

  // Only the lowest-numbered chunk written in that cycle takes the flip
  assign chunk_inject_sel = chunk_write & ~(chunk_write - 1'b1);

  assign inject_applied = ((inject_chunk_lookup || inject_chunk_engine) && (chunk_write != '0)) ||
                          vec_inject_applied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_used_q         <= 1'b0;
      tile_regs_inject_done <= 1'b0;
    end else begin
      tile_regs_inject_done <= inject_applied;
      if (inject_applied) begin
        inject_used_q <= 1'b1;
      end else if (!regs_unit_inject.armed) begin
        inject_used_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Scrub control
  // ==========================================================================

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_CHUNKS,
    SCRUB_VECTORS,
    SCRUB_RESPOND
  } scrub_state_e;

  scrub_state_e                     scrub_state_q;
  logic                             scrub_engine_copy_q;
  logic         [   TableAddrW-1:0] scrub_addr_q;
  logic         [ VectorChunks-1:0] scrub_chunk_wait_q;
  logic                             scrub_accept;
  logic                             scrub_vector_start;
  logic                             vec_scrub_done;
  logic         [ VectorChunks-1:0] chunk_scrub_done;
  logic                             lookup_read_free;
  logic         [TileErrCountW-1:0] scrub_corrected;
  logic         [TileErrCountW-1:0] scrub_uncorrectable;

  assign scrub_accept = (scrub_state_q == SCRUB_IDLE) && scrub_tile_req.valid &&
                        !tile_scrub_rsp.done && tile_top_init_done;
  assign scrub_vector_start = scrub_accept && (scrub_tile_req.table_id == TBL_VECTOR);

  // L is free in a slot that carries no header into the chunk-table read
  assign lookup_read_free = pipe_en && !range_tile_tag_p6.hdr_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state_q      <= SCRUB_IDLE;
      scrub_chunk_wait_q <= '0;
    end else begin
      unique case (scrub_state_q)
        SCRUB_IDLE: begin
          if (scrub_accept) begin
            unique case (scrub_tile_req.table_id)
              TBL_CHUNK_L, TBL_CHUNK_E: begin
                scrub_state_q      <= SCRUB_CHUNKS;
                scrub_chunk_wait_q <= '1;
              end
              TBL_VECTOR: scrub_state_q <= SCRUB_VECTORS;
              default:    scrub_state_q <= SCRUB_RESPOND;
            endcase
          end
        end
        SCRUB_CHUNKS: begin
          scrub_chunk_wait_q <= scrub_chunk_wait_q & ~chunk_scrub_done;
          if ((scrub_chunk_wait_q & ~chunk_scrub_done) == '0) begin
            scrub_state_q <= SCRUB_RESPOND;
          end
        end
        SCRUB_VECTORS: begin
          if (vec_scrub_done) begin
            scrub_state_q <= SCRUB_RESPOND;
          end
        end
        SCRUB_RESPOND: scrub_state_q <= SCRUB_IDLE;
        default:       scrub_state_q <= SCRUB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_accept) begin
      scrub_engine_copy_q <= scrub_tile_req.table_id == TBL_CHUNK_E;
      scrub_addr_q        <= scrub_tile_req.address[TableAddrW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_scrub_rsp <= '0;
    end else begin
      tile_scrub_rsp.done <= scrub_state_q == SCRUB_RESPOND;
      tile_scrub_rsp.corrected <= (scrub_state_q == SCRUB_RESPOND) ? scrub_corrected : '0;
      tile_scrub_rsp.uncorrectable <= (scrub_state_q == SCRUB_RESPOND) ? scrub_uncorrectable : '0;
    end
  end

  // ==========================================================================
  // Chunk tables
  // ==========================================================================

  logic [VectorChunks-1:0][VecIdW-1:0]      chunk_id_p8;
  logic [VectorChunks-1:0]                  chunk_single_error_p8;
  logic [VectorChunks-1:0]                  chunk_double_error_p8;
  logic [VectorChunks-1:0][       1:0][1:0] engine_single_error;
  logic [VectorChunks-1:0]                  chunk_init_done;
  logic [VectorChunks-1:0][       2:0]      repair_single_count;
  logic [VectorChunks-1:0][       2:0]      repair_double_count;
  logic [VectorChunks-1:0]                  repair_engine_copy;
  logic [VectorChunks-1:0][ChunkW-1:0]      repair_address;
  logic [VectorChunks-1:0]                  repair_scrub;

  for (genvar c = 0; c < VectorChunks; c++) begin : g_chunk
    dacl_chunk_table u_chunk_table (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .pipe_en               (pipe_en),
        .lookup_read_p6        (range_tile_tag_p6.hdr_valid),
        .lookup_value_p6       (chunk_value_p6[c]),
        .lookup_bank_p6        (range_tile_tag_p6.epoch[0]),
        .lookup_id_p8          (chunk_id_p8[c]),
        .lookup_single_error_p8(chunk_single_error_p8[c]),
        .lookup_double_error_p8(chunk_double_error_p8[c]),
        .engine_chunk_req      (engine_tile_chunk_req[c]),
        .chunk_engine_rsp      (tile_engine_chunk_rsp[c]),
        .engine_single_error   (engine_single_error[c]),
        .lookup_read_free      (lookup_read_free),
        .epoch_unit_resync_busy(epoch_unit_resync_busy),
        .scrub_valid           ((scrub_state_q == SCRUB_CHUNKS) && scrub_chunk_wait_q[c]),
        .scrub_engine_copy     (scrub_engine_copy_q),
        .scrub_addr            (scrub_addr_q),
        .scrub_done            (chunk_scrub_done[c]),
        .report_single_count   (repair_single_count[c]),
        .report_double_count   (repair_double_count[c]),
        .report_engine_copy    (repair_engine_copy[c]),
        .report_address        (repair_address[c]),
        .report_scrub          (repair_scrub[c]),
        .inject_lookup_copy    (inject_chunk_lookup && chunk_inject_sel[c]),
        .inject_engine_copy    (inject_chunk_engine && chunk_inject_sel[c]),
        .inject_data           (regs_unit_inject.data),
        .inject_flip_mask      (regs_unit_inject.flip_mask[VecIdW-1:0]),
        .init_done             (chunk_init_done[c])
    );
  end

  // ==========================================================================
  // Vector memories
  // ==========================================================================

  logic                                vec_init_done;
  logic [VectorChunks-1:0]             vec_single_error_p10;
  logic [VectorChunks-1:0]             vec_double_error_p10;
  logic [VectorChunks-1:0][VecIdW-1:0] vec_id_p10;
  logic [VectorChunks-1:0]             vec_engine_read_p10;
  logic                                vec_scrub_report;

  dacl_tile_vectors #(
      .VectorChunks(VectorChunks)
  ) u_vectors (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (pipe_en),
      .stage_advance          (stage_advance_q),
      .tile_init_done         (tile_top_init_done),
      .tag_p8_hdr_valid       (tag_p8.hdr_valid),
      .tag_p8_maint_valid     (tag_p8.maint_valid),
      .tag_p10_hdr_valid      (tag_p10.hdr_valid),
      .chunk_id_p8            (chunk_id_p8),
      .chunk_error_p8         (|chunk_double_error_p8),
      .tile_resolve_vector_p11(tile_resolve_vector_p11),
      .tile_resolve_error_p11 (tile_resolve_error_p11),
      .engine_tile_vec_req    (engine_tile_vec_req),
      .engine_tile_vec_go     (engine_tile_vec_go),
      .tile_engine_vec_slot   (tile_engine_vec_slot),
      .tile_engine_vec_busy   (tile_engine_vec_busy),
      .tile_engine_vec_rsp    (tile_engine_vec_rsp),
      .scrub_start            (scrub_vector_start),
      .scrub_vec_id           (scrub_tile_req.address[VecIdW-1:0]),
      .scrub_done             (vec_scrub_done),
      .epoch_unit_resync_busy (epoch_unit_resync_busy),
      .inject_vector          (inject_vector),
      .inject_data            (regs_unit_inject.data),
      .inject_flip_mask       (regs_unit_inject.flip_mask),
      .inject_applied         (vec_inject_applied),
      .vec_single_error_p10   (vec_single_error_p10),
      .vec_double_error_p10   (vec_double_error_p10),
      .vec_id_p10             (vec_id_p10),
      .vec_engine_read_p10    (vec_engine_read_p10),
      .vec_scrub_report       (vec_scrub_report),
      .init_done              (vec_init_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_top_init_done <= 1'b0;
    end else begin
      tile_top_init_done <= vec_init_done && (&chunk_init_done);
    end
  end

  // ==========================================================================
  // Error report
  // ==========================================================================

  dacl_tile_report #(
      .VectorChunks(VectorChunks)
  ) u_report (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tile_index           (tile_index),
      .stage_advance        (stage_advance_q),
      .tag_p8_hdr_valid     (tag_p8.hdr_valid),
      .tag_p10_hdr_valid    (tag_p10.hdr_valid),
      .chunk_value_p8       (chunk_value_p8),
      .chunk_single_error_p8(chunk_single_error_p8),
      .chunk_double_error_p8(chunk_double_error_p8),
      .vec_single_error_p10 (vec_single_error_p10),
      .vec_double_error_p10 (vec_double_error_p10),
      .vec_id_p10           (vec_id_p10),
      .vec_engine_read_p10  (vec_engine_read_p10),
      .vec_scrub_report     (vec_scrub_report),
      .engine_tile_chunk_req(engine_tile_chunk_req),
      .tile_engine_chunk_rsp(tile_engine_chunk_rsp),
      .engine_single_error  (engine_single_error),
      .repair_single_count  (repair_single_count),
      .repair_double_count  (repair_double_count),
      .repair_engine_copy   (repair_engine_copy),
      .repair_address       (repair_address),
      .repair_scrub         (repair_scrub),
      .scrub_clear          (scrub_accept),
      .scrub_corrected      (scrub_corrected),
      .scrub_uncorrectable  (scrub_uncorrectable),
      .tile_regs_err        (tile_regs_err)
  );

endmodule

// ============================================================================
// dacl_tile.sv : bit-vector tile with chunk tables and vector memories
// ============================================================================

module dacl_tile
  import dacl_pkg::*;
#(
    parameter int unsigned TileIndex = 0
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    // Lookup path
    input  lookup_key_t             range_tile_key_p6,
    input  pipe_tag_t               range_tile_tag_p6,
    input  profile_e    [      1:0] engine_tile_profile,
    output logic        [Slots-1:0] tile_resolve_vector_p11,
    output logic                    tile_resolve_error_p11,
    output pipe_tag_t               tile_resolve_tag_p11,

    // Engine ports
    input  chunk_req_t [TileChunks-1:0] engine_tile_chunk_req,
    output chunk_rsp_t [TileChunks-1:0] tile_engine_chunk_rsp,
    input  vec_req_t   [TileChunks-1:0] engine_tile_vec_req,
    output logic                        tile_engine_vec_take,
    output vec_rsp_t   [TileChunks-1:0] tile_engine_vec_rsp,

    output logic tile_top_init_done,

    // Error injection and reporting
    input  err_inject_t regs_unit_inject,
    output logic        tile_regs_inject_done,
    output err_report_t tile_regs_err
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned VecCheckW = secded_check_w(Slots);
  localparam int unsigned VecWordW = Slots + VecCheckW;
  localparam int unsigned GangOffset = TileChunks * (TileIndex % GangTiles);
  localparam int unsigned ErrSources = 3 * TileChunks;

  localparam logic [TileIdW-1:0] TileId = TileIdW'(TileIndex);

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

  profile_e                              profile_p6;
  logic     [TileChunks-1:0][ChunkW-1:0] chunk_value_p6;
  logic     [TileChunks-1:0][ChunkW-1:0] chunk_value_p7;
  logic     [TileChunks-1:0][ChunkW-1:0] chunk_value_p8;

  assign profile_p6 = engine_tile_profile[range_tile_tag_p6.epoch[0]];

  always_comb begin
    for (int c = 0; c < TileChunks; c++) begin
      if (profile_p6 == PROFILE_IPV6) begin
        chunk_value_p6[c] = range_tile_key_p6.v6_chunk[GangOffset+c];
      end else begin
        chunk_value_p6[c] = range_tile_key_p6.v4_chunk[c];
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

  logic                  inject_used_q;
  logic                  inject_ready;
  logic [TileChunks-1:0] chunk_write;
  logic [TileChunks-1:0] chunk_inject_sel;
  logic [TileChunks-1:0] vec_write;
  logic [TileChunks-1:0] vec_inject_sel;
  logic                  inject_chunk_lookup;
  logic                  inject_chunk_engine;
  logic                  inject_vector;
  logic                  inject_applied;

  assign inject_ready = regs_unit_inject.armed && !inject_used_q && tile_top_init_done &&
                        (regs_unit_inject.tile == TileId);
  assign inject_chunk_lookup = inject_ready && (regs_unit_inject.table_id == TBL_CHUNK_L);
  assign inject_chunk_engine = inject_ready && (regs_unit_inject.table_id == TBL_CHUNK_E);
  assign inject_vector = inject_ready && (regs_unit_inject.table_id == TBL_VECTOR);

  always_comb begin
    for (int c = 0; c < TileChunks; c++) begin
      chunk_write[c] = engine_tile_chunk_req[c].wr_en;
    end
  end

  // Only the lowest-numbered chunk written in that cycle takes the flip
  assign chunk_inject_sel = chunk_write & ~(chunk_write - 1'b1);
  assign vec_inject_sel = vec_write & ~(vec_write - 1'b1);

  assign inject_applied = ((inject_chunk_lookup || inject_chunk_engine) && (chunk_write != '0)) ||
                          (inject_vector && (vec_write != '0));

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
  // Chunk tables
  // ==========================================================================

  logic [TileChunks-1:0][VecIdW-1:0]      chunk_id_p8;
  logic [TileChunks-1:0]                  chunk_single_error_p8;
  logic [TileChunks-1:0]                  chunk_double_error_p8;
  logic [TileChunks-1:0][       1:0][1:0] engine_single_error;
  logic [TileChunks-1:0]                  chunk_init_done;

  for (genvar c = 0; c < TileChunks; c++) begin : g_chunk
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
        .inject_lookup_copy    (inject_chunk_lookup && chunk_inject_sel[c]),
        .inject_engine_copy    (inject_chunk_engine && chunk_inject_sel[c]),
        .inject_flip_mask      (regs_unit_inject.flip_mask[4:0]),
        .init_done             (chunk_init_done[c])
    );
  end

  // ==========================================================================
  // Vector memory initialization
  // ==========================================================================

  logic [VecIdW-1:0] vec_init_addr_q;
  logic              vec_init_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_init_addr_q <= '0;
      vec_init_busy_q <= 1'b1;
    end else if (vec_init_busy_q) begin
      vec_init_addr_q <= vec_init_addr_q + 1'b1;
      if (vec_init_addr_q == VecIdW'(VecIds - 1)) begin
        vec_init_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_top_init_done <= 1'b0;
    end else begin
      tile_top_init_done <= !vec_init_busy_q && (&chunk_init_done);
    end
  end

  // ==========================================================================
  // Vector access, p8 to p9
  // ==========================================================================

  logic                                   vec_pending;
  logic                                   vec_exec;
  logic    [TileChunks-1:0][   Slots-1:0] candidate_q;
  vec_op_e [TileChunks-1:0]               vec_op_p9;
  vec_op_e [TileChunks-1:0]               vec_op_p10;
  logic    [TileChunks-1:0][   SlotW-1:0] set_slot_p9;
  logic    [TileChunks-1:0][   SlotW-1:0] set_slot_p10;
  logic    [TileChunks-1:0]               set_value_p9;
  logic    [TileChunks-1:0]               set_value_p10;
  logic    [TileChunks-1:0][  VecIdW-1:0] vec_id_p9;
  logic    [TileChunks-1:0][  VecIdW-1:0] vec_id_p10;
  logic    [TileChunks-1:0][VecWordW-1:0] vec_word_p9;

  always_comb begin
    vec_pending = 1'b0;
    for (int c = 0; c < TileChunks; c++) begin
      vec_pending = vec_pending || (engine_tile_vec_req[c].op != VEC_NOP);
    end
  end

  assign vec_exec = pipe_en && tag_p8.maint_valid && vec_pending && tile_top_init_done;
  assign tile_engine_vec_take = vec_exec;

  always_comb begin
    for (int c = 0; c < TileChunks; c++) begin
      vec_write[c] = vec_exec && (engine_tile_vec_req[c].op == VEC_WRITE);
    end
  end

  for (genvar c = 0; c < TileChunks; c++) begin : g_vector
    logic [VecCheckW-1:0] candidate_check;
    logic [VecCheckW-1:0] candidate_flip;
    logic                 ram_en;
    logic                 ram_we;
    logic [   VecIdW-1:0] ram_addr;
    logic [ VecWordW-1:0] ram_wdata;
    logic                 engine_access;

    dacl_secded_enc #(
        .DataW(Slots)
    ) u_encode (
        .data (candidate_q[c]),
        .check(candidate_check)
    );

    assign candidate_flip = (inject_vector && vec_inject_sel[c]) ?
                            VecCheckW'(regs_unit_inject.flip_mask) : '0;
    assign engine_access = vec_exec && (engine_tile_vec_req[c].op != VEC_NOP);

    // Initialization writes zero words, then one access per enabled slot
    always_comb begin
      if (vec_init_busy_q) begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = vec_init_addr_q;
        ram_wdata = '0;
      end else if (engine_access) begin
        ram_en    = 1'b1;
        ram_we    = engine_tile_vec_req[c].op == VEC_WRITE;
        ram_addr  = engine_tile_vec_req[c].id;
        ram_wdata = {candidate_check ^ candidate_flip, candidate_q[c]};
      end else begin
        ram_en    = pipe_en && tag_p8.hdr_valid;
        ram_we    = 1'b0;
        ram_addr  = chunk_id_p8[c];
        ram_wdata = {candidate_check, candidate_q[c]};
      end
    end

    dacl_ram_sp #(
        .Width(VecWordW),
        .Depth(VecIds)
    ) u_vector_mem (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(vec_word_p9[c])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vec_op_p9[c] <= VEC_NOP;
      end else if (pipe_en) begin
        vec_op_p9[c] <= engine_access ? engine_tile_vec_req[c].op : VEC_NOP;
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        set_slot_p9[c] <= engine_tile_vec_req[c].slot;
        set_value_p9[c] <= engine_tile_vec_req[c].bit_value;
        vec_id_p9[c] <= engine_access ? engine_tile_vec_req[c].id : chunk_id_p8[c];
      end
    end
  end

  // ==========================================================================
  // Vector correct, p9 to p10
  // ==========================================================================

  logic [TileChunks-1:0][Slots-1:0] vec_data_p10;
  logic [TileChunks-1:0]            vec_single_error_p10;
  logic [TileChunks-1:0]            vec_double_error_p10;
  logic                             chunk_error_p9;
  logic                             chunk_error_p10;

  for (genvar c = 0; c < TileChunks; c++) begin : g_correct
    logic [Slots-1:0] vec_corrected;
    logic             vec_single_error;
    logic             vec_double_error;

    dacl_secded_dec #(
        .DataW(Slots)
    ) u_decode (
        .data          (vec_word_p9[c][Slots-1:0]),
        .check         (vec_word_p9[c][VecWordW-1:Slots]),
        .data_corrected(vec_corrected),
        .single_error  (vec_single_error),
        .double_error  (vec_double_error)
    );

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        vec_data_p10[c]         <= vec_corrected;
        vec_single_error_p10[c] <= vec_single_error;
        vec_double_error_p10[c] <= vec_double_error;
        set_slot_p10[c]         <= set_slot_p9[c];
        set_value_p10[c]        <= set_value_p9[c];
        vec_id_p10[c]           <= vec_id_p9[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vec_op_p10[c] <= VEC_NOP;
      end else if (pipe_en) begin
        vec_op_p10[c] <= vec_op_p9[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      chunk_error_p9  <= |chunk_double_error_p8;
      chunk_error_p10 <= chunk_error_p9;
    end
  end

  // ==========================================================================
  // AND and error, p10 to p11
  // ==========================================================================

  logic [Slots-1:0] vector_and;

  always_comb begin
    vector_and = '1;
    for (int c = 0; c < TileChunks; c++) begin
      vector_and &= vec_data_p10[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_resolve_error_p11 <= 1'b0;
    end else if (pipe_en) begin
      tile_resolve_error_p11 <= tag_p10.hdr_valid &&
                                (chunk_error_p10 || (vec_double_error_p10 != '0));
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      tile_resolve_vector_p11 <= vector_and;
    end
  end

  // ==========================================================================
  // Candidates and responses
  // ==========================================================================

  for (genvar c = 0; c < TileChunks; c++) begin : g_response
    logic respond;
    logic stored_bit;

    assign respond    = pipe_en && (vec_op_p10[c] != VEC_NOP);
    assign stored_bit = vec_data_p10[c][set_slot_p10[c]];

    always_ff @(posedge clk) begin
      if (respond && (vec_op_p10[c] == VEC_READ_SET)) begin
        candidate_q[c]                  <= vec_data_p10[c];
        candidate_q[c][set_slot_p10[c]] <= set_value_p10[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tile_engine_vec_rsp[c] <= '0;
      end else begin
        tile_engine_vec_rsp[c].valid <= respond;
        if (respond) begin
          tile_engine_vec_rsp[c].equal <= (vec_op_p10[c] == VEC_COMPARE) &&
                                          (vec_data_p10[c] == candidate_q[c]);
          tile_engine_vec_rsp[c].changed <= (vec_op_p10[c] == VEC_READ_SET) &&
                                            (stored_bit != set_value_p10[c]);
          tile_engine_vec_rsp[c].uncorrectable <= (vec_op_p10[c] != VEC_WRITE) &&
                                                  vec_double_error_p10[c];
        end
      end
    end
  end

  // ==========================================================================
  // Error report
  // ==========================================================================

  // Sources per chunk: lookup copy at p8, vector at p10, engine copy read.
  // One report per cycle is sent, uncorrectable first, lowest source first.
  logic        [ErrSources-1:0]                 source_single;
  logic        [ErrSources-1:0]                 source_double;
  err_report_t [ErrSources-1:0]                 source_report;
  err_report_t                                  report_next;
  logic        [TileChunks-1:0][TableAddrW-1:0] engine_rd_addr_q;
  logic                                         lookup_fresh_p8;
  logic                                         vector_fresh_p10;

  assign lookup_fresh_p8  = stage_advance_q && tag_p8.hdr_valid;
  assign vector_fresh_p10 = stage_advance_q && tag_p10.hdr_valid;

  always_ff @(posedge clk) begin
    for (int c = 0; c < TileChunks; c++) begin
      if (engine_tile_chunk_req[c].rd_en) begin
        engine_rd_addr_q[c] <= engine_tile_chunk_req[c].rd_addr;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < TileChunks; c++) begin
      source_single[c] = lookup_fresh_p8 && chunk_single_error_p8[c];
      source_double[c] = lookup_fresh_p8 && chunk_double_error_p8[c];
      source_report[c] = '{
          corrected_count: '0,
          uncorrectable_count: '0,
          correctable: 1'b0,
          uncorrectable: 1'b0,
          table_id: TBL_CHUNK_L,
          address: {TileId, ChunkIdxW'(c), chunk_value_p8[c]}
      };

      source_single[TileChunks+c] = vector_fresh_p10 && vec_single_error_p10[c];
      source_double[TileChunks+c] = vector_fresh_p10 && vec_double_error_p10[c];
      source_report[TileChunks+c] = '{
          corrected_count: '0,
          uncorrectable_count: '0,
          correctable: 1'b0,
          uncorrectable: 1'b0,
          table_id: TBL_VECTOR,
          address: {TileId, ChunkIdxW'(c), 2'b00, vec_id_p10[c]}
      };

      source_single[2*TileChunks+c] = tile_engine_chunk_rsp[c].rd_valid &&
                                      (engine_single_error[c] != '0);
      source_double[2*TileChunks+c] = tile_engine_chunk_rsp[c].rd_valid &&
                                      (tile_engine_chunk_rsp[c].rd_uncorrectable != '0);
      source_report[2*TileChunks+c] = '{
          corrected_count: '0,
          uncorrectable_count: '0,
          correctable: 1'b0,
          uncorrectable: 1'b0,
          table_id: TBL_CHUNK_E,
          address: {TileId, ChunkIdxW'(c), 1'b0, engine_rd_addr_q[c]}
      };
    end
  end

  always_comb begin
    report_next = '0;
    for (int source = ErrSources - 1; source >= 0; source--) begin
      if (source_single[source]) begin
        report_next             = source_report[source];
        report_next.correctable = 1'b1;
      end
    end
    for (int source = ErrSources - 1; source >= 0; source--) begin
      if (source_double[source]) begin
        report_next               = source_report[source];
        report_next.uncorrectable = 1'b1;
      end
    end
    report_next.corrected_count     = ErrReportCountW'($countones(source_single & ~source_double));
    report_next.uncorrectable_count = ErrReportCountW'($countones(source_double));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_regs_err <= '0;
    end else begin
      tile_regs_err <= report_next;
    end
  end

  logic unused_inject_data;
  assign unused_inject_data = regs_unit_inject.data;

endmodule

// ============================================================================
// dacl_tile.sv : bit-vector tile with chunk tables and vector memories
// ============================================================================

module dacl_tile
  import dacl_pkg::*;
(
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
    input  chunk_req_t [TileChunks-1:0] engine_tile_chunk_req,
    output chunk_rsp_t [TileChunks-1:0] tile_engine_chunk_rsp,
    input  vec_req_t   [TileChunks-1:0] engine_tile_vec_req,
    output logic                        tile_engine_vec_take,
    output vec_rsp_t   [TileChunks-1:0] tile_engine_vec_rsp,

    output logic tile_top_init_done,

    // Scrub
    input  scrub_req_t scrub_tile_req,
    output scrub_rsp_t tile_scrub_rsp,
    input  logic       epoch_unit_resync_busy,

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
  localparam int unsigned ErrSources = 4 * TileChunks;
  localparam int unsigned SourceCountW = 3;
  localparam int unsigned ErrTotalW = 8;
  localparam int unsigned CountMax = (1 << ErrReportCountW) - 1;

  typedef logic [ErrReportCountW-1:0] err_count_t;

  function automatic err_count_t saturate_count(input logic [ErrTotalW-1:0] total);
    return (total > ErrTotalW'(CountMax)) ? err_count_t'(CountMax) : err_count_t'(total);
  endfunction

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
  logic     [           1:0]             gang_position;
  logic     [TileChunks-1:0][ChunkW-1:0] chunk_value_p6;
  logic     [TileChunks-1:0][ChunkW-1:0] chunk_value_p7;
  logic     [TileChunks-1:0][ChunkW-1:0] chunk_value_p8;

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
    for (int c = 0; c < TileChunks; c++) begin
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
                        (regs_unit_inject.tile == tile_index);
  assign inject_chunk_lookup = inject_ready && (regs_unit_inject.table_id == TBL_CHUNK_L);
  assign inject_chunk_engine = inject_ready && (regs_unit_inject.table_id == TBL_CHUNK_E);
  assign inject_vector = inject_ready && (regs_unit_inject.table_id == TBL_VECTOR);

  // A lane sweep writes every word, most with an empty half mask, and such a
  // write stores nothing, so it must not use up the injection
  always_comb begin
    for (int c = 0; c < TileChunks; c++) begin
      chunk_write[c] = engine_tile_chunk_req[c].wr_en && (engine_tile_chunk_req[c].wr_mask != '0);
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
  // Scrub control
  // ==========================================================================

  typedef enum logic [2:0] {
    SCRUB_IDLE,
    SCRUB_CHUNKS,
    SCRUB_VEC_READ,
    SCRUB_VEC_CHECK,
    SCRUB_VEC_WRITE,
    SCRUB_RESPOND
  } scrub_state_e;

  scrub_state_e                         scrub_state_q;
  logic                                 scrub_engine_copy_q;
  logic         [       TableAddrW-1:0] scrub_addr_q;
  logic         [           VecIdW-1:0] scrub_vec_id_q;
  logic         [       TileChunks-1:0] scrub_chunk_wait_q;
  err_count_t                           scrub_corrected_q;
  err_count_t                           scrub_uncorrectable_q;
  logic                                 scrub_accept;
  logic         [       TileChunks-1:0] chunk_scrub_done;
  logic                                 lookup_read_free;
  logic         [ErrReportCountW+1-1:0] scrub_corrected_add;
  logic         [ErrReportCountW+1-1:0] scrub_uncorrectable_add;
  logic                                 vec_scrub_read;
  logic                                 vec_scrub_write;
  logic                                 vec_scrub_drop;
  logic                                 vec_scrub_fresh;
  logic         [       TileChunks-1:0] vec_fix_pending_q;
  logic         [       TileChunks-1:0] vec_fix_stale_q;
  logic         [       TileChunks-1:0] vec_fix_next;
  logic         [        ChunkIdxW-1:0] vec_fix_chunk_q;
  logic         [         VecWordW-1:0] vec_fix_word;

  assign scrub_accept = (scrub_state_q == SCRUB_IDLE) && scrub_tile_req.valid &&
                        !tile_scrub_rsp.done && tile_top_init_done;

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
              TBL_VECTOR: scrub_state_q <= SCRUB_VEC_READ;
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
        SCRUB_VEC_READ: begin
          if (vec_scrub_read) begin
            scrub_state_q <= SCRUB_VEC_CHECK;
          end
        end
        SCRUB_VEC_CHECK: begin
          if (vec_scrub_fresh) begin
            scrub_state_q <= (vec_fix_next != '0) ? SCRUB_VEC_WRITE : SCRUB_RESPOND;
          end
        end
        SCRUB_VEC_WRITE: begin
          if (vec_scrub_write || vec_scrub_drop) begin
            scrub_state_q <= (vec_fix_pending_q != '0) ? SCRUB_VEC_READ : SCRUB_RESPOND;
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
      scrub_vec_id_q      <= scrub_tile_req.address[VecIdW-1:0];
    end
  end

  // Errors found for the request, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_corrected_q     <= '0;
      scrub_uncorrectable_q <= '0;
    end else if (scrub_accept) begin
      scrub_corrected_q     <= '0;
      scrub_uncorrectable_q <= '0;
    end else begin
      scrub_corrected_q <= saturate_count(
          ErrTotalW'(scrub_corrected_q) + ErrTotalW'(scrub_corrected_add)
      );
      scrub_uncorrectable_q <= saturate_count(
          ErrTotalW'(scrub_uncorrectable_q) + ErrTotalW'(scrub_uncorrectable_add)
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_scrub_rsp <= '0;
    end else begin
      tile_scrub_rsp.done <= scrub_state_q == SCRUB_RESPOND;
      tile_scrub_rsp.corrected <= (scrub_state_q == SCRUB_RESPOND) ? scrub_corrected_q : '0;
      tile_scrub_rsp.uncorrectable <= (scrub_state_q == SCRUB_RESPOND) ? scrub_uncorrectable_q : '0;
    end
  end

  // ==========================================================================
  // Chunk tables
  // ==========================================================================

  logic [TileChunks-1:0][      VecIdW-1:0]      chunk_id_p8;
  logic [TileChunks-1:0]                        chunk_single_error_p8;
  logic [TileChunks-1:0]                        chunk_double_error_p8;
  logic [TileChunks-1:0][             1:0][1:0] engine_single_error;
  logic [TileChunks-1:0]                        chunk_init_done;
  logic [TileChunks-1:0][SourceCountW-1:0]      repair_single_count;
  logic [TileChunks-1:0][SourceCountW-1:0]      repair_double_count;
  logic [TileChunks-1:0]                        repair_engine_copy;
  logic [TileChunks-1:0][      ChunkW-1:0]      repair_address;
  logic [TileChunks-1:0]                        repair_scrub;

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
  logic                                   vec_candidate_wait;
  logic                                   vec_exec;
  logic                                   vec_slot_free;
  logic                                   scrub_p9;
  logic                                   scrub_p10;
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

  // A compare or write waits until the read that loads its candidate has
  // answered, so it never uses the candidate before the load
  always_comb begin
    vec_pending        = 1'b0;
    vec_candidate_wait = 1'b0;
    for (int c = 0; c < TileChunks; c++) begin
      vec_pending = vec_pending || (engine_tile_vec_req[c].op != VEC_NOP);
      vec_candidate_wait = vec_candidate_wait ||
          ((engine_tile_vec_req[c].op inside {VEC_WRITE, VEC_COMPARE}) &&
           ((vec_op_p9[c] == VEC_READ_SET) || (vec_op_p10[c] == VEC_READ_SET)));
    end
  end

  assign vec_exec = pipe_en && tag_p8.maint_valid && vec_pending && !vec_candidate_wait &&
                    tile_top_init_done;
  assign tile_engine_vec_take = vec_exec;

  // Scrub reads and write-backs use slots with no header and no engine access
  assign vec_slot_free = pipe_en && !tag_p8.hdr_valid && !vec_exec;
  assign vec_scrub_read = (scrub_state_q == SCRUB_VEC_READ) && vec_slot_free;
  assign vec_scrub_drop  = (scrub_state_q == SCRUB_VEC_WRITE) &&
                           (vec_fix_stale_q[vec_fix_chunk_q] || epoch_unit_resync_busy);
  assign vec_scrub_write = (scrub_state_q == SCRUB_VEC_WRITE) && !vec_scrub_drop && vec_slot_free;

  always_comb begin
    for (int c = 0; c < TileChunks; c++) begin
      vec_write[c] = vec_exec && (engine_tile_vec_req[c].op == VEC_WRITE);
    end
  end

  for (genvar c = 0; c < TileChunks; c++) begin : g_vector
    logic [VecCheckW-1:0] candidate_check;
    logic [VecCheckW-1:0] candidate_flip;
    logic [    Slots-1:0] candidate_data_flip;
    logic                 ram_en;
    logic                 ram_we;
    logic [   VecIdW-1:0] ram_addr;
    logic [ VecWordW-1:0] ram_wdata;
    logic                 engine_access;
    logic                 inject_here;

    dacl_secded_enc #(
        .DataW(Slots)
    ) u_encode (
        .data (candidate_q[c]),
        .check(candidate_check)
    );

    // Data flips reach slot bits 7:0, check flips reach check bits 7:0
    assign inject_here = inject_vector && vec_inject_sel[c];
    assign candidate_flip      = (inject_here && !regs_unit_inject.data) ?
                                 VecCheckW'(regs_unit_inject.flip_mask) : '0;
    assign candidate_data_flip = (inject_here && regs_unit_inject.data) ?
                                 Slots'(regs_unit_inject.flip_mask) : '0;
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
        ram_wdata = {candidate_check ^ candidate_flip, candidate_q[c] ^ candidate_data_flip};
      end else if (vec_scrub_read) begin
        ram_en    = 1'b1;
        ram_we    = 1'b0;
        ram_addr  = scrub_vec_id_q;
        ram_wdata = vec_fix_word;
      end else if (vec_scrub_write) begin
        ram_en    = vec_fix_chunk_q == ChunkIdxW'(c);
        ram_we    = 1'b1;
        ram_addr  = scrub_vec_id_q;
        ram_wdata = vec_fix_word;
      end else begin
        ram_en    = pipe_en && tag_p8.hdr_valid;
        ram_we    = 1'b0;
        ram_addr  = chunk_id_p8[c];
        ram_wdata = vec_fix_word;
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
        vec_id_p9[c]    <= engine_access ? engine_tile_vec_req[c].id :
                           vec_scrub_read ? scrub_vec_id_q : chunk_id_p8[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_p9  <= 1'b0;
      scrub_p10 <= 1'b0;
    end else if (pipe_en) begin
      scrub_p9  <= vec_scrub_read;
      scrub_p10 <= scrub_p9;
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
  // Vector scrub write-back
  // ==========================================================================

  // The corrected vectors are written back one chunk at a time. Each further
  // chunk is read again, so only one corrected vector is ever held.
  logic                  vec_scrub_first_q;
  logic [TileChunks-1:0] vec_fix_candidates;
  logic [ ChunkIdxW-1:0] vec_fix_chunk_next;
  logic [     Slots-1:0] vec_fix_data_q;
  logic [     Slots-1:0] vec_fix_data_next;
  logic [ VecCheckW-1:0] vec_fix_check;

  assign vec_scrub_fresh = (scrub_state_q == SCRUB_VEC_CHECK) && stage_advance_q && scrub_p10;
  assign vec_fix_candidates = vec_scrub_first_q ? vec_single_error_p10 :
                                                  (vec_fix_pending_q & vec_single_error_p10);
  assign vec_fix_next = vec_fix_candidates & ~(vec_fix_candidates - 1'b1);

  always_comb begin
    vec_fix_chunk_next = '0;
    vec_fix_data_next  = '0;
    for (int c = 0; c < TileChunks; c++) begin
      if (vec_fix_next[c]) begin
        vec_fix_chunk_next = ChunkIdxW'(c);
        vec_fix_data_next  = vec_data_p10[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_scrub_first_q <= 1'b0;
      vec_fix_pending_q <= '0;
      vec_fix_stale_q   <= '0;
    end else begin
      if (scrub_accept) begin
        vec_scrub_first_q <= 1'b1;
        vec_fix_stale_q   <= '0;
      end else begin
        if (vec_scrub_fresh) begin
          vec_scrub_first_q <= 1'b0;
          vec_fix_pending_q <= vec_fix_candidates & ~vec_fix_next;
        end
        for (int c = 0; c < TileChunks; c++) begin
          if (vec_write[c] && (engine_tile_vec_req[c].id == scrub_vec_id_q)) begin
            vec_fix_stale_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vec_scrub_fresh) begin
      vec_fix_chunk_q <= vec_fix_chunk_next;
      vec_fix_data_q  <= vec_fix_data_next;
    end
  end

  dacl_secded_enc #(
      .DataW(Slots)
  ) u_fix_encode (
      .data (vec_fix_data_q),
      .check(vec_fix_check)
  );

  assign vec_fix_word = {vec_fix_check, vec_fix_data_q};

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
  logic                                           vector_scrub_report;

  assign lookup_fresh_p8     = stage_advance_q && tag_p8.hdr_valid;
  assign vector_fresh_p10    = stage_advance_q && tag_p10.hdr_valid;
  assign vector_scrub_report = vec_scrub_fresh && vec_scrub_first_q;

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

      source_single[TileChunks+c] = SourceCountW'((vector_fresh_p10 || vector_scrub_report) &&
                                                  vec_single_error_p10[c]);
      source_double[TileChunks+c] = SourceCountW'((vector_fresh_p10 || vector_scrub_report) &&
                                                  vec_double_error_p10[c]);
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

  // Errors found by scrub reads, for the response counts
  always_comb begin
    scrub_single_total = '0;
    scrub_double_total = '0;
    for (int c = 0; c < TileChunks; c++) begin
      if (repair_scrub[c]) begin
        scrub_single_total += ErrTotalW'(repair_single_count[c]);
        scrub_double_total += ErrTotalW'(repair_double_count[c]);
      end
      if (vector_scrub_report) begin
        scrub_single_total += ErrTotalW'(vec_single_error_p10[c]);
        scrub_double_total += ErrTotalW'(vec_double_error_p10[c]);
      end
    end
  end

  assign scrub_corrected_add     = (ErrReportCountW + 1)'(saturate_count(scrub_single_total));
  assign scrub_uncorrectable_add = (ErrReportCountW + 1)'(saturate_count(scrub_double_total));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_regs_err <= '0;
    end else begin
      tile_regs_err <= report_next;
    end
  end

endmodule

// ============================================================================
// dacl_tile_vectors.sv : vector memories, AND and vector scrub of a tile
// ============================================================================

module dacl_tile_vectors
  import dacl_pkg::*;
#(
    parameter int unsigned VectorChunks = dacl_pkg::TileChunks
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,
    input logic stage_advance,
    input logic tile_init_done,
    input logic tag_p8_hdr_valid,
    input logic tag_p8_maint_valid,
    input logic tag_p10_hdr_valid,

    // Chunk-table results
    input logic [VectorChunks-1:0][VecIdW-1:0] chunk_id_p8,
    input logic                                chunk_error_p8,

    // Lookup result
    output logic [Slots-1:0] tile_resolve_vector_p11,
    output logic             tile_resolve_error_p11,

    // Engine port
    input  vec_req_t [VectorChunks-1:0] engine_tile_vec_req,
    input  logic                        engine_tile_vec_go,
    output logic                        tile_engine_vec_slot,
    output logic     [VectorChunks-1:0] tile_engine_vec_busy,
    output vec_rsp_t [VectorChunks-1:0] tile_engine_vec_rsp,

    // Scrub
    input  logic              scrub_start,
    input  logic [VecIdW-1:0] scrub_vec_id,
    output logic              scrub_done,
    input  logic              epoch_unit_resync_busy,

    // Error injection
    input  logic       inject_vector,
    input  logic       inject_data,
    input  logic [7:0] inject_flip_mask,
    output logic       inject_applied,

    // Errors found
    output logic [VectorChunks-1:0]             vec_single_error_p10,
    output logic [VectorChunks-1:0]             vec_double_error_p10,
    output logic [VectorChunks-1:0][VecIdW-1:0] vec_id_p10,
    output logic [VectorChunks-1:0]             vec_engine_read_p10,
    output logic                                vec_scrub_report,

    output logic init_done
);

  localparam int unsigned VecCheckW = secded_check_w(Slots);
  localparam int unsigned VecWordW = Slots + VecCheckW;
  localparam int unsigned VectorChunkIdxW = (VectorChunks > 1) ? $clog2(VectorChunks) : 1;

  typedef enum logic [1:0] {
    VSCRUB_IDLE,
    VSCRUB_READ,
    VSCRUB_CHECK,
    VSCRUB_WRITE
  } vec_scrub_state_e;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  logic [VecIdW-1:0] init_addr_q;
  logic              init_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr_q <= '0;
      init_busy_q <= 1'b1;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == VecIdW'(VecIds - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy_q;

  // ==========================================================================
  // Scrub control
  // ==========================================================================

  vec_scrub_state_e                       vec_scrub_state_q;
  logic             [         VecIdW-1:0] scrub_vec_id_q;
  logic                                   vec_scrub_read;
  logic                                   vec_scrub_write;
  logic                                   vec_scrub_drop;
  logic                                   vec_scrub_fresh;
  logic             [   VectorChunks-1:0] vec_fix_pending_q;
  logic             [   VectorChunks-1:0] vec_fix_stale_q;
  logic             [   VectorChunks-1:0] vec_fix_next;
  logic             [VectorChunkIdxW-1:0] vec_fix_chunk_q;
  logic             [       VecWordW-1:0] vec_fix_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_scrub_state_q <= VSCRUB_IDLE;
    end else begin
      unique case (vec_scrub_state_q)
        VSCRUB_IDLE: begin
          if (scrub_start) begin
            vec_scrub_state_q <= VSCRUB_READ;
          end
        end
        VSCRUB_READ: begin
          if (vec_scrub_read) begin
            vec_scrub_state_q <= VSCRUB_CHECK;
          end
        end
        VSCRUB_CHECK: begin
          if (vec_scrub_fresh) begin
            vec_scrub_state_q <= (vec_fix_next != '0) ? VSCRUB_WRITE : VSCRUB_IDLE;
          end
        end
        VSCRUB_WRITE: begin
          if (vec_scrub_write || vec_scrub_drop) begin
            vec_scrub_state_q <= (vec_fix_pending_q != '0) ? VSCRUB_READ : VSCRUB_IDLE;
          end
        end
        default: vec_scrub_state_q <= VSCRUB_IDLE;
      endcase
    end
  end

  assign scrub_done = ((vec_scrub_state_q == VSCRUB_CHECK) && vec_scrub_fresh &&
                       (vec_fix_next == '0)) ||
                      ((vec_scrub_state_q == VSCRUB_WRITE) &&
                       (vec_scrub_write || vec_scrub_drop) && (vec_fix_pending_q == '0));

  always_ff @(posedge clk) begin
    if (scrub_start) begin
      scrub_vec_id_q <= scrub_vec_id;
    end
  end

  // ==========================================================================
  // Vector access, p8 to p9
  // ==========================================================================

  logic                                     vec_exec;
  logic                                     vec_slot_free;
  logic    [VectorChunks-1:0]               vec_write;
  logic    [VectorChunks-1:0]               vec_inject_sel;
  logic                                     scrub_p9;
  logic                                     scrub_p10;
  logic    [VectorChunks-1:0][   Slots-1:0] candidate_q;
  vec_op_e [VectorChunks-1:0]               vec_op_p9;
  vec_op_e [VectorChunks-1:0]               vec_op_p10;
  logic    [VectorChunks-1:0][   SlotW-1:0] set_slot_p9;
  logic    [VectorChunks-1:0][   SlotW-1:0] set_slot_p10;
  logic    [VectorChunks-1:0]               set_value_p9;
  logic    [VectorChunks-1:0]               set_value_p10;
  logic    [VectorChunks-1:0][  VecIdW-1:0] vec_id_p9;
  logic    [VectorChunks-1:0][VecWordW-1:0] vec_word_p9;

  // The engine decides the take from these flops and its own requests, so
  // no path runs from a request through the tile and back to the engine
  assign tile_engine_vec_slot = tag_p8_maint_valid && tile_init_done;

  // A READ_SET at p9 or p10 has not yet loaded its candidate
  for (genvar c = 0; c < VectorChunks; c++) begin : g_busy
    assign tile_engine_vec_busy[c] = (vec_op_p9[c] == VEC_READ_SET) ||
                                     (vec_op_p10[c] == VEC_READ_SET);
  end

  assign vec_exec = pipe_en && engine_tile_vec_go;

  // Scrub reads and write-backs use slots with no header and no engine access
  assign vec_slot_free = pipe_en && !tag_p8_hdr_valid && !vec_exec;
  assign vec_scrub_read = (vec_scrub_state_q == VSCRUB_READ) && vec_slot_free;
  assign vec_scrub_drop = (vec_scrub_state_q == VSCRUB_WRITE) &&
                          (vec_fix_stale_q[vec_fix_chunk_q] || epoch_unit_resync_busy);
  assign vec_scrub_write = (vec_scrub_state_q == VSCRUB_WRITE) && !vec_scrub_drop && vec_slot_free;

  always_comb begin
    for (int c = 0; c < VectorChunks; c++) begin
      vec_write[c] = vec_exec && (engine_tile_vec_req[c].op == VEC_WRITE);
    end
  end

  // Only the lowest-numbered vector written in that cycle takes the flip
  assign vec_inject_sel = vec_write & ~(vec_write - 1'b1);
  assign inject_applied = inject_vector && (vec_write != '0);

  for (genvar c = 0; c < VectorChunks; c++) begin : g_vector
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
    assign candidate_flip = (inject_here && !inject_data) ? VecCheckW'(inject_flip_mask) : '0;
    assign candidate_data_flip = (inject_here && inject_data) ? Slots'(inject_flip_mask) : '0;
    assign engine_access = vec_exec && (engine_tile_vec_req[c].op != VEC_NOP);

    // Initialization writes zero words, then one access per enabled slot
    always_comb begin
      if (init_busy_q) begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = init_addr_q;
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
        ram_en    = vec_fix_chunk_q == VectorChunkIdxW'(c);
        ram_we    = 1'b1;
        ram_addr  = scrub_vec_id_q;
        ram_wdata = vec_fix_word;
      end else begin
        ram_en    = pipe_en && tag_p8_hdr_valid;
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

  logic [VectorChunks-1:0][Slots-1:0] vec_data_p10;
  logic                               chunk_error_p9;
  logic                               chunk_error_p10;

  for (genvar c = 0; c < VectorChunks; c++) begin : g_correct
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
      chunk_error_p9  <= chunk_error_p8;
      chunk_error_p10 <= chunk_error_p9;
    end
  end

  // ==========================================================================
  // Vector scrub write-back
  // ==========================================================================

  // The corrected vectors are written back one chunk at a time. Each further
  // chunk is read again, so only one corrected vector is ever held.
  logic                       vec_scrub_first_q;
  logic [   VectorChunks-1:0] vec_fix_candidates;
  logic [VectorChunkIdxW-1:0] vec_fix_chunk_next;
  logic [          Slots-1:0] vec_fix_data_q;
  logic [          Slots-1:0] vec_fix_data_next;
  logic [      VecCheckW-1:0] vec_fix_check;

  assign vec_scrub_fresh = (vec_scrub_state_q == VSCRUB_CHECK) && stage_advance && scrub_p10;
  assign vec_scrub_report = vec_scrub_fresh && vec_scrub_first_q;
  assign vec_fix_candidates = vec_scrub_first_q ? vec_single_error_p10 :
                                                  (vec_fix_pending_q & vec_single_error_p10);
  assign vec_fix_next = vec_fix_candidates & ~(vec_fix_candidates - 1'b1);

  always_comb begin
    vec_fix_chunk_next = '0;
    vec_fix_data_next  = '0;
    for (int c = 0; c < VectorChunks; c++) begin
      if (vec_fix_next[c]) begin
        vec_fix_chunk_next = VectorChunkIdxW'(c);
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
      if (scrub_start) begin
        vec_scrub_first_q <= 1'b1;
        vec_fix_stale_q   <= '0;
      end else begin
        if (vec_scrub_fresh) begin
          vec_scrub_first_q <= 1'b0;
          vec_fix_pending_q <= vec_fix_candidates & ~vec_fix_next;
        end
        for (int c = 0; c < VectorChunks; c++) begin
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
    for (int c = 0; c < VectorChunks; c++) begin
      vector_and &= vec_data_p10[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_resolve_error_p11 <= 1'b0;
    end else if (pipe_en) begin
      tile_resolve_error_p11 <= tag_p10_hdr_valid &&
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

  // A read also compares the stored vector with the candidate it replaces,
  // so the lane can confirm a match of the previous candidate in the same
  // slot. Before the first read of a chunk the candidate is unknown and the
  // read answers not equal.
  for (genvar c = 0; c < VectorChunks; c++) begin : g_response
    logic respond;
    logic stored_bit;
    logic candidate_valid_q;
    logic compare_now;

    assign respond     = pipe_en && (vec_op_p10[c] != VEC_NOP);
    assign stored_bit  = vec_data_p10[c][set_slot_p10[c]];
    assign compare_now = (vec_op_p10[c] == VEC_COMPARE) ||
                         (vec_op_p10[c] == VEC_READ_SET && candidate_valid_q);

    assign vec_engine_read_p10[c] = respond && (vec_op_p10[c] != VEC_WRITE);

    always_ff @(posedge clk) begin
      if (respond && (vec_op_p10[c] == VEC_READ_SET)) begin
        candidate_q[c]                  <= vec_data_p10[c];
        candidate_q[c][set_slot_p10[c]] <= set_value_p10[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        candidate_valid_q <= 1'b0;
      end else if (respond && (vec_op_p10[c] == VEC_READ_SET)) begin
        candidate_valid_q <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tile_engine_vec_rsp[c] <= '0;
      end else begin
        tile_engine_vec_rsp[c].valid <= respond;
        if (respond) begin
          tile_engine_vec_rsp[c].equal <= compare_now && (vec_data_p10[c] == candidate_q[c]);
          tile_engine_vec_rsp[c].changed <= (vec_op_p10[c] == VEC_READ_SET) &&
                                            (stored_bit != set_value_p10[c]);
          tile_engine_vec_rsp[c].uncorrectable <= (vec_op_p10[c] != VEC_WRITE) &&
                                                  (vec_double_error_p10[c]);
        end
      end
    end
  end

endmodule

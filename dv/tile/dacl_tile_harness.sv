// ============================================================================
// dacl_tile_harness.sv : tile testbench wrapper with stall and p6 register
// ============================================================================

module dacl_tile_harness
  import dacl_pkg::*;
#(
    parameter int unsigned TileIndex    = 1,
    parameter int unsigned VectorChunks = TileChunks
) (
    input logic clk,
    input logic rst_n,
    input logic stall,

    // Slot offered to p6, taken on an enabled edge
    input  lookup_key_t slot_key,
    input  pipe_tag_t   slot_tag,
    output logic        pipe_en,

    input  profile_e  [      1:0] engine_tile_profile,
    output logic      [Slots-1:0] tile_resolve_vector_p11,
    output logic                  tile_resolve_error_p11,
    output pipe_tag_t             tile_resolve_tag_p11,

    input  chunk_req_t [VectorChunks-1:0] engine_tile_chunk_req,
    output chunk_rsp_t [VectorChunks-1:0] tile_engine_chunk_rsp,
    input  vec_req_t   [VectorChunks-1:0] engine_tile_vec_req,
    output logic                          engine_tile_vec_go,
    output logic                          tile_engine_vec_slot,
    output logic       [VectorChunks-1:0] tile_engine_vec_busy,
    output vec_rsp_t   [VectorChunks-1:0] tile_engine_vec_rsp,

    output logic             tile_top_init_done,
    input  scrub_req_t       scrub_tile_req,
    output tile_scrub_rsp_t  tile_scrub_rsp,
    input  logic             epoch_unit_resync_busy,
    input  err_inject_t      regs_unit_inject,
    output logic             tile_regs_inject_done,
    output tile_err_report_t tile_regs_err
);

  lookup_key_t key_p6;
  pipe_tag_t   tag_p6;

  // The enable is a flop, as in the block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_en <= 1'b0;
    end else begin
      pipe_en <= !stall;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_p6 <= '0;
      tag_p6 <= '0;
    end else if (pipe_en) begin
      key_p6 <= slot_key;
      tag_p6 <= slot_tag;
    end
  end

  // Engine side of the take, from the tile's flags and the request
  logic vec_pending;
  logic vec_busy_wait;

  always_comb begin
    vec_pending   = 1'b0;
    vec_busy_wait = 1'b0;
    for (int c = 0; c < VectorChunks; c++) begin
      vec_pending   |= engine_tile_vec_req[c].op != VEC_NOP;
      vec_busy_wait |= tile_engine_vec_busy[c] &&
                       (engine_tile_vec_req[c].op inside {VEC_WRITE, VEC_COMPARE});
    end
  end

  assign engine_tile_vec_go = tile_engine_vec_slot && vec_pending && !vec_busy_wait;

  dacl_tile #(
      .VectorChunks(VectorChunks)
  ) u_tile (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (pipe_en),
      .tile_index             (TileIdW'(TileIndex)),
      .range_tile_key_p6      (key_p6),
      .range_tile_tag_p6      (tag_p6),
      .engine_tile_profile    (engine_tile_profile),
      .tile_resolve_vector_p11(tile_resolve_vector_p11),
      .tile_resolve_error_p11 (tile_resolve_error_p11),
      .tile_resolve_tag_p11   (tile_resolve_tag_p11),
      .engine_tile_chunk_req  (engine_tile_chunk_req),
      .tile_engine_chunk_rsp  (tile_engine_chunk_rsp),
      .engine_tile_vec_req    (engine_tile_vec_req),
      .engine_tile_vec_go     (engine_tile_vec_go),
      .tile_engine_vec_slot   (tile_engine_vec_slot),
      .tile_engine_vec_busy   (tile_engine_vec_busy),
      .tile_engine_vec_rsp    (tile_engine_vec_rsp),
      .tile_top_init_done     (tile_top_init_done),
      .scrub_tile_req         (scrub_tile_req),
      .tile_scrub_rsp         (tile_scrub_rsp),
      .epoch_unit_resync_busy (epoch_unit_resync_busy),
      .regs_unit_inject       (regs_unit_inject),
      .tile_regs_inject_done  (tile_regs_inject_done),
      .tile_regs_err          (tile_regs_err)
  );

endmodule

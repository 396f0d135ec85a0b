// ============================================================================
// dacl_tile_vectors_checker.sv : vector port and vector scrub assertions
// ============================================================================

module dacl_tile_vectors_checker
  import dacl_pkg::*;
#(
    parameter int unsigned VectorChunks = dacl_pkg::TileChunks
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pipe_en,
    input logic                        tag_p8_maint_valid,
    input logic                        tag_p8_hdr_valid,
    input logic                        tile_init_done,
    input vec_req_t [VectorChunks-1:0] engine_tile_vec_req,
    input logic                        engine_tile_vec_go,
    input logic                        vec_exec,
    input vec_rsp_t [VectorChunks-1:0] tile_engine_vec_rsp,
    input vec_op_e  [VectorChunks-1:0] vec_op_p9,
    input vec_op_e  [VectorChunks-1:0] vec_op_p10,
    input logic                        scrub_start,
    input logic                        scrub_idle,
    input logic                        scrub_done
);

  logic checks_on;

  // Properties are gated by a flop so that rst_n stays a pure asynchronous
  // reset. The first cycle after reset goes unchecked.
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
  // Engine side
  // ==========================================================================

  logic vec_pending;
  logic vec_candidate_wait;

  // A compare or write waits until the read that loads its candidate has
  // answered, so it never uses the candidate before the load
  always_comb begin
    vec_pending        = 1'b0;
    vec_candidate_wait = 1'b0;
    for (int c = 0; c < VectorChunks; c++) begin
      vec_pending = vec_pending || (engine_tile_vec_req[c].op != VEC_NOP);
      vec_candidate_wait = vec_candidate_wait ||
          ((engine_tile_vec_req[c].op inside {VEC_WRITE, VEC_COMPARE}) &&
           ((vec_op_p9[c] == VEC_READ_SET) || (vec_op_p10[c] == VEC_READ_SET)));
    end
  end

  // The engine decides the take itself and must agree with the tile in every
  // cycle, whether or not the pipeline moves
  assert_go_matches_tile :
  assert property (@(posedge clk) disable iff (!checks_on)
    engine_tile_vec_go == (tag_p8_maint_valid && tile_init_done && vec_pending &&
                           !vec_candidate_wait));

  assume_vec_req_held :
  assume property (@(posedge clk) disable iff (!checks_on) vec_pending && !vec_exec |=> $stable(
      engine_tile_vec_req
  ));

  assume_idle_during_init :
  assume property (@(posedge clk) disable iff (!checks_on) !tile_init_done |-> !vec_pending);

  for (genvar c = 0; c < VectorChunks; c++) begin : g_chunk
    // A WRITE or COMPARE taken while a READ_SET of the same chunk is still
    // before p11 would use the old candidate
    assert_candidate_ready :
    assert property (@(posedge clk) disable iff (!checks_on)
      vec_exec &&
      (engine_tile_vec_req[c].op inside {VEC_WRITE, VEC_COMPARE}) |->
        (vec_op_p9[c] != VEC_READ_SET) && (vec_op_p10[c] != VEC_READ_SET));

    assert_rsp_after_move :
    assert property (@(posedge clk) disable iff (!checks_on) tile_engine_vec_rsp[c].valid |-> $past(
        pipe_en
    ));
  end

  assert_take_in_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
    vec_exec |-> pipe_en && tag_p8_maint_valid && !tag_p8_hdr_valid);

  // ==========================================================================
  // Vector scrub
  // ==========================================================================

  assume_scrub_start_idle :
  assume property (@(posedge clk) disable iff (!checks_on) scrub_start |-> scrub_idle);

  assert_scrub_done_busy :
  assert property (@(posedge clk) disable iff (!checks_on) scrub_done |-> !scrub_idle);

endmodule

bind dacl_tile_vectors dacl_tile_vectors_checker #(
    .VectorChunks(VectorChunks)
) u_vectors_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .pipe_en            (pipe_en),
    .tag_p8_maint_valid (tag_p8_maint_valid),
    .tag_p8_hdr_valid   (tag_p8_hdr_valid),
    .tile_init_done     (tile_init_done),
    .engine_tile_vec_req(engine_tile_vec_req),
    .engine_tile_vec_go (engine_tile_vec_go),
    .vec_exec           (vec_exec),
    .tile_engine_vec_rsp(tile_engine_vec_rsp),
    .vec_op_p9          (vec_op_p9),
    .vec_op_p10         (vec_op_p10),
    .scrub_start        (scrub_start),
    .scrub_idle         (vec_scrub_state_q == VSCRUB_IDLE),
    .scrub_done         (scrub_done)
);

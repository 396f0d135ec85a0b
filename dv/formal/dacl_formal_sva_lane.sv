// ============================================================================
// dacl_formal_sva_lane.sv : concurrent twins of the update lane properties
// ============================================================================

module dacl_update_lane_vector_sva
  import dacl_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                engine_lane_shadow_bank,
    input logic                                                engine_lane_rewrite_rsp,
    input logic                                                engine_lane_clear_shadow,
    input logic                                                engine_lane_adjust,
    input logic        [VecIdW-1:0]                            engine_lane_adjust_inc,
    input logic        [VecIdW-1:0]                            engine_lane_adjust_dec,
    input chunk_rsp_t                                          tile_lane_chunk_rsp,
    input logic                                                lane_tile_wr_en,
    input logic        [       1:0][       1:0]                lane_tile_wr_mask,
    input chunk_word_t                                         lane_tile_wr_data,
    input vec_req_t                                            lane_tile_vec_req,
    input logic                                                tile_lane_vec_take,
    input logic        [       1:0][VecIds-1:0][RefCountW-1:0] count_q,
    input logic        [VecIds-1:0]                            alloc_q,
    input logic                                                reuse_en,
    input logic                                                meta_load_valid_q
);

  // Checks start one cycle after reset. The initial value covers a clock
  // edge at time zero, before any reset, under random initial state. The
  // engine testbench build carries the twins for every case, and the cases
  // that run without them pass +lane_twins_off.
  logic check_en_q;
  logic twins_on;

  initial begin
    check_en_q = 1'b0;
    twins_on   = !$test$plusargs("lane_twins_off");
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_en_q <= 1'b0;
    end else begin
      check_en_q <= twins_on;
    end
  end

  // ==========================================================================
  // Expected counts
  // ==========================================================================

  chunk_word_t                                         rewrite_word_q;
  chunk_word_t                                         rewrite_word_2q;
  logic                                                rewrite_valid_q;
  logic                                                rewrite_valid_2q;
  logic        [       1:0][       1:0]                rewrite_bad_q;
  logic        [       1:0][       1:0]                rewrite_bad_2q;
  logic        [VecIds-1:0][       2:0]                rewrite_up;
  logic        [VecIds-1:0][       2:0]                rewrite_down;
  logic        [       1:0]                            entry_written;
  logic        [       1:0][VecIds-1:0][RefCountW-1:0] count_expected;
  logic        [       1:0][VecIds-1:0][RefCountW-1:0] count_expected_q;
  logic                                                count_known_q;
  logic                                                write_take;
  logic        [VecIdW-1:0]                            write_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_word_q   <= '0;
      rewrite_word_2q  <= '0;
      rewrite_valid_q  <= 1'b0;
      rewrite_valid_2q <= 1'b0;
      rewrite_bad_q    <= '0;
      rewrite_bad_2q   <= '0;
      count_expected_q <= '0;
      count_known_q    <= 1'b0;
    end else begin
      rewrite_word_q   <= tile_lane_chunk_rsp.rd_data;
      rewrite_valid_q  <= engine_lane_rewrite_rsp && tile_lane_chunk_rsp.rd_valid;
      rewrite_bad_q    <= tile_lane_chunk_rsp.rd_uncorrectable;
      rewrite_word_2q  <= rewrite_word_q;
      rewrite_valid_2q <= rewrite_valid_q;
      rewrite_bad_2q   <= rewrite_bad_q;
      count_expected_q <= count_expected;
      count_known_q    <= !meta_load_valid_q && !engine_lane_clear_shadow;
    end
  end

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      entry_written[entry] = lane_tile_wr_en && lane_tile_wr_mask[entry][engine_lane_shadow_bank];
    end
    for (int id = 0; id < VecIds; id++) begin
      rewrite_up[id]   = '0;
      rewrite_down[id] = '0;
      for (int entry = 0; entry < 2; entry++) begin
        if (entry_written[entry] &&
            lane_tile_wr_data[entry][engine_lane_shadow_bank] == VecIdW'(id)) begin
          rewrite_up[id] = rewrite_up[id] + 3'd1;
        end
        if (entry_written[entry] &&
            rewrite_word_2q[entry][engine_lane_shadow_bank] == VecIdW'(id)) begin
          rewrite_down[id] = rewrite_down[id] + 3'd1;
        end
      end
    end
    count_expected = count_q;
    for (int id = 0; id < VecIds; id++) begin
      count_expected[engine_lane_shadow_bank][id] =
          count_q[engine_lane_shadow_bank][id] + RefCountW'(rewrite_up[id]) -
          RefCountW'(rewrite_down[id]);
    end
    if (engine_lane_adjust && engine_lane_adjust_inc != engine_lane_adjust_dec) begin
      count_expected[engine_lane_shadow_bank][engine_lane_adjust_inc] =
          count_expected[engine_lane_shadow_bank][engine_lane_adjust_inc] + 1'b1;
      count_expected[engine_lane_shadow_bank][engine_lane_adjust_dec] =
          count_expected[engine_lane_shadow_bank][engine_lane_adjust_dec] - 1'b1;
    end
  end

  assign write_take = tile_lane_vec_take && lane_tile_vec_req.op == VEC_WRITE;
  assign write_id   = lane_tile_vec_req.id;

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Once a command is known to fit, and in a partial purge, an ID that the
  // shadow bank alone references may be written again
  a_write_free_id :
  assert property (@(posedge clk) disable iff (!check_en_q)
    write_take |-> write_id != '0 && count_q[!engine_lane_shadow_bank][write_id] == '0 &&
                   (reuse_en || count_q[engine_lane_shadow_bank][write_id] == '0) &&
                   !alloc_q[write_id]);

  a_count_moves :
  assert property (@(posedge clk) disable iff (!check_en_q)
    count_known_q |-> count_q == count_expected_q);

  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    a_write_from_rewrite :
    assert property (@(posedge clk) disable iff (!check_en_q)
      entry_written[entry] |-> rewrite_valid_2q &&
          !rewrite_bad_2q[entry][engine_lane_shadow_bank] &&
          lane_tile_wr_data[entry][engine_lane_shadow_bank] !=
          rewrite_word_2q[entry][engine_lane_shadow_bank]);
  end

  // ==========================================================================
  // Activity
  // ==========================================================================

  c_write :
  cover property (@(posedge clk) disable iff (!check_en_q) write_take);

  c_rewrite :
  cover property (@(posedge clk) disable iff (!check_en_q) entry_written != '0);

endmodule

bind dacl_update_lane dacl_update_lane_vector_sva u_vector_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .engine_lane_shadow_bank (engine_lane_shadow_bank),
    .engine_lane_rewrite_rsp (engine_lane_rewrite_rsp),
    .engine_lane_clear_shadow(engine_lane_clear_shadow),
    .engine_lane_adjust      (engine_lane_adjust),
    .engine_lane_adjust_inc  (engine_lane_adjust_inc),
    .engine_lane_adjust_dec  (engine_lane_adjust_dec),
    .tile_lane_chunk_rsp     (tile_lane_chunk_rsp),
    .lane_tile_wr_en         (lane_tile_wr_en),
    .lane_tile_wr_mask       (lane_tile_wr_mask),
    .lane_tile_wr_data       (lane_tile_wr_data),
    .lane_tile_vec_req       (lane_tile_vec_req),
    .tile_lane_vec_take      (tile_lane_vec_take),
    .count_q                 (count_q),
    .alloc_q                 (alloc_q),
    .reuse_en                (reuse_en),
    .meta_load_valid_q       (meta_load_valid)
);

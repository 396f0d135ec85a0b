// ============================================================================
// dacl_update_engine_checker.sv : update lane reference and free-list assertions
// ============================================================================

module dacl_update_engine_checker
  import dacl_pkg::*;
#(
    parameter  int unsigned LaneIds = VecIds,
    localparam int unsigned LaneIdW = $clog2(LaneIds)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   shadow_bank,
    input  logic [1:0][LaneIds-1:0][RefCountW-1:0] count_q,
    input  logic [LaneIds-1:0]                     alloc_q,
    input  logic [LaneIds-1:0]                     free_ids,
    input  logic [LaneIds-1:0]                     pool_ids,
    input  vec_req_t                               vec_req,
    input  logic                                   vec_take,
    input  logic [1:0]                             count_change,
    input  logic [1:0][VecIdW-1:0]                 count_old,
    input  logic [1:0][VecIdW-1:0]                 count_new,
    input  logic                                   writeback,
    input  logic                                   lane_init_done
);

  // ==========================================================================
  // Check enable
  // ==========================================================================

  // Checks start one cycle after reset. The initial value covers a clock edge
  // seen at time zero, when random initial state can hold this flop set
  logic check_en_q;

  initial begin
    check_en_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_en_q <= 1'b0;
    end else begin
      check_en_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Count sums
  // ==========================================================================

  logic [1:0][RefCountW+VecIdW-1:0] count_sum;

  always_comb begin
    count_sum = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int id = 0; id < LaneIds; id++) begin
        count_sum[bank] += (RefCountW + VecIdW)'(count_q[bank][id]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Every bank of a loaded working set points its 256 entries at some ID
  property p_counts_cover_table;
    @(posedge clk) disable iff (!check_en_q)
      writeback |-> count_sum[0] == (RefCountW + VecIdW)'(ChunkValues) &&
                    count_sum[1] == (RefCountW + VecIdW)'(ChunkValues);
  endproperty
  a_counts_cover_table :
  assert property (p_counts_cover_table);

  // A lane of fewer IDs than the package takes only IDs below its own count
  property p_write_id_in_lane;
    @(posedge clk) disable iff (!check_en_q)
      vec_take && vec_req.op == VEC_WRITE |-> 32'(vec_req.id) < LaneIds;
  endproperty
  a_write_id_in_lane :
  assert property (p_write_id_in_lane);

  // A vector is written only into a free ID or one that the shadow bank
  // alone references and gives up, never into one of the active bank
  property p_write_free_only;
    @(posedge clk) disable iff (!check_en_q)
      vec_take && vec_req.op == VEC_WRITE |->
          pool_ids[LaneIdW'(vec_req.id)] && count_q[!shadow_bank][LaneIdW'(vec_req.id)] == '0;
  endproperty
  a_write_free_only :
  assert property (p_write_free_only);

  // The free list never hands out ID 0
  property p_zero_never_free;
    @(posedge clk) disable iff (!check_en_q) !free_ids[0];
  endproperty
  a_zero_never_free :
  assert property (p_zero_never_free);

  // A rewrite points entries only at referenced or newly written IDs
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    property p_rewrite_target_taken;
      @(posedge clk) disable iff (!check_en_q)
        count_change[entry] |-> !free_ids[LaneIdW'(count_new[entry])];
    endproperty
    a_rewrite_target_taken :
    assert property (p_rewrite_target_taken);

    property p_rewrite_ids_in_lane;
      @(posedge clk) disable iff (!check_en_q)
        count_change[entry] |-> 32'(count_old[entry]) < LaneIds && 32'(count_new[entry]) < LaneIds;
    endproperty
    a_rewrite_ids_in_lane :
    assert property (p_rewrite_ids_in_lane);

    property p_no_count_underflow;
      @(posedge clk) disable iff (!check_en_q)
        count_change[entry] |-> count_q[shadow_bank][LaneIdW'(count_old[entry])] != '0;
    endproperty
    a_no_count_underflow :
    assert property (p_no_count_underflow);
  end

  // A written ID stays taken until the command ends
  property p_write_marks_alloc;
    @(posedge clk) disable iff (!check_en_q)
      vec_take && vec_req.op == VEC_WRITE |=> alloc_q[LaneIdW'($past(vec_req.id))];
  endproperty
  a_write_marks_alloc :
  assert property (p_write_marks_alloc);

  // Vector request held until taken
  property p_vec_req_stable;
    @(posedge clk) disable iff (!check_en_q) vec_req.op != VEC_NOP && !vec_take |=> $stable(
        vec_req
    );
  endproperty
  a_vec_req_stable :
  assert property (p_vec_req_stable);

  property p_idle_until_init;
    @(posedge clk) disable iff (!check_en_q) !lane_init_done |-> vec_req.op == VEC_NOP && !writeback;
  endproperty
  a_idle_until_init :
  assert property (p_idle_until_init);

endmodule

bind dacl_update_lane dacl_update_engine_checker #(
    .LaneIds(LaneIds)
) u_update_engine_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .shadow_bank    (engine_lane_shadow_bank),
    .count_q        (count_q),
    .alloc_q        (alloc_q),
    .free_ids       (free_ids),
    .pool_ids       (pool_ids),
    .vec_req        (lane_tile_vec_req),
    .vec_take       (tile_lane_vec_take),
    .count_change   (count_change_q),
    .count_old      (count_old_q),
    .count_new      (count_new_q),
    .writeback      (engine_lane_writeback),
    .lane_init_done (lane_init_done)
);

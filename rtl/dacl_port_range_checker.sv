// ============================================================================
// dacl_port_range_checker.sv : engine port and encoder assertions
// ============================================================================

module dacl_port_range_checker
  import dacl_pkg::*;
#(
    parameter int unsigned ListBoundaries = Boundaries
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pipe_en,
    input lookup_key_t                    range_tile_key_p6,
    input pipe_tag_t                      range_tile_tag_p6,
    input logic                           req_valid,
    input logic                           hold_valid_q,
    input logic                           request_valid,
    input bound_op_e                      request_op,
    input logic                           answer,
    input logic                           rsp_valid,
    input logic                           rsp_present,
    input logic        [   IntervalW-1:0] rsp_lo_index,
    input logic        [BoundaryIdxW-1:0] rsp_position,
    input logic                           rsp_uncorrectable,
    input logic                           epoch_unit_resync,
    input logic                           epoch_unit_resync_busy,
    input logic                           edit_valid_q,
    input logic                           restore_go,
    input logic                           restore_count_go,
    input logic        [BoundaryIdxW-1:0] restore_position,
    input logic        [BoundaryIdxW-1:0] restore_count
);

  // Properties start one cycle after reset, where $past is defined. Gating
  // on this flop instead of disable iff keeps rst_n an asynchronous net. The
  // initial value covers a clock edge seen at time zero before any reset.
  logic past_valid_q;

  initial begin
    past_valid_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Engine port
  // ==========================================================================

  assert_rsp_timing :
  assert property (@(posedge clk) past_valid_q |-> rsp_valid == $past(answer));

  // The engine waits for the response before its next request
  assert_one_request :
  assert property (@(posedge clk) past_valid_q && req_valid |-> !hold_valid_q);

  // A restore answers present for its own record, not for the value
  assert_rsp_order :
  assert property (@(posedge clk) past_valid_q && rsp_valid && !rsp_uncorrectable && $past(
      request_op
  ) != BOUND_RESTORE |-> rsp_position <= rsp_lo_index &&
      rsp_lo_index <= rsp_position + IntervalW'(rsp_present));

  assert_edit_not_in_resync :
  assert property (@(posedge clk)
    past_valid_q |-> !(epoch_unit_resync && request_valid &&
                       request_op inside {BOUND_INSERT, BOUND_REMOVE, BOUND_RESTORE}));

  // Wait bound with every record of the encoder in its repair, four cycles
  // each, and one repair read lost to the request before. The repair stops
  // while a resync runs, so those cycles are not counted.
  localparam int unsigned WaitLimit = 4 * 4 * (ListBoundaries + 1) + 4;

  logic [15:0] wait_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles_q <= '0;
    end else if (!hold_valid_q) begin
      wait_cycles_q <= '0;
    end else if (!epoch_unit_resync_busy) begin
      wait_cycles_q <= wait_cycles_q + 16'd1;
    end
  end

  assert_wait_bound :
  assert property (@(posedge clk) past_valid_q |-> 32'(wait_cycles_q) <= WaitLimit);

  assert_edit_exclusive :
  assert property (@(posedge clk) past_valid_q |-> !(edit_valid_q && epoch_unit_resync));

  // An edit lands one cycle after its response, so no request may look at
  // the list in that cycle
  assert_request_after_edit :
  assert property (@(posedge clk) past_valid_q && edit_valid_q |-> !req_valid);

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  assert_hold_on_stall :
  assert property (@(posedge clk) past_valid_q && !pipe_en |=> !past_valid_q || ($stable(
      range_tile_tag_p6
  ) && $stable(
      range_tile_key_p6
  )));

  assert_interval_top_bit :
  assert property (@(posedge clk)
    past_valid_q && range_tile_tag_p6.hdr_valid |->
      !range_tile_key_p6.v4_chunk[8][7] && !range_tile_key_p6.v4_chunk[9][7] &&
      !range_tile_key_p6.v6_chunk[32][7] && !range_tile_key_p6.v6_chunk[33][7]);

  // A list of ListBoundaries entries has at most ListBoundaries + 1 intervals
  assert_interval_in_list :
  assert property (@(posedge clk)
    past_valid_q && range_tile_tag_p6.hdr_valid && !range_tile_tag_p6.error |->
      32'(range_tile_key_p6.v4_chunk[8]) <= ListBoundaries &&
      32'(range_tile_key_p6.v4_chunk[9]) <= ListBoundaries &&
      32'(range_tile_key_p6.v6_chunk[32]) <= ListBoundaries &&
      32'(range_tile_key_p6.v6_chunk[33]) <= ListBoundaries);

  // The response fields hold no larger value than a full list needs
  if (ListBoundaries < (1 << BoundaryIdxW) - 1) begin : g_short_list
    assert_response_in_list :
    assert property (@(posedge clk)
      past_valid_q && rsp_valid && !rsp_uncorrectable |->
        32'(rsp_lo_index) <= ListBoundaries && 32'(rsp_position) <= ListBoundaries);

    // A restore writes only a record of the list, and a count that fits it
    assert_restore_in_list :
    assert property (@(posedge clk)
      past_valid_q && restore_go |-> 32'(restore_position) <= ListBoundaries &&
        (!restore_count_go || 32'(restore_count) <= ListBoundaries));
  end else begin : g_full_list
    logic unused_restore;
    assign unused_restore = ^{restore_go, restore_count_go, restore_position, restore_count};
  end

endmodule

bind dacl_port_range dacl_port_range_checker #(
    .ListBoundaries(ListBoundaries)
) u_port_range_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pipe_en               (pipe_en),
    .range_tile_key_p6     (range_tile_key_p6),
    .range_tile_tag_p6     (range_tile_tag_p6),
    .req_valid             (engine_range_req.valid),
    .hold_valid_q          (hold_valid_q),
    .request_valid         (engine_req.valid),
    .request_op            (engine_req.op),
    .answer                (engine_answer),
    .rsp_valid             (range_engine_rsp.valid),
    .rsp_present           (range_engine_rsp.present),
    .rsp_lo_index          (range_engine_rsp.lo_index),
    .rsp_position          (range_engine_rsp.position),
    .rsp_uncorrectable     (range_engine_rsp.uncorrectable),
    .epoch_unit_resync     (epoch_unit_resync),
    .epoch_unit_resync_busy(epoch_unit_resync_busy),
    .edit_valid_q          (edit_valid_q),
    .restore_go            (restore_go),
    .restore_count_go      (restore_count_go),
    .restore_position      (restore_position),
    .restore_count         (restore_count)
);

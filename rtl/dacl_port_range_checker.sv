// ============================================================================
// dacl_port_range_checker.sv : boundary list and encoder assertions
// ============================================================================

module dacl_port_range_checker
  import dacl_pkg::*;
(
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             pipe_en,
    input logic        [             1:0][1:0][  Boundaries-1:0][PortW-1:0] bound_value_q,
    input logic        [             1:0][1:0][  Boundaries-1:0][      5:0] bound_check_q,
    input logic        [             1:0][1:0][BoundaryIdxW-1:0]            bound_count_q,
    input logic        [             1:0][1:0][             4:0]            count_check_q,
    input logic        [             1:0][1:0][    Boundaries:0]            record_poisoned_q,
    input lookup_key_t                                                      range_tile_key_p6,
    input pipe_tag_t                                                        range_tile_tag_p6,
    input logic                                                             req_valid,
    input bound_op_e                                                        req_op,
    input logic                                                             rsp_valid,
    input logic                                                             rsp_present,
    input logic        [   IntervalW-1:0]                                   rsp_lo_index,
    input logic        [BoundaryIdxW-1:0]                                   rsp_position,
    input logic                                                             rsp_uncorrectable,
    input logic                                                             epoch_unit_resync,
    input logic                                                             epoch_unit_resync_busy,
    input logic                                                             edit_valid_q,
    input logic                                                             write_back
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
  // Table invariants
  // ==========================================================================

  // Sort order holds on lists whose every record carries its own check bits.
  // An injected data flip breaks it until the repair or the poison mark.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar f = 0; f < 2; f++) begin : g_field
      logic [Boundaries-1:0][5:0] expect_check;
      logic [           4:0]      expect_count_check;
      logic                       list_clean;

      for (genvar i = 0; i < Boundaries; i++) begin : g_enc
        dacl_secded_enc #(
            .DataW(PortW)
        ) u_enc (
            .data (bound_value_q[b][f][i]),
            .check(expect_check[i])
        );
      end

      dacl_secded_enc #(
          .DataW(BoundaryIdxW)
      ) u_count_enc (
          .data (bound_count_q[b][f]),
          .check(expect_count_check)
      );

      assign list_clean = expect_check == bound_check_q[b][f] &&
                          expect_count_check == count_check_q[b][f] &&
                          record_poisoned_q[b][f] == '0;

      // Boundary 0 never enters a list, since interval 0 always starts at 0
      assert_no_zero :
      assert property (@(posedge clk)
        past_valid_q && list_clean && bound_count_q[b][f] != '0 |-> bound_value_q[b][f][0] != '0);

      for (genvar i = 0; i + 1 < Boundaries; i++) begin : g_pair
        assert_sorted :
        assert property (@(posedge clk)
          past_valid_q && list_clean && BoundaryIdxW'(i + 1) < bound_count_q[b][f] |->
            bound_value_q[b][f][i] < bound_value_q[b][f][i+1]);
      end
    end
  end

  // ==========================================================================
  // Engine port
  // ==========================================================================

  assert_rsp_timing :
  assert property (@(posedge clk) past_valid_q |-> rsp_valid == $past(req_valid));

  assert_rsp_order :
  assert property (@(posedge clk)
    past_valid_q && rsp_valid && !rsp_uncorrectable |-> rsp_position <= rsp_lo_index &&
                  rsp_lo_index <= rsp_position + IntervalW'(rsp_present));

  assert_edit_not_in_resync :
  assert property (@(posedge clk)
    past_valid_q |-> !(epoch_unit_resync && req_valid && req_op inside {BOUND_INSERT, BOUND_REMOVE}));

  assert_edit_exclusive :
  assert property (@(posedge clk) past_valid_q |-> !(edit_valid_q && epoch_unit_resync));

  // An edit lands one cycle after its response, so no request may look at
  // the list in that cycle
  assert_request_after_edit :
  assert property (@(posedge clk) past_valid_q && edit_valid_q |-> !req_valid);

  assert_repair_not_in_resync :
  assert property (@(posedge clk) past_valid_q && write_back |-> !epoch_unit_resync_busy);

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

endmodule

bind dacl_port_range dacl_port_range_checker u_port_range_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pipe_en               (pipe_en),
    .bound_value_q         (bound_value_q),
    .bound_check_q         (bound_check_q),
    .bound_count_q         (bound_count_q),
    .count_check_q         (count_check_q),
    .record_poisoned_q     (record_poisoned_q),
    .range_tile_key_p6     (range_tile_key_p6),
    .range_tile_tag_p6     (range_tile_tag_p6),
    .req_valid             (engine_range_req.valid),
    .req_op                (engine_range_req.op),
    .rsp_valid             (range_engine_rsp.valid),
    .rsp_present           (range_engine_rsp.present),
    .rsp_lo_index          (range_engine_rsp.lo_index),
    .rsp_position          (range_engine_rsp.position),
    .rsp_uncorrectable     (range_engine_rsp.uncorrectable),
    .epoch_unit_resync     (epoch_unit_resync),
    .epoch_unit_resync_busy(epoch_unit_resync_busy),
    .edit_valid_q          (edit_valid_q),
    .write_back            (write_back)
);

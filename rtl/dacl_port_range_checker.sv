// ============================================================================
// dacl_port_range_checker.sv : engine port and encoder assertions
// ============================================================================

module dacl_port_range_checker
  import dacl_pkg::*;
#(
    parameter int unsigned ListBoundaries = Boundaries
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  pipe_en,
    input lookup_key_t                                           range_tile_key_p6,
    input pipe_tag_t                                             range_tile_tag_p6,
    input logic                                                  req_valid,
    input logic                                                  hold_valid_q,
    input logic                                                  request_valid,
    input bound_op_e                                             request_op,
    input port_field_e                                           request_field,
    input logic        [PortW-1:0]                               request_value_hi,
    input logic                                                  answer,
    input logic                                                  rsp_valid,
    input logic                                                  rsp_present,
    input logic        [IntervalW-1:0]                           rsp_lo_index,
    input logic        [BoundaryIdxW-1:0]                        rsp_position,
    input logic                                                  rsp_uncorrectable,
    input logic                                                  epoch_unit_resync,
    input logic                                                  epoch_unit_resync_busy,
    input logic                                                  epoch_unit_shadow_bank,
    input logic                                                  edit_valid_q,
    input logic                                                  edit_insert_q,
    input logic                                                  edit_restore_q,
    input logic                                                  edit_bank_q,
    input logic                                                  edit_field_q,
    input logic        [BoundaryIdxW-1:0]                        edit_position_q,
    input logic        [BoundaryIdxW-1:0]                        edit_count_q,
    input logic        [4:0]                                     edit_count_check_q,
    input logic                                                  restore_go,
    input logic                                                  restore_count_go,
    input logic        [BoundaryIdxW-1:0]                        restore_position,
    input logic        [BoundaryIdxW-1:0]                        restore_count,
    input err_inject_t                                           regs_unit_inject,
    input logic                                                  range_regs_inject_done,
    input logic        [1:0][1:0][ListBoundaries-1:0][PortW-1:0] bound_value,
    input logic        [1:0][1:0][ListBoundaries-1:0][5:0]       bound_check,
    input logic        [1:0][1:0][BoundaryIdxW-1:0]              bound_count,
    input logic        [1:0][1:0][4:0]                           count_check,
    input logic        [1:0][1:0][ListBoundaries:0]              record_marked
);

  localparam int unsigned BoundCheckW = secded_check_w(PortW);
  localparam int unsigned CountCheckW = secded_check_w(BoundaryIdxW);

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

  // Wait bound. A request first waits for the repair of the records with
  // odd parity, at most every record of the encoder at four cycles each,
  // and for one repair read lost to the request before. The offer after
  // that can hand suspect records to the repair port. Their decode takes up
  // to SuspectLimit cycles, derived in dacl_port_bounds_checker, and two
  // more cycles bring the offer that is answered. The repair stops while a
  // resync runs, so those cycles are not counted.
  localparam int unsigned SuspectLimit = 4 * ((4 * (ListBoundaries + 1) + 3) / 3) + 1;
  localparam int unsigned WaitLimit = 4 * 4 * (ListBoundaries + 1) + 4 + SuspectLimit + 2;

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
  // Shadow list of the request
  // ==========================================================================

  // Check bits are encoded again from the table flops, independently of the
  // encoders of the list port
  logic                                       request_dst;
  logic [ListBoundaries-1:0][      PortW-1:0] list_values;
  logic [ListBoundaries-1:0][BoundCheckW-1:0] list_checks;
  logic [ListBoundaries-1:0][BoundCheckW-1:0] list_expect_checks;
  logic [  BoundaryIdxW-1:0]                  list_count;
  logic [   CountCheckW-1:0]                  list_count_check;
  logic [   CountCheckW-1:0]                  list_expect_count_check;
  logic [  BoundaryIdxW-1:0]                  list_count_decoded;
  logic                                       list_count_single;
  logic                                       list_count_double;
  logic [  ListBoundaries:0]                  list_upset;
  logic [  ListBoundaries:0]                  list_marked;

  assign request_dst      = request_field == PORT_FIELD_DST;
  assign list_values      = bound_value[epoch_unit_shadow_bank][request_dst];
  assign list_checks      = bound_check[epoch_unit_shadow_bank][request_dst];
  assign list_count       = bound_count[epoch_unit_shadow_bank][request_dst];
  assign list_count_check = count_check[epoch_unit_shadow_bank][request_dst];
  assign list_marked      = record_marked[epoch_unit_shadow_bank][request_dst];

  for (genvar i = 0; i < ListBoundaries; i++) begin : g_list_enc
    dacl_secded_enc #(
        .DataW(PortW)
    ) u_enc (
        .data (list_values[i]),
        .check(list_expect_checks[i])
    );

    assign list_upset[i] = list_expect_checks[i] != list_checks[i];
  end

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_count_enc (
      .data (list_count),
      .check(list_expect_count_check)
  );

  dacl_secded_dec #(
      .DataW(BoundaryIdxW)
  ) u_count_dec (
      .data          (list_count),
      .check         (list_count_check),
      .data_corrected(list_count_decoded),
      .single_error  (list_count_single),
      .double_error  (list_count_double)
  );

  assign list_upset[ListBoundaries] = list_expect_count_check != list_count_check;

  logic unused_count_errors;
  assign unused_count_errors = list_count_single ^ list_count_double;

  // A record with odd parity or with Hamming bits that do not match its
  // value holds the request until it is repaired or marked
  assert_answer_decodes :
  assert property (@(posedge clk) past_valid_q && answer |-> (list_upset & ~list_marked) == '0);

  // ==========================================================================
  // List edits
  // ==========================================================================

  logic                    answer_edit_q;
  logic                    answer_write_q;
  logic                    answer_insert_q;
  logic                    answer_bank_q;
  logic                    answer_field_q;
  logic [BoundaryIdxW-1:0] answer_position_q;
  logic [BoundaryIdxW-1:0] answer_count_q;
  logic                    answer_inject_data_q;
  logic [BoundaryIdxW-1:0] answer_inject_mask_q;
  logic [BoundaryIdxW-1:0] answer_count_next;
  logic [ CountCheckW-1:0] answer_count_check;
  logic                    count_flip_taken;
  logic [BoundaryIdxW-1:0] expect_edit_count;
  logic [ CountCheckW-1:0] expect_edit_count_check;

  assign answer_count_next = request_op == BOUND_INSERT ? list_count_decoded + BoundaryIdxW'(1) :
                                                          list_count_decoded - BoundaryIdxW'(1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_edit_q  <= 1'b0;
      answer_write_q <= 1'b0;
    end else begin
      answer_edit_q  <= answer && request_op inside {BOUND_INSERT, BOUND_REMOVE};
      answer_write_q <= answer && request_op inside {BOUND_INSERT, BOUND_REMOVE, BOUND_RESTORE};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_insert_q      <= 1'b0;
      answer_bank_q        <= 1'b0;
      answer_field_q       <= 1'b0;
      answer_position_q    <= '0;
      answer_count_q       <= '0;
      answer_inject_data_q <= 1'b0;
      answer_inject_mask_q <= '0;
    end else if (answer) begin
      answer_insert_q      <= request_op == BOUND_INSERT;
      answer_bank_q        <= epoch_unit_shadow_bank;
      answer_field_q       <= request_dst;
      answer_position_q    <= request_value_hi[BoundaryIdxW-1:0];
      answer_count_q       <= answer_count_next;
      answer_inject_data_q <= regs_unit_inject.data;
      answer_inject_mask_q <= regs_unit_inject.flip_mask[BoundaryIdxW-1:0];
    end
  end

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_answer_count_enc (
      .data (answer_count_q),
      .check(answer_count_check)
  );

  // A removal takes an injection on its count word, an insert on its new
  // boundary word
  assign count_flip_taken = range_regs_inject_done && !answer_insert_q;
  assign expect_edit_count =
      answer_count_q ^ ((count_flip_taken && answer_inject_data_q) ?
                        answer_inject_mask_q : '0);
  assign expect_edit_count_check =
      answer_count_check ^ ((count_flip_taken && !answer_inject_data_q) ?
                            CountCheckW'(answer_inject_mask_q) : '0);

  // An insert or removal lands in the shadow list of its field at the
  // position its request carried
  assert_edit_position :
  assert property (@(posedge clk)
    past_valid_q && edit_valid_q && !edit_restore_q |->
      answer_edit_q && edit_insert_q == answer_insert_q && edit_bank_q == answer_bank_q &&
      edit_field_q == answer_field_q && edit_position_q == answer_position_q);

  // The count written is the decoded count at the answer, one up or down
  assert_edit_count :
  assert property (@(posedge clk)
    past_valid_q && edit_valid_q && !edit_restore_q |->
      edit_count_q == expect_edit_count && edit_count_check_q == expect_edit_count_check);

  // An edit request answered uncorrectable applies nothing
  assert_refused_edit_idle :
  assert property (@(posedge clk)
    past_valid_q && rsp_valid && rsp_uncorrectable && answer_write_q |->
      !edit_valid_q && !range_regs_inject_done);

  logic unused_inject;
  assign unused_inject = ^{regs_unit_inject.armed, regs_unit_inject.table_id,
                           regs_unit_inject.tile, regs_unit_inject.flip_mask[7:BoundaryIdxW],
                           request_value_hi[PortW-1:BoundaryIdxW]};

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
    .request_field         (engine_req.field),
    .request_value_hi      (engine_req.value_hi),
    .answer                (engine_answer),
    .rsp_valid             (range_engine_rsp.valid),
    .rsp_present           (range_engine_rsp.present),
    .rsp_lo_index          (range_engine_rsp.lo_index),
    .rsp_position          (range_engine_rsp.position),
    .rsp_uncorrectable     (range_engine_rsp.uncorrectable),
    .epoch_unit_resync     (epoch_unit_resync),
    .epoch_unit_resync_busy(epoch_unit_resync_busy),
    .epoch_unit_shadow_bank(epoch_unit_shadow_bank),
    .edit_valid_q          (edit_valid_q),
    .edit_insert_q         (edit_insert_q),
    .edit_restore_q        (edit_restore_q),
    .edit_bank_q           (edit_bank_q),
    .edit_field_q          (edit_field_q),
    .edit_position_q       (edit_position_q),
    .edit_count_q          (edit_count_q),
    .edit_count_check_q    (edit_count_check_q),
    .restore_go            (restore_go),
    .restore_count_go      (restore_go && restore_is_count),
    .restore_position      (restore_position),
    .restore_count         (restore_count),
    .regs_unit_inject      (regs_unit_inject),
    .range_regs_inject_done(range_regs_inject_done),
    .bound_value           (bound_value),
    .bound_check           (u_port_bounds.bound_check_q),
    .bound_count           (bound_count),
    .count_check           (u_port_bounds.count_check_q),
    .record_marked         (record_marked)
);

// ============================================================================
// dacl_port_range.sv : port to elementary interval encoder
// ============================================================================

module dacl_port_range
  import dacl_pkg::*;
#(
    parameter int unsigned ListBoundaries = dacl_pkg::Boundaries
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    input  hdr_fields_t extract_range_fields_p4,
    input  pipe_tag_t   extract_range_tag_p4,
    output lookup_key_t range_tile_key_p6,
    output pipe_tag_t   range_tile_tag_p6,

    input  bound_req_t engine_range_req,
    output bound_rsp_t range_engine_rsp,

    input logic epoch_unit_resync,
    input logic epoch_unit_resync_busy,
    input logic epoch_unit_shadow_bank,

    input  err_inject_t regs_unit_inject,
    output logic        range_regs_inject_done,
    output err_report_t range_regs_err
);

  localparam int unsigned Fields = 2;
  localparam int unsigned Banks = 2;
  localparam int unsigned BoundCheckW = secded_check_w(PortW);
  localparam int unsigned CountCheckW = secded_check_w(BoundaryIdxW);
  localparam int unsigned RecordIdxW = $clog2(ListBoundaries + 1);

  // The count is held in BoundaryIdxW bits and is also the record index of
  // the count word, so a list holds at most 2**BoundaryIdxW - 1 boundaries
  if (ListBoundaries >= (1 << BoundaryIdxW)) begin : g_boundary_width_check
    $error("BoundaryIdxW cannot hold the boundary count");
  end

  typedef logic [ListBoundaries-1:0] bound_vec_t;
  typedef logic [ListBoundaries-1:0][PortW-1:0] bound_list_t;

  // Number of ones in a run that starts at bit 0. Bit j of the count is set
  // when the run ends inside an odd multiple of 2**j.
  function automatic logic [IntervalW-1:0] run_length(input bound_vec_t run);
    logic [IntervalW-1:0] length;
    length = '0;
    for (int unsigned j = 0; j < IntervalW; j++) begin
      for (int unsigned m = 1; (m << j) <= ListBoundaries; m += 2) begin
        if (run[(m<<j)-1] && (((m + 1) << j) > ListBoundaries || !run[((m+1)<<j)-1])) begin
          length[j] = 1'b1;
        end
      end
    end
    return length;
  endfunction

  function automatic bound_vec_t used_mask(input logic [BoundaryIdxW-1:0] count);
    bound_vec_t mask;
    for (int unsigned i = 0; i < ListBoundaries; i++) begin
      mask[i] = BoundaryIdxW'(i) < count;
    end
    return mask;
  endfunction

  // ==========================================================================
  // Boundary lists
  // ==========================================================================

  bound_list_t [       Banks-1:0][Fields-1:0]                   bound_value;
  logic        [       Banks-1:0][Fields-1:0][BoundaryIdxW-1:0] bound_count;
  logic        [       Banks-1:0][Fields-1:0]                   list_error;
  logic        [       Banks-1:0][Fields-1:0][ListBoundaries:0] record_odd;
  logic        [       Banks-1:0][Fields-1:0][ListBoundaries:0] record_marked;
  logic                                                         engine_offer;
  logic                                                         engine_field;
  bound_list_t                                                  port_values;
  logic        [BoundaryIdxW-1:0]                               port_count;
  logic        [  ListBoundaries:0]                             port_bad;
  logic        [  ListBoundaries:0]                             suspect_records;
  logic                                                         suspect_busy;
  logic                                                         edit_valid_q;
  logic                                                         edit_insert_q;
  logic                                                         edit_restore_q;
  logic                                                         edit_bank_q;
  logic                                                         edit_field_q;
  logic        [BoundaryIdxW-1:0]                               edit_position_q;
  logic        [       PortW-1:0]                               edit_value_q;
  logic        [ BoundCheckW-1:0]                               edit_check_q;
  logic        [BoundaryIdxW-1:0]                               edit_count_q;
  logic        [ CountCheckW-1:0]                               edit_count_check_q;
  logic        [BoundaryIdxW-1:0]                               resync_flip_count;
  logic        [ CountCheckW-1:0]                               resync_flip_check;

  dacl_port_bounds #(
      .ListBoundaries(ListBoundaries),
      .Banks         (Banks),
      .Fields        (Fields),
      .BoundCheckW   (BoundCheckW),
      .CountCheckW   (CountCheckW)
  ) u_port_bounds (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .bounds_range_values           (bound_value),
      .bounds_range_counts           (bound_count),
      .bounds_range_error            (list_error),
      .bounds_range_odd              (record_odd),
      .bounds_range_marked           (record_marked),
      .range_bounds_engine_valid     (engine_offer),
      .range_bounds_engine_field     (engine_field),
      .bounds_range_port_values      (port_values),
      .bounds_range_port_count       (port_count),
      .bounds_range_port_bad         (port_bad),
      .range_bounds_suspect          (suspect_records),
      .bounds_range_suspect_busy     (suspect_busy),
      .range_bounds_edit_valid       (edit_valid_q),
      .range_bounds_edit_insert      (edit_insert_q),
      .range_bounds_edit_restore     (edit_restore_q),
      .range_bounds_edit_bank        (edit_bank_q),
      .range_bounds_edit_field       (edit_field_q),
      .range_bounds_edit_position    (edit_position_q),
      .range_bounds_edit_value       (edit_value_q),
      .range_bounds_edit_check       (edit_check_q),
      .range_bounds_edit_count       (edit_count_q),
      .range_bounds_edit_count_check (edit_count_check_q),
      .range_bounds_resync_flip_count(resync_flip_count),
      .range_bounds_resync_flip_check(resync_flip_check),
      .epoch_unit_resync             (epoch_unit_resync),
      .epoch_unit_resync_busy        (epoch_unit_resync_busy),
      .epoch_unit_shadow_bank        (epoch_unit_shadow_bank),
      .bounds_regs_err               (range_regs_err)
  );

  // ==========================================================================
  // Lookup compare (p5)
  // ==========================================================================

  hdr_fields_t                                fields_p5;
  pipe_tag_t                                  tag_p5;
  bound_vec_t  [Fields-1:0]                   at_or_below_p5;
  logic        [Fields-1:0][       PortW-1:0] lookup_port_p4;
  logic                                       lookup_bank_p4;
  logic                                       lookup_header_p4;
  logic                                       lookup_error_p4;
  bound_list_t [Fields-1:0]                   lookup_value_p4;
  logic        [Fields-1:0][BoundaryIdxW-1:0] lookup_count_p4;
  bound_vec_t  [Fields-1:0]                   lookup_used_p4;
  bound_vec_t  [Fields-1:0]                   at_or_below_p4;
  pipe_tag_t                                  tag_p4;

  assign lookup_port_p4[PORT_FIELD_SRC] = extract_range_fields_p4.src_port;
  assign lookup_port_p4[PORT_FIELD_DST] = extract_range_fields_p4.dst_port;
  assign lookup_bank_p4 = extract_range_tag_p4.epoch[0];
  assign lookup_header_p4 = extract_range_tag_p4.hdr_valid && extract_range_tag_p4.l3 != L3_NONE;

  always_comb begin
    for (int unsigned f = 0; f < Fields; f++) begin
      lookup_value_p4[f] = lookup_bank_p4 ? bound_value[1][f] : bound_value[0][f];
      lookup_count_p4[f] = lookup_bank_p4 ? bound_count[1][f] : bound_count[0][f];
      lookup_used_p4[f]  = used_mask(lookup_count_p4[f]);
      for (int unsigned i = 0; i < ListBoundaries; i++) begin
        at_or_below_p4[f][i] = lookup_used_p4[f][i] && lookup_value_p4[f][i] <= lookup_port_p4[f];
      end
    end
  end

  // The parity is taken in the cycle of the compare, so an upset seen by
  // the compare is also seen by the error bit.
  assign lookup_error_p4 = lookup_header_p4 && (lookup_bank_p4 ? |list_error[1] : |list_error[0]);

  always_comb begin
    tag_p4       = extract_range_tag_p4;
    tag_p4.error = extract_range_tag_p4.error || lookup_error_p4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p5 <= '0;
    end else if (pipe_en) begin
      tag_p5 <= tag_p4;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      fields_p5      <= extract_range_fields_p4;
      at_or_below_p5 <= at_or_below_p4;
    end
  end

  // ==========================================================================
  // Interval encode (p6)
  // ==========================================================================

  logic [IntervalW-1:0] src_interval_p5;
  logic [IntervalW-1:0] dst_interval_p5;

  assign src_interval_p5 = run_length(at_or_below_p5[PORT_FIELD_SRC]);
  assign dst_interval_p5 = run_length(at_or_below_p5[PORT_FIELD_DST]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_tile_tag_p6 <= '0;
    end else if (pipe_en) begin
      range_tile_tag_p6 <= tag_p5;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      range_tile_key_p6 <= make_lookup_key(fields_p5, src_interval_p5, dst_interval_p5);
    end
  end

  // ==========================================================================
  // Engine request hold
  // ==========================================================================

  // A request on a list with a record of odd parity and no mark waits off
  // the list port, so that the repair read of that record is not dropped.
  // It is offered again after a cycle in which the list was clean, and only
  // a marked record refuses it. An unmarked record whose Hamming bits do not
  // match is seen only on the port, so every offer hands the unmarked
  // records that do not match to the repair port as suspects, and a request
  // with suspects waits off the port until their decode.
  logic       [Banks-1:0][Fields-1:0] list_pending;
  logic       [Banks-1:0][Fields-1:0] list_pending_q;
  logic       [Banks-1:0][Fields-1:0] list_marked;
  logic                               shadow_bank;
  bound_req_t                         engine_req;
  bound_req_t                         hold_req_q;
  logic                               hold_valid_q;
  logic                               engine_wait;
  logic                               engine_answer;
  logic                               engine_suspect;

  assign suspect_records = port_bad & ~record_marked[shadow_bank][engine_field];
  assign engine_suspect  = |suspect_records;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned f = 0; f < Fields; f++) begin
        list_pending[b][f] = |(record_odd[b][f] & ~record_marked[b][f]);
        list_marked[b][f]  = |record_marked[b][f];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_pending_q <= '0;
    end else begin
      list_pending_q <= list_pending;
    end
  end

  assign shadow_bank   = epoch_unit_shadow_bank;
  assign engine_req    = hold_valid_q ? hold_req_q : engine_range_req;
  assign engine_field  = engine_req.field == PORT_FIELD_DST;
  assign engine_offer  = engine_req.valid && !list_pending_q[shadow_bank][engine_field] &&
                         !suspect_busy;
  assign engine_answer = engine_offer && !list_pending[shadow_bank][engine_field] &&
                         !engine_suspect;
  assign engine_wait   = engine_req.valid && !engine_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_req_q   <= '0;
    end else begin
      hold_valid_q <= engine_wait;
      if (engine_range_req.valid) begin
        hold_req_q <= engine_range_req;
      end
    end
  end

  // ==========================================================================
  // Engine compare against the shadow bank
  // ==========================================================================

  bound_list_t                    engine_values;
  logic        [BoundaryIdxW-1:0] engine_count;
  logic                           engine_uncorrectable;
  bound_vec_t                     engine_used;
  bound_vec_t                     engine_below;
  bound_vec_t                     engine_equal;
  bound_vec_t                     engine_hi_at_or_below;
  bound_vec_t                     engine_hi_next_equal;
  logic        [       PortW-1:0] engine_hi_next;
  logic                           engine_present;
  logic                           engine_full;
  logic                           engine_on_boundaries;
  logic        [BoundaryIdxW-1:0] engine_position;
  logic                           engine_edit;
  logic                           engine_moved;

  assign engine_hi_next       = engine_req.value_hi + PortW'(1);

  assign engine_values        = port_values;
  assign engine_count         = port_count;
  assign engine_uncorrectable = list_marked[shadow_bank][engine_field];
  assign engine_used          = used_mask(engine_count);

  always_comb begin
    for (int unsigned i = 0; i < ListBoundaries; i++) begin
      engine_below[i] = engine_used[i] && (engine_values[i] < engine_req.value);
      engine_equal[i] = engine_used[i] && (engine_values[i] == engine_req.value);
      engine_hi_at_or_below[i] = engine_used[i] && (engine_values[i] <= engine_req.value_hi);
      engine_hi_next_equal[i] = engine_used[i] && (engine_values[i] == engine_hi_next);
    end
  end

  assign engine_present = |engine_equal;
  assign engine_full = engine_count == BoundaryIdxW'(ListBoundaries);
  assign engine_position = run_length(engine_below);
  assign engine_on_boundaries =
      (engine_req.value == '0 || engine_present) &&
      (engine_req.value_hi == '1 || |engine_hi_next_equal);

  // An insert or a removal carries the position of its probe, at which the
  // port tables are shifted. A list that no longer agrees refuses the edit.
  assign engine_edit  = engine_req.valid && engine_req.op inside {BOUND_INSERT, BOUND_REMOVE};
  assign engine_moved = engine_edit && engine_position != engine_req.value_hi[BoundaryIdxW-1:0];

  // ==========================================================================
  // Restore check against the shadow bank
  // ==========================================================================

  // The restore judges its value against the neighbours that carry no mark.
  // It is answered only while no record of the list waits for its repair.
  logic                    restore_request;
  logic [BoundaryIdxW-1:0] restore_position;
  logic                    restore_position_past;
  logic [  RecordIdxW-1:0] restore_record;
  logic [       PortW-1:0] restore_value;
  logic                    restore_is_count;
  logic [ListBoundaries:0] restore_marked;
  logic                    restore_target_marked;
  logic                    lower_used;
  logic                    upper_used;
  logic [       PortW-1:0] lower_value;
  logic [       PortW-1:0] upper_value;
  logic                    bound_order_ok;
  logic [ListBoundaries:0] count_lower_ok;
  logic [ListBoundaries:0] count_upper_ok;
  logic                    count_order_ok;
  logic [BoundaryIdxW-1:0] restore_count;
  logic                    restore_count_past;
  logic [  RecordIdxW-1:0] restore_count_record;
  logic                    restore_uncorrectable;
  logic                    restore_out_of_order;

  assign restore_request  = engine_req.op == BOUND_RESTORE;
  assign restore_position = engine_req.value_hi[BoundaryIdxW-1:0];
  assign restore_value    = engine_req.value;
  assign restore_count    = engine_req.value[BoundaryIdxW-1:0];
  assign restore_is_count = restore_position == BoundaryIdxW'(ListBoundaries);
  assign restore_marked   = record_marked[shadow_bank][engine_field];

  // Positions and counts past the count record exist only in a list shorter
  // than the field allows. Their indexes are forced to 0 so that no read
  // leaves the list. Such a position holds no mark, and such a count is
  // uncorrectable.
  if (ListBoundaries < (1 << BoundaryIdxW) - 1) begin : g_short_list
    assign restore_position_past = restore_position > BoundaryIdxW'(ListBoundaries);
    assign restore_count_past    = restore_count > BoundaryIdxW'(ListBoundaries);
  end else begin : g_full_list
    assign restore_position_past = 1'b0;
    assign restore_count_past    = 1'b0;
  end

  assign restore_record        = restore_position_past ? '0 : RecordIdxW'(restore_position);
  assign restore_count_record  = restore_count_past ? '0 : RecordIdxW'(restore_count);
  assign restore_target_marked = !restore_position_past && restore_marked[restore_record];

  always_comb begin
    lower_used  = 1'b0;
    upper_used  = 1'b0;
    lower_value = '0;
    upper_value = '0;
    for (int unsigned i = 0; i + 1 < ListBoundaries; i++) begin
      if (BoundaryIdxW'(i + 1) == restore_position) begin
        lower_used  = !restore_marked[i];
        lower_value = engine_values[i];
      end
    end
    for (int unsigned i = 1; i < ListBoundaries; i++) begin
      if (BoundaryIdxW'(i - 1) == restore_position) begin
        upper_used  = !restore_marked[i];
        upper_value = engine_values[i];
      end
    end
  end

  always_comb begin
    if (restore_value == '0) begin
      bound_order_ok = !upper_used || upper_value == '0;
    end else begin
      bound_order_ok = (!lower_used || (lower_value != '0 && lower_value < restore_value)) &&
                       (!upper_used || upper_value == '0 || restore_value < upper_value);
    end
  end

  // Bit n of the lower and upper vectors judges a count of n
  always_comb begin
    count_lower_ok[0]              = 1'b1;
    count_upper_ok[ListBoundaries] = 1'b1;
    for (int unsigned i = 0; i < ListBoundaries; i++) begin
      count_lower_ok[i+1] = engine_values[i] != '0;
      count_upper_ok[i]   = engine_values[i] == '0;
    end
    count_order_ok = restore_marked[ListBoundaries-1:0] == '0 &&
                     count_lower_ok[restore_count_record] && count_upper_ok[restore_count_record];
  end

  assign restore_uncorrectable = restore_is_count && restore_count_past;
  assign restore_out_of_order  = restore_is_count ? !count_order_ok : !bound_order_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_engine_rsp <= '0;
    end else begin
      range_engine_rsp.valid    <= engine_answer;
      range_engine_rsp.lo_index <= run_length(engine_below | engine_equal);
      range_engine_rsp.hi_index <= run_length(engine_hi_at_or_below);
      range_engine_rsp.full     <= engine_full;
      range_engine_rsp.position <= engine_position;
      if (restore_request) begin
        range_engine_rsp.on_boundaries <= !restore_out_of_order;
        range_engine_rsp.present       <= !restore_target_marked;
        range_engine_rsp.uncorrectable <= restore_uncorrectable;
      end else begin
        range_engine_rsp.on_boundaries <= engine_on_boundaries;
        range_engine_rsp.present       <= engine_present;
        range_engine_rsp.uncorrectable <= engine_uncorrectable || engine_moved;
      end
    end
  end

  // ==========================================================================
  // Edit decision and error injection
  // ==========================================================================

  logic                    insert_go;
  logic                    remove_go;
  logic                    restore_go;
  logic                    edit_go;
  logic                    edit_apply_go;
  logic                    edit_insert;
  logic                    edit_remove;
  logic                    restore_bound;
  logic                    restore_count_word;
  logic                    inject_armed;
  logic                    inject_resync;
  logic                    inject_data;
  logic [       PortW-1:0] insert_data_flip;
  logic [ BoundCheckW-1:0] insert_check;
  logic [ BoundCheckW-1:0] insert_check_flip;
  logic [BoundaryIdxW-1:0] new_count;
  logic [BoundaryIdxW-1:0] count_data_flip;
  logic [ CountCheckW-1:0] new_count_check;
  logic [ CountCheckW-1:0] count_check_flip;

  assign insert_go = engine_answer && !epoch_unit_resync &&
                     engine_req.op == BOUND_INSERT &&
                     !engine_present && !engine_full &&
                     engine_req.value != '0 && !engine_uncorrectable;
  assign remove_go = engine_answer && !epoch_unit_resync &&
                     engine_req.op == BOUND_REMOVE &&
                     engine_present && !engine_uncorrectable;
  assign restore_go = engine_answer && !epoch_unit_resync && restore_request &&
                      restore_target_marked && !restore_uncorrectable && !restore_out_of_order;
  assign edit_go = insert_go || remove_go || restore_go;
  assign edit_apply_go = edit_go && !engine_moved;

  // The edit data is loaded at every offer and follows the request's op,
  // because only edit_valid_q makes the lists use it. This keeps the
  // answer, with its list decode and position check, off the enables and
  // the data of the edit registers.
  assign edit_insert        = engine_req.op == BOUND_INSERT;
  assign edit_remove        = engine_req.op == BOUND_REMOVE;
  assign restore_bound      = restore_request && !restore_is_count;
  assign restore_count_word = restore_request && restore_is_count;

  // An insert takes the flip on the new boundary word and a removal on the
  // count word, because a removal writes no new boundary. A restore takes it
  // on the record it writes, and a resync on the source-port count.
  assign inject_armed  = regs_unit_inject.armed && regs_unit_inject.table_id == TBL_BOUNDARY;
  assign inject_resync = epoch_unit_resync && inject_armed;
  assign inject_data   = inject_armed && regs_unit_inject.data;

  assign insert_data_flip = (inject_data && (edit_insert || restore_bound)) ?
                            PortW'(regs_unit_inject.flip_mask) : '0;
  assign insert_check_flip = (inject_armed && !inject_data && (edit_insert || restore_bound)) ?
                             BoundCheckW'(regs_unit_inject.flip_mask) : '0;
  assign count_data_flip = (inject_data && (edit_remove || restore_count_word ||
                                            epoch_unit_resync)) ?
                           BoundaryIdxW'(regs_unit_inject.flip_mask) : '0;
  assign count_check_flip = (inject_armed && !inject_data &&
                             (edit_remove || restore_count_word || epoch_unit_resync)) ?
                            CountCheckW'(regs_unit_inject.flip_mask) : '0;
  assign resync_flip_count = inject_resync ? count_data_flip : '0;
  assign resync_flip_check = inject_resync ? count_check_flip : '0;

  logic unused_inject_tile;
  assign unused_inject_tile = ^regs_unit_inject.tile;

  always_comb begin
    if (restore_request) begin
      new_count = restore_count;
    end else if (edit_insert) begin
      new_count = engine_count + BoundaryIdxW'(1);
    end else begin
      new_count = engine_count - BoundaryIdxW'(1);
    end
  end

  dacl_secded_enc #(
      .DataW(PortW)
  ) u_insert_enc (
      .data (engine_req.value),
      .check(insert_check)
  );

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_count_enc (
      .data (new_count),
      .check(new_count_check)
  );

  // ==========================================================================
  // Edit request, applied by the lists in the next cycle
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_valid_q       <= 1'b0;
      edit_insert_q      <= 1'b0;
      edit_restore_q     <= 1'b0;
      edit_bank_q        <= 1'b0;
      edit_field_q       <= 1'b0;
      edit_position_q    <= '0;
      edit_value_q       <= '0;
      edit_check_q       <= '0;
      edit_count_q       <= '0;
      edit_count_check_q <= '0;
    end else begin
      edit_valid_q <= edit_apply_go;
      if (engine_offer) begin
        edit_insert_q      <= edit_insert;
        edit_restore_q     <= restore_request;
        edit_bank_q        <= shadow_bank;
        edit_field_q       <= engine_field;
        edit_position_q    <= restore_request ? restore_position : engine_position;
        edit_value_q       <= engine_req.value ^ insert_data_flip;
        edit_check_q       <= insert_check ^ insert_check_flip;
        edit_count_q       <= new_count ^ count_data_flip;
        edit_count_check_q <= new_count_check ^ count_check_flip;
      end
    end
  end

  // The flip goes with the edit, so its done pulse comes with the edit too.
  // This keeps the list compare off the path to the register block.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_regs_inject_done <= 1'b0;
    end else begin
      range_regs_inject_done <= inject_armed && (epoch_unit_resync || edit_apply_go);
    end
  end

endmodule

// ============================================================================
// dacl_port_range.sv : port to elementary interval encoder
// ============================================================================

module dacl_port_range
  import dacl_pkg::*;
(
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
  localparam int unsigned Records = Boundaries + 1;
  localparam int unsigned CountRecord = Boundaries;
  localparam int unsigned BoundCheckW = secded_check_w(PortW);
  localparam int unsigned CountCheckW = secded_check_w(BoundaryIdxW);
  localparam int unsigned RecordAddrW = BoundaryIdxW + 2;
  localparam int unsigned SweepAddrW = RecordAddrW;
  localparam int unsigned RepairHold = 3;
  localparam int unsigned HoldW = 2;

  typedef logic [Boundaries-1:0] bound_vec_t;
  typedef logic [Records-1:0] record_vec_t;
  typedef logic [Boundaries-1:0][PortW-1:0] bound_list_t;
  typedef logic [Boundaries-1:0][BoundCheckW-1:0] check_list_t;

  typedef struct packed {
    logic                    bank;
    logic                    field;
    logic [BoundaryIdxW-1:0] entry;
  } record_addr_t;

  // Number of ones in a run that starts at bit 0. Bit j of the count is set
  // when the run ends inside an odd multiple of 2**j.
  function automatic logic [IntervalW-1:0] run_length(input bound_vec_t run);
    logic [IntervalW-1:0] length;
    length = '0;
    for (int unsigned j = 0; j < IntervalW; j++) begin
      for (int unsigned m = 1; (m << j) <= Boundaries; m += 2) begin
        if (run[(m<<j)-1] && (((m + 1) << j) > Boundaries || !run[((m+1)<<j)-1])) begin
          length[j] = 1'b1;
        end
      end
    end
    return length;
  endfunction

  function automatic bound_vec_t used_mask(input logic [BoundaryIdxW-1:0] count);
    bound_vec_t mask;
    for (int unsigned i = 0; i < Boundaries; i++) begin
      mask[i] = BoundaryIdxW'(i) < count;
    end
    return mask;
  endfunction

  // ==========================================================================
  // Boundary tables
  // ==========================================================================

  // Records 0 to 126 of a list are its boundaries and record 127 its count
  bound_list_t [Banks-1:0][Fields-1:0]                   bound_value_q;
  check_list_t [Banks-1:0][Fields-1:0]                   bound_check_q;
  logic        [Banks-1:0][Fields-1:0][BoundaryIdxW-1:0] bound_count_q;
  logic        [Banks-1:0][Fields-1:0][ CountCheckW-1:0] count_check_q;
  record_vec_t [Banks-1:0][Fields-1:0]                   record_odd;
  record_vec_t [Banks-1:0][Fields-1:0]                   record_bad_q;
  record_vec_t [Banks-1:0][Fields-1:0]                   record_poisoned_q;
  logic        [Banks-1:0][Fields-1:0]                   list_error;
  logic        [Banks-1:0][Fields-1:0]                   list_written;

  // Parity of every record, and the lists a lookup or an edit must not trust
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned f = 0; f < Fields; f++) begin
        for (int unsigned i = 0; i < Boundaries; i++) begin
          record_odd[b][f][i] = ^{bound_value_q[b][f][i], bound_check_q[b][f][i]};
        end
        record_odd[b][f][CountRecord] = ^{bound_count_q[b][f], count_check_q[b][f]};
        list_error[b][f] = |(record_odd[b][f] | record_poisoned_q[b][f]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_bad_q <= '0;
    end else begin
      record_bad_q <= record_odd;
    end
  end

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
      lookup_value_p4[f] = lookup_bank_p4 ? bound_value_q[1][f] : bound_value_q[0][f];
      lookup_count_p4[f] = lookup_bank_p4 ? bound_count_q[1][f] : bound_count_q[0][f];
      lookup_used_p4[f]  = used_mask(lookup_count_p4[f]);
      for (int unsigned i = 0; i < Boundaries; i++) begin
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
  // Engine compare against the shadow bank
  // ==========================================================================

  logic                           shadow_bank;
  logic                           engine_field;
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

  assign shadow_bank    = epoch_unit_shadow_bank;
  assign engine_field   = engine_range_req.field == PORT_FIELD_DST;
  assign engine_hi_next = engine_range_req.value_hi + PortW'(1);

  // One list port serves the edit in the cycle after its request, else the
  // engine request, else the repair read, which is dropped when it loses
  logic                           edit_valid_q;
  logic                           edit_bank_q;
  logic                           edit_field_q;
  logic                           port_bank;
  logic                           port_field;
  logic                           port_taken;
  bound_list_t                    port_values;
  check_list_t                    port_checks;
  logic        [BoundaryIdxW-1:0] port_count;
  logic        [ CountCheckW-1:0] port_count_check;

  record_addr_t                    read_addr_q;

  assign port_taken = edit_valid_q || engine_range_req.valid;

  always_comb begin
    if (edit_valid_q) begin
      port_bank  = edit_bank_q;
      port_field = edit_field_q;
    end else if (engine_range_req.valid) begin
      port_bank  = shadow_bank;
      port_field = engine_field;
    end else begin
      port_bank  = read_addr_q.bank;
      port_field = read_addr_q.field;
    end
    port_values      = bound_value_q[port_bank][port_field];
    port_checks      = bound_check_q[port_bank][port_field];
    port_count       = bound_count_q[port_bank][port_field];
    port_count_check = count_check_q[port_bank][port_field];
  end

  assign engine_values        = port_values;
  assign engine_count         = port_count;
  assign engine_uncorrectable = list_error[shadow_bank][engine_field];
  assign engine_used          = used_mask(engine_count);

  always_comb begin
    for (int unsigned i = 0; i < Boundaries; i++) begin
      engine_below[i] = engine_used[i] && (engine_values[i] < engine_range_req.value);
      engine_equal[i] = engine_used[i] && (engine_values[i] == engine_range_req.value);
      engine_hi_at_or_below[i] = engine_used[i] && (engine_values[i] <= engine_range_req.value_hi);
      engine_hi_next_equal[i] = engine_used[i] && (engine_values[i] == engine_hi_next);
    end
  end

  assign engine_present = |engine_equal;
  assign engine_full = engine_count == BoundaryIdxW'(Boundaries);
  assign engine_position = run_length(engine_below);
  assign engine_on_boundaries =
      (engine_range_req.value == '0 || engine_present) &&
      (engine_range_req.value_hi == '1 || |engine_hi_next_equal);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_engine_rsp <= '0;
    end else begin
      range_engine_rsp.valid         <= engine_range_req.valid;
      range_engine_rsp.on_boundaries <= engine_on_boundaries;
      range_engine_rsp.lo_index      <= run_length(engine_below | engine_equal);
      range_engine_rsp.hi_index      <= run_length(engine_hi_at_or_below);
      range_engine_rsp.present       <= engine_present;
      range_engine_rsp.full          <= engine_full;
      range_engine_rsp.position      <= engine_position;
      range_engine_rsp.uncorrectable <= engine_uncorrectable;
    end
  end

  // ==========================================================================
  // Edit decision and error injection
  // ==========================================================================

  logic                    insert_go;
  logic                    remove_go;
  logic                    edit_go;
  logic                    inject_hit;
  logic                    inject_data;
  logic [       PortW-1:0] insert_data_flip;
  logic [ BoundCheckW-1:0] insert_check;
  logic [ BoundCheckW-1:0] insert_check_flip;
  logic [BoundaryIdxW-1:0] new_count;
  logic [BoundaryIdxW-1:0] count_data_flip;
  logic [ CountCheckW-1:0] new_count_check;
  logic [ CountCheckW-1:0] count_check_flip;

  assign insert_go = engine_range_req.valid && !epoch_unit_resync &&
                     engine_range_req.op == BOUND_INSERT &&
                     !engine_present && !engine_full &&
                     engine_range_req.value != '0 && !engine_uncorrectable;
  assign remove_go = engine_range_req.valid && !epoch_unit_resync &&
                     engine_range_req.op == BOUND_REMOVE &&
                     engine_present && !engine_uncorrectable;
  assign edit_go = insert_go || remove_go;

  // An insert takes the flip on the new boundary word and a removal on the
  // count word, because a removal writes no new boundary.
  assign inject_hit = edit_go && regs_unit_inject.armed &&
                      regs_unit_inject.table_id == TBL_BOUNDARY;
  assign inject_data = inject_hit && regs_unit_inject.data;

  assign insert_data_flip = (inject_data && insert_go) ? PortW'(regs_unit_inject.flip_mask) : '0;
  assign insert_check_flip = (inject_hit && !inject_data && insert_go) ?
                             BoundCheckW'(regs_unit_inject.flip_mask) : '0;
  assign count_data_flip = (inject_data && remove_go) ?
                           BoundaryIdxW'(regs_unit_inject.flip_mask) : '0;
  assign count_check_flip = (inject_hit && !inject_data && remove_go) ?
                            CountCheckW'(regs_unit_inject.flip_mask) : '0;

  logic unused_inject_tile;
  assign unused_inject_tile = ^regs_unit_inject.tile;

  assign new_count = insert_go ? engine_count + BoundaryIdxW'(1) : engine_count - BoundaryIdxW'(1);

  dacl_secded_enc #(
      .DataW(PortW)
  ) u_insert_enc (
      .data (engine_range_req.value),
      .check(insert_check)
  );

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_count_enc (
      .data (new_count),
      .check(new_count_check)
  );

  // ==========================================================================
  // Edit apply (cycle after the request)
  // ==========================================================================

  logic                    edit_insert_q;
  logic [BoundaryIdxW-1:0] edit_position_q;
  logic [       PortW-1:0] edit_value_q;
  logic [ BoundCheckW-1:0] edit_check_q;
  logic [BoundaryIdxW-1:0] edit_count_q;
  logic [ CountCheckW-1:0] edit_count_check_q;
  logic                    edit_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_valid_q       <= 1'b0;
      edit_insert_q      <= 1'b0;
      edit_bank_q        <= 1'b0;
      edit_field_q       <= 1'b0;
      edit_position_q    <= '0;
      edit_value_q       <= '0;
      edit_check_q       <= '0;
      edit_count_q       <= '0;
      edit_count_check_q <= '0;
    end else begin
      edit_valid_q <= edit_go;
      if (edit_go) begin
        edit_insert_q      <= insert_go;
        edit_bank_q        <= shadow_bank;
        edit_field_q       <= engine_field;
        edit_position_q    <= engine_position;
        edit_value_q       <= engine_range_req.value ^ insert_data_flip;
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
      range_regs_inject_done <= inject_hit;
    end
  end

  // A resync in the same cycle wins. The engine never overlaps the two.
  assign edit_apply = edit_valid_q && !epoch_unit_resync;

  // ==========================================================================
  // Repair port and sweep
  // ==========================================================================

  // Select (s0), read (s1), decode and write back (s2). A bad flag wins over
  // the sweep. After a repair is issued the next repair waits until the
  // written record's flag has been registered again, so that one upset is
  // decoded and counted once.
  record_vec_t  [     Banks-1:0][Fields-1:0]                   repair_candidate;
  logic         [     Banks-1:0][Fields-1:0]                   list_candidate;
  logic         [     Banks-1:0][Fields-1:0][BoundaryIdxW-1:0] list_lowest;
  logic                                                        repair_want;
  record_addr_t                                                repair_addr;
  logic                                                        scan_allowed;
  logic                                                        repair_issue;
  logic                                                        sweep_issue;
  logic         [     HoldW-1:0]                               repair_hold_q;
  logic         [SweepAddrW-1:0]                               sweep_addr_q;

  always_comb begin
    repair_want = 1'b0;
    repair_addr = '0;
    for (int b = Banks - 1; b >= 0; b--) begin
      for (int f = Fields - 1; f >= 0; f--) begin
        repair_candidate[b][f] = record_bad_q[b][f] & ~record_poisoned_q[b][f];
        list_candidate[b][f]   = |repair_candidate[b][f];
        list_lowest[b][f]      = '0;
        for (int r = Records - 1; r >= 0; r--) begin
          if (repair_candidate[b][f][r]) begin
            list_lowest[b][f] = BoundaryIdxW'(r);
          end
        end
        if (list_candidate[b][f]) begin
          repair_want = 1'b1;
          repair_addr = '{bank: 1'(b), field: 1'(f), entry: list_lowest[b][f]};
        end
      end
    end
  end

  assign scan_allowed = !epoch_unit_resync_busy && !epoch_unit_resync;
  assign repair_issue = scan_allowed && repair_want && repair_hold_q == '0;
  assign sweep_issue  = scan_allowed && !repair_issue;

  logic         read_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_hold_q <= '0;
      sweep_addr_q  <= '0;
      read_valid_q  <= 1'b0;
      read_addr_q   <= '0;
    end else begin
      read_valid_q <= repair_issue || sweep_issue;
      if (repair_issue) begin
        repair_hold_q <= HoldW'(RepairHold);
        read_addr_q   <= repair_addr;
      end else begin
        if (repair_hold_q != '0) begin
          repair_hold_q <= repair_hold_q - HoldW'(1);
        end
        if (sweep_issue) begin
          sweep_addr_q <= sweep_addr_q + SweepAddrW'(1);
          read_addr_q  <= record_addr_t'(sweep_addr_q);
        end
      end
    end
  end

  // Read (s1)
  logic [      PortW-1:0] read_value;
  logic [BoundCheckW-1:0] read_check;
  logic                   read_is_count;

  assign read_is_count = read_addr_q.entry == BoundaryIdxW'(CountRecord);

  always_comb begin
    if (read_is_count) begin
      read_value = PortW'(port_count);
      read_check = BoundCheckW'(port_count_check);
    end else begin
      read_value = port_values[read_addr_q.entry];
      read_check = port_checks[read_addr_q.entry];
    end
  end

  logic                           check_valid_q;
  record_addr_t                   check_addr_q;
  logic                           check_is_count_q;
  logic                           check_stale_q;
  logic         [      PortW-1:0] check_value_q;
  logic         [BoundCheckW-1:0] check_check_q;
  logic                           read_stale;
  logic                           write_back;
  record_addr_t                   write_addr;

  // A read that lost the list port, or in a cycle that writes its list or
  // its record by the previous write-back, has seen a word that is wrong or
  // about to change
  assign read_stale = port_taken || list_written[read_addr_q.bank][read_addr_q.field] ||
                      (write_back && write_addr == read_addr_q) || epoch_unit_resync_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q    <= 1'b0;
      check_addr_q     <= '0;
      check_is_count_q <= 1'b0;
      check_stale_q    <= 1'b0;
      check_value_q    <= '0;
      check_check_q    <= '0;
    end else begin
      check_valid_q <= read_valid_q;
      if (read_valid_q) begin
        check_addr_q     <= read_addr_q;
        check_is_count_q <= read_is_count;
        check_stale_q    <= read_stale;
        check_value_q    <= read_value;
        check_check_q    <= read_check;
      end
    end
  end

  // Decode and write back (s2)
  logic [       PortW-1:0] fixed_value;
  logic                    value_single;
  logic                    value_double;
  logic [BoundaryIdxW-1:0] fixed_count;
  logic                    count_single;
  logic                    count_double;
  logic [ BoundCheckW-1:0] fixed_value_check;
  logic [ CountCheckW-1:0] fixed_count_check;
  logic                    check_single;
  logic                    check_double;
  logic                    check_stale;
  logic                    poison;
  logic                    poisoned_before;

  dacl_secded_dec #(
      .DataW(PortW)
  ) u_value_dec (
      .data          (check_value_q),
      .check         (check_check_q),
      .data_corrected(fixed_value),
      .single_error  (value_single),
      .double_error  (value_double)
  );

  dacl_secded_dec #(
      .DataW(BoundaryIdxW)
  ) u_count_dec (
      .data          (check_value_q[BoundaryIdxW-1:0]),
      .check         (check_check_q[CountCheckW-1:0]),
      .data_corrected(fixed_count),
      .single_error  (count_single),
      .double_error  (count_double)
  );

  dacl_secded_enc #(
      .DataW(PortW)
  ) u_value_enc (
      .data (fixed_value),
      .check(fixed_value_check)
  );

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_fixed_count_enc (
      .data (fixed_count),
      .check(fixed_count_check)
  );

  logic unused_count_high;
  assign unused_count_high = ^{check_value_q[PortW-1:BoundaryIdxW],
                               check_check_q[BoundCheckW-1:CountCheckW]};

  assign check_single = check_is_count_q ? count_single : value_single;
  assign check_double = check_is_count_q ? count_double : value_double;
  // An edit takes the shared write data, so it drops any write-back
  assign check_stale = check_stale_q || list_written[check_addr_q.bank][check_addr_q.field] ||
                       edit_apply || epoch_unit_resync_busy;
  assign write_back = check_valid_q && check_single && !check_stale;
  assign poison = check_valid_q && check_double && !check_stale;
  assign write_addr = check_addr_q;
  assign poisoned_before =
      record_poisoned_q[check_addr_q.bank][check_addr_q.field][check_addr_q.entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_regs_err <= '0;
    end else begin
      range_regs_err.correctable         <= write_back;
      range_regs_err.uncorrectable       <= poison && !poisoned_before;
      range_regs_err.corrected_count     <= ErrReportCountW'(write_back);
      range_regs_err.uncorrectable_count <= ErrReportCountW'(poison && !poisoned_before);
      range_regs_err.table_id            <= TBL_BOUNDARY;
      range_regs_err.address             <= 16'(check_addr_q);
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================

  // Shared write data. An edit shifts the list on the port, and otherwise a
  // write-back replaces one record.
  bound_list_t                    write_value;
  check_list_t                    write_check;
  bound_vec_t                     entry_write;
  logic                           count_write;
  logic        [BoundaryIdxW-1:0] write_count;
  logic        [ CountCheckW-1:0] write_count_check;

  always_comb begin
    for (int unsigned i = 0; i < Boundaries; i++) begin
      if (!edit_apply) begin
        entry_write[i] = write_back && write_addr.entry == BoundaryIdxW'(i);
        write_value[i] = fixed_value;
        write_check[i] = fixed_value_check;
      end else begin
        entry_write[i] = BoundaryIdxW'(i) >= edit_position_q;
        if (!edit_insert_q) begin
          write_value[i] = (i + 1 < Boundaries) ? port_values[(i+1)%Boundaries] : '0;
          write_check[i] = (i + 1 < Boundaries) ? port_checks[(i+1)%Boundaries] : '0;
        end else if (BoundaryIdxW'(i) == edit_position_q) begin
          write_value[i] = edit_value_q;
          write_check[i] = edit_check_q;
        end else begin
          write_value[i] = (i > 0) ? port_values[(i+Boundaries-1)%Boundaries] : '0;
          write_check[i] = (i > 0) ? port_checks[(i+Boundaries-1)%Boundaries] : '0;
        end
      end
    end
    count_write = edit_apply || (write_back && write_addr.entry == BoundaryIdxW'(CountRecord));
    write_count = edit_apply ? edit_count_q : fixed_count;
    write_count_check = edit_apply ? edit_count_check_q : fixed_count_check;
  end

  // A resync copies the active bank into the shadow bank. Otherwise the
  // shared write data goes to the list of the edit or the write-back, which
  // never coincide.
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar f = 0; f < Fields; f++) begin : g_field
      localparam int unsigned Other = Banks - 1 - b;

      logic list_resync;
      logic list_edit;
      logic list_target;
      logic list_poison;

      assign list_resync = epoch_unit_resync && shadow_bank == 1'(b);
      assign list_edit = edit_apply && edit_bank_q == 1'(b) && edit_field_q == 1'(f);
      assign list_target = edit_apply ? list_edit :
                           write_back && write_addr.bank == 1'(b) && write_addr.field == 1'(f);
      assign list_poison = poison && write_addr.bank == 1'(b) && write_addr.field == 1'(f);
      assign list_written[b][f] = list_resync || list_edit;

      // Count word
      logic                    count_en;
      logic [BoundaryIdxW-1:0] count_word_q;
      logic [ CountCheckW-1:0] count_word_check_q;

      assign count_en = list_resync || (list_target && count_write);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_word_q       <= '0;
          count_word_check_q <= '0;
        end else if (count_en) begin
          count_word_q       <= list_resync ? bound_count_q[Other][f] : write_count;
          count_word_check_q <= list_resync ? count_check_q[Other][f] : write_count_check;
        end
      end

      assign bound_count_q[b][f] = count_word_q;
      assign count_check_q[b][f] = count_word_check_q;

      // Poison marks, moved only by a resync. An edit never runs on a list
      // that holds one.
      record_vec_t poisoned_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          poisoned_q <= '0;
        end else if (list_resync) begin
          poisoned_q <= record_poisoned_q[Other][f];
        end else if (list_poison) begin
          poisoned_q[write_addr.entry] <= 1'b1;
        end
      end

      assign record_poisoned_q[b][f] = poisoned_q;

      // Boundary words
      bound_vec_t  value_en;
      bound_list_t value_q;
      check_list_t check_q;

      assign value_en = {Boundaries{list_resync}} | ({Boundaries{list_target}} & entry_write);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
          check_q <= '0;
        end else begin
          for (int unsigned i = 0; i < Boundaries; i++) begin
            if (value_en[i]) begin
              value_q[i] <= list_resync ? bound_value_q[Other][f][i] : write_value[i];
              check_q[i] <= list_resync ? bound_check_q[Other][f][i] : write_check[i];
            end
          end
        end
      end

      assign bound_value_q[b][f] = value_q;
      assign bound_check_q[b][f] = check_q;
    end
  end

endmodule

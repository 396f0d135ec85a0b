// ============================================================================
// dacl_port_bounds.sv : boundary lists, repair port and sweep
// ============================================================================

module dacl_port_bounds
  import dacl_pkg::*;
#(
    parameter int unsigned ListBoundaries = dacl_pkg::Boundaries,
    parameter int unsigned Banks          = 2,
    parameter int unsigned Fields         = 2,
    parameter int unsigned BoundCheckW    = secded_check_w(PortW),
    parameter int unsigned CountCheckW    = secded_check_w(BoundaryIdxW)
) (
    input logic clk,
    input logic rst_n,

    // Lists seen by lookups and the engine
    output logic [Banks-1:0][Fields-1:0][ListBoundaries-1:0][PortW-1:0] bounds_range_values,
    output logic [Banks-1:0][Fields-1:0][  BoundaryIdxW-1:0]            bounds_range_counts,
    output logic [Banks-1:0][Fields-1:0]                                bounds_range_error,
    output logic [Banks-1:0][Fields-1:0][  ListBoundaries:0]            bounds_range_odd,
    output logic [Banks-1:0][Fields-1:0][  ListBoundaries:0]            bounds_range_marked,

    // Shared list port
    input  logic                                 range_bounds_engine_valid,
    input  logic                                 range_bounds_engine_field,
    output logic [ListBoundaries-1:0][PortW-1:0] bounds_range_port_values,
    output logic [  BoundaryIdxW-1:0]            bounds_range_port_count,
    output logic [  ListBoundaries:0]            bounds_range_port_bad,

    // Records of the engine's list that wait for the repair port
    input  logic [ListBoundaries:0] range_bounds_suspect,
    output logic                    bounds_range_suspect_busy,

    // Edit, applied in the cycle after the engine request
    input logic                    range_bounds_edit_valid,
    input logic                    range_bounds_edit_insert,
    input logic                    range_bounds_edit_restore,
    input logic                    range_bounds_edit_bank,
    input logic                    range_bounds_edit_field,
    input logic [BoundaryIdxW-1:0] range_bounds_edit_position,
    input logic [       PortW-1:0] range_bounds_edit_value,
    input logic [ BoundCheckW-1:0] range_bounds_edit_check,
    input logic [BoundaryIdxW-1:0] range_bounds_edit_count,
    input logic [ CountCheckW-1:0] range_bounds_edit_count_check,

    // Flip taken by the source-port count word of a resync
    input logic [BoundaryIdxW-1:0] range_bounds_resync_flip_count,
    input logic [ CountCheckW-1:0] range_bounds_resync_flip_check,

    input logic epoch_unit_resync,
    input logic epoch_unit_resync_busy,
    input logic epoch_unit_shadow_bank,

    output err_report_t bounds_regs_err
);

  localparam int unsigned Records = ListBoundaries + 1;
  localparam int unsigned CountRecord = ListBoundaries;
  localparam int unsigned RecordIdxW = $clog2(Records);
  localparam int unsigned RecordAddrW = BoundaryIdxW + 2;
  localparam int unsigned SweepAddrW = RecordAddrW;
  localparam int unsigned RepairHold = 3;
  localparam int unsigned HoldW = 2;

  typedef logic [ListBoundaries-1:0] bound_vec_t;
  typedef logic [Records-1:0] record_vec_t;
  typedef logic [ListBoundaries-1:0][PortW-1:0] bound_list_t;
  typedef logic [ListBoundaries-1:0][BoundCheckW-1:0] check_list_t;

  typedef struct packed {
    logic                    bank;
    logic                    field;
    logic [BoundaryIdxW-1:0] entry;
  } record_addr_t;

  // ==========================================================================
  // Boundary tables
  // ==========================================================================

  // Records 0 to 126 of a list are its boundaries and record 127 its count
  bound_list_t [ Banks-1:0][Fields-1:0]                   bound_value_q;
  check_list_t [ Banks-1:0][Fields-1:0]                   bound_check_q;
  logic        [ Banks-1:0][Fields-1:0][BoundaryIdxW-1:0] bound_count_q;
  logic        [ Banks-1:0][Fields-1:0][ CountCheckW-1:0] count_check_q;
  record_vec_t [ Banks-1:0][Fields-1:0]                   record_odd;
  record_vec_t [ Banks-1:0][Fields-1:0]                   record_bad_q;
  record_vec_t [ Banks-1:0][Fields-1:0]                   record_poisoned_q;
  logic        [ Banks-1:0][Fields-1:0]                   list_error;
  logic        [ Banks-1:0][Fields-1:0]                   list_written;
  logic        [Fields-1:0]                               pair_written;
  record_vec_t [Fields-1:0]                               written_q;
  record_vec_t [Fields-1:0]                               unwritten_q;
  record_vec_t [Fields-1:0]                               record_written;

  // Parity of every record, and the lists a lookup or an edit must not trust
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned f = 0; f < Fields; f++) begin
        for (int unsigned i = 0; i < ListBoundaries; i++) begin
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

  // Lists to the lookup and the engine
  assign bounds_range_values = bound_value_q;
  assign bounds_range_counts = bound_count_q;
  assign bounds_range_error  = list_error;
  assign bounds_range_odd    = record_odd;
  assign bounds_range_marked = record_poisoned_q;

  for (genvar f = 0; f < Fields; f++) begin : g_pair_written
    assign pair_written[f] = list_written[0][f] || list_written[1][f];
  end

  // ==========================================================================
  // List port
  // ==========================================================================

  // One list port serves the edit in the cycle after its request, else the
  // engine request, else the repair read, which is dropped when it loses
  logic                            shadow_bank;
  logic                            edit_apply;
  logic                            port_bank;
  logic                            port_field;
  logic                            port_taken;
  bound_list_t                     port_values;
  check_list_t                     port_checks;
  logic         [BoundaryIdxW-1:0] port_count;
  logic         [ CountCheckW-1:0] port_count_check;
  record_addr_t                    read_addr_q;

  assign shadow_bank = epoch_unit_shadow_bank;
  assign port_taken  = range_bounds_edit_valid || range_bounds_engine_valid;

  always_comb begin
    if (range_bounds_edit_valid) begin
      port_bank  = range_bounds_edit_bank;
      port_field = range_bounds_edit_field;
    end else if (range_bounds_engine_valid) begin
      port_bank  = shadow_bank;
      port_field = range_bounds_engine_field;
    end else begin
      port_bank  = read_addr_q.bank;
      port_field = read_addr_q.field;
    end
    port_values      = bound_value_q[port_bank][port_field];
    port_checks      = bound_check_q[port_bank][port_field];
    port_count       = bound_count_q[port_bank][port_field];
    port_count_check = count_check_q[port_bank][port_field];
  end

  assign bounds_range_port_values = port_values;
  assign bounds_range_port_count = port_count;

  // Hamming bits of every record on the port. A record of odd parity
  // already holds the engine off the port, so with even parity any
  // mismatch here is an even-weight upset that the parity cannot see.
  localparam int unsigned BoundParityW = BoundCheckW - 1;
  localparam int unsigned CountParityW = CountCheckW - 1;

  check_list_t                   port_expect_checks;
  logic        [CountCheckW-1:0] port_expect_count_check;

  for (genvar i = 0; i < ListBoundaries; i++) begin : g_port_enc
    dacl_secded_enc #(
        .DataW(PortW)
    ) u_port_enc (
        .data (port_values[i]),
        .check(port_expect_checks[i])
    );

    assign bounds_range_port_bad[i] =
        port_expect_checks[i][BoundParityW-1:0] != port_checks[i][BoundParityW-1:0];
  end

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_port_count_enc (
      .data (port_count),
      .check(port_expect_count_check)
  );

  assign bounds_range_port_bad[CountRecord] =
      port_expect_count_check[CountParityW-1:0] != port_count_check[CountParityW-1:0];

  logic unused_port_overall;
  assign unused_port_overall = ^{port_expect_count_check[CountCheckW-1], port_expect_checks};

  // A resync in the same cycle wins. The engine never overlaps the two.
  assign edit_apply = range_bounds_edit_valid && !epoch_unit_resync;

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
  logic         [SweepAddrW-1:0]                               sweep_addr_next;

  // Suspect records found by the engine on its list. A bit is dropped by a
  // decode of that record from a read that was not stale, written or not.
  // A stale decode keeps it, because the read may have been issued before
  // the engine's offer, which then made it stale. Every engine offer loads
  // the suspects of its list, none when the list is clean, and decodes in
  // that cycle are matched against that list.
  record_vec_t suspect_q;
  logic        suspect_bank_q;
  logic        suspect_field_q;
  logic        suspect_bank;
  logic        suspect_field;
  record_vec_t suspect_done;

  assign suspect_bank  = range_bounds_engine_valid ? port_bank : suspect_bank_q;
  assign suspect_field = range_bounds_engine_valid ? port_field : suspect_field_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      suspect_q       <= '0;
      suspect_bank_q  <= 1'b0;
      suspect_field_q <= 1'b0;
    end else if (range_bounds_engine_valid) begin
      suspect_q       <= range_bounds_suspect & ~suspect_done;
      suspect_bank_q  <= port_bank;
      suspect_field_q <= port_field;
    end else begin
      suspect_q <= suspect_q & ~suspect_done;
    end
  end

  assign bounds_range_suspect_busy = |suspect_q;

  always_comb begin
    repair_want = 1'b0;
    repair_addr = '0;
    for (int b = Banks - 1; b >= 0; b--) begin
      for (int f = Fields - 1; f >= 0; f--) begin
        repair_candidate[b][f] = record_bad_q[b][f] & ~record_poisoned_q[b][f];
        if (suspect_bank_q == 1'(b) && suspect_field_q == 1'(f)) begin
          repair_candidate[b][f] = (record_bad_q[b][f] | suspect_q) & ~record_poisoned_q[b][f];
        end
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

  // The sweep moves to the next list after its count record. A list shorter
  // than the entry field would otherwise leave the sweep reading records
  // that do not exist.
  always_comb begin
    sweep_addr_next = sweep_addr_q + SweepAddrW'(1);
    if (sweep_addr_q[BoundaryIdxW-1:0] == BoundaryIdxW'(CountRecord)) begin
      sweep_addr_next = {sweep_addr_q[SweepAddrW-1:BoundaryIdxW] + 2'd1, BoundaryIdxW'(0)};
    end
  end

  assign scan_allowed = !epoch_unit_resync_busy && !epoch_unit_resync;
  assign repair_issue = scan_allowed && repair_want && repair_hold_q == '0;
  assign sweep_issue  = scan_allowed && !repair_issue;

  logic read_valid_q;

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
          sweep_addr_q <= sweep_addr_next;
          read_addr_q  <= record_addr_t'(sweep_addr_q);
        end
      end
    end
  end

  // Read (s1). The same record of the other bank is read beside it, so
  // that an unwritten record can be restored from there.
  logic [      PortW-1:0] read_value;
  logic [BoundCheckW-1:0] read_check;
  logic [      PortW-1:0] read_other_value;
  logic [BoundCheckW-1:0] read_other_check;
  logic                   read_other_marked;
  logic                   read_is_count;
  logic                   read_other_bank;

  assign read_is_count = read_addr_q.entry == BoundaryIdxW'(CountRecord);
  assign read_other_bank = !read_addr_q.bank;
  assign read_other_marked =
      record_poisoned_q[read_other_bank][read_addr_q.field][read_addr_q.entry[RecordIdxW-1:0]];

  always_comb begin
    if (read_is_count) begin
      read_value       = PortW'(port_count);
      read_check       = BoundCheckW'(port_count_check);
      read_other_value = PortW'(bound_count_q[read_other_bank][read_addr_q.field]);
      read_other_check = BoundCheckW'(count_check_q[read_other_bank][read_addr_q.field]);
    end else begin
      read_value       = port_values[read_addr_q.entry];
      read_check       = port_checks[read_addr_q.entry];
      read_other_value = bound_value_q[read_other_bank][read_addr_q.field][read_addr_q.entry];
      read_other_check = bound_check_q[read_other_bank][read_addr_q.field][read_addr_q.entry];
    end
  end

  logic                           check_valid_q;
  record_addr_t                   check_addr_q;
  logic                           check_is_count_q;
  logic                           check_stale_q;
  logic         [      PortW-1:0] check_value_q;
  logic         [BoundCheckW-1:0] check_check_q;
  logic         [      PortW-1:0] check_other_value_q;
  logic         [BoundCheckW-1:0] check_other_check_q;
  logic                           check_other_marked_q;
  logic                           read_stale;
  logic                           write_back;
  record_addr_t                   write_addr;

  // A read that lost the list port, or in a cycle that writes either bank of
  // its list or its record in either bank by the previous write-back, has
  // seen a word that is wrong or about to change
  assign read_stale = port_taken || pair_written[read_addr_q.field] ||
                      (write_back && write_addr.field == read_addr_q.field &&
                       write_addr.entry == read_addr_q.entry) || epoch_unit_resync_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q        <= 1'b0;
      check_addr_q         <= '0;
      check_is_count_q     <= 1'b0;
      check_stale_q        <= 1'b0;
      check_value_q        <= '0;
      check_check_q        <= '0;
      check_other_value_q  <= '0;
      check_other_check_q  <= '0;
      check_other_marked_q <= 1'b0;
    end else begin
      check_valid_q <= read_valid_q;
      if (read_valid_q) begin
        check_addr_q         <= read_addr_q;
        check_is_count_q     <= read_is_count;
        check_stale_q        <= read_stale;
        check_value_q        <= read_value;
        check_check_q        <= read_check;
        check_other_value_q  <= read_other_value;
        check_other_check_q  <= read_other_check;
        check_other_marked_q <= read_other_marked;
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
  logic [       PortW-1:0] other_fixed_value;
  logic                    other_value_single;
  logic                    other_value_double;
  logic [BoundaryIdxW-1:0] other_fixed_count;
  logic                    other_count_single;
  logic                    other_count_double;
  logic                    other_double;
  logic                    restore;
  logic [       PortW-1:0] repair_value;
  logic [BoundaryIdxW-1:0] repair_count;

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

  dacl_secded_dec #(
      .DataW(PortW)
  ) u_other_value_dec (
      .data          (check_other_value_q),
      .check         (check_other_check_q),
      .data_corrected(other_fixed_value),
      .single_error  (other_value_single),
      .double_error  (other_value_double)
  );

  dacl_secded_dec #(
      .DataW(BoundaryIdxW)
  ) u_other_count_dec (
      .data          (check_other_value_q[BoundaryIdxW-1:0]),
      .check         (check_other_check_q[CountCheckW-1:0]),
      .data_corrected(other_fixed_count),
      .single_error  (other_count_single),
      .double_error  (other_count_double)
  );

  assign repair_value = restore ? other_fixed_value : fixed_value;
  assign repair_count = restore ? other_fixed_count : fixed_count;

  dacl_secded_enc #(
      .DataW(PortW)
  ) u_value_enc (
      .data (repair_value),
      .check(fixed_value_check)
  );

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_fixed_count_enc (
      .data (repair_count),
      .check(fixed_count_check)
  );

  logic unused_count_high;
  assign unused_count_high = ^{check_value_q[PortW-1:BoundaryIdxW],
                               check_check_q[BoundCheckW-1:CountCheckW],
                               check_other_value_q[PortW-1:BoundaryIdxW],
                               check_other_check_q[BoundCheckW-1:CountCheckW],
                               other_value_single, other_count_single};

  assign check_single = check_is_count_q ? count_single : value_single;
  assign check_double = check_is_count_q ? count_double : value_double;
  assign other_double = check_is_count_q ? other_count_double : other_value_double;
  // An edit takes the shared write data, so it drops any write-back
  assign check_stale = check_stale_q || pair_written[check_addr_q.field] ||
                       edit_apply || epoch_unit_resync_busy;

  // Both banks hold the same value while the record is unwritten, so an
  // uncorrectable record takes the other bank's word when that one decodes
  assign restore = check_valid_q && check_double && !check_stale &&
                   !record_written[check_addr_q.field][check_addr_q.entry[RecordIdxW-1:0]] &&
                   !other_double && !check_other_marked_q;
  assign write_back = check_valid_q && (check_single || restore) && !check_stale;
  assign poison = check_valid_q && check_double && !restore && !check_stale;
  assign write_addr = check_addr_q;
  assign poisoned_before =
      record_poisoned_q[check_addr_q.bank][check_addr_q.field][check_addr_q.entry[RecordIdxW-1:0]];

  always_comb begin
    for (int unsigned r = 0; r < Records; r++) begin
      suspect_done[r] = check_valid_q && !check_stale && check_addr_q.bank == suspect_bank &&
                        check_addr_q.field == suspect_field &&
                        check_addr_q.entry == BoundaryIdxW'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bounds_regs_err <= '0;
    end else begin
      bounds_regs_err.correctable         <= write_back;
      bounds_regs_err.uncorrectable       <= poison && !poisoned_before;
      bounds_regs_err.corrected_count     <= ErrReportCountW'(write_back);
      bounds_regs_err.uncorrectable_count <= ErrReportCountW'(poison && !poisoned_before);
      bounds_regs_err.table_id            <= TBL_BOUNDARY;
      bounds_regs_err.address             <= 16'(check_addr_q);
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
    for (int unsigned i = 0; i < ListBoundaries; i++) begin
      if (!edit_apply) begin
        entry_write[i] = write_back && write_addr.entry == BoundaryIdxW'(i);
        write_value[i] = repair_value;
        write_check[i] = fixed_value_check;
      end else if (range_bounds_edit_restore) begin
        entry_write[i] = BoundaryIdxW'(i) == range_bounds_edit_position;
        write_value[i] = range_bounds_edit_value;
        write_check[i] = range_bounds_edit_check;
      end else begin
        entry_write[i] = BoundaryIdxW'(i) >= range_bounds_edit_position;
        if (!range_bounds_edit_insert) begin
          write_value[i] = (i + 1 < ListBoundaries) ? port_values[(i+1)%ListBoundaries] : '0;
          write_check[i] = (i + 1 < ListBoundaries) ? port_checks[(i+1)%ListBoundaries] : '0;
        end else if (BoundaryIdxW'(i) == range_bounds_edit_position) begin
          write_value[i] = range_bounds_edit_value;
          write_check[i] = range_bounds_edit_check;
        end else begin
          write_value[i] = (i > 0) ? port_values[(i+ListBoundaries-1)%ListBoundaries] : '0;
          write_check[i] = (i > 0) ? port_checks[(i+ListBoundaries-1)%ListBoundaries] : '0;
        end
      end
    end
    count_write = edit_apply ? (!range_bounds_edit_restore ||
                                range_bounds_edit_position == BoundaryIdxW'(CountRecord)) :
                               (write_back && write_addr.entry == BoundaryIdxW'(CountRecord));
    write_count = edit_apply ? range_bounds_edit_count : repair_count;
    write_count_check = edit_apply ? range_bounds_edit_count_check : fixed_count_check;
  end

  // A resync copies every record written since the previous resync from
  // the active bank into the shadow bank, with its mark. Otherwise the
  // shared write data goes to the list of the edit or the write-back, which
  // never coincide.
  record_vec_t [Fields-1:0] edit_records;

  always_comb begin
    for (int unsigned f = 0; f < Fields; f++) begin
      edit_records[f] = '0;
      if (edit_apply && range_bounds_edit_field == 1'(f)) begin
        edit_records[f] = {count_write, entry_write};
      end
    end
  end

  // Written flags. Every flag is held twice, the second copy inverted, and
  // a record counts as written when either copy says so. An upset that
  // clears one copy is then masked, and the inverted copy keeps synthesis
  // from merging the two flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q   <= '0;
      unwritten_q <= '1;
    end else if (epoch_unit_resync) begin
      written_q   <= '0;
      unwritten_q <= '1;
    end else begin
      for (int unsigned f = 0; f < Fields; f++) begin
        written_q[f]   <= written_q[f] | edit_records[f];
        unwritten_q[f] <= unwritten_q[f] & ~edit_records[f];
      end
    end
  end

  assign record_written = written_q | ~unwritten_q;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar f = 0; f < Fields; f++) begin : g_field
      localparam int unsigned Other = Banks - 1 - b;
      localparam bit FlipCount = f == 0;

      logic        list_resync;
      logic        list_edit;
      logic        list_target;
      logic        list_poison;
      record_vec_t resync_copy;

      assign list_resync = epoch_unit_resync && shadow_bank == 1'(b);
      assign list_edit = edit_apply && range_bounds_edit_bank == 1'(b) && range_bounds_edit_field == 1'(f);
      assign list_target = edit_apply ? list_edit :
                           write_back && write_addr.bank == 1'(b) && write_addr.field == 1'(f);
      assign list_poison = poison && write_addr.bank == 1'(b) && write_addr.field == 1'(f);
      assign list_written[b][f] = list_resync || list_edit;
      assign resync_copy = {Records{list_resync}} & record_written[f];

      // Count word. The source-port count is written by every resync, from
      // the other bank only when it was edited, so that an armed injection
      // can reach an unwritten record.
      logic                    count_en;
      logic [BoundaryIdxW-1:0] count_word_q;
      logic [ CountCheckW-1:0] count_word_check_q;
      logic [BoundaryIdxW-1:0] count_resync;
      logic [ CountCheckW-1:0] count_resync_check;

      always_comb begin
        count_resync = resync_copy[CountRecord] ? bound_count_q[Other][f] : count_word_q;
        count_resync_check = resync_copy[CountRecord] ? count_check_q[Other][f] : count_word_check_q;
        if (FlipCount) begin
          count_resync       = count_resync ^ range_bounds_resync_flip_count;
          count_resync_check = count_resync_check ^ range_bounds_resync_flip_check;
        end
      end

      assign count_en = (list_resync && (FlipCount || resync_copy[CountRecord])) ||
                        (list_target && count_write);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_word_q       <= '0;
          count_word_check_q <= '0;
        end else if (count_en) begin
          count_word_q       <= list_resync ? count_resync : write_count;
          count_word_check_q <= list_resync ? count_resync_check : write_count_check;
        end
      end

      assign bound_count_q[b][f] = count_word_q;
      assign count_check_q[b][f] = count_word_check_q;

      // Known-uncorrectable marks. A resync copies the marks of the records
      // it copies, and an edit or a write-back clears the marks of the
      // records it writes.
      record_vec_t poisoned_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          poisoned_q <= '0;
        end else if (list_resync) begin
          poisoned_q <= (poisoned_q & ~resync_copy) | (record_poisoned_q[Other][f] & resync_copy);
        end else if (list_edit) begin
          poisoned_q <= poisoned_q & ~edit_records[f];
        end else if (list_poison) begin
          poisoned_q[write_addr.entry[RecordIdxW-1:0]] <= 1'b1;
        end else if (list_target) begin
          poisoned_q[write_addr.entry[RecordIdxW-1:0]] <= 1'b0;
        end
      end

      assign record_poisoned_q[b][f] = poisoned_q;

      // Boundary words
      bound_vec_t  value_en;
      bound_list_t value_q;
      check_list_t check_q;

      assign value_en = resync_copy[ListBoundaries-1:0] | ({ListBoundaries{list_target}} & entry_write);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
          check_q <= '0;
        end else begin
          for (int unsigned i = 0; i < ListBoundaries; i++) begin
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

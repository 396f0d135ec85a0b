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
    input logic epoch_unit_shadow_bank,

    input  err_inject_t regs_unit_inject,
    output logic        range_regs_inject_done,
    output err_report_t range_regs_err
);

  localparam int unsigned Fields = 2;
  localparam int unsigned Banks = 2;
  localparam int unsigned BoundCheckW = secded_check_w(PortW);
  localparam int unsigned CountCheckW = secded_check_w(BoundaryIdxW);
  localparam int unsigned SweepIdxW = BoundaryIdxW + 2;

  typedef logic [Boundaries-1:0] bound_vec_t;
  typedef logic [Boundaries-1:0][PortW-1:0] bound_list_t;
  typedef logic [Boundaries-1:0][BoundCheckW-1:0] check_list_t;

  // Count of ones in a vector whose ones form a run from bit 0
  function automatic logic [IntervalW-1:0] run_length(input bound_vec_t run);
    logic [IntervalW-1:0] length;
    length = '0;
    for (int unsigned k = 1; k <= Boundaries; k++) begin
      if (run[k-1] && (k == Boundaries || !run[k%Boundaries])) begin
        length |= IntervalW'(k);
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

  // Views of the per-entry flops, which are placed in the table update loop
  bound_list_t [ Banks-1:0][      Fields-1:0]                   bound_value_q;
  check_list_t [ Banks-1:0][      Fields-1:0]                   bound_check_q;
  logic        [ Banks-1:0][      Fields-1:0][BoundaryIdxW-1:0] bound_count_q;
  logic        [ Banks-1:0][      Fields-1:0][ CountCheckW-1:0] count_check_q;
  logic        [ Banks-1:0][      Fields-1:0]                   bound_poisoned_q;

  // ==========================================================================
  // Lookup compare (p5)
  // ==========================================================================

  hdr_fields_t                                                  fields_p5;
  pipe_tag_t                                                    tag_p5;
  logic        [Fields-1:0][  Boundaries-1:0]                   at_or_below_p5;
  logic        [Fields-1:0][       PortW-1:0]                   lookup_port_p4;
  logic                                                         lookup_bank_p4;
  bound_list_t [Fields-1:0]                                     lookup_value_p4;
  logic        [Fields-1:0][BoundaryIdxW-1:0]                   lookup_count_p4;
  bound_vec_t  [Fields-1:0]                                     at_or_below_p4;

  assign lookup_port_p4[PORT_FIELD_SRC] = extract_range_fields_p4.src_port;
  assign lookup_port_p4[PORT_FIELD_DST] = extract_range_fields_p4.dst_port;
  assign lookup_bank_p4                 = extract_range_tag_p4.epoch[0];

  always_comb begin
    for (int unsigned f = 0; f < Fields; f++) begin
      lookup_value_p4[f] = lookup_bank_p4 ? bound_value_q[1][f] : bound_value_q[0][f];
      lookup_count_p4[f] = lookup_bank_p4 ? bound_count_q[1][f] : bound_count_q[0][f];
      at_or_below_p4[f]  = used_mask(lookup_count_p4[f]);
      for (int unsigned i = 0; i < Boundaries; i++) begin
        at_or_below_p4[f][i] = at_or_below_p4[f][i] && (lookup_value_p4[f][i] <= lookup_port_p4[f]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p5 <= '0;
    end else if (pipe_en) begin
      tag_p5 <= extract_range_tag_p4;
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

  logic                                       shadow_bank;
  logic                                       engine_field;
  logic        [       Banks-1:0][Fields-1:0] engine_list_select;
  bound_list_t                                engine_values;
  logic        [BoundaryIdxW-1:0]             engine_count_raw;
  logic        [ CountCheckW-1:0]             engine_count_check;
  logic                                       engine_poisoned;
  logic        [BoundaryIdxW-1:0]             engine_count;
  bound_vec_t                                 engine_used;
  bound_vec_t                                 engine_below;
  bound_vec_t                                 engine_below_prev;
  bound_vec_t                                 engine_equal;
  bound_vec_t                                 engine_hi_at_or_below;
  bound_vec_t                                 engine_hi_next_equal;
  logic        [       PortW-1:0]             engine_hi_next;
  logic                                       engine_present;
  logic                                       engine_full;
  logic                                       engine_on_boundaries;
  logic                                       engine_uncorrectable;
  logic                                       unused_engine_count_single;
  logic                                       engine_count_double;

  assign shadow_bank    = epoch_unit_shadow_bank;
  assign engine_field   = engine_range_req.field == PORT_FIELD_DST;
  assign engine_used    = used_mask(engine_count);
  assign engine_hi_next = engine_range_req.value_hi + PortW'(1);

  // Shadow list select
  always_comb begin
    engine_values      = '0;
    engine_count_raw   = '0;
    engine_count_check = '0;
    engine_poisoned    = 1'b0;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned f = 0; f < Fields; f++) begin
        engine_list_select[b][f] = shadow_bank == 1'(b) && engine_field == 1'(f);
        engine_values |= {$bits(bound_list_t) {engine_list_select[b][f]}} & bound_value_q[b][f];
        engine_count_raw |= {BoundaryIdxW{engine_list_select[b][f]}} & bound_count_q[b][f];
        engine_count_check |= {CountCheckW{engine_list_select[b][f]}} & count_check_q[b][f];
        engine_poisoned |= engine_list_select[b][f] && bound_poisoned_q[b][f];
      end
    end
  end

  dacl_secded_dec #(
      .DataW(BoundaryIdxW)
  ) u_engine_count_dec (
      .data          (engine_count_raw),
      .check         (engine_count_check),
      .data_corrected(engine_count),
      .single_error  (unused_engine_count_single),
      .double_error  (engine_count_double)
  );

  always_comb begin
    for (int unsigned i = 0; i < Boundaries; i++) begin
      engine_below[i] = engine_used[i] && (engine_values[i] < engine_range_req.value);
      engine_equal[i] = engine_used[i] && (engine_values[i] == engine_range_req.value);
      engine_hi_at_or_below[i] = engine_used[i] && (engine_values[i] <= engine_range_req.value_hi);
      engine_hi_next_equal[i] = engine_used[i] && (engine_values[i] == engine_hi_next);
    end
  end

  assign engine_below_prev = {engine_below[Boundaries-2:0], 1'b1};
  assign engine_present = |engine_equal;
  assign engine_full = engine_count == BoundaryIdxW'(Boundaries);
  assign engine_uncorrectable = engine_poisoned || engine_count_double;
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
      range_engine_rsp.position      <= run_length(engine_below);
      range_engine_rsp.uncorrectable <= engine_uncorrectable;
    end
  end

  // ==========================================================================
  // Edits and error injection
  // ==========================================================================

  logic                    insert_go;
  logic                    remove_go;
  logic                    edit_go;
  logic                    inject_hit;
  logic [ BoundCheckW-1:0] insert_check;
  logic [ BoundCheckW-1:0] insert_flip;
  logic [BoundaryIdxW-1:0] edit_count;
  logic [ CountCheckW-1:0] edit_count_check;
  logic [ CountCheckW-1:0] edit_count_flip;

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
  assign inject_hit  = edit_go && regs_unit_inject.armed &&
                       regs_unit_inject.table_id == TBL_BOUNDARY;
  assign insert_flip = (inject_hit && insert_go) ? BoundCheckW'(regs_unit_inject.flip_mask) : '0;
  assign edit_count_flip = (inject_hit && remove_go) ?
                           CountCheckW'(regs_unit_inject.flip_mask) : '0;
  assign range_regs_inject_done = inject_hit;

  logic unused_inject_tile;
  assign unused_inject_tile = ^{regs_unit_inject.tile, regs_unit_inject.data};

  assign edit_count = insert_go ? engine_count + BoundaryIdxW'(1) : engine_count - BoundaryIdxW'(1);

  dacl_secded_enc #(
      .DataW(PortW)
  ) u_insert_enc (
      .data (engine_range_req.value),
      .check(insert_check)
  );

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_count_enc (
      .data (edit_count),
      .check(edit_count_check)
  );

  // ==========================================================================
  // Sweep
  // ==========================================================================

  logic                                                       sweep_count_word;
  logic       [   SweepIdxW-1:0]                              sweep_index_q;
  logic       [   SweepIdxW-1:0]                              sweep_addr_q;
  logic                                                       sweep_loaded_q;
  logic                                                       table_written;
  logic                                                       table_written_q;
  logic       [       PortW-1:0]                              sweep_value_q;
  logic       [ BoundCheckW-1:0]                              sweep_check_q;
  logic                                                       sweep_bank;
  logic                                                       sweep_field;
  logic       [BoundaryIdxW-1:0]                              sweep_entry;
  logic                                                       sweep_bank_q;
  logic                                                       sweep_field_q;
  logic       [BoundaryIdxW-1:0]                              sweep_entry_q;
  bound_vec_t                                                 sweep_read_select;
  bound_vec_t                                                 sweep_write_select;
  logic       [       Banks-1:0][Fields-1:0]                  sweep_list_select;
  logic       [       Banks-1:0][Fields-1:0]                  sweep_list_hit;
  logic       [       Banks-1:0][Fields-1:0][      PortW-1:0] sweep_list_value;
  logic       [       Banks-1:0][Fields-1:0][BoundCheckW-1:0] sweep_list_check;
  logic       [       PortW-1:0]                              sweep_read_value;
  logic       [ BoundCheckW-1:0]                              sweep_read_check;
  logic       [       PortW-1:0]                              sweep_value_fixed;
  logic                                                       sweep_value_single;
  logic                                                       sweep_value_double;
  logic       [BoundaryIdxW-1:0]                              sweep_count_fixed;
  logic                                                       sweep_count_single;
  logic                                                       sweep_count_double;
  logic                                                       sweep_single;
  logic                                                       sweep_double;
  logic                                                       sweep_repair;
  logic                                                       sweep_is_count_q;
  logic                                                       sweep_poison;
  logic                                                       sweep_poisoned_before;
  logic       [ BoundCheckW-1:0]                              sweep_value_recheck;
  logic       [ CountCheckW-1:0]                              sweep_count_recheck;

  assign {sweep_bank, sweep_field, sweep_entry} = sweep_index_q;
  assign {sweep_bank_q, sweep_field_q, sweep_entry_q} = sweep_addr_q;
  assign sweep_count_word = sweep_entry == BoundaryIdxW'(Boundaries);
  assign table_written    = edit_go || epoch_unit_resync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q    <= '0;
      sweep_addr_q     <= '0;
      sweep_loaded_q   <= 1'b0;
      table_written_q  <= 1'b0;
      sweep_is_count_q <= 1'b0;
    end else begin
      sweep_index_q    <= sweep_index_q + SweepIdxW'(1);
      sweep_addr_q     <= sweep_index_q;
      sweep_loaded_q   <= 1'b1;
      table_written_q  <= table_written;
      sweep_is_count_q <= sweep_count_word;
    end
  end

  // Entry and list decodes
  always_comb begin
    for (int unsigned i = 0; i < Boundaries; i++) begin
      sweep_read_select[i]  = sweep_entry == BoundaryIdxW'(i);
      sweep_write_select[i] = sweep_entry_q == BoundaryIdxW'(i);
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned f = 0; f < Fields; f++) begin
        sweep_list_select[b][f] = sweep_bank == 1'(b) && sweep_field == 1'(f);
        sweep_list_hit[b][f]    = sweep_bank_q == 1'(b) && sweep_field_q == 1'(f);
      end
    end
  end

  // Word read, one entry of each list and then one list
  always_comb begin
    sweep_list_value      = '0;
    sweep_list_check      = '0;
    sweep_read_value      = '0;
    sweep_read_check      = '0;
    sweep_poisoned_before = 1'b0;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned f = 0; f < Fields; f++) begin
        for (int unsigned i = 0; i < Boundaries; i++) begin
          sweep_list_value[b][f] |= {PortW{sweep_read_select[i]}} & bound_value_q[b][f][i];
          sweep_list_check[b][f] |= {BoundCheckW{sweep_read_select[i]}} & bound_check_q[b][f][i];
        end
        if (sweep_count_word) begin
          sweep_list_value[b][f] = PortW'(bound_count_q[b][f]);
          sweep_list_check[b][f] = BoundCheckW'(count_check_q[b][f]);
        end
        sweep_read_value |= {PortW{sweep_list_select[b][f]}} & sweep_list_value[b][f];
        sweep_read_check |= {BoundCheckW{sweep_list_select[b][f]}} & sweep_list_check[b][f];
        sweep_poisoned_before |= sweep_list_hit[b][f] && bound_poisoned_q[b][f];
      end
    end
  end

  // The count word rides in the low bits of the sweep register
  always_ff @(posedge clk) begin
    sweep_value_q <= sweep_read_value;
    sweep_check_q <= sweep_read_check;
  end

  dacl_secded_dec #(
      .DataW(PortW)
  ) u_sweep_value_dec (
      .data          (sweep_value_q),
      .check         (sweep_check_q),
      .data_corrected(sweep_value_fixed),
      .single_error  (sweep_value_single),
      .double_error  (sweep_value_double)
  );

  dacl_secded_dec #(
      .DataW(BoundaryIdxW)
  ) u_sweep_count_dec (
      .data          (sweep_value_q[BoundaryIdxW-1:0]),
      .check         (sweep_check_q[CountCheckW-1:0]),
      .data_corrected(sweep_count_fixed),
      .single_error  (sweep_count_single),
      .double_error  (sweep_count_double)
  );

  // A word captured before or during an edit may have moved, so its repair
  // is skipped and left to the next pass.
  assign sweep_single = sweep_loaded_q &&
                        (sweep_is_count_q ? sweep_count_single : sweep_value_single);
  assign sweep_double = sweep_loaded_q &&
                        (sweep_is_count_q ? sweep_count_double : sweep_value_double);
  assign sweep_repair = sweep_single && !table_written && !table_written_q;
  assign sweep_poison = sweep_double && !table_written && !table_written_q;

  dacl_secded_enc #(
      .DataW(PortW)
  ) u_sweep_value_enc (
      .data (sweep_value_fixed),
      .check(sweep_value_recheck)
  );

  dacl_secded_enc #(
      .DataW(BoundaryIdxW)
  ) u_sweep_count_enc (
      .data (sweep_count_fixed),
      .check(sweep_count_recheck)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_regs_err <= '0;
    end else begin
      range_regs_err.correctable   <= sweep_repair;
      range_regs_err.uncorrectable <= sweep_poison && !sweep_poisoned_before;
      range_regs_err.corrected_count     <= ErrReportCountW'(sweep_repair);
      range_regs_err.uncorrectable_count <= ErrReportCountW'(sweep_poison && !sweep_poisoned_before);
      range_regs_err.table_id      <= TBL_BOUNDARY;
      range_regs_err.address       <= 16'(sweep_addr_q);
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================

  // A resync copies the active bank into the shadow bank. Otherwise an edit
  // shifts one shadow list, and with no edit the sweep repairs one word.
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar f = 0; f < Fields; f++) begin : g_field
      localparam int unsigned Other = Banks - 1 - b;

      logic                           list_resync;
      logic                           list_edit;
      logic                           list_sweep;
      logic                           count_repair;
      logic                           word_repair;
      logic                           count_en;
      logic        [BoundaryIdxW-1:0] count_d;
      logic        [ CountCheckW-1:0] count_check_d;
      logic        [BoundaryIdxW-1:0] count_word_q;
      logic        [ CountCheckW-1:0] count_word_check_q;
      logic                           poisoned_en;
      logic                           poisoned_q;
      bound_list_t                    lower_value;
      bound_list_t                    upper_value;
      check_list_t                    lower_check;
      check_list_t                    upper_check;

      assign list_resync  = epoch_unit_resync && shadow_bank == 1'(b);
      assign list_edit    = !epoch_unit_resync && edit_go && engine_list_select[b][f];
      assign list_sweep   = !epoch_unit_resync && !edit_go && sweep_list_hit[b][f];
      assign count_repair = list_sweep && sweep_repair && sweep_is_count_q;
      assign word_repair  = list_sweep && sweep_repair && !sweep_is_count_q;

      // Neighbours for the insert and remove shifts
      assign lower_value = {bound_value_q[b][f][Boundaries-2:0], PortW'(0)};
      assign upper_value = {PortW'(0), bound_value_q[b][f][Boundaries-1:1]};
      assign lower_check = {bound_check_q[b][f][Boundaries-2:0], BoundCheckW'(0)};
      assign upper_check = {BoundCheckW'(0), bound_check_q[b][f][Boundaries-1:1]};

      // Count word
      always_comb begin
        count_en      = 1'b0;
        count_d       = bound_count_q[Other][f];
        count_check_d = count_check_q[Other][f];
        if (list_resync) begin
          count_en = 1'b1;
        end else if (list_edit) begin
          count_en      = 1'b1;
          count_d       = edit_count;
          count_check_d = edit_count_check ^ edit_count_flip;
        end else if (count_repair) begin
          count_en      = 1'b1;
          count_d       = sweep_count_fixed;
          count_check_d = sweep_count_recheck;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_word_q       <= '0;
          count_word_check_q <= '0;
        end else if (count_en) begin
          count_word_q       <= count_d;
          count_word_check_q <= count_check_d;
        end
      end

      assign bound_count_q[b][f] = count_word_q;
      assign count_check_q[b][f] = count_word_check_q;

      // Poison flag
      assign poisoned_en = list_resync || (list_sweep && sweep_poison);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          poisoned_q <= 1'b0;
        end else if (poisoned_en) begin
          poisoned_q <= list_resync ? bound_poisoned_q[Other][f] : 1'b1;
        end
      end

      assign bound_poisoned_q[b][f] = poisoned_q;

      // Boundary words
      bound_vec_t  value_en;
      bound_list_t value_d;
      check_list_t check_d;
      bound_list_t value_q;
      check_list_t check_q;

      always_comb begin
        for (int unsigned i = 0; i < Boundaries; i++) begin
          value_en[i] = 1'b0;
          value_d[i]  = bound_value_q[Other][f][i];
          check_d[i]  = bound_check_q[Other][f][i];
          if (list_resync) begin
            value_en[i] = 1'b1;
          end else if (list_edit && !engine_below[i]) begin
            value_en[i] = 1'b1;
            if (remove_go) begin
              value_d[i] = upper_value[i];
              check_d[i] = upper_check[i];
            end else if (engine_below_prev[i]) begin
              value_d[i] = engine_range_req.value;
              check_d[i] = insert_check ^ insert_flip;
            end else begin
              value_d[i] = lower_value[i];
              check_d[i] = lower_check[i];
            end
          end else if (word_repair && sweep_write_select[i]) begin
            value_en[i] = 1'b1;
            value_d[i]  = sweep_value_fixed;
            check_d[i]  = sweep_value_recheck;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
          check_q <= '0;
        end else begin
          for (int unsigned i = 0; i < Boundaries; i++) begin
            if (value_en[i]) begin
              value_q[i] <= value_d[i];
              check_q[i] <= check_d[i];
            end
          end
        end
      end

      assign bound_value_q[b][f] = value_q;
      assign bound_check_q[b][f] = check_q;
    end
  end

endmodule

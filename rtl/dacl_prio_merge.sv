// ============================================================================
// dacl_prio_merge.sv : record port, tile merge and TCAM merge
// ============================================================================

module dacl_prio_merge
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles = 12,
    localparam int unsigned MasterCheckW = secded_check_w(SlotRecordW),
    localparam int unsigned CodeW = SlotRecordW + MasterCheckW,
    localparam int unsigned LookupW = PrioW + 4,
    localparam int unsigned WordSlots = 4,
    localparam int unsigned MasterW = WordSlots * 2 * CodeW,
    localparam int unsigned WordW = SlotW - $clog2(WordSlots),
    localparam int unsigned ErrKinds = 2
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    // Lookup path
    input  logic      [NumTiles-1:0]               tile_resolve_error_p11,
    input  pipe_tag_t                              tile_resolve_tag_p11,
    input  profile_e  [         1:0][NumTiles-1:0] engine_unit_profile,
    input  logic      [         1:0]               engine_resolve_profile_bad,
    input  winner_t                                tcam_resolve_winner_p16,
    output winner_t                                resolve_action_winner_p19,
    output pipe_tag_t                              resolve_action_tag_p19,

    // Slices
    input  logic [NumTiles-1:0]              slice_merge_match_bad_p13,
    input  logic [NumTiles-1:0]              slice_merge_valid_p16,
    input  logic [NumTiles-1:0][  PrioW-1:0] slice_merge_prio_p16,
    input  logic [NumTiles-1:0][  SlotW-1:0] slice_merge_slot_p16,
    input  logic [NumTiles-1:0]              slice_merge_action_col_p17,
    input  logic [NumTiles-1:0]              slice_merge_counter_gen_p17,
    input  logic [NumTiles-1:0]              slice_merge_bad_p17,
    output logic [NumTiles-1:0]              merge_slice_wr_en,
    output logic [   SlotW-1:0]              merge_slice_wr_slot,
    output logic [   CodeW-1:0]              merge_slice_wr_code,
    output logic [ LookupW-1:0]              merge_slice_wr_lookup,
    output logic [NumTiles-1:0]              merge_slice_rd_en,
    output logic [   WordW-1:0]              merge_slice_rd_word,
    input  logic [NumTiles-1:0][MasterW-1:0] slice_merge_rd_word,
    input  logic [NumTiles-1:0]              slice_merge_resync_busy,
    input  logic [NumTiles-1:0]              slice_merge_init_done,
    input  logic [NumTiles-1:0]              slice_ingress_slot_req,
    input  logic [NumTiles-1:0][        2:0] slice_merge_corrected,
    input  logic [NumTiles-1:0][        2:0] slice_merge_uncorrectable,
    input  logic [NumTiles-1:0]              slice_merge_corrected_lookup,
    input  logic [NumTiles-1:0][  SlotW-1:0] slice_merge_corrected_slot,
    input  logic [NumTiles-1:0]              slice_merge_corrected_bank,
    input  logic [NumTiles-1:0][  SlotW-1:0] slice_merge_uncorrectable_slot,
    input  logic [NumTiles-1:0]              slice_merge_uncorrectable_bank,

    // Engine record port
    input  record_wr_t  engine_resolve_record_wr,
    input  record_rd_t  engine_resolve_record_rd,
    output record_rsp_t resolve_engine_record_rsp,

    // Epochs, initialization and slots
    output logic resolve_epoch_resync_busy,
    output logic resolve_top_init_done,
    output logic resolve_ingress_slot_req,

    // Error injection and reporting
    input  err_inject_t                regs_unit_inject,
    output logic                       resolve_regs_inject_done,
    output err_report_t [ErrKinds-1:0] resolve_regs_err
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned Lanes = 2 * WordSlots;
  localparam int unsigned MergeTiles = 16;
  localparam int unsigned ReportCorrected = 0;
  localparam int unsigned ReportUncorrectable = 1;
  localparam int unsigned ReportSources = 2 + NumTiles;
  localparam int unsigned CountMax = (1 << ErrReportCountW) - 1;

  // Errors of one cycle: two from the engine read, and per slice at most
  // two corrected or four uncorrectable (a repair of a record bad in both
  // copies beside a rebuild that poisons another)
  if (2 + 4 * NumTiles > CountMax) begin : g_count_width_check
    $error("ErrReportCountW cannot hold the errors of one cycle");
  end

  typedef struct packed {
    logic [MasterCheckW-1:0] check;
    slot_record_t            data;
  } master_code_t;

  typedef struct packed {
    logic             parity;
    logic             valid;
    logic [PrioW-1:0] prio;
    logic             action_col;
    logic             counter_gen;
  } lookup_record_t;

  typedef struct packed {
    logic               valid;
    logic [PrioW-1:0]   prio;
    logic [RuleIdW-1:0] rule_id;
  } candidate_t;

  typedef struct packed {
    logic               valid;
    logic [PrioW-1:0]   prio;
    logic [RuleIdW-1:0] rule_id;
    logic               action_col;
    logic               counter_gen;
  } group_t;

  // Lower priority value wins, and the first of the pair wins a tie. The
  // trees keep lower rule IDs first, so ties go to the lower rule ID.
  function automatic logic second_wins(input logic first_valid, input logic [PrioW-1:0] first_prio,
                                       input logic second_valid,
                                       input logic [PrioW-1:0] second_prio);
    return second_valid && (!first_valid || (second_prio < first_prio));
  endfunction

  // Winner of four candidates, given as its position in the group
  function automatic logic [1:0] pick_four_index(input candidate_t [3:0] group);
    logic             low_second;
    logic             high_second;
    logic             low_valid;
    logic             high_valid;
    logic [PrioW-1:0] low_prio;
    logic [PrioW-1:0] high_prio;

    low_second  = second_wins(group[0].valid, group[0].prio, group[1].valid, group[1].prio);
    high_second = second_wins(group[2].valid, group[2].prio, group[3].valid, group[3].prio);
    low_valid   = low_second ? group[1].valid : group[0].valid;
    low_prio    = low_second ? group[1].prio : group[0].prio;
    high_valid  = high_second ? group[3].valid : group[2].valid;
    high_prio   = high_second ? group[3].prio : group[2].prio;
    if (second_wins(low_valid, low_prio, high_valid, high_prio)) begin
      return {1'b1, high_second};
    end
    return {1'b0, low_second};
  endfunction

  function automatic group_t pick_group_pair(input group_t first, input group_t second);
    if (second_wins(first.valid, first.prio, second.valid, second.prio)) begin
      return second;
    end
    return first;
  endfunction

  function automatic group_t pick_group_four(input group_t [3:0] group);
    return
        pick_group_pair(pick_group_pair(group[0], group[1]), pick_group_pair(group[2], group[3]));
  endfunction

  // ==========================================================================
  // Record writes and injection
  // ==========================================================================

  record_wr_t                        record_wr;
  logic           [MasterCheckW-1:0] record_wr_check;
  master_code_t                      record_wr_code;
  lookup_record_t                    record_wr_lookup;
  logic                              inject_used_q;
  logic                              inject_tile;
  logic                              inject_master;
  logic                              inject_lookup;
  logic                              inject_applied;

  assign record_wr = engine_resolve_record_wr;

  dacl_secded_enc #(
      .DataW(SlotRecordW)
  ) u_record_encode (
      .data (record_wr.record),
      .check(record_wr_check)
  );

  assign inject_tile = regs_unit_inject.armed && !inject_used_q && record_wr.wr_en &&
                       (record_wr.tile == regs_unit_inject.tile) &&
                       (32'(record_wr.tile) < NumTiles);
  assign inject_master = inject_tile && (regs_unit_inject.table_id == TBL_SLOT_RECORD);
  assign inject_lookup = inject_tile && (regs_unit_inject.table_id == TBL_SLOT_LOOKUP);
  assign inject_applied = inject_master || inject_lookup;

  // Data injection reaches the low record bits of either copy
  always_comb begin
    record_wr_code = '{check: record_wr_check, data: record_wr.record};
    record_wr_lookup = '{
        parity:
        ^{
        record_wr.record.valid
        ,
        record_wr.record.prio
        ,
        record_wr.record.action_col
        ,
        record_wr.record.counter_gen
        },
        valid: record_wr.record.valid,
        prio: record_wr.record.prio,
        action_col: record_wr.record.action_col,
        counter_gen: record_wr.record.counter_gen
    };
    if (inject_master && regs_unit_inject.data) begin
      record_wr_code.data[7:0] = record_wr_code.data[7:0] ^ regs_unit_inject.flip_mask;
    end else if (inject_master) begin
      record_wr_code.check = record_wr_code.check ^ regs_unit_inject.flip_mask[MasterCheckW-1:0];
    end
    if (inject_lookup && regs_unit_inject.data) begin
      record_wr_lookup[7:0] = record_wr_lookup[7:0] ^ regs_unit_inject.flip_mask;
    end else if (inject_lookup) begin
      record_wr_lookup.parity = record_wr_lookup.parity ^ regs_unit_inject.flip_mask[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_used_q            <= 1'b0;
      resolve_regs_inject_done <= 1'b0;
    end else begin
      resolve_regs_inject_done <= inject_applied;
      if (inject_applied) begin
        inject_used_q <= 1'b1;
      end else if (!regs_unit_inject.armed) begin
        inject_used_q <= 1'b0;
      end
    end
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_select
    assign merge_slice_wr_en[tile] = record_wr.wr_en && (record_wr.tile == TileIdW'(tile));
    assign merge_slice_rd_en[tile] = engine_resolve_record_rd.rd_en &&
                                     (engine_resolve_record_rd.tile == TileIdW'(tile));
  end

  assign merge_slice_wr_slot       = record_wr.slot;
  assign merge_slice_wr_code       = record_wr_code;
  assign merge_slice_wr_lookup     = record_wr_lookup;
  assign merge_slice_rd_word       = engine_resolve_record_rd.slot[SlotW-1:$clog2(WordSlots)];

  assign resolve_epoch_resync_busy = |slice_merge_resync_busy;
  assign resolve_top_init_done     = &slice_merge_init_done;
  assign resolve_ingress_slot_req  = |slice_ingress_slot_req;

  // ==========================================================================
  // Engine read
  // ==========================================================================

  logic                             read_valid_q;
  logic         [ TileIdW-1:0]      read_tile_q;
  logic         [   SlotW-1:0]      read_slot_q;
  master_code_t [NumTiles-1:0][1:0] read_pair;
  master_code_t [         1:0]      read_code;
  logic         [         1:0]      read_single_error;
  logic         [         1:0]      read_double_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= engine_resolve_record_rd.rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_resolve_record_rd.rd_en) begin
      read_tile_q <= engine_resolve_record_rd.tile;
      read_slot_q <= engine_resolve_record_rd.slot;
    end
  end

  // Each tile gives the two codes of the slot, and the addressed tile is
  // picked by an AND-OR over the tiles
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_read_pick
    master_code_t [Lanes-1:0] word;

    assign word = slice_merge_rd_word[tile];
    assign read_pair[tile] = (read_tile_q == TileIdW'(tile)) ?
        {word[{read_slot_q[1:0], 1'b1}], word[{read_slot_q[1:0], 1'b0}]} : '0;
  end

  always_comb begin
    read_code = '0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      read_code |= read_pair[tile];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_read_decode
    dacl_secded_dec #(
        .DataW(SlotRecordW)
    ) u_record_decode (
        .data          (read_code[bank].data),
        .check         (read_code[bank].check),
        .data_corrected(resolve_engine_record_rsp.bank[bank]),
        .single_error  (read_single_error[bank]),
        .double_error  (read_double_error[bank])
    );
  end

  assign resolve_engine_record_rsp.valid         = read_valid_q;
  assign resolve_engine_record_rsp.uncorrectable = read_valid_q && (read_double_error != '0);

  // ==========================================================================
  // Error reports
  // ==========================================================================

  typedef logic [ErrReportCountW-1:0] err_count_t;

  typedef struct packed {
    table_e      table_id;
    logic [15:0] address;
  } source_addr_t;

  // Sources in log order: the engine read of bank 0 and bank 1, then the
  // slices from tile 0. Every error of the cycle is counted, and each kind
  // logs the first source that found one of that kind.
  logic         [ReportSources-1:0][2:0] source_corrected;
  logic         [ReportSources-1:0][2:0] source_uncorrectable;
  source_addr_t [ReportSources-1:0]      source_corrected_addr;
  source_addr_t [ReportSources-1:0]      source_uncorrectable_addr;
  source_addr_t                          corrected_first;
  source_addr_t                          uncorrectable_first;
  err_count_t                            corrected_sum;
  err_count_t                            uncorrectable_sum;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      source_corrected[bank] =
          3'(read_valid_q && read_single_error[bank] && !read_double_error[bank]);
      source_uncorrectable[bank] = 3'(read_valid_q && read_double_error[bank]);
      source_corrected_addr[bank] = '{
          table_id: TBL_SLOT_RECORD,
          address: {3'b000, 1'(bank), read_tile_q, read_slot_q}
      };
      source_uncorrectable_addr[bank] = source_corrected_addr[bank];
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      source_corrected[2+tile] = slice_merge_corrected[tile];
      source_uncorrectable[2+tile] = slice_merge_uncorrectable[tile];
      source_corrected_addr[2+tile] = '{
          table_id: slice_merge_corrected_lookup[tile] ? TBL_SLOT_LOOKUP : TBL_SLOT_RECORD,
          address: {
            3'b000,
            slice_merge_corrected_bank[tile],
            TileIdW'(tile),
            slice_merge_corrected_slot[tile]
          }
      };
      source_uncorrectable_addr[2+tile] = '{
          table_id: TBL_SLOT_RECORD,
          address: {
            3'b000,
            slice_merge_uncorrectable_bank[tile],
            TileIdW'(tile),
            slice_merge_uncorrectable_slot[tile]
          }
      };
    end
  end

  always_comb begin
    corrected_first     = '0;
    uncorrectable_first = '0;
    corrected_sum       = '0;
    uncorrectable_sum   = '0;
    for (int source = ReportSources - 1; source >= 0; source--) begin
      if (source_corrected[source] != '0) begin
        corrected_first = source_corrected_addr[source];
      end
      if (source_uncorrectable[source] != '0) begin
        uncorrectable_first = source_uncorrectable_addr[source];
      end
    end
    for (int source = 0; source < ReportSources; source++) begin
      corrected_sum += err_count_t'(source_corrected[source]);
      uncorrectable_sum += err_count_t'(source_uncorrectable[source]);
    end
  end

  // One report per kind, so that each names its own first error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_regs_err <= '0;
    end else begin
      resolve_regs_err[ReportCorrected] <= '{
          corrected_count: corrected_sum,
          uncorrectable_count: '0,
          correctable: corrected_sum != '0,
          uncorrectable: 1'b0,
          table_id: corrected_first.table_id,
          address: corrected_first.address
      };
      resolve_regs_err[ReportUncorrectable] <= '{
          corrected_count: '0,
          uncorrectable_count: uncorrectable_sum,
          correctable: 1'b0,
          uncorrectable: uncorrectable_sum != '0,
          table_id: uncorrectable_first.table_id,
          address: uncorrectable_first.address
      };
    end
  end

  // ==========================================================================
  // Tile errors, p11 to p12
  // ==========================================================================

  logic                    bank_p11;
  profile_e [NumTiles-1:0] profile_p11;
  logic     [NumTiles-1:0] tile_ipv4;
  logic     [NumTiles-1:0] tile_gang_lead;
  logic     [NumTiles-1:0] tile_feeds;
  logic                    error_p12;

  assign bank_p11    = tile_resolve_tag_p11.epoch[0];
  assign profile_p11 = bank_p11 ? engine_unit_profile[1] : engine_unit_profile[0];

  // An IPv6 gang is led by a tile at a multiple of three and needs all three
  // tiles to exist. Every tile of a live gang feeds the result.
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_feeds
    localparam int unsigned Lead = tile - (tile % GangTiles);

    assign tile_ipv4[tile] = (profile_p11[tile] == PROFILE_IPV4) &&
                             (tile_resolve_tag_p11.l3 == L3_IPV4);
    assign tile_feeds[tile] = tile_ipv4[tile] || tile_gang_lead[Lead];

    if (((tile % GangTiles) == 0) && (tile + GangTiles <= NumTiles)) begin : g_lead
      assign tile_gang_lead[tile] = (profile_p11[tile] == PROFILE_IPV6) &&
                                    (tile_resolve_tag_p11.l3 == L3_IPV6);
    end else begin : g_member
      assign tile_gang_lead[tile] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_p12 <= 1'b0;
    end else if (pipe_en) begin
      error_p12 <= tile_resolve_tag_p11.hdr_valid &&
                   (((tile_resolve_error_p11 & tile_feeds) != '0) ||
                    tile_resolve_tag_p11.error || engine_resolve_profile_bad[bank_p11]);
    end
  end

  // ==========================================================================
  // Tag and error pipeline
  // ==========================================================================

  pipe_tag_t tag_p12;
  pipe_tag_t tag_p13;
  pipe_tag_t tag_p14;
  pipe_tag_t tag_p15;
  pipe_tag_t tag_p16;
  pipe_tag_t tag_p17;
  pipe_tag_t tag_p18;
  logic      error_p13;
  logic      error_p14;
  logic      error_p15;
  logic      error_p16;
  logic      error_p17;
  logic      error_p18;

  // Slot records are checked twice: every matched record at p12 (flags at
  // p13), and each tile winner's record at p17, one stage after its rule
  // bits were selected
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p12                <= '0;
      tag_p13                <= '0;
      tag_p14                <= '0;
      tag_p15                <= '0;
      tag_p16                <= '0;
      tag_p17                <= '0;
      tag_p18                <= '0;
      resolve_action_tag_p19 <= '0;
      error_p13              <= 1'b0;
      error_p14              <= 1'b0;
      error_p15              <= 1'b0;
      error_p16              <= 1'b0;
      error_p17              <= 1'b0;
      error_p18              <= 1'b0;
    end else if (pipe_en) begin
      tag_p12 <= tile_resolve_tag_p11;
      tag_p13 <= tag_p12;
      tag_p14 <= tag_p13;
      tag_p15 <= tag_p14;
      tag_p16 <= tag_p15;
      tag_p17 <= tag_p16;
      tag_p18 <= tag_p17;
      resolve_action_tag_p19 <= tag_p18;
      error_p13 <= error_p12;
      error_p14 <= error_p13 || (tag_p13.hdr_valid && (slice_merge_match_bad_p13 != '0));
      error_p15 <= error_p14;
      error_p16 <= error_p15;
      error_p17 <= error_p16;
      error_p18 <= error_p17 || (tag_p17.hdr_valid && (slice_merge_bad_p17 != '0));
    end
  end

  // ==========================================================================
  // Tile merge, p16 to p18
  // ==========================================================================

  candidate_t [MergeTiles-1:0]      tile_candidate_p16;
  candidate_t [           3:0]      group_winner_p16;
  candidate_t [           3:0]      group_winner_p17;
  logic       [           3:0][1:0] group_pick_p16;
  logic       [           3:0][1:0] group_pick_p17;
  logic       [MergeTiles-1:0]      tile_action_col_p17;
  logic       [MergeTiles-1:0]      tile_counter_gen_p17;
  group_t     [           3:0]      group_full_p17;
  group_t                           tile_best_p18;
  winner_t                          tcam_winner_p17;
  winner_t                          tcam_winner_p18;

  always_comb begin
    tile_candidate_p16   = '0;
    tile_action_col_p17  = '0;
    tile_counter_gen_p17 = '0;
    for (int t = 0; t < NumTiles; t++) begin
      tile_candidate_p16[t] = '{
          valid: slice_merge_valid_p16[t],
          prio: slice_merge_prio_p16[t],
          rule_id: RuleIdW'(t * Slots) + RuleIdW'(slice_merge_slot_p16[t])
      };
      tile_action_col_p17[t] = slice_merge_action_col_p17[t];
      tile_counter_gen_p17[t] = slice_merge_counter_gen_p17[t];
    end
  end

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      group_pick_p16[g]   = pick_four_index(tile_candidate_p16[4*g+:4]);
      group_winner_p16[g] = tile_candidate_p16[4*g+int'(group_pick_p16[g])];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      group_winner_p17 <= group_winner_p16;
      group_pick_p17   <= group_pick_p16;
    end
  end

  // The rule bits of a tile winner arrive at p17 and join its group winner
  for (genvar g = 0; g < 4; g++) begin : g_group
    assign group_full_p17[g] = '{
            valid: group_winner_p17[g].valid,
            prio: group_winner_p17[g].prio,
            rule_id: group_winner_p17[g].rule_id,
            action_col: tile_action_col_p17[{g[1:0], group_pick_p17[g]}],
            counter_gen: tile_counter_gen_p17[{g[1:0], group_pick_p17[g]}]
        };
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      tile_best_p18   <= pick_group_four(group_full_p17);
      tcam_winner_p17 <= tcam_resolve_winner_p16;
      tcam_winner_p18 <= tcam_winner_p17;
    end
  end

  // ==========================================================================
  // TCAM merge, p18 to p19
  // ==========================================================================

  // TCAM rule IDs are above every tile rule ID, so the tile keeps a tie
  logic    tcam_wins;
  logic    final_error;
  winner_t winner_next;

  assign tcam_wins   = tcam_winner_p18.hit &&
                       (!tile_best_p18.valid || (tcam_winner_p18.prio < tile_best_p18.prio));
  assign final_error = tag_p18.hdr_valid && (error_p18 || tcam_winner_p18.error);

  always_comb begin
    winner_next = '{
        hit: 1'b0,
        error: final_error,
        rule_id: RuleIdW'(DefaultRuleId),
        prio: '0,
        action_col: 1'b0,
        counter_gen: 1'b0
    };
    if (final_error || !tag_p18.hdr_valid) begin
      winner_next.hit = 1'b0;
    end else if (tcam_wins) begin
      winner_next.hit         = 1'b1;
      winner_next.rule_id     = tcam_winner_p18.rule_id;
      winner_next.prio        = tcam_winner_p18.prio;
      winner_next.action_col  = tcam_winner_p18.action_col;
      winner_next.counter_gen = tcam_winner_p18.counter_gen;
    end else if (tile_best_p18.valid) begin
      winner_next.hit         = 1'b1;
      winner_next.rule_id     = tile_best_p18.rule_id;
      winner_next.prio        = tile_best_p18.prio;
      winner_next.action_col  = tile_best_p18.action_col;
      winner_next.counter_gen = tile_best_p18.counter_gen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_action_winner_p19 <= '0;
    end else if (pipe_en) begin
      resolve_action_winner_p19 <= winner_next;
    end
  end

endmodule

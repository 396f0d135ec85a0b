// ============================================================================
// dacl_prio_resolve.sv : per-tile minimum, tile and TCAM merge
// ============================================================================

module dacl_prio_resolve
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    // Lookup path
    input  logic      [NumTiles-1:0][   Slots-1:0] tile_resolve_vector_p11,
    input  logic      [NumTiles-1:0]               tile_resolve_error_p11,
    input  pipe_tag_t                              tile_resolve_tag_p11,
    input  profile_e  [         1:0][NumTiles-1:0] engine_unit_profile,
    input  logic      [         1:0]               engine_resolve_profile_bad,
    input  winner_t                                tcam_resolve_winner_p16,
    output winner_t                                resolve_action_winner_p19,
    output pipe_tag_t                              resolve_action_tag_p19,

    // Engine record port
    input  record_wr_t  engine_resolve_record_wr,
    input  record_rd_t  engine_resolve_record_rd,
    output record_rsp_t resolve_engine_record_rsp,

    // Epochs and initialization
    input  logic epoch_unit_resync,
    input  logic epoch_unit_shadow_bank,
    input  logic epoch_unit_resync_busy,
    output logic resolve_epoch_resync_busy,
    output logic resolve_top_init_done,

    // Error injection and reporting
    input  err_inject_t regs_unit_inject,
    output logic        resolve_regs_inject_done,
    output err_report_t resolve_regs_err
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned MasterCheckW = secded_check_w(SlotRecordW);
  localparam int unsigned CodeW = SlotRecordW + MasterCheckW;
  localparam int unsigned LookupW = PrioW + 4;
  localparam int unsigned WordSlots = 4;
  localparam int unsigned Lanes = 2 * WordSlots;
  localparam int unsigned MasterW = Lanes * CodeW;
  localparam int unsigned MergeTiles = 16;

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
    logic             valid;
    logic [PrioW-1:0] prio;
    logic [SlotW-1:0] slot;
  } leaf_t;

  typedef struct packed {
    logic               valid;
    logic [PrioW-1:0]   prio;
    logic [RuleIdW-1:0] rule_id;
    logic               action_col;
    logic               counter_gen;
  } candidate_t;

  // Lower priority value wins, and the first of the pair wins a tie. Every
  // tree below keeps lower rule IDs first, so ties go to the lower rule ID.
  function automatic leaf_t pick_leaf_pair(input leaf_t first, input leaf_t second);
    if (second.valid && (!first.valid || (second.prio < first.prio))) begin
      return second;
    end
    return first;
  endfunction

  function automatic leaf_t pick_leaf_four(input leaf_t [3:0] group);
    return pick_leaf_pair(pick_leaf_pair(group[0], group[1]), pick_leaf_pair(group[2], group[3]));
  endfunction

  function automatic candidate_t pick_pair(input candidate_t first, input candidate_t second);
    if (second.valid && (!first.valid || (second.prio < first.prio))) begin
      return second;
    end
    return first;
  endfunction

  function automatic candidate_t pick_four(input candidate_t [3:0] group);
    return pick_pair(pick_pair(group[0], group[1]), pick_pair(group[2], group[3]));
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

  // ==========================================================================
  // Slot records per tile
  // ==========================================================================

  logic      [  NumTiles-1:0][        1:0][Slots-1:0]            record_valid;
  logic      [  NumTiles-1:0][        1:0][Slots-1:0][PrioW-1:0] record_prio;
  logic      [  NumTiles-1:0][        1:0][Slots-1:0]            record_bad;
  logic      [  NumTiles-1:0][MasterW-1:0]                       tile_rd_word;
  logic      [  NumTiles-1:0]                                    tile_resync_busy;
  logic      [  NumTiles-1:0]                                    tile_init_done;
  logic      [  NumTiles-1:0][        2:0]                       tile_corrected;
  logic      [  NumTiles-1:0][        2:0]                       tile_uncorrectable;
  logic      [  NumTiles-1:0]                                    tile_report_lookup;
  logic      [  NumTiles-1:0][  SlotW-1:0]                       tile_report_slot;
  logic      [  NumTiles-1:0]                                    tile_report_bank;
  logic      [  NumTiles-1:0]                                    select_action_col;
  logic      [  NumTiles-1:0]                                    select_counter_gen;
  leaf_t     [MergeTiles-1:0]                                    tile_winner_p16;
  logic      [  NumTiles-1:0]                                    rebuild_req;
  logic      [  NumTiles-1:0][  SlotW-1:0]                       rebuild_slot;
  logic      [  NumTiles-1:0]                                    rebuild_bank;
  logic      [  NumTiles-1:0]                                    rebuild_taken;
  logic      [  NumTiles-1:0]                                    borrow_p12;
  logic      [  NumTiles-1:0]                                    borrow_p13;
  logic      [  NumTiles-1:0]                                    borrow_p14;
  logic      [  NumTiles-1:0]                                    borrow_p15;
  logic      [  NumTiles-1:0]                                    borrow_p16;
  logic      [  NumTiles-1:0]                                    select_bank;
  pipe_tag_t                                                     tag_p16;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_records
    dacl_slot_records #(
        .MasterCheckW(MasterCheckW),
        .LookupW     (LookupW),
        .WordSlots   (WordSlots),
        .MasterW     (MasterW)
    ) u_records (
        .clk(clk),
        .rst_n(rst_n),
        .records_valid(record_valid[tile]),
        .records_prio(record_prio[tile]),
        .records_bad(record_bad[tile]),
        .select_slot(tile_winner_p16[tile].slot),
        .select_bank(select_bank[tile]),
        .select_action_col(select_action_col[tile]),
        .select_counter_gen(select_counter_gen[tile]),
        .engine_wr_en(record_wr.wr_en && (record_wr.tile == TileIdW'(tile))),
        .engine_wr_slot(record_wr.slot),
        .engine_wr_code(record_wr_code),
        .engine_wr_lookup(record_wr_lookup),
        .engine_rd_en          (engine_resolve_record_rd.rd_en &&
                                (engine_resolve_record_rd.tile == TileIdW'(tile))),
        .engine_rd_word(engine_resolve_record_rd.slot[SlotW-1:$clog2(WordSlots)]),
        .master_rd_word(tile_rd_word[tile]),
        .epoch_unit_resync(epoch_unit_resync),
        .epoch_unit_shadow_bank(epoch_unit_shadow_bank),
        .epoch_unit_resync_busy(epoch_unit_resync_busy),
        .records_resync_busy(tile_resync_busy[tile]),
        .records_init_done(tile_init_done[tile]),
        .rebuild_req(rebuild_req[tile]),
        .rebuild_slot(rebuild_slot[tile]),
        .rebuild_bank(rebuild_bank[tile]),
        .rebuild_taken(rebuild_taken[tile]),
        .rebuild_rsp_valid(pipe_en && borrow_p16[tile]),
        .rebuild_rsp_prio(tile_winner_p16[tile].prio),
        .report_corrected(tile_corrected[tile]),
        .report_uncorrectable(tile_uncorrectable[tile]),
        .report_lookup(tile_report_lookup[tile]),
        .report_slot(tile_report_slot[tile]),
        .report_bank(tile_report_bank[tile])
    );
  end

  assign resolve_epoch_resync_busy = |tile_resync_busy;
  assign resolve_top_init_done     = &tile_init_done;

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

    assign word = tile_rd_word[tile];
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

  logic   [ErrReportCountW-1:0] corrected_sum;
  logic   [ErrReportCountW-1:0] uncorrectable_sum;
  logic   [ErrReportCountW-1:0] read_corrected;
  logic   [ErrReportCountW-1:0] read_uncorrectable;
  table_e                       report_table;
  logic   [               15:0] report_address;

  always_comb begin
    read_corrected    = '0;
    read_uncorrectable = '0;
    for (int bank = 0; bank < 2; bank++) begin
      if (read_valid_q && read_single_error[bank] && !read_double_error[bank]) begin
        read_corrected = read_corrected + 1'b1;
      end
      if (read_valid_q && read_double_error[bank]) begin
        read_uncorrectable = read_uncorrectable + 1'b1;
      end
    end
  end

  // The log names the engine read first, then the lowest reporting tile
  always_comb begin
    corrected_sum = read_corrected;
    uncorrectable_sum = read_uncorrectable;
    report_table = TBL_SLOT_RECORD;
    report_address = {
      3'b000, !(read_single_error[0] || read_double_error[0]), read_tile_q, read_slot_q
    };
    for (int tile = NumTiles - 1; tile >= 0; tile--) begin
      corrected_sum     = corrected_sum + ErrReportCountW'(tile_corrected[tile]);
      uncorrectable_sum = uncorrectable_sum + ErrReportCountW'(tile_uncorrectable[tile]);
      if ((read_corrected == '0) && (read_uncorrectable == '0) &&
          ((tile_corrected[tile] != '0) || (tile_uncorrectable[tile] != '0))) begin
        report_table   = tile_report_lookup[tile] ? TBL_SLOT_LOOKUP : TBL_SLOT_RECORD;
        report_address = {3'b000, tile_report_bank[tile], TileIdW'(tile), tile_report_slot[tile]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_regs_err <= '0;
    end else begin
      resolve_regs_err.correctable         <= corrected_sum != '0;
      resolve_regs_err.uncorrectable       <= uncorrectable_sum != '0;
      resolve_regs_err.corrected_count     <= corrected_sum;
      resolve_regs_err.uncorrectable_count <= uncorrectable_sum;
      resolve_regs_err.table_id            <= report_table;
      resolve_regs_err.address             <= report_address;
    end
  end

  // ==========================================================================
  // Match masking, p11 to p12
  // ==========================================================================

  logic                           bank_p11;
  logic [NumTiles-1:0]            tile_ipv4;
  logic [NumTiles-1:0]            tile_gang_lead;
  logic [NumTiles-1:0]            tile_feeds;
  logic [NumTiles-1:0][Slots-1:0] match_p11;
  logic [NumTiles-1:0][Slots-1:0] match_p12;
  logic                           error_p12;

  assign bank_p11 = tile_resolve_tag_p11.epoch[0];

  // An IPv6 gang is led by a tile at a multiple of three and needs all three
  // tiles to exist. Its other two tiles never match on their own.
  profile_e [NumTiles-1:0] profile_p11;

  assign profile_p11 = bank_p11 ? engine_unit_profile[1] : engine_unit_profile[0];

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_match
    localparam int unsigned Lead = tile - (tile % GangTiles);

    assign tile_ipv4[tile] = (profile_p11[tile] == PROFILE_IPV4) &&
                             (tile_resolve_tag_p11.l3 == L3_IPV4);
    assign tile_feeds[tile] = tile_ipv4[tile] || tile_gang_lead[Lead];

    if (((tile % GangTiles) == 0) && (tile + GangTiles <= NumTiles)) begin : g_lead
      logic [Slots-1:0] gang_vector;

      assign gang_vector = tile_resolve_vector_p11[tile] & tile_resolve_vector_p11[tile+1] &
                           tile_resolve_vector_p11[tile+2];
      assign tile_gang_lead[tile] = (profile_p11[tile] == PROFILE_IPV6) &&
                                    (tile_resolve_tag_p11.l3 == L3_IPV6);
      assign match_p11[tile] = tile_ipv4[tile] ? tile_resolve_vector_p11[tile] :
                               tile_gang_lead[tile] ? gang_vector : '0;
    end else begin : g_member
      assign tile_gang_lead[tile] = 1'b0;
      assign match_p11[tile] = tile_ipv4[tile] ? tile_resolve_vector_p11[tile] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      match_p12 <= match_p11;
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
  // Tree slots lent to the master rebuild
  // ==========================================================================

  // A tile whose AND vector is empty for the header at p11 has no use for
  // its minimum tree, so a pending rebuild reads its lookup record there.
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_borrow
    assign rebuild_taken[tile] = pipe_en && rebuild_req[tile] && (match_p11[tile] == '0);
    assign select_bank[tile]   = borrow_p16[tile] ? rebuild_bank[tile] : tag_p16.epoch[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      borrow_p12 <= '0;
      borrow_p13 <= '0;
      borrow_p14 <= '0;
      borrow_p15 <= '0;
      borrow_p16 <= '0;
    end else if (pipe_en) begin
      borrow_p12 <= rebuild_taken;
      borrow_p13 <= borrow_p12;
      borrow_p14 <= borrow_p13;
      borrow_p15 <= borrow_p14;
      borrow_p16 <= borrow_p15;
    end
  end

  // ==========================================================================
  // Tag and error pipeline
  // ==========================================================================

  pipe_tag_t                tag_p12;
  pipe_tag_t                tag_p13;
  pipe_tag_t                tag_p14;
  pipe_tag_t                tag_p15;
  pipe_tag_t                tag_p17;
  pipe_tag_t                tag_p18;
  logic                     error_p13;
  logic                     error_p14;
  logic                     error_p15;
  logic                     error_p16;
  logic                     error_p17;
  logic                     error_p18;
  logic      [NumTiles-1:0] record_error_p12;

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
      tag_p12                <= tile_resolve_tag_p11;
      tag_p13                <= tag_p12;
      tag_p14                <= tag_p13;
      tag_p15                <= tag_p14;
      tag_p16                <= tag_p15;
      tag_p17                <= tag_p16;
      tag_p18                <= tag_p17;
      resolve_action_tag_p19 <= tag_p18;
      error_p13              <= error_p12 || (tag_p12.hdr_valid && (record_error_p12 != '0));
      error_p14              <= error_p13;
      error_p15              <= error_p14;
      error_p16              <= error_p15;
      error_p17              <= error_p16;
      error_p18              <= error_p17;
    end
  end

  // ==========================================================================
  // Per-tile minimum, p12 to p16
  // ==========================================================================

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_minimum
    leaf_t [   Slots-1:0]            leaf_p12;
    leaf_t [ Slots/4-1:0]            level2_p13;
    leaf_t [Slots/16-1:0]            level4_p14;
    leaf_t [Slots/64-1:0]            level6_p15;
    logic                            leaf_bank;
    logic  [   Slots-1:0]            leaf_valid;
    logic  [   Slots-1:0][PrioW-1:0] leaf_prio;
    logic  [   Slots-1:0]            leaf_bad;

    // Records of the header's bank are stable while the header is in flight.
    // The parity is taken live, so the check sees the records the leaves see.
    assign leaf_bank  = borrow_p12[tile] ? rebuild_bank[tile] : tag_p12.epoch[0];

    // Bank select on whole vectors, before the per-slot leaves
    assign leaf_valid = leaf_bank ? record_valid[tile][1] : record_valid[tile][0];
    assign leaf_prio  = leaf_bank ? record_prio[tile][1] : record_prio[tile][0];
    assign leaf_bad   = leaf_bank ? record_bad[tile][1] : record_bad[tile][0];

    for (genvar slot = 0; slot < Slots; slot++) begin : g_leaf
      logic leaf_match;

      assign leaf_match = borrow_p12[tile] ? (rebuild_slot[tile] == SlotW'(slot)) :
          (match_p12[tile][slot] && leaf_valid[slot]);
      assign leaf_p12[slot] = '{valid: leaf_match, prio: leaf_prio[slot], slot: SlotW'(slot)};
    end

    assign record_error_p12[tile] = (match_p12[tile] & leaf_bad) != '0;

    // Four-way minimum per stage
    for (genvar node = 0; node < Slots / 4; node++) begin : g_level2
      always_ff @(posedge clk) begin
        if (pipe_en) begin
          level2_p13[node] <= pick_leaf_four(leaf_p12[4*node+:4]);
        end
      end
    end

    for (genvar node = 0; node < Slots / 16; node++) begin : g_level4
      always_ff @(posedge clk) begin
        if (pipe_en) begin
          level4_p14[node] <= pick_leaf_four(level2_p13[4*node+:4]);
        end
      end
    end

    for (genvar node = 0; node < Slots / 64; node++) begin : g_level6
      always_ff @(posedge clk) begin
        if (pipe_en) begin
          level6_p15[node] <= pick_leaf_four(level4_p14[4*node+:4]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        tile_winner_p16[tile] <= pick_leaf_four(level6_p15);
      end
    end
  end

  for (genvar tile = NumTiles; tile < MergeTiles; tile++) begin : g_no_tile
    assign tile_winner_p16[tile] = '0;
  end

  // ==========================================================================
  // Tile merge, p16 to p18
  // ==========================================================================

  candidate_t [MergeTiles-1:0] tile_candidate_p16;
  candidate_t [           3:0] group_winner_p17;
  candidate_t                  tile_best_p18;
  winner_t                     tcam_winner_p17;
  winner_t                     tcam_winner_p18;

  // Rule bits of each tile winner come from its lookup copy by slot index
  always_comb begin
    for (int t = 0; t < MergeTiles; t++) begin
      tile_candidate_p16[t] = '0;
    end
    for (int t = 0; t < NumTiles; t++) begin
      tile_candidate_p16[t] = '{
          valid: tile_winner_p16[t].valid && !borrow_p16[t],
          prio: tile_winner_p16[t].prio,
          rule_id: RuleIdW'(t * Slots) + RuleIdW'(tile_winner_p16[t].slot),
          action_col: select_action_col[t],
          counter_gen: select_counter_gen[t]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      for (int g = 0; g < 4; g++) begin
        group_winner_p17[g] <= pick_four(tile_candidate_p16[4*g+:4]);
      end
      tile_best_p18   <= pick_four(group_winner_p17);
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

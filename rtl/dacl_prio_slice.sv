// ============================================================================
// dacl_prio_slice.sv : slot records and minimum of one tile
// ============================================================================

module dacl_prio_slice
  import dacl_pkg::*;
#(
    parameter  int unsigned SliceSlots   = Slots,
    localparam int unsigned SliceSlotW   = $clog2(SliceSlots),
    localparam int unsigned MasterCheckW = secded_check_w(SlotRecordW),
    localparam int unsigned LookupW      = PrioW + 4,
    localparam int unsigned WordSlots    = 4,
    localparam int unsigned MasterW      = WordSlots * 2 * (SlotRecordW + MasterCheckW)
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,
    input logic gang_lead,

    // Lookup path
    input  logic     [SliceSlots-1:0]                 tile_slice_vector_p11,
    input  logic     [ GangTiles-1:0][SliceSlots-1:0] tile_slice_gang_vectors_p11,
    input  logic                                      tile_slice_bank_p11,
    input  l3_type_e                                  tile_slice_l3_p11,
    input  profile_e [           1:0]                 engine_slice_profile,
    output logic                                      slice_merge_match_bad_p13,
    output logic                                      slice_merge_valid_p16,
    output logic     [     PrioW-1:0]                 slice_merge_prio_p16,
    output logic     [SliceSlotW-1:0]                 slice_merge_slot_p16,
    output logic                                      slice_merge_action_col_p17,
    output logic                                      slice_merge_counter_gen_p17,
    output logic                                      slice_merge_bad_p17,

    // Engine record port
    input  logic                                    merge_slice_wr_en,
    input  logic [                  SliceSlotW-1:0] merge_slice_wr_slot,
    input  logic [    SlotRecordW+MasterCheckW-1:0] merge_slice_wr_code,
    input  logic [                     LookupW-1:0] merge_slice_wr_lookup,
    input  logic                                    merge_slice_rd_en,
    input  logic [SliceSlotW-$clog2(WordSlots)-1:0] merge_slice_rd_word,
    output logic [                     MasterW-1:0] slice_merge_rd_word,

    // Epochs and initialization
    input  logic epoch_unit_resync,
    input  logic epoch_unit_shadow_bank,
    input  logic epoch_unit_resync_busy,
    output logic slice_merge_resync_busy,
    output logic slice_merge_init_done,

    // Maintenance slot for a starved rebuild
    output logic slice_ingress_slot_req,
    input  logic ingress_slice_slot_grant,

    // Repair, sweep and rebuild reports, one address per kind
    output logic [           2:0] slice_merge_corrected,
    output logic [           2:0] slice_merge_uncorrectable,
    output logic                  slice_merge_corrected_lookup,
    output logic [SliceSlotW-1:0] slice_merge_corrected_slot,
    output logic                  slice_merge_corrected_bank,
    output logic [SliceSlotW-1:0] slice_merge_uncorrectable_slot,
    output logic                  slice_merge_uncorrectable_bank
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned WaitCycles = 4;
  localparam int unsigned GrantWait = 16;
  localparam int unsigned WaitW = 5;
  localparam int unsigned Level2Nodes = (SliceSlots + 3) / 4;
  localparam int unsigned Level4Nodes = (Level2Nodes + 3) / 4;
  localparam int unsigned Level6Nodes = (Level4Nodes + 3) / 4;

  // The tree keeps its four stages at any slot count, so the latency to p16
  // does not change
  if (Level6Nodes > 4) begin : g_size_check
    $error("SliceSlots must be at most 256");
  end

  typedef struct packed {
    logic                  valid;
    logic [PrioW-1:0]      prio;
    logic [SliceSlotW-1:0] slot;
  } leaf_t;

  // Lower priority value wins, and the first of the pair wins a tie, so
  // ties go to the lower slot
  function automatic leaf_t pick_pair(input leaf_t first, input leaf_t second);
    if (second.valid && (!first.valid || (second.prio < first.prio))) begin
      return second;
    end
    return first;
  endfunction

  function automatic leaf_t pick_four(input leaf_t [3:0] group);
    return pick_pair(pick_pair(group[0], group[1]), pick_pair(group[2], group[3]));
  endfunction

  // ==========================================================================
  // Slot records
  // ==========================================================================

  logic  [           1:0][SliceSlots-1:0]            record_valid;
  logic  [           1:0][SliceSlots-1:0][PrioW-1:0] record_prio;
  logic  [           1:0][SliceSlots-1:0]            record_bad;
  logic  [SliceSlotW-1:0]                            select_slot;
  logic                                              select_bank;
  logic                                              select_action_col;
  logic                                              select_counter_gen;
  logic  [SliceSlotW-1:0]                            check_slot_p17;
  logic                                              check_bank_p17;
  logic                                              check_bad;
  logic                                              rebuild_req;
  logic  [SliceSlotW-1:0]                            rebuild_slot;
  logic                                              rebuild_bank;
  logic                                              rebuild_taken;
  logic                                              borrow_p12;
  logic                                              borrow_p13;
  logic                                              borrow_p14;
  logic                                              borrow_p15;
  logic                                              borrow_p16;
  leaf_t                                             winner_p16;

  dacl_slot_records #(
      .SliceSlots  (SliceSlots),
      .MasterCheckW(MasterCheckW),
      .LookupW     (LookupW),
      .WordSlots   (WordSlots),
      .MasterW     (MasterW)
  ) u_records (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .records_valid            (record_valid),
      .records_prio             (record_prio),
      .records_bad              (record_bad),
      .select_slot              (select_slot),
      .select_bank              (select_bank),
      .select_action_col        (select_action_col),
      .select_counter_gen       (select_counter_gen),
      .check_slot               (check_slot_p17),
      .check_bank               (check_bank_p17),
      .check_bad                (check_bad),
      .engine_wr_en             (merge_slice_wr_en),
      .engine_wr_slot           (merge_slice_wr_slot),
      .engine_wr_code           (merge_slice_wr_code),
      .engine_wr_lookup         (merge_slice_wr_lookup),
      .engine_rd_en             (merge_slice_rd_en),
      .engine_rd_word           (merge_slice_rd_word),
      .master_rd_word           (slice_merge_rd_word),
      .epoch_unit_resync        (epoch_unit_resync),
      .epoch_unit_shadow_bank   (epoch_unit_shadow_bank),
      .epoch_unit_resync_busy   (epoch_unit_resync_busy),
      .records_resync_busy      (slice_merge_resync_busy),
      .records_init_done        (slice_merge_init_done),
      .rebuild_req              (rebuild_req),
      .rebuild_slot             (rebuild_slot),
      .rebuild_bank             (rebuild_bank),
      .rebuild_taken            (rebuild_taken),
      .rebuild_rsp_valid        (pipe_en && borrow_p16),
      .rebuild_rsp_prio         (winner_p16.prio),
      .report_corrected         (slice_merge_corrected),
      .report_uncorrectable     (slice_merge_uncorrectable),
      .report_corrected_lookup  (slice_merge_corrected_lookup),
      .report_corrected_slot    (slice_merge_corrected_slot),
      .report_corrected_bank    (slice_merge_corrected_bank),
      .report_uncorrectable_slot(slice_merge_uncorrectable_slot),
      .report_uncorrectable_bank(slice_merge_uncorrectable_bank)
  );

  // ==========================================================================
  // Match masking, p11 to p12
  // ==========================================================================

  logic                      bank_p11;
  profile_e                  profile_p11;
  logic                      ipv4_p11;
  logic                      ipv6_p11;
  logic     [SliceSlots-1:0] gang_vector_p11;
  logic     [SliceSlots-1:0] match_p11;
  logic     [SliceSlots-1:0] match_p12;
  logic                      bank_p12;
  logic                      bank_p13;
  logic                      bank_p14;
  logic                      bank_p15;
  logic                      bank_p16;

  assign bank_p11 = tile_slice_bank_p11;
  assign profile_p11 = engine_slice_profile[bank_p11];
  assign ipv4_p11 = (profile_p11 == PROFILE_IPV4) && (tile_slice_l3_p11 == L3_IPV4);
  assign ipv6_p11 = gang_lead && (profile_p11 == PROFILE_IPV6) && (tile_slice_l3_p11 == L3_IPV6);
  assign gang_vector_p11 = tile_slice_gang_vectors_p11[0] & tile_slice_gang_vectors_p11[1] &
                           tile_slice_gang_vectors_p11[2];
  assign match_p11 = ipv4_p11 ? tile_slice_vector_p11 : ipv6_p11 ? gang_vector_p11 : '0;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      match_p12 <= match_p11;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_p12 <= 1'b0;
      bank_p13 <= 1'b0;
      bank_p14 <= 1'b0;
      bank_p15 <= 1'b0;
      bank_p16 <= 1'b0;
    end else if (pipe_en) begin
      bank_p12 <= bank_p11;
      bank_p13 <= bank_p12;
      bank_p14 <= bank_p13;
      bank_p15 <= bank_p14;
      bank_p16 <= bank_p15;
    end
  end

  // ==========================================================================
  // Tree slots lent to the master rebuild
  // ==========================================================================

  // A slot with an empty AND vector in this tile has no use for the tree,
  // so a waiting rebuild reads its lookup record there
  assign rebuild_taken = pipe_en && rebuild_req && (match_p11 == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      borrow_p12 <= 1'b0;
      borrow_p13 <= 1'b0;
      borrow_p14 <= 1'b0;
      borrow_p15 <= 1'b0;
      borrow_p16 <= 1'b0;
    end else if (pipe_en) begin
      borrow_p12 <= rebuild_taken;
      borrow_p13 <= borrow_p12;
      borrow_p14 <= borrow_p13;
      borrow_p15 <= borrow_p14;
      borrow_p16 <= borrow_p15;
    end
  end

  // Traffic that matches in this tile on every header never leaves an
  // empty vector, so after WaitCycles enabled cycles the rebuild asks the
  // ingress for a maintenance slot. Any engine slot granted meanwhile
  // serves as well, since no slot without a header matches. A granted slot
  // reaches p11 twelve enabled cycles after its grant, and the request is
  // raised again only if GrantWait passes without the tree being taken.
  logic [WaitW-1:0] wait_q;
  logic             slot_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= WaitW'(WaitCycles);
      slot_req_q <= 1'b0;
    end else if (!rebuild_req) begin
      wait_q     <= WaitW'(WaitCycles);
      slot_req_q <= 1'b0;
    end else if (ingress_slice_slot_grant) begin
      wait_q     <= WaitW'(GrantWait);
      slot_req_q <= 1'b0;
    end else if (pipe_en) begin
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end else begin
        slot_req_q <= 1'b1;
      end
    end
  end

  assign slice_ingress_slot_req = slot_req_q && rebuild_req;

  // ==========================================================================
  // Minimum, p12 to p16
  // ==========================================================================

  leaf_t [ SliceSlots-1:0]            leaf_p12;
  leaf_t [Level2Nodes-1:0]            level2_p13;
  leaf_t [Level4Nodes-1:0]            level4_p14;
  leaf_t [Level6Nodes-1:0]            level6_p15;
  logic                               leaf_bank;
  logic  [ SliceSlots-1:0]            leaf_valid;
  logic  [ SliceSlots-1:0][PrioW-1:0] leaf_prio;
  logic  [ SliceSlots-1:0]            leaf_bad;

  // Records of the header's bank are stable while the header is in flight.
  // The parity is taken live, so the check sees the records the leaves see.
  assign leaf_bank  = borrow_p12 ? rebuild_bank : bank_p12;
  assign leaf_valid = leaf_bank ? record_valid[1] : record_valid[0];
  assign leaf_prio  = leaf_bank ? record_prio[1] : record_prio[0];
  assign leaf_bad   = leaf_bank ? record_bad[1] : record_bad[0];

  for (genvar slot = 0; slot < SliceSlots; slot++) begin : g_leaf
    logic leaf_match;

    assign leaf_match = borrow_p12 ? (rebuild_slot == SliceSlotW'(slot)) :
        (match_p12[slot] && leaf_valid[slot]);
    assign leaf_p12[slot] = '{valid: leaf_match, prio: leaf_prio[slot], slot: SliceSlotW'(slot)};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_merge_match_bad_p13 <= 1'b0;
    end else if (pipe_en) begin
      slice_merge_match_bad_p13 <= (match_p12 & leaf_bad) != '0;
    end
  end

  // Four-way minimum per stage. A group past the last node of the stage
  // below is filled with invalid leaves.
  for (genvar node = 0; node < Level2Nodes; node++) begin : g_level2
    leaf_t [3:0] group;

    for (genvar way = 0; way < 4; way++) begin : g_way
      if (4 * node + way < SliceSlots) begin : g_used
        assign group[way] = leaf_p12[4*node+way];
      end else begin : g_empty
        assign group[way] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        level2_p13[node] <= pick_four(group);
      end
    end
  end

  for (genvar node = 0; node < Level4Nodes; node++) begin : g_level4
    leaf_t [3:0] group;

    for (genvar way = 0; way < 4; way++) begin : g_way
      if (4 * node + way < Level2Nodes) begin : g_used
        assign group[way] = level2_p13[4*node+way];
      end else begin : g_empty
        assign group[way] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        level4_p14[node] <= pick_four(group);
      end
    end
  end

  for (genvar node = 0; node < Level6Nodes; node++) begin : g_level6
    leaf_t [3:0] group;

    for (genvar way = 0; way < 4; way++) begin : g_way
      if (4 * node + way < Level4Nodes) begin : g_used
        assign group[way] = level4_p14[4*node+way];
      end else begin : g_empty
        assign group[way] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        level6_p15[node] <= pick_four(group);
      end
    end
  end

  leaf_t [3:0] level8_group;

  for (genvar way = 0; way < 4; way++) begin : g_level8
    if (way < Level6Nodes) begin : g_used
      assign level8_group[way] = level6_p15[way];
    end else begin : g_empty
      assign level8_group[way] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      winner_p16 <= pick_four(level8_group);
    end
  end

  assign slice_merge_valid_p16 = winner_p16.valid && !borrow_p16;
  assign slice_merge_prio_p16  = winner_p16.prio;
  assign slice_merge_slot_p16  = winner_p16.slot;

  // ==========================================================================
  // Winner's rule bits, p16 to p17
  // ==========================================================================

  logic winner_valid_p17;
  logic bad_held_q;

  assign select_slot = winner_p16.slot;
  assign select_bank = borrow_p16 ? rebuild_bank : bank_p16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winner_valid_p17 <= 1'b0;
    end else if (pipe_en) begin
      winner_valid_p17 <= slice_merge_valid_p16;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slice_merge_action_col_p17  <= select_action_col;
      slice_merge_counter_gen_p17 <= select_counter_gen;
      check_slot_p17              <= winner_p16.slot;
      check_bank_p17              <= bank_p16;
    end
  end

  // The registered bad flag at p17 holds the parity of the record as it
  // was selected. During a stall a repair can clear the flag while p17
  // still holds the selected bits, so the flag is held until p17 moves on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_held_q <= 1'b0;
    end else if (pipe_en) begin
      bad_held_q <= 1'b0;
    end else begin
      bad_held_q <= bad_held_q || check_bad;
    end
  end

  assign slice_merge_bad_p17 = winner_valid_p17 && (check_bad || bad_held_q);

endmodule

// ============================================================================
// dacl_prio_resolve.sv : slot records, per-tile minimum, tile and TCAM merge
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
    input  winner_t                                tcam_resolve_winner_p16,
    output winner_t                                resolve_action_winner_p19,
    output pipe_tag_t                              resolve_action_tag_p19,

    // Engine record port
    input  record_wr_t  engine_resolve_record_wr,
    input  record_rd_t  engine_resolve_record_rd,
    output record_rsp_t resolve_engine_record_rsp,

    // Epochs
    input logic epoch_unit_resync,
    input logic epoch_unit_shadow_bank,

    // Error injection and reporting
    input  err_inject_t regs_unit_inject,
    output logic        resolve_regs_inject_done,
    output err_report_t resolve_regs_err
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned RecordCheckW = secded_check_w(SlotRecordW);
  localparam int unsigned MergeTiles = 16;

  typedef struct packed {
    logic [RecordCheckW-1:0] check;
    slot_record_t            data;
  } record_code_t;

  typedef struct packed {
    logic               valid;
    logic [PrioW-1:0]   prio;
    logic [RuleIdW-1:0] rule_id;
    logic               action_col;
    logic               counter_gen;
  } candidate_t;

  // Lower priority value wins, and the first of the pair wins a tie. Every
  // tree below keeps lower rule IDs first, so ties go to the lower rule ID.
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

  record_wr_t                      record_wr;
  logic         [RecordCheckW-1:0] record_wr_check;
  logic         [RecordCheckW-1:0] record_wr_flip;
  record_code_t                    record_wr_code;
  logic                            inject_used_q;
  logic                            inject_applied;

  assign record_wr = engine_resolve_record_wr;

  dacl_secded_enc #(
      .DataW(SlotRecordW)
  ) u_record_encode (
      .data (record_wr.record),
      .check(record_wr_check)
  );

  assign inject_applied = regs_unit_inject.armed && !inject_used_q &&
                          (regs_unit_inject.table_id == TBL_SLOT_RECORD) && record_wr.wr_en &&
                          (32'(record_wr.tile) < NumTiles);
  assign record_wr_flip = inject_applied ? regs_unit_inject.flip_mask[RecordCheckW-1:0] : '0;
  assign record_wr_code = '{check: record_wr_check ^ record_wr_flip, data: record_wr.record};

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
  // Record storage
  // ==========================================================================

  logic         [NumTiles-1:0][1:0][Slots-1:0]            record_valid;
  record_code_t [NumTiles-1:0][1:0]                       tile_read_code;
  logic         [   Slots-1:0]                            record_wr_slot_sel;
  logic         [NumTiles-1:0][1:0][Slots-1:0][PrioW-1:0] record_prio;
  logic         [NumTiles-1:0][1:0][Slots-1:0]            record_action_col;
  logic         [NumTiles-1:0][1:0][Slots-1:0]            record_counter_gen;

  assign record_wr_slot_sel = Slots'(1) << record_wr.slot;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_records
    record_code_t [1:0][Slots-1:0] record_q;
    logic         [1:0][Slots-1:0] record_load;
    record_code_t [1:0][Slots-1:0] record_next;
    logic                          tile_write;

    assign tile_write = record_wr.wr_en && (record_wr.tile == TileIdW'(tile));

    // A resync copies the active bank whole. A write lands on top of it.
    always_comb begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int s = 0; s < Slots; s++) begin
          record_load[bank][s] = (epoch_unit_shadow_bank == bank[0]) &&
                                 (epoch_unit_resync ||
                                  (tile_write && record_wr_slot_sel[s]));
          record_next[bank][s] = (tile_write && record_wr_slot_sel[s]) ?
                                 record_wr_code : record_q[1-bank][s];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int bank = 0; bank < 2; bank++) begin
          for (int s = 0; s < Slots; s++) begin
            record_q[bank][s] <= '0;
          end
        end
      end else begin
        for (int bank = 0; bank < 2; bank++) begin
          for (int s = 0; s < Slots; s++) begin
            if (record_load[bank][s]) begin
              record_q[bank][s] <= record_next[bank][s];
            end
          end
        end
      end
    end

    always_comb begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int s = 0; s < Slots; s++) begin
          record_valid[tile][bank][s] = record_q[bank][s].data.valid;
          record_prio[tile][bank][s] = record_q[bank][s].data.prio;
          record_action_col[tile][bank][s] = record_q[bank][s].data.action_col;
          record_counter_gen[tile][bank][s] = record_q[bank][s].data.counter_gen;
        end
        tile_read_code[tile][bank] = record_q[bank][engine_resolve_record_rd.slot];
      end
    end
  end

  // ==========================================================================
  // Engine read
  // ==========================================================================

  record_code_t [        1:0] read_code_q;
  logic                       read_valid_q;
  logic         [TileIdW-1:0] read_tile_q;
  logic         [  SlotW-1:0] read_slot_q;
  logic         [        1:0] read_single_error;
  logic         [        1:0] read_double_error;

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
      if (32'(engine_resolve_record_rd.tile) < NumTiles) begin
        read_code_q <= tile_read_code[engine_resolve_record_rd.tile];
      end else begin
        read_code_q <= '0;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_read_decode
    dacl_secded_dec #(
        .DataW(SlotRecordW)
    ) u_record_decode (
        .data          (read_code_q[bank].data),
        .check         (read_code_q[bank].check),
        .data_corrected(resolve_engine_record_rsp.bank[bank]),
        .single_error  (read_single_error[bank]),
        .double_error  (read_double_error[bank])
    );
  end

  assign resolve_engine_record_rsp.valid         = read_valid_q;
  assign resolve_engine_record_rsp.uncorrectable = read_valid_q && (read_double_error != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_regs_err <= '0;
    end else begin
      resolve_regs_err.correctable   <= read_valid_q && (read_single_error != '0) &&
                                        (read_double_error == '0);
      resolve_regs_err.uncorrectable <= read_valid_q && (read_double_error != '0);
      resolve_regs_err.corrected_count <=
          ErrReportCountW'(read_valid_q && (read_single_error != '0) && (read_double_error == '0));
      resolve_regs_err.uncorrectable_count <= ErrReportCountW'(read_valid_q && (read_double_error != '0));
      resolve_regs_err.table_id <= TBL_SLOT_RECORD;
      resolve_regs_err.address <= {4'b0000, read_tile_q, read_slot_q};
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
  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      tile_ipv4[t] = (engine_unit_profile[bank_p11][t] == PROFILE_IPV4) &&
                     (tile_resolve_tag_p11.l3 == L3_IPV4);
      tile_gang_lead[t] = ((t % GangTiles) == 0) && (t + GangTiles <= NumTiles) &&
                          (engine_unit_profile[bank_p11][t] == PROFILE_IPV6) &&
                          (tile_resolve_tag_p11.l3 == L3_IPV6);
    end
    for (int t = 0; t < NumTiles; t++) begin
      tile_feeds[t] = tile_ipv4[t] || tile_gang_lead[t-(t%GangTiles)];
      match_p11[t]  = '0;
      if (tile_ipv4[t]) begin
        match_p11[t] = tile_resolve_vector_p11[t];
      end else if (tile_gang_lead[t]) begin
        for (int member = 0; member < GangTiles; member++) begin
          if (member == 0) begin
            match_p11[t] = tile_resolve_vector_p11[t];
          end else if (t + member < NumTiles) begin
            match_p11[t] &= tile_resolve_vector_p11[t+member];
          end
        end
      end
      match_p11[t] &= bank_p11 ? record_valid[t][1] : record_valid[t][0];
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
      error_p12 <= tile_resolve_tag_p11.hdr_valid && ((tile_resolve_error_p11 & tile_feeds) != '0);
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
      error_p13              <= error_p12;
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

  candidate_t [MergeTiles-1:0] tile_winner_p16;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_minimum
    candidate_t [   Slots-1:0] leaf_p12;
    candidate_t [ Slots/4-1:0] level2_p13;
    candidate_t [Slots/16-1:0] level4_p14;
    candidate_t [Slots/64-1:0] level6_p15;
    logic                      leaf_bank;

    // Records of the header's bank are stable while the header is in flight
    assign leaf_bank = tag_p12.epoch[0];

    always_comb begin
      for (int s = 0; s < Slots; s++) begin
        leaf_p12[s] = '{
            valid: match_p12[tile][s],
            prio: leaf_bank ? record_prio[tile][1][s] : record_prio[tile][0][s],
            rule_id: RuleIdW'(tile * Slots + s),
            action_col: leaf_bank ? record_action_col[tile][1][s] : record_action_col[tile][0][s],
            counter_gen:
            leaf_bank
            ?
            record_counter_gen[tile][1][s]
            :
            record_counter_gen[tile][0][s]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        for (int n = 0; n < Slots / 4; n++) begin
          level2_p13[n] <= pick_four(leaf_p12[4*n+:4]);
        end
        for (int n = 0; n < Slots / 16; n++) begin
          level4_p14[n] <= pick_four(level2_p13[4*n+:4]);
        end
        for (int n = 0; n < Slots / 64; n++) begin
          level6_p15[n] <= pick_four(level4_p14[4*n+:4]);
        end
        tile_winner_p16[tile] <= pick_four(level6_p15);
      end
    end
  end

  for (genvar tile = NumTiles; tile < MergeTiles; tile++) begin : g_no_tile
    assign tile_winner_p16[tile] = '0;
  end

  // ==========================================================================
  // Tile merge, p16 to p18
  // ==========================================================================

  candidate_t [3:0] group_winner_p17;
  candidate_t       tile_best_p18;
  winner_t          tcam_winner_p17;
  winner_t          tcam_winner_p18;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      for (int g = 0; g < 4; g++) begin
        group_winner_p17[g] <= pick_four(tile_winner_p16[4*g+:4]);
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

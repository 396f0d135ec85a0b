// ============================================================================
// dacl_update_lane.sv : per-chunk vector update lane of the engine
// ============================================================================

module dacl_update_lane
  import dacl_pkg::*;
  import dacl_update_lane_pkg::*;
#(
    parameter int unsigned LaneTiles = 4,
    parameter int unsigned LaneIds   = VecIds
) (
    input  logic                  clk,
    input  logic                  rst_n,

    output logic                  lane_init_done,

    // Command context
    input  logic [1:0]            engine_lane_target,
    input  logic                  engine_lane_shadow_bank,
    input  logic [SlotW-1:0]      engine_lane_slot,
    input  logic [SigW-1:0]       engine_lane_slot_sig,
    input  logic                  engine_lane_match_en,
    input  logic                  engine_lane_purge_en,
    input  logic                  engine_lane_range_mode,
    input  logic [ChunkW-1:0]     engine_lane_value,
    input  logic [ChunkW-1:0]     engine_lane_mask,
    input  logic [IntervalW-1:0]  engine_lane_range_lo,
    input  logic [IntervalW-1:0]  engine_lane_range_hi,

    // Phase strobes
    input  logic                  engine_lane_load,
    input  logic                  engine_lane_walk_rsp,
    input  logic                  engine_lane_rewrite_rsp,
    input  logic [TableAddrW-1:0] engine_lane_rsp_addr,
    input  logic                  engine_lane_reread,
    input  logic                  engine_lane_vec_start,
    input  logic                  engine_lane_vec_fill,
    input  logic                  engine_lane_greedy,
    input  logic                  engine_lane_discard,
    input  logic                  engine_lane_writeback,
    input  logic                  engine_lane_clear_shadow,
    input  logic                  engine_lane_adjust,
    input  logic [VecIdW-1:0]     engine_lane_adjust_inc,
    input  logic [VecIdW-1:0]     engine_lane_adjust_dec,
    input  logic                  engine_lane_resync,

    // Target tile table and vector ports
    input  chunk_rsp_t            tile_lane_chunk_rsp,
    output logic                  lane_tile_wr_en,
    output logic [TableAddrW-1:0] lane_tile_wr_addr,
    output logic [1:0][1:0]       lane_tile_wr_mask,
    output chunk_word_t           lane_tile_wr_data,
    output logic                  lane_tile_rd_en,
    output logic [TableAddrW-1:0] lane_tile_rd_addr,
    output vec_req_t              lane_tile_vec_req,
    input  logic                  tile_lane_vec_take,
    input  vec_rsp_t              tile_lane_vec_rsp,

    // Status
    output logic                  lane_engine_busy,
    output logic                  lane_engine_vec_done,
    output logic                  lane_engine_vec_fail,
    output logic                  lane_engine_error,
    output logic                  lane_engine_reread,

    // Metadata scrub
    input  logic                  engine_lane_scrub_start,
    input  logic [VecIdW-1:0]     engine_lane_scrub_id,
    output logic                  lane_engine_scrub_done,
    output logic [2:0]            lane_engine_scrub_corrected,
    output logic [2:0]            lane_engine_scrub_uncorrectable,

    // Metadata rebuild
    output logic                           lane_engine_rebuild_req,
    output logic [1:0]                     lane_engine_rebuild_tile,
    output logic [VecIdW-2:0]              lane_engine_rebuild_pair,
    input  logic                           engine_lane_rebuild_write,
    input  logic                           engine_lane_rebuild_drop,
    input  logic [1:0][1:0][RefCountW-1:0] engine_lane_rebuild_count,
    input  logic [1:0][SigW-1:0]           engine_lane_rebuild_sig,

    // Error injection and reports
    input  logic                  engine_lane_inject,
    input  logic [1:0]            engine_lane_inject_tile,
    input  logic [7:0]            engine_lane_inject_mask,
    output logic                  lane_engine_inject_done,
    output logic                  lane_engine_corrected,
    output logic                  lane_engine_uncorrectable
);

  localparam logic [RefCountW-1:0] FullCount = RefCountW'(ChunkValues);
  localparam int unsigned          LaneIdW   = $clog2(LaneIds);

  // IDs keep the width of VecIds on every port, so a lane with fewer IDs has
  // the ports of the full lane. Such a lane serves layout only.
  if (LaneIds < 8 || LaneIds > VecIds || (LaneIds & (LaneIds - 1)) != 0) begin : g_ids_check
    $error("LaneIds must be a power of two from 8 to VecIds");
  end

  // ==========================================================================
  // Working set of the target tile
  // ==========================================================================

  logic [1:0][LaneIds-1:0][RefCountW-1:0] count_q;
  logic [LaneIds-1:0][SigW-1:0]           sig_q;
  logic [LaneIds-1:0]                     alloc_q;
  logic [LaneIds-1:0][VecIdW-1:0]         map_set_q;
  logic [LaneIds-1:0][VecIdW-1:0]         map_clear_q;
  logic [LaneIds-1:0]                     touched_set_q;
  logic [LaneIds-1:0]                     touched_clear_q;
  logic [LaneIds-1:0]                     deferred_set_q;
  logic [LaneIds-1:0]                     deferred_clear_q;
  logic [LaneIds-1:0]                     stay_q;
  logic [LaneIds-1:0]                     target_q;
  logic [LaneIds-1:0]                     referenced;
  logic [LaneIds-1:0]                     free_ids;
  logic [LaneIds-1:0]                     vacant;
  logic [LaneIds-1:0]                     reuse_ids;
  logic [LaneIds-1:0]                     pool_ids;
  logic                                   reuse_en;
  logic [LaneIds-1:0]                     pending_set;
  logic [LaneIds-1:0]                     pending_clear;
  logic                                   fill_q;
  logic [LaneIds-1:0]                     bit_known_q;
  logic [LaneIds-1:0]                     bit_held_q;
  logic [LaneIds-1:0][ChunkW-1:0]         first_value_q;
  logic [VecIdW-1:0]                      free_first_q;
  logic                                   free_any_q;
  lane_pair_t                             vector_pair;
  lane_vec_step_t                         vector_step;

  logic [1:0][LaneIds-1:0] count_held;

  for (genvar id = 0; id < LaneIds; id++) begin : g_ref
    assign count_held[0][id] = count_q[0][id] != '0;
    assign count_held[1][id] = count_q[1][id] != '0;

    assign referenced[id] = (id == 0) || count_held[0][id] || count_held[1][id];
    assign free_ids[id]   = !referenced[id] && !alloc_q[id];
  end

  // An ID that only the shadow bank references, and that no entry keeps
  // once every pair is resolved, is free again within the command. It is
  // written only in the fill pass, after every lane has been found to fit
  // or the purge has been found partial, and never while a pending pair
  // still has to read it. A partial purge takes only IDs given up by pairs
  // at or before the current one in purge order, which gives the result of
  // cleaning the vectors one by one in that order.
  for (genvar id = 1; id < LaneIds; id++) begin : g_vacant
    assign vacant[id] = !count_held[!engine_lane_shadow_bank][id] &&
                        count_held[engine_lane_shadow_bank][id] &&
                        !stay_q[id] && !target_q[id] && !alloc_q[id];
  end
  assign vacant[0] = 1'b0;

  logic [LaneIds-1:0] upto_pair;
  logic [ChunkW-1:0]  pair_value;

  assign pair_value   = first_value_q[LaneIdW'(vector_pair.pair_id)];
  assign upto_pair[0] = 1'b1;
  for (genvar id = 1; id < LaneIds; id++) begin : g_upto
    assign upto_pair[id] = !engine_lane_greedy || first_value_q[id] <= pair_value;
  end

  assign reuse_en  = fill_q;
  assign reuse_ids = reuse_en ? vacant & ~pending_set & ~pending_clear & upto_pair : '0;
  assign pool_ids  = free_ids | reuse_ids;

  // ==========================================================================
  // Metadata RAMs, even and odd IDs
  // ==========================================================================

  logic                           meta_load_valid;
  logic [VecIdW-2:0]              meta_load_pair;
  logic [1:0][1:0][RefCountW-1:0] meta_load_count;
  logic [1:0][SigW-1:0]           meta_load_sig;
  logic                           meta_load_error;
  logic                           meta_busy;
  logic                           meta_corrected;
  logic                           meta_uncorrectable;

  dacl_update_lane_meta #(
      .LaneTiles (LaneTiles),
      .LaneIds   (LaneIds)
  ) u_meta (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .meta_lane_init_done           (lane_init_done),
      .meta_lane_busy                (meta_busy),
      .lane_meta_target              (engine_lane_target),
      .lane_meta_shadow_bank         (engine_lane_shadow_bank),
      .lane_meta_load                (engine_lane_load),
      .lane_meta_writeback           (engine_lane_writeback),
      .lane_meta_resync              (engine_lane_resync),
      .lane_meta_count               (count_q),
      .lane_meta_sig                 (sig_q),
      .meta_lane_load_valid          (meta_load_valid),
      .meta_lane_load_pair           (meta_load_pair),
      .meta_lane_load_count          (meta_load_count),
      .meta_lane_load_sig            (meta_load_sig),
      .meta_lane_load_error          (meta_load_error),
      .lane_meta_scrub_start         (engine_lane_scrub_start),
      .lane_meta_scrub_id            (engine_lane_scrub_id),
      .meta_lane_scrub_done          (lane_engine_scrub_done),
      .meta_lane_scrub_corrected     (lane_engine_scrub_corrected),
      .meta_lane_scrub_uncorrectable (lane_engine_scrub_uncorrectable),
      .meta_lane_rebuild_req         (lane_engine_rebuild_req),
      .meta_lane_rebuild_tile        (lane_engine_rebuild_tile),
      .meta_lane_rebuild_pair        (lane_engine_rebuild_pair),
      .lane_meta_rebuild_write       (engine_lane_rebuild_write),
      .lane_meta_rebuild_drop        (engine_lane_rebuild_drop),
      .lane_meta_rebuild_count       (engine_lane_rebuild_count),
      .lane_meta_rebuild_sig         (engine_lane_rebuild_sig),
      .lane_meta_inject              (engine_lane_inject),
      .lane_meta_inject_tile         (engine_lane_inject_tile),
      .lane_meta_inject_mask         (engine_lane_inject_mask),
      .meta_lane_inject_done         (lane_engine_inject_done),
      .meta_lane_corrected           (meta_corrected),
      .meta_lane_uncorrectable       (meta_uncorrectable)
  );

  // The reports come from the metadata decode late in the cycle, and the
  // engine sums them over every lane, so they leave the lane registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_engine_corrected     <= 1'b0;
      lane_engine_uncorrectable <= 1'b0;
    end else begin
      lane_engine_corrected     <= meta_corrected;
      lane_engine_uncorrectable <= meta_uncorrectable;
    end
  end

  // ==========================================================================
  // Walk and rewrite register stage
  // ==========================================================================

  // A walk answer, or the answer of a kept word read again, is taken in the
  // register stage. word_take_q names the entries it brings: both for a
  // walk or rewrite answer, the kept entries for a re-read.
  logic                  walk_q;
  logic                  rewrite_q;
  logic [TableAddrW-1:0] word_addr_q;
  chunk_word_t           word_q;
  logic [1:0]            word_error_q;
  logic [1:0]            word_take_q;
  logic                  word_busy_q;
  logic [1:0]            word_kept_q;
  logic [1:0]            entry_match;
  logic [1:0][VecIdW-1:0] entry_old;
  logic [1:0][VecIdW-1:0] entry_new;

  logic [1:0]                 keep_valid_q;
  logic [1:0][TableAddrW-1:0] keep_addr_q;
  logic [1:0][1:0]            keep_entries_q;
  logic                       reread_second_q;
  logic [1:0]                 reread_rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= 1'b0;
      rewrite_q    <= 1'b0;
      word_addr_q  <= '0;
      word_q       <= '0;
      word_error_q <= '0;
      word_take_q  <= '0;
      word_busy_q  <= 1'b0;
      word_kept_q  <= '0;
    end else begin
      walk_q      <= (engine_lane_walk_rsp || reread_rsp_q != '0) &&
                     tile_lane_chunk_rsp.rd_valid;
      rewrite_q   <= engine_lane_rewrite_rsp && tile_lane_chunk_rsp.rd_valid;
      word_kept_q <= tile_lane_chunk_rsp.rd_valid ? reread_rsp_q : '0;
      if (tile_lane_chunk_rsp.rd_valid) begin
        word_addr_q <= reread_rsp_q[1] ? keep_addr_q[1] :
                       reread_rsp_q[0] ? keep_addr_q[0] : engine_lane_rsp_addr;
        word_take_q <= reread_rsp_q[1] ? keep_entries_q[1] :
                       reread_rsp_q[0] ? keep_entries_q[0] : 2'b11;
        word_q      <= tile_lane_chunk_rsp.rd_data;
        word_busy_q <= tile_lane_chunk_rsp.repair_busy;
        for (int entry = 0; entry < 2; entry++) begin
          word_error_q[entry] <=
              tile_lane_chunk_rsp.rd_uncorrectable[entry][engine_lane_shadow_bank];
        end
      end
    end
  end

  // ==========================================================================
  // Words answered during an E rebuild
  // ==========================================================================

  // An entry answered uncorrectable while the tile's repair is busy is not
  // final. The lane keeps the word with those entries, at most two words,
  // and reads them again after the walk, one word per cycle in a round of
  // two cycles. An answer still uncorrectable while the repair is busy is
  // kept for the next round, except in the last. Any other uncorrectable
  // answer of a taken entry is a read error of the command.
  logic [1:0] word_bad;
  logic       word_keep;
  logic       walk_error;
  logic [1:0] round_q;
  logic       round_last_q;

  assign word_bad   = word_error_q & word_take_q;
  assign word_keep  = walk_q && word_bad != '0 && word_busy_q &&
                      (word_kept_q != '0 ? !round_last_q : keep_valid_q != 2'b11);
  assign walk_error = walk_q && word_bad != '0 && !word_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_valid_q    <= '0;
      keep_addr_q     <= '0;
      keep_entries_q  <= '0;
      reread_second_q <= 1'b0;
      reread_rsp_q    <= '0;
      round_q         <= '0;
      round_last_q    <= 1'b0;
    end else begin
      reread_second_q <= engine_lane_reread;
      reread_rsp_q    <= {reread_second_q && keep_valid_q[1],
                          engine_lane_reread && keep_valid_q[0]};
      if (engine_lane_load) begin
        keep_valid_q <= '0;
        round_q      <= '0;
        round_last_q <= 1'b0;
      end else begin
        if (engine_lane_reread) begin
          round_q      <= round_q + 2'd1;
          round_last_q <= 32'(round_q) + 1 >= RereadRounds;
        end
        if (walk_q && word_kept_q != '0) begin
          for (int kept = 0; kept < 2; kept++) begin
            if (word_kept_q[kept]) begin
              keep_valid_q[kept]   <= word_keep;
              keep_entries_q[kept] <= word_bad;
            end
          end
        end else if (word_keep) begin
          if (!keep_valid_q[0]) begin
            keep_valid_q[0]   <= 1'b1;
            keep_addr_q[0]    <= word_addr_q;
            keep_entries_q[0] <= word_bad;
          end else begin
            keep_valid_q[1]   <= 1'b1;
            keep_addr_q[1]    <= word_addr_q;
            keep_entries_q[1] <= word_bad;
          end
        end
      end
    end
  end

  // The first kept word is read in the strobe cycle and the second in the
  // next. The table sequencer is idle then.
  assign lane_tile_rd_en    = (engine_lane_reread && keep_valid_q[0]) ||
                              (reread_second_q && keep_valid_q[1]);
  assign lane_tile_rd_addr  = reread_second_q ? keep_addr_q[1] : keep_addr_q[0];
  assign lane_engine_reread = keep_valid_q != '0;

  // Entry a sits in half 0 and entry a + 128 in half 1 of word a
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    logic [ChunkW-1:0] value;

    assign value     = {1'(entry), word_addr_q};
    assign entry_old[entry] = word_q[entry][engine_lane_shadow_bank];
    assign entry_match[entry] = engine_lane_match_en &&
        (engine_lane_range_mode ?
             (value[ChunkW-1] == 1'b0 &&
              value[IntervalW-1:0] >= engine_lane_range_lo &&
              value[IntervalW-1:0] <= engine_lane_range_hi) :
             ((value ^ engine_lane_value) & engine_lane_mask) == '0);
    assign entry_new[entry] = entry_match[entry] ? map_set_q[LaneIdW'(entry_old[entry])] :
                                                   map_clear_q[LaneIdW'(entry_old[entry])];
  end

  // ==========================================================================
  // Rewrite output and count update
  // ==========================================================================

  logic [1:0]             count_change_q;
  logic [1:0][VecIdW-1:0] count_old_q;
  logic [1:0][VecIdW-1:0] count_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_tile_wr_en   <= 1'b0;
      lane_tile_wr_addr <= '0;
      lane_tile_wr_mask <= '0;
      lane_tile_wr_data <= '0;
      count_change_q    <= '0;
      count_old_q       <= '0;
      count_new_q       <= '0;
    end else begin
      lane_tile_wr_en   <= rewrite_q;
      lane_tile_wr_addr <= word_addr_q;
      lane_tile_wr_mask <= '0;
      lane_tile_wr_data <= '0;
      count_change_q    <= '0;
      for (int entry = 0; entry < 2; entry++) begin
        lane_tile_wr_data[entry][engine_lane_shadow_bank] <= entry_new[entry];
        if (rewrite_q && !word_error_q[entry] && entry_new[entry] != entry_old[entry]) begin
          lane_tile_wr_mask[entry][engine_lane_shadow_bank] <= 1'b1;
          count_change_q[entry] <= 1'b1;
        end
      end
      count_old_q <= entry_old;
      count_new_q <= entry_new;
    end
  end

  // ==========================================================================
  // Vector sequence and next pair look-ahead
  // ==========================================================================

  lane_id_state_t [LaneIds-1:0] vector_ids;

  for (genvar id = 0; id < LaneIds; id++) begin : g_vector_ids
    assign vector_ids[id] = '{
        touched_set:   touched_set_q[id],
        touched_clear: touched_clear_q[id],
        owned:         referenced[id] || alloc_q[id],
        vacant:        vacant[id],
        bit_known:     bit_known_q[id],
        bit_held:      bit_held_q[id]
    };
  end

  dacl_update_lane_vector #(
      .LaneIds (LaneIds)
  ) u_vector (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lane_vector_slot          (engine_lane_slot),
      .lane_vector_slot_sig      (engine_lane_slot_sig),
      .lane_vector_match_en      (engine_lane_match_en),
      .lane_vector_purge_en      (engine_lane_purge_en),
      .lane_vector_greedy        (engine_lane_greedy),
      .lane_vector_load          (engine_lane_load),
      .lane_vector_start         (engine_lane_vec_start),
      .lane_vector_fill          (engine_lane_vec_fill),
      .lane_vector_discard       (engine_lane_discard),
      .lane_vector_writeback     (engine_lane_writeback),
      .lane_vector_read_error    (meta_load_error || walk_error),
      .lane_vector_ids           (vector_ids),
      .lane_vector_first_value   (first_value_q),
      .lane_vector_sig           (sig_q),
      .lane_vector_free_first    (free_first_q),
      .lane_vector_free_any      (free_any_q),
      .lane_vector_fill_pass     (fill_q),
      .vector_lane_pair          (vector_pair),
      .vector_lane_step          (vector_step),
      .vector_lane_pending_set   (pending_set),
      .vector_lane_pending_clear (pending_clear),
      .vector_tile_req           (lane_tile_vec_req),
      .tile_vector_take          (tile_lane_vec_take),
      .tile_vector_rsp           (tile_lane_vec_rsp),
      .vector_lane_done          (lane_engine_vec_done),
      .vector_lane_fail          (lane_engine_vec_fail),
      .vector_lane_error         (lane_engine_error)
  );

  // Free pool
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_first_q <= '0;
      free_any_q   <= 1'b0;
    end else begin
      free_first_q <= lowest(VecIds'(pool_ids));
      free_any_q   <= |pool_ids;
    end
  end

  // ==========================================================================
  // Working-set updates, one register group per ID
  // ==========================================================================

  logic adjust_apply;
  logic [1:0] word_taken;

  // Entries of a walk or re-read answer that decode, among those it brings
  assign word_taken = walk_q ? word_take_q & ~word_error_q : 2'b00;

  assign adjust_apply = engine_lane_adjust && engine_lane_adjust_inc != engine_lane_adjust_dec;

  for (genvar id = 0; id < LaneIds; id++) begin : g_working_set
    localparam logic [VecIdW-1:0] Id = VecIdW'(id);

    logic                 load_hit;
    logic                 pair_hit;
    logic                 chain_hit;
    logic [1:0]           walk_set;
    logic [1:0]           walk_clear;
    logic [1:0]           walk_keep;
    logic [1:0]           walk_hit;
    logic [2:0]           count_up;
    logic [2:0]           count_down;
    logic [2:0]           count_delta;
    logic [RefCountW-1:0] shadow_count;

    assign load_hit = meta_load_valid && meta_load_pair == Id[VecIdW-1:1];
    assign pair_hit = vector_pair.pair_id == Id;
    assign chain_hit = vector_pair.chain_id == Id;

    for (genvar entry = 0; entry < 2; entry++) begin : g_walk
      assign walk_hit[entry]   = word_taken[entry] && entry_old[entry] == Id;
      assign walk_set[entry]   = word_taken[entry] && entry_old[entry] == Id &&
                                 entry_match[entry];
      assign walk_clear[entry] = word_taken[entry] && entry_old[entry] == Id &&
                                 !entry_match[entry] && engine_lane_purge_en && id != 0;
      assign walk_keep[entry]  = word_taken[entry] && entry_old[entry] == Id &&
                                 !entry_match[entry] && !(engine_lane_purge_en && id != 0);
    end

    always_comb begin
      count_up   = 3'(count_change_q[0] && count_new_q[0] == Id) +
                   3'(count_change_q[1] && count_new_q[1] == Id) +
                   3'(adjust_apply && engine_lane_adjust_inc == Id);
      count_down = 3'(count_change_q[0] && count_old_q[0] == Id) +
                   3'(count_change_q[1] && count_old_q[1] == Id) +
                   3'(adjust_apply && engine_lane_adjust_dec == Id);
      // At most three references come and three go, so the difference fits
      // three bits and one adder per ID does
      count_delta  = count_up - count_down;
      shadow_count = count_q[engine_lane_shadow_bank][id] +
                     {{(RefCountW - 3){count_delta[2]}}, count_delta};
      if (engine_lane_clear_shadow) begin
        shadow_count = (id == 0) ? FullCount : '0;
      end
    end

    // Counts, one bank at a time to keep every index constant
    for (genvar bank = 0; bank < 2; bank++) begin : g_count
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[bank][id] <= '0;
        end else if (load_hit) begin
          count_q[bank][id] <= meta_load_count[id%2][bank];
        end else if (engine_lane_shadow_bank == 1'(bank) &&
                     (count_delta != '0 || engine_lane_clear_shadow)) begin
          count_q[bank][id] <= shadow_count;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sig_q[id] <= '0;
      end else if (load_hit) begin
        sig_q[id] <= meta_load_sig[id%2];
      end else if (vector_step.alloc_take && vector_step.alloc_id == Id) begin
        sig_q[id] <= vector_step.alloc_sig;
      end
    end

    // Allocation, touched pairs and remap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alloc_q[id]         <= 1'b0;
        touched_set_q[id]   <= 1'b0;
        touched_clear_q[id] <= 1'b0;
        map_set_q[id]       <= '0;
        map_clear_q[id]     <= '0;
      end else if (engine_lane_load) begin
        alloc_q[id]         <= 1'b0;
        touched_set_q[id]   <= 1'b0;
        touched_clear_q[id] <= 1'b0;
        map_set_q[id]       <= Id;
        map_clear_q[id]     <= Id;
      end else begin
        if (engine_lane_discard || engine_lane_writeback) begin
          alloc_q[id] <= 1'b0;
        end else if (vector_step.alloc_take && vector_step.alloc_id == Id) begin
          alloc_q[id] <= 1'b1;
        end
        if (engine_lane_vec_fill) begin
          touched_set_q[id] <= deferred_set_q[id];
        end else if (|walk_set) begin
          touched_set_q[id] <= 1'b1;
        end else if ((vector_step.pair_complete && pair_hit && vector_pair.pair_bit) ||
                     (vector_step.chain_done && chain_hit && vector_pair.chain_bit)) begin
          touched_set_q[id] <= 1'b0;
        end
        if (engine_lane_vec_fill) begin
          touched_clear_q[id] <= deferred_clear_q[id];
        end else if (|walk_clear) begin
          touched_clear_q[id] <= 1'b1;
        end else if ((vector_step.pair_complete && pair_hit && !vector_pair.pair_bit) ||
                     (vector_step.chain_done && chain_hit && !vector_pair.chain_bit)) begin
          touched_clear_q[id] <= 1'b0;
        end
        if (vector_step.map_write && pair_hit && vector_pair.pair_bit) begin
          map_set_q[id] <= vector_step.map_value;
        end
        if (vector_step.map_write && pair_hit && !vector_pair.pair_bit) begin
          map_clear_q[id] <= vector_step.map_value;
        end
      end
    end

    // Pair outcomes that decide whether the ID is free again
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deferred_set_q[id]   <= 1'b0;
        deferred_clear_q[id] <= 1'b0;
        stay_q[id]           <= 1'b0;
        target_q[id]         <= 1'b0;
      end else if (engine_lane_load) begin
        deferred_set_q[id]   <= 1'b0;
        deferred_clear_q[id] <= 1'b0;
        stay_q[id]           <= 1'b0;
        target_q[id]         <= 1'b0;
      end else begin
        if (engine_lane_vec_fill) begin
          deferred_set_q[id]   <= 1'b0;
          deferred_clear_q[id] <= 1'b0;
        end else begin
          if ((vector_step.pair_defer && pair_hit && vector_pair.pair_bit) ||
              (vector_step.chain_defer && chain_hit && vector_pair.chain_bit)) begin
            deferred_set_q[id] <= 1'b1;
          end
          if ((vector_step.pair_defer && pair_hit && !vector_pair.pair_bit) ||
              (vector_step.chain_defer && chain_hit && !vector_pair.chain_bit)) begin
            deferred_clear_q[id] <= 1'b1;
          end
        end
        if (|walk_keep || (vector_step.pair_stay && pair_hit) ||
            (vector_step.chain_stay && chain_hit)) begin
          stay_q[id] <= 1'b1;
        end
        if (vector_step.map_write && vector_step.map_value == Id) begin
          target_q[id] <= 1'b1;
        end
      end
    end

    // Lowest chunk value whose shadow entry holds the ID. Entry 0 of a word
    // has the lower value, so it wins when both entries hold the ID.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_value_q[id] <= '1;
      end else if (engine_lane_load) begin
        first_value_q[id] <= '1;
      end else if (walk_hit[0] && {1'b0, word_addr_q} < first_value_q[id]) begin
        first_value_q[id] <= {1'b0, word_addr_q};
      end else if (walk_hit[1] && {1'b1, word_addr_q} < first_value_q[id]) begin
        first_value_q[id] <= {1'b1, word_addr_q};
      end
    end

    // Slot bit of the stored vector, once read or written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bit_known_q[id] <= 1'b0;
        bit_held_q[id]  <= 1'b0;
      end else if (engine_lane_load) begin
        bit_known_q[id] <= 1'b0;
        bit_held_q[id]  <= 1'b0;
      end else if (vector_step.alloc_take && vector_step.alloc_id == Id) begin
        bit_known_q[id] <= 1'b1;
        bit_held_q[id]  <= vector_pair.pair_bit;
      end else if (vector_step.read_now && pair_hit) begin
        bit_known_q[id] <= 1'b1;
        bit_held_q[id]  <= vector_pair.pair_bit ^ tile_lane_vec_rsp.changed;
      end else if (vector_step.chain_now && chain_hit) begin
        bit_known_q[id] <= 1'b1;
        bit_held_q[id]  <= vector_pair.chain_bit ^ tile_lane_vec_rsp.changed;
      end
    end
  end


  // ==========================================================================
  // Fill pass
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
    end else if (engine_lane_vec_fill) begin
      fill_q <= 1'b1;
    end else if (engine_lane_load || engine_lane_discard || engine_lane_writeback) begin
      fill_q <= 1'b0;
    end
  end

  assign lane_engine_busy = meta_busy;

  logic unused_tiles;
  assign unused_tiles = stay_q[0] ^ target_q[0];

endmodule

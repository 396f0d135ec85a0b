// ============================================================================
// dacl_update_lane_formal.sv : vector free list and count proof harness
// ============================================================================

module dacl_update_lane_formal
  import dacl_pkg::*;
#(
    parameter  int unsigned LaneTiles = 1,
    parameter  int unsigned LaneIds   = VecIds,
    parameter  bit          Counts    = 1'b1,
    parameter  bit          Vectors   = 1'b1,
    parameter  bit          Fill      = 1'b1,
    localparam int unsigned LaneIdW   = $clog2(LaneIds)
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic       [           1:0]                          engine_lane_target,
    input logic                                                 engine_lane_shadow_bank,
    input logic       [     SlotW-1:0]                          engine_lane_slot,
    input logic       [      SigW-1:0]                          engine_lane_slot_sig,
    input logic                                                 engine_lane_match_en,
    input logic                                                 engine_lane_purge_en,
    input logic                                                 engine_lane_range_mode,
    input logic       [    ChunkW-1:0]                          engine_lane_value,
    input logic       [    ChunkW-1:0]                          engine_lane_mask,
    input logic       [ IntervalW-1:0]                          engine_lane_range_lo,
    input logic       [ IntervalW-1:0]                          engine_lane_range_hi,
    input logic                                                 engine_lane_load,
    input logic                                                 engine_lane_walk_rsp,
    input logic                                                 engine_lane_rewrite_rsp,
    input logic       [TableAddrW-1:0]                          engine_lane_rsp_addr,
    input logic                                                 engine_lane_reread,
    input logic                                                 engine_lane_vec_start,
    input logic                                                 engine_lane_vec_fill,
    input logic                                                 engine_lane_greedy,
    input logic                                                 engine_lane_discard,
    input logic                                                 engine_lane_writeback,
    input logic                                                 engine_lane_clear_shadow,
    input logic                                                 engine_lane_adjust,
    input logic       [    VecIdW-1:0]                          engine_lane_adjust_inc,
    input logic       [    VecIdW-1:0]                          engine_lane_adjust_dec,
    input logic                                                 engine_lane_resync,
    input chunk_rsp_t                                           tile_lane_chunk_rsp,
    input logic                                                 take_pick,
    input vec_rsp_t                                             free_vec_rsp,
    input logic                                                 engine_lane_inject,
    input logic       [           1:0]                          engine_lane_inject_tile,
    input logic       [           7:0]                          engine_lane_inject_mask,
    input logic                                                 engine_lane_scrub_start,
    input logic       [    VecIdW-1:0]                          engine_lane_scrub_id,
    input logic                                                 engine_lane_rebuild_write,
    input logic                                                 engine_lane_rebuild_drop,
    input logic       [           1:0][     1:0][RefCountW-1:0] engine_lane_rebuild_count,
    input logic       [           1:0][SigW-1:0]                engine_lane_rebuild_sig,
    input logic       [    VecIdW-1:0]                          watch_id
);

  localparam int unsigned SumW = RefCountW + VecIdW;
  localparam logic [RefCountW-1:0] FullCount = RefCountW'(ChunkValues);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                              lane_init_done;
  logic                              lane_tile_wr_en;
  logic        [TableAddrW-1:0]      lane_tile_wr_addr;
  logic        [           1:0][1:0] lane_tile_wr_mask;
  chunk_word_t                       lane_tile_wr_data;
  logic                              lane_tile_rd_en;
  logic        [TableAddrW-1:0]      lane_tile_rd_addr;
  logic                              lane_engine_reread;
  vec_req_t                          lane_tile_vec_req;
  logic                              tile_lane_vec_take;
  vec_rsp_t                          tile_lane_vec_rsp;
  logic                              lane_engine_busy;
  logic                              lane_engine_vec_done;
  logic                              lane_engine_vec_fail;
  logic                              lane_engine_error;
  logic                              lane_engine_inject_done;
  logic                              lane_engine_corrected;
  logic                              lane_engine_uncorrectable;
  logic                              lane_engine_scrub_done;
  logic        [           2:0]      lane_engine_scrub_corrected;
  logic        [           2:0]      lane_engine_scrub_uncorrectable;
  logic                              lane_engine_rebuild_req;
  logic        [           1:0]      lane_engine_rebuild_tile;
  logic        [    VecIdW-2:0]      lane_engine_rebuild_pair;

  dacl_update_lane #(
      .LaneTiles(LaneTiles),
      .LaneIds  (LaneIds)
  ) dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .lane_init_done                 (lane_init_done),
      .engine_lane_target             (engine_lane_target),
      .engine_lane_shadow_bank        (engine_lane_shadow_bank),
      .engine_lane_slot               (engine_lane_slot),
      .engine_lane_slot_sig           (engine_lane_slot_sig),
      .engine_lane_match_en           (engine_lane_match_en),
      .engine_lane_purge_en           (engine_lane_purge_en),
      .engine_lane_range_mode         (engine_lane_range_mode),
      .engine_lane_value              (engine_lane_value),
      .engine_lane_mask               (engine_lane_mask),
      .engine_lane_range_lo           (engine_lane_range_lo),
      .engine_lane_range_hi           (engine_lane_range_hi),
      .engine_lane_load               (engine_lane_load),
      .engine_lane_walk_rsp           (engine_lane_walk_rsp),
      .engine_lane_rewrite_rsp        (engine_lane_rewrite_rsp),
      .engine_lane_rsp_addr           (engine_lane_rsp_addr),
      .engine_lane_reread             (engine_lane_reread),
      .engine_lane_vec_start          (engine_lane_vec_start),
      .engine_lane_vec_fill           (engine_lane_vec_fill),
      .engine_lane_greedy             (engine_lane_greedy),
      .engine_lane_discard            (engine_lane_discard),
      .engine_lane_writeback          (engine_lane_writeback),
      .engine_lane_clear_shadow       (engine_lane_clear_shadow),
      .engine_lane_adjust             (engine_lane_adjust),
      .engine_lane_adjust_inc         (engine_lane_adjust_inc),
      .engine_lane_adjust_dec         (engine_lane_adjust_dec),
      .engine_lane_resync             (engine_lane_resync),
      .tile_lane_chunk_rsp            (tile_lane_chunk_rsp),
      .lane_tile_wr_en                (lane_tile_wr_en),
      .lane_tile_wr_addr              (lane_tile_wr_addr),
      .lane_tile_wr_mask              (lane_tile_wr_mask),
      .lane_tile_wr_data              (lane_tile_wr_data),
      .lane_tile_rd_en                (lane_tile_rd_en),
      .lane_tile_rd_addr              (lane_tile_rd_addr),
      .lane_tile_vec_req              (lane_tile_vec_req),
      .tile_lane_vec_take             (tile_lane_vec_take),
      .tile_lane_vec_rsp              (tile_lane_vec_rsp),
      .lane_engine_busy               (lane_engine_busy),
      .lane_engine_vec_done           (lane_engine_vec_done),
      .lane_engine_vec_fail           (lane_engine_vec_fail),
      .lane_engine_error              (lane_engine_error),
      .lane_engine_reread             (lane_engine_reread),
      .engine_lane_inject             (engine_lane_inject),
      .engine_lane_inject_tile        (engine_lane_inject_tile),
      .engine_lane_inject_mask        (engine_lane_inject_mask),
      .lane_engine_inject_done        (lane_engine_inject_done),
      .lane_engine_corrected          (lane_engine_corrected),
      .lane_engine_uncorrectable      (lane_engine_uncorrectable),
      .engine_lane_scrub_start        (engine_lane_scrub_start),
      .engine_lane_scrub_id           (engine_lane_scrub_id),
      .lane_engine_scrub_done         (lane_engine_scrub_done),
      .lane_engine_scrub_corrected    (lane_engine_scrub_corrected),
      .lane_engine_scrub_uncorrectable(lane_engine_scrub_uncorrectable),
      .lane_engine_rebuild_req        (lane_engine_rebuild_req),
      .lane_engine_rebuild_tile       (lane_engine_rebuild_tile),
      .lane_engine_rebuild_pair       (lane_engine_rebuild_pair),
      .engine_lane_rebuild_write      (engine_lane_rebuild_write),
      .engine_lane_rebuild_drop       (engine_lane_rebuild_drop),
      .engine_lane_rebuild_count      (engine_lane_rebuild_count),
      .engine_lane_rebuild_sig        (engine_lane_rebuild_sig)
  );

  // ==========================================================================
  // Reset at the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  logic check;
  assign check = started_q && rst_n;

  // ==========================================================================
  // Lane size
  // ==========================================================================

  // A lane of fewer IDs than the package sees only its own IDs, in the table
  // words it reads and in the IDs the engine names
  always_comb begin
    if (check) begin
      assume (32'(watch_id) < LaneIds);
      assume (32'(engine_lane_adjust_inc) < LaneIds && 32'(engine_lane_adjust_dec) < LaneIds);
      assume (32'(engine_lane_scrub_id) < LaneIds);
      for (int entry = 0; entry < 2; entry++) begin
        for (int bank = 0; bank < 2; bank++) begin
          assume (32'(tile_lane_chunk_rsp.rd_data[entry][bank]) < LaneIds);
        end
      end
    end
  end

  // ==========================================================================
  // Engine phases
  // ==========================================================================

  // One command at a time: a load, then a walk and the vector phase, a
  // boundary adjust or a profile clear, then a write-back or a discard. A
  // walk refused by a read error is discarded without a vector phase. The
  // vector phase may be followed by one fill pass before the rewrite. A
  // resync runs on its own. Context inputs hold from load to the end of the
  // write-back, and the greedy flag from the fill strobe.
  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_LOADED,
    PHASE_VECTOR,
    PHASE_VECTOR_DONE,
    PHASE_FILL,
    PHASE_FILL_DONE,
    PHASE_REWRITE
  } phase_e;

  phase_e             phase_q;
  logic               held_bank_q;
  logic   [      1:0] held_target_q;
  logic   [SlotW-1:0] held_slot_q;
  logic   [ SigW-1:0] held_sig_q;
  logic               held_greedy_q;
  logic               filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= PHASE_IDLE;
      held_bank_q   <= 1'b0;
      held_target_q <= '0;
      held_slot_q   <= '0;
      held_sig_q    <= '0;
      held_greedy_q <= 1'b0;
      filled_q      <= 1'b0;
    end else begin
      held_bank_q   <= engine_lane_shadow_bank;
      held_target_q <= engine_lane_target;
      held_slot_q   <= engine_lane_slot;
      held_sig_q    <= engine_lane_slot_sig;
      held_greedy_q <= engine_lane_greedy;
      if (engine_lane_vec_fill) begin
        filled_q <= 1'b1;
      end else if (phase_q == PHASE_IDLE) begin
        filled_q <= 1'b0;
      end
      unique case (phase_q)
        PHASE_IDLE: begin
          if (engine_lane_load) begin
            phase_q <= PHASE_LOADED;
          end
        end
        PHASE_LOADED: begin
          if (engine_lane_writeback || engine_lane_discard) begin
            phase_q <= PHASE_IDLE;
          end else if (engine_lane_vec_start) begin
            phase_q <= PHASE_VECTOR;
          end
        end
        PHASE_VECTOR: begin
          if (lane_engine_vec_done) begin
            phase_q <= PHASE_VECTOR_DONE;
          end
        end
        PHASE_VECTOR_DONE: begin
          if (engine_lane_discard) begin
            phase_q <= PHASE_IDLE;
          end else if (engine_lane_vec_fill) begin
            phase_q <= PHASE_FILL;
          end else if (engine_lane_rewrite_rsp) begin
            phase_q <= PHASE_REWRITE;
          end else if (engine_lane_writeback) begin
            phase_q <= PHASE_IDLE;
          end
        end
        PHASE_FILL: begin
          if (lane_engine_vec_done) begin
            phase_q <= PHASE_FILL_DONE;
          end
        end
        PHASE_FILL_DONE: begin
          if (engine_lane_rewrite_rsp) begin
            phase_q <= PHASE_REWRITE;
          end else if (engine_lane_writeback) begin
            phase_q <= PHASE_IDLE;
          end
        end
        PHASE_REWRITE: begin
          if (engine_lane_writeback) begin
            phase_q <= PHASE_IDLE;
          end
        end
        default: begin
          phase_q <= PHASE_IDLE;
        end
      endcase
    end
  end

  // At most one strobe per cycle, except that a profile clear comes with its
  // write-back
  logic [9:0] strobes;

  assign strobes = {
    engine_lane_load,
    engine_lane_walk_rsp,
    engine_lane_reread,
    engine_lane_rewrite_rsp,
    engine_lane_vec_start,
    engine_lane_vec_fill,
    engine_lane_discard,
    engine_lane_writeback,
    engine_lane_adjust,
    engine_lane_resync
  };

  // The engine discards a command whose lanes saw a read error, and fills
  // greedily whenever a lane failed the budget
  always_comb begin
    if (check) begin
      assume ((strobes & (strobes - 10'd1)) == '0);
      assume (!engine_lane_load || phase_q == PHASE_IDLE && !lane_engine_busy);
      assume (!engine_lane_resync || phase_q == PHASE_IDLE && !lane_engine_busy);
      assume (!engine_lane_walk_rsp || phase_q == PHASE_LOADED);
      // Kept walk words are read again after the walk, and none is left
      // when the vector phase starts
      assume (!engine_lane_reread || phase_q == PHASE_LOADED);
      assume (!engine_lane_vec_start || !lane_engine_reread);
      // A round of re-reads ends before any phase change, as the engine
      // waits out the round, and the vector start never meets an answer
      // that keeps a word
      assume (!(dut.reread_second_q || dut.reread_rsp_q != '0 || dut.word_kept_q != '0) ||
              !engine_lane_writeback && !engine_lane_vec_start && !engine_lane_discard &&
              !engine_lane_load && !engine_lane_resync);
      assume (!engine_lane_vec_start || !dut.word_keep);
      assume (!engine_lane_vec_start || phase_q == PHASE_LOADED && !lane_engine_busy);
      assume (!engine_lane_adjust || phase_q == PHASE_LOADED && !lane_engine_busy);
      assume (!engine_lane_clear_shadow || engine_lane_writeback);
      assume (!engine_lane_writeback || !lane_engine_busy &&
              (phase_q == PHASE_LOADED || phase_q == PHASE_VECTOR_DONE ||
               phase_q == PHASE_FILL_DONE || phase_q == PHASE_REWRITE));
      assume (!engine_lane_discard || phase_q == PHASE_LOADED ||
              phase_q == PHASE_VECTOR_DONE);
      assume (!engine_lane_vec_fill || phase_q == PHASE_VECTOR_DONE && !lane_engine_error &&
              (!lane_engine_vec_fail || engine_lane_greedy));
      assume (!engine_lane_rewrite_rsp || phase_q == PHASE_VECTOR_DONE ||
              phase_q == PHASE_FILL_DONE || phase_q == PHASE_REWRITE);
      if (phase_q != PHASE_IDLE || lane_engine_busy) begin
        assume (engine_lane_shadow_bank == held_bank_q);
        assume (engine_lane_target == held_target_q);
        assume (engine_lane_slot == held_slot_q);
        assume (engine_lane_slot_sig == held_sig_q);
      end
      if (filled_q && !engine_lane_vec_fill) begin
        assume (engine_lane_greedy == held_greedy_q);
      end
    end
  end

  // ==========================================================================
  // Vector port
  // ==========================================================================

  // A taken operation is answered once, at least two cycles later, as the
  // maintenance slot moves from p9 into p11
  logic       vec_outstanding_q;
  logic [1:0] vec_age_q;
  logic       vec_answer;

  assign vec_answer = vec_outstanding_q && vec_age_q == 2'd2 && free_vec_rsp.valid;
  assign tile_lane_vec_take = take_pick && lane_tile_vec_req.op != VEC_NOP &&
                              (!vec_outstanding_q || vec_answer);

  always_comb begin
    tile_lane_vec_rsp       = free_vec_rsp;
    tile_lane_vec_rsp.valid = vec_answer;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_outstanding_q <= 1'b0;
      vec_age_q         <= '0;
    end else if (tile_lane_vec_take) begin
      vec_outstanding_q <= 1'b1;
      vec_age_q         <= 2'd1;
    end else if (vec_answer) begin
      vec_outstanding_q <= 1'b0;
      vec_age_q         <= '0;
    end else if (vec_outstanding_q && vec_age_q != 2'd2) begin
      vec_age_q <= vec_age_q + 2'd1;
    end
  end

  // ==========================================================================
  // Expected counts
  // ==========================================================================

  // The old ID of every rewritten entry is taken from the table response,
  // two cycles ahead of the lane's table write
  chunk_word_t            rewrite_word_q;
  chunk_word_t            rewrite_word_2q;
  logic                   rewrite_valid_q;
  logic                   rewrite_valid_2q;
  logic        [1:0][1:0] rewrite_bad_q;
  logic        [1:0][1:0] rewrite_bad_2q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_word_q   <= '0;
      rewrite_word_2q  <= '0;
      rewrite_valid_q  <= 1'b0;
      rewrite_valid_2q <= 1'b0;
      rewrite_bad_q    <= '0;
      rewrite_bad_2q   <= '0;
    end else begin
      rewrite_word_q   <= tile_lane_chunk_rsp.rd_data;
      rewrite_valid_q  <= engine_lane_rewrite_rsp && tile_lane_chunk_rsp.rd_valid;
      rewrite_bad_q    <= tile_lane_chunk_rsp.rd_uncorrectable;
      rewrite_word_2q  <= rewrite_word_q;
      rewrite_valid_2q <= rewrite_valid_q;
      rewrite_bad_2q   <= rewrite_bad_q;
    end
  end

  logic [LaneIds-1:0][2:0] rewrite_up;
  logic [LaneIds-1:0][2:0] rewrite_down;
  logic [       1:0]      entry_written;

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      entry_written[entry] = lane_tile_wr_en && lane_tile_wr_mask[entry][engine_lane_shadow_bank];
    end
    for (int id = 0; id < LaneIds; id++) begin
      rewrite_up[id]   = '0;
      rewrite_down[id] = '0;
      for (int entry = 0; entry < 2; entry++) begin
        if (entry_written[entry] &&
            lane_tile_wr_data[entry][engine_lane_shadow_bank] == VecIdW'(id)) begin
          rewrite_up[id] = rewrite_up[id] + 3'd1;
        end
        if (entry_written[entry] &&
            rewrite_word_2q[entry][engine_lane_shadow_bank] == VecIdW'(id)) begin
          rewrite_down[id] = rewrite_down[id] + 3'd1;
        end
      end
    end
  end

  // Every count equals the number of the tile's 256 table entries that hold
  // the ID, and the tile keeps those entries outside this unit. What that
  // gives the lane is assumed here: no count drops below zero or rises past
  // 256.
  always_comb begin
    if (check) begin
      for (int id = 0; id < LaneIds; id++) begin
        assume (RefCountW'(rewrite_down[id]) <= dut.count_q[engine_lane_shadow_bank][id]);
        assume (SumW'(dut.count_q[engine_lane_shadow_bank][id]) + SumW'(rewrite_up[id]) <=
                SumW'(FullCount) + SumW'(rewrite_down[id]));
      end
      if (engine_lane_adjust && engine_lane_adjust_inc != engine_lane_adjust_dec) begin
        assume (dut.count_q[engine_lane_shadow_bank][LaneIdW'(engine_lane_adjust_dec)] != '0);
        assume (dut.count_q[engine_lane_shadow_bank][LaneIdW'(engine_lane_adjust_inc)] !=
                FullCount);
      end
    end
  end

  // Next counts of one watched ID: one reference moves from the old to the
  // new ID of every written entry, and an adjust moves one from its dec ID
  // to its inc ID. The solver picks the watched ID freely and holds it, so
  // the property holds for every ID.
  logic [ VecIdW-1:0] watch_held_q;
  logic [LaneIdW-1:0] watch_index;

  assign watch_index = LaneIdW'(watch_id);

  always_ff @(posedge clk) begin
    watch_held_q <= watch_id;
  end

  always_comb begin
    if (started_q) begin
      assume (watch_id == watch_held_q);
    end
  end

  logic [1:0][RefCountW-1:0] watch_expected;
  logic [1:0][RefCountW-1:0] watch_expected_q;
  logic                      count_known_q;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      watch_expected[bank] = dut.count_q[bank][watch_index];
    end
    watch_expected[engine_lane_shadow_bank] =
        dut.count_q[engine_lane_shadow_bank][watch_index] + RefCountW'(rewrite_up[watch_index]) -
        RefCountW'(rewrite_down[watch_index]);
    if (engine_lane_adjust && engine_lane_adjust_inc != engine_lane_adjust_dec) begin
      if (engine_lane_adjust_inc == watch_id) begin
        watch_expected[engine_lane_shadow_bank] = watch_expected[engine_lane_shadow_bank] + 1'b1;
      end
      if (engine_lane_adjust_dec == watch_id) begin
        watch_expected[engine_lane_shadow_bank] = watch_expected[engine_lane_shadow_bank] - 1'b1;
      end
    end
  end

  // A metadata load or a profile clear sets the counts outright
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_expected_q <= '0;
      count_known_q    <= 1'b0;
    end else begin
      watch_expected_q <= watch_expected;
      count_known_q    <= !dut.meta_load_valid && !engine_lane_clear_shadow;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic write_take;
  logic [VecIdW-1:0] write_id;
  logic [LaneIdW-1:0] write_index;

  assign write_take  = tile_lane_vec_take && lane_tile_vec_req.op == VEC_WRITE;
  assign write_id    = lane_tile_vec_req.id;
  assign write_index = LaneIdW'(write_id);

  // Pair in progress and IDs that a pending pair still has to read
  logic              pair_active;
  logic [VecIdW-1:0] pair_id;
  logic              pair_bit;
  logic [LaneIds-1:0] read_set;
  logic [LaneIds-1:0] read_clear;
  logic [LaneIdW-1:0] pair_index;

  assign pair_id    = dut.vector_pair.pair_id;
  assign pair_index = LaneIdW'(pair_id);
  assign pair_bit = dut.vector_pair.pair_bit;

  always_comb begin
    read_set   = dut.touched_set_q;
    read_clear = dut.touched_clear_q;
    if (pair_active && pair_bit) begin
      read_set[pair_index] = 1'b0;
    end else if (pair_active) begin
      read_clear[pair_index] = 1'b0;
    end
  end

  // An ID given up by the command is one that only the shadow bank
  // references and that no entry keeps or is remapped to
  logic given_up;

  assign given_up = dut.count_q[!engine_lane_shadow_bank][write_index] == '0 &&
                    !dut.stay_q[write_index] && !dut.target_q[write_index];

  // A new vector goes only into an ID other than 0 that the active bank
  // does not reference and no earlier allocation of the command holds. In
  // the vector phase the shadow bank must not reference it either. In the
  // fill pass it may be an ID given up by the command that no pending pair
  // still has to read, and a partial purge takes only an ID whose lowest
  // entry comes no later than the pair's in purge order.
  logic write_allowed;

  assign write_allowed = write_id != '0 && 32'(write_id) < LaneIds &&
      dut.count_q[!engine_lane_shadow_bank][write_index] == '0 && !dut.alloc_q[write_index] &&
      (dut.count_q[engine_lane_shadow_bank][write_index] == '0 ||
       dut.fill_q && given_up && !read_set[write_index] && !read_clear[write_index] &&
       (!engine_lane_greedy ||
        dut.first_value_q[write_index] <= dut.first_value_q[pair_index]));

  always_comb begin
    if (check && Vectors) begin
      a_write_free_id : assert (!write_take || write_allowed);
    end
  end

  // Counts change only by the references that the lane's own table writes
  // and adjusts move
  always_comb begin
    if (check && Counts && count_known_q) begin
      a_count_moves :
      assert (dut.count_q[0][watch_index] == watch_expected_q[0] &&
          dut.count_q[1][watch_index] == watch_expected_q[1]);
    end
  end

  // A table entry is written only with a new ID, from a clean rewrite read,
  // and the count update uses the same two IDs
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    always_comb begin
      if (check && Counts) begin
        a_change_agrees : assert (dut.count_change_q[entry] == entry_written[entry]);
        a_old_agrees :
        assert (!entry_written[entry] ||
            dut.count_old_q[entry] == rewrite_word_2q[entry][engine_lane_shadow_bank]);
        a_new_agrees :
        assert (!entry_written[entry] ||
            dut.count_new_q[entry] == lane_tile_wr_data[entry][engine_lane_shadow_bank]);
        a_write_from_rewrite :
        assert (!entry_written[entry] || rewrite_valid_2q &&
            !rewrite_bad_2q[entry][engine_lane_shadow_bank] &&
            lane_tile_wr_data[entry][engine_lane_shadow_bank] !=
            rewrite_word_2q[entry][engine_lane_shadow_bank]);
      end
    end
  end

  // ==========================================================================
  // Fill pass
  // ==========================================================================

  // Pairs deferred by the vector phase and pairs resolved in the command,
  // by a remap or by keeping their ID, indexed by the pair's bit value
  logic [        1:0][LaneIds-1:0] deferred_q;
  logic [        1:0][LaneIds-1:0] resolved_q;
  logic                            pair_resolve;
  logic                            chain_resolve;
  logic [ VecIdW-1:0]              chain_id;
  logic [LaneIdW-1:0]              chain_index;
  logic                            chain_bit;

  assign chain_id      = dut.vector_pair.chain_id;
  assign chain_index   = LaneIdW'(chain_id);
  assign chain_bit     = dut.vector_pair.chain_bit;
  assign pair_resolve  = dut.vector_step.map_write || dut.vector_step.pair_stay;
  assign chain_resolve = dut.vector_step.chain_stay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_q <= '0;
      resolved_q <= '0;
    end else if (engine_lane_load) begin
      deferred_q <= '0;
      resolved_q <= '0;
    end else begin
      if (dut.vector_step.pair_defer) begin
        deferred_q[pair_bit][pair_index] <= 1'b1;
      end
      if (dut.vector_step.chain_defer) begin
        deferred_q[chain_bit][chain_index] <= 1'b1;
      end
      if (pair_resolve) begin
        resolved_q[pair_bit][pair_index] <= 1'b1;
      end
      if (chain_resolve) begin
        resolved_q[chain_bit][chain_index] <= 1'b1;
      end
    end
  end

  // Nothing duplicated
  always_comb begin
    if (check && Fill) begin
      a_defer_once :
      assert (!(dut.vector_step.pair_defer && deferred_q[pair_bit][pair_index] ||
          dut.vector_step.chain_defer && deferred_q[chain_bit][chain_index]));
      a_resolve_once :
      assert (!(pair_resolve && resolved_q[pair_bit][pair_index] ||
          chain_resolve && resolved_q[chain_bit][chain_index]));
      a_deferred_in_fill :
      assert (dut.fill_q || !(pair_resolve && deferred_q[pair_bit][pair_index] ||
          chain_resolve && deferred_q[chain_bit][chain_index]));
    end
  end

  // Nothing lost
  always_comb begin
    if (check && Fill) begin
      a_vector_complete :
      assert (!(phase_q == PHASE_VECTOR && lane_engine_vec_done && !lane_engine_error) ||
          dut.touched_set_q == '0 && dut.touched_clear_q == '0);
      a_fill_complete :
      assert (!(phase_q == PHASE_FILL && lane_engine_vec_done && !lane_engine_error &&
          !lane_engine_vec_fail) || (deferred_q & ~resolved_q) == '0);
      a_partial_never_fails :
      assert (!(phase_q == PHASE_FILL && lane_engine_vec_done && engine_lane_greedy) ||
          !lane_engine_vec_fail);
    end
  end

  // ==========================================================================
  // Step lemmas
  // ==========================================================================

  // Lane vector states
  localparam logic [3:0] VecIdle = 4'd0;
  localparam logic [3:0] VecPick = 4'd1;
  localparam logic [3:0] VecReadWait = 4'd2;
  localparam logic [3:0] VecCompareWait = 4'd3;
  localparam logic [3:0] VecWriteWait = 4'd4;
  localparam logic [3:0] VecDone = 4'd5;
  localparam logic [3:0] VecFail = 4'd6;
  localparam logic [3:0] VecCheck = 4'd7;
  localparam logic [3:0] VecChainWait = 4'd8;

  logic [       3:0] vec_state;
  logic              vec_wait;
  logic [VecIdW-1:0] vec_write_id;
  logic              in_vector;
  logic              vec_waiting;
  logic              vec_busy;

  assign vec_state = dut.u_vector.vec_state_q;
  assign vec_wait = dut.u_vector.vec_wait_q;
  assign vec_write_id = dut.u_vector.write_id_q;

  assign pair_active = vec_waiting;
  assign vec_waiting = vec_state == VecReadWait || vec_state == VecCompareWait ||
                       vec_state == VecWriteWait || vec_state == VecChainWait;
  assign in_vector = phase_q == PHASE_VECTOR || phase_q == PHASE_VECTOR_DONE ||
                     phase_q == PHASE_FILL || phase_q == PHASE_FILL_DONE ||
                     phase_q == PHASE_REWRITE;
  assign vec_busy = vec_state != VecIdle && vec_state != VecDone && vec_state != VecFail;

  always_comb begin
    if (check) begin
      a_meta_quiet : assert (!in_vector || !lane_engine_busy);
      a_counts_still :
      assert (!(dut.rewrite_q || dut.count_change_q != '0) ||
          phase_q == PHASE_REWRITE || phase_q == PHASE_IDLE && lane_engine_busy);
    end
  end

  always_comb begin
    if (check && Vectors) begin
      a_wait_agrees : assert (vec_outstanding_q == vec_wait);
      a_one_request : assert (lane_tile_vec_req.op == VEC_NOP || !vec_wait);
      a_request_waits : assert (lane_tile_vec_req.op == VEC_NOP && !vec_wait || vec_waiting);
      a_write_pending :
      assert (lane_tile_vec_req.op != VEC_WRITE ||
          vec_state == VecWriteWait && lane_tile_vec_req.id == vec_write_id);
      a_write_id_free : assert (lane_tile_vec_req.op != VEC_WRITE || write_allowed);
      a_vec_in_phase : assert (!vec_busy || phase_q == PHASE_VECTOR || phase_q == PHASE_FILL);
      a_filled_phase :
      assert ((phase_q == PHASE_FILL || phase_q == PHASE_FILL_DONE) && filled_q ||
          (phase_q == PHASE_LOADED || phase_q == PHASE_VECTOR ||
           phase_q == PHASE_VECTOR_DONE) && !filled_q ||
          phase_q == PHASE_IDLE || phase_q == PHASE_REWRITE);
      a_fill_in_phase :
      assert (dut.fill_q == (phase_q == PHASE_FILL || phase_q == PHASE_FILL_DONE ||
          phase_q == PHASE_REWRITE && filled_q));
      a_no_chain_in_fill : assert (!dut.fill_q || vec_state != VecChainWait);
      a_alloc_in_phase : assert (dut.alloc_q == '0 || in_vector);
      // In the fill pass the pool follows the pair in progress one cycle
      // late, and is fresh again before the response can arrive
      a_free_fresh :
      assert (!(vec_state == VecReadWait || vec_state == VecCompareWait ||
          vec_state == VecChainWait) ||
          dut.fill_q && !(vec_outstanding_q && vec_age_q == 2'd2) ||
          dut.free_any_q == (dut.pool_ids != '0) &&
          (!dut.free_any_q || dut.pool_ids[LaneIdW'(dut.free_first_q)]));
    end
  end

  logic filling;
  assign filling = phase_q == PHASE_FILL || phase_q == PHASE_FILL_DONE ||
                   phase_q == PHASE_REWRITE && filled_q;

  // The next pair look-ahead reflects the pending pairs once two cycles have
  // passed since they last changed, while picking and whenever a response
  // can arrive
  logic              next_valid;
  logic              next_bit;
  logic [VecIdW-1:0] next_id;
  logic              next_fresh;

  assign next_valid = dut.u_vector.next_valid_q;
  assign next_bit = dut.u_vector.next_bit_q;
  assign next_id = dut.u_vector.next_id_q;
  assign next_fresh =
      next_valid == (dut.pending_set != '0 || dut.pending_clear != '0) &&
      (!next_valid || next_bit == (dut.pending_set != '0) &&
       (next_bit ? dut.pending_set[LaneIdW'(next_id)] : dut.pending_clear[LaneIdW'(next_id)]));

  always_comb begin
    if (check && Fill) begin
      a_next_fresh :
      assert (dut.u_vector.next_age_q < 2'd2 || !(vec_state == VecPick ||
          vec_waiting && vec_outstanding_q && vec_age_q == 2'd2) || next_fresh);
      a_pair_pending :
      assert (!pair_active || (pair_bit ? dut.touched_set_q[pair_index] :
                                          dut.touched_clear_q[pair_index]));
      a_chain_apart : assert (vec_state != VecChainWait || chain_id != pair_id);
      a_chain_no_room : assert (vec_state != VecChainWait || !dut.free_any_q);
      a_chain_pending :
      assert (vec_state != VecChainWait || (chain_bit ? dut.touched_set_q[chain_index] :
                                                        dut.touched_clear_q[chain_index]));
      a_resolved_left :
      assert ((resolved_q[1] & dut.touched_set_q) == '0 &&
          (resolved_q[0] & dut.touched_clear_q) == '0);
      a_reread_in_phase :
      assert (phase_q == PHASE_LOADED ||
          !dut.reread_second_q && dut.reread_rsp_q == '0 && dut.word_kept_q == '0);
      a_keep_in_phase :
      assert (dut.keep_valid_q == '0 || phase_q == PHASE_LOADED || phase_q == PHASE_IDLE);
      a_walk_in_phase :
      assert (!dut.walk_q || phase_q == PHASE_LOADED ||
          phase_q == PHASE_VECTOR && deferred_q == '0 && resolved_q == '0);
      a_loaded_clean :
      assert (phase_q != PHASE_LOADED || vec_state == VecIdle &&
          deferred_q == '0 && resolved_q == '0 &&
          dut.deferred_set_q == '0 && dut.deferred_clear_q == '0);
      a_deferred_agrees :
      assert (filling || phase_q == PHASE_IDLE || phase_q == PHASE_REWRITE ||
          deferred_q[1] == dut.deferred_set_q && deferred_q[0] == dut.deferred_clear_q &&
          (deferred_q[1] & (resolved_q[1] | dut.touched_set_q)) == '0 &&
          (deferred_q[0] & (resolved_q[0] | dut.touched_clear_q)) == '0);
      a_fill_pending :
      assert (!filling ||
          dut.touched_set_q == (deferred_q[1] & ~resolved_q[1]) &&
          dut.touched_clear_q == (deferred_q[0] & ~resolved_q[0]) &&
          dut.deferred_set_q == '0 && dut.deferred_clear_q == '0);
      a_fill_uncounted : assert (!dut.fill_q || dut.u_vector.deferred_count_q == '0);
      a_fill_checked :
      assert (!(dut.fill_q && (vec_state == VecCheck || vec_state == VecDone) &&
          !lane_engine_error) || dut.touched_set_q == '0 && dut.touched_clear_q == '0);
      a_vector_checked :
      assert (!(!dut.fill_q && (vec_state == VecCheck || vec_state == VecDone ||
          vec_state == VecFail) && !lane_engine_error) ||
          dut.touched_set_q == '0 && dut.touched_clear_q == '0);
    end
  end

  // Every ID the lane holds stays below its ID count, which the proofs at a
  // reduced count need as a lemma
  always_comb begin
    if (check) begin
      a_ids_in_lane :
      assert (32'(pair_id) < LaneIds && 32'(chain_id) < LaneIds && 32'(next_id) < LaneIds &&
          32'(vec_write_id) < LaneIds && 32'(dut.free_first_q) < LaneIds);
    end
  end

endmodule

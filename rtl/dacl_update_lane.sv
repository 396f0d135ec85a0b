// ============================================================================
// dacl_update_lane.sv : per-chunk vector update lane of the engine
// ============================================================================

module dacl_update_lane
  import dacl_pkg::*;
#(
    parameter int unsigned LaneTiles = 4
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
    output vec_req_t              lane_tile_vec_req,
    input  logic                  tile_lane_vec_take,
    input  vec_rsp_t              tile_lane_vec_rsp,

    // Status
    output logic                  lane_engine_busy,
    output logic                  lane_engine_vec_done,
    output logic                  lane_engine_vec_fail,
    output logic                  lane_engine_error,

    // Error injection and reports
    input  logic                  engine_lane_inject,
    input  logic [1:0]            engine_lane_inject_tile,
    input  logic [7:0]            engine_lane_inject_mask,
    output logic                  lane_engine_inject_done,
    output logic                  lane_engine_corrected,
    output logic                  lane_engine_uncorrectable
);

  localparam logic [RefCountW-1:0] FullCount = RefCountW'(ChunkValues);

  // ==========================================================================
  // Working set of the target tile
  // ==========================================================================

  logic [1:0][VecIds-1:0][RefCountW-1:0] count_q;
  logic [VecIds-1:0][SigW-1:0]           sig_q;
  logic [VecIds-1:0]                     alloc_q;
  logic [VecIds-1:0][VecIdW-1:0]         map_set_q;
  logic [VecIds-1:0][VecIdW-1:0]         map_clear_q;
  logic [VecIds-1:0]                     touched_set_q;
  logic [VecIds-1:0]                     touched_clear_q;
  logic [VecIds-1:0]                     deferred_set_q;
  logic [VecIds-1:0]                     deferred_clear_q;
  logic [VecIds-1:0]                     stay_q;
  logic [VecIds-1:0]                     target_q;
  logic [VecIds-1:0]                     referenced;
  logic [VecIds-1:0]                     free_ids;
  logic [VecIds-1:0]                     vacant;
  logic [VecIds-1:0]                     reuse_ids;
  logic [VecIds-1:0]                     pool_ids;
  logic                                  reuse_en;
  logic [VecIds-1:0]                     pending_set;
  logic [VecIds-1:0]                     pending_clear;
  logic                                  fill_q;
  logic [VecIdW-1:0]                     pair_id_q;
  logic                                  error_q;

  for (genvar id = 0; id < VecIds; id++) begin : g_ref
    assign referenced[id] = (id == 0) || (count_q[0][id] != '0) || (count_q[1][id] != '0);
    assign free_ids[id]   = !referenced[id] && !alloc_q[id];
  end

  // An ID that only the shadow bank references, and that no entry keeps
  // once every pair is resolved, is free again within the command. It is
  // written only in the fill pass, after every lane has been found to fit
  // or the purge has been found partial, and never while a pending pair
  // still has to read it. A partial purge takes only IDs up to the current
  // pair, which gives the result of cleaning in ascending ID order.
  for (genvar id = 1; id < VecIds; id++) begin : g_vacant
    assign vacant[id] = count_q[!engine_lane_shadow_bank][id] == '0 &&
                        count_q[engine_lane_shadow_bank][id] != '0 &&
                        !stay_q[id] && !target_q[id] && !alloc_q[id];
  end
  assign vacant[0] = 1'b0;

  logic [VecIds-1:0] upto_pair;

  assign upto_pair[0] = 1'b1;
  for (genvar id = 1; id < VecIds; id++) begin : g_upto
    assign upto_pair[id] = !engine_lane_greedy || VecIdW'(id) <= pair_id_q;
  end

  assign reuse_en  = fill_q;
  assign reuse_ids = reuse_en ? vacant & ~pending_set & ~pending_clear & upto_pair : '0;
  assign pool_ids  = free_ids | reuse_ids;

  function automatic logic [VecIdW-1:0] lowest(input logic [VecIds-1:0] bits);
    logic [VecIdW-1:0] index;
    index = '0;
    for (int i = VecIds - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = VecIdW'(i);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Metadata RAMs, even and odd IDs
  // ==========================================================================

  logic                           meta_load_valid;
  logic [VecIdW-2:0]              meta_load_pair;
  logic [1:0][1:0][RefCountW-1:0] meta_load_count;
  logic [1:0][SigW-1:0]           meta_load_sig;
  logic                           meta_load_error;
  logic                           meta_busy;

  dacl_update_lane_meta u_meta (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .meta_lane_init_done     (lane_init_done),
      .meta_lane_busy          (meta_busy),
      .lane_meta_target        (engine_lane_target),
      .lane_meta_shadow_bank   (engine_lane_shadow_bank),
      .lane_meta_load          (engine_lane_load),
      .lane_meta_writeback     (engine_lane_writeback),
      .lane_meta_resync        (engine_lane_resync),
      .lane_meta_count         (count_q),
      .lane_meta_sig           (sig_q),
      .meta_lane_load_valid    (meta_load_valid),
      .meta_lane_load_pair     (meta_load_pair),
      .meta_lane_load_count    (meta_load_count),
      .meta_lane_load_sig      (meta_load_sig),
      .meta_lane_load_error    (meta_load_error),
      .lane_meta_inject        (engine_lane_inject),
      .lane_meta_inject_tile   (engine_lane_inject_tile),
      .lane_meta_inject_mask   (engine_lane_inject_mask),
      .meta_lane_inject_done   (lane_engine_inject_done),
      .meta_lane_corrected     (lane_engine_corrected),
      .meta_lane_uncorrectable (lane_engine_uncorrectable)
  );

  // ==========================================================================
  // Walk and rewrite register stage
  // ==========================================================================

  logic                  walk_q;
  logic                  rewrite_q;
  logic [TableAddrW-1:0] word_addr_q;
  chunk_word_t           word_q;
  logic [1:0]            word_error_q;
  logic [1:0]            entry_match;
  logic [1:0][VecIdW-1:0] entry_old;
  logic [1:0][VecIdW-1:0] entry_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= 1'b0;
      rewrite_q    <= 1'b0;
      word_addr_q  <= '0;
      word_q       <= '0;
      word_error_q <= '0;
    end else begin
      walk_q    <= engine_lane_walk_rsp && tile_lane_chunk_rsp.rd_valid;
      rewrite_q <= engine_lane_rewrite_rsp && tile_lane_chunk_rsp.rd_valid;
      if (tile_lane_chunk_rsp.rd_valid) begin
        word_addr_q <= engine_lane_rsp_addr;
        word_q      <= tile_lane_chunk_rsp.rd_data;
        for (int entry = 0; entry < 2; entry++) begin
          word_error_q[entry] <=
              tile_lane_chunk_rsp.rd_uncorrectable[entry][engine_lane_shadow_bank];
        end
      end
    end
  end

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
    assign entry_new[entry] = entry_match[entry] ? map_set_q[entry_old[entry]] :
                                                   map_clear_q[entry_old[entry]];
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
  // Vector phase
  // ==========================================================================

  typedef enum logic [3:0] {
    VEC_IDLE,
    VEC_PICK,
    VEC_READ,
    VEC_READ_WAIT,
    VEC_COMPARE_WAIT,
    VEC_WRITE_WAIT,
    VEC_DONE,
    VEC_FAIL,
    VEC_CHECK
  } vec_state_e;

  vec_state_e         vec_state_q;
  vec_req_t           vec_req_q;
  logic               vec_wait_q;
  logic               pair_bit_q;
  logic [SigW-1:0]    target_sig_q;
  logic [VecIds-1:0]  match_q;
  logic [VecIds-1:0]  match_next;
  logic [VecIdW-1:0]  free_first_q;
  logic               free_any_q;
  logic [VecIdW-1:0]  compare_id_q;
  logic [VecIdW-1:0]  write_id_q;
  logic               rsp_now;
  logic               pair_complete;
  logic [VecIds-1:0]  match_rest;
  logic [VecIdW-1:0]  first_id;
  logic               next_valid_q;
  logic [VecIdW-1:0]  next_id_q;
  logic               next_bit_q;
  logic [SigW-1:0]    next_sig_q;
  logic [VecIds-1:0]  next_match_q;
  logic [1:0]         next_age_q;
  logic               no_room;
  logic               pair_defer;
  logic               pair_skip;
  logic               pair_stay;
  logic [VecIdW:0]    deferred_count_q;
  logic [VecIdW:0]    vacant_count_q;
  logic [1:0]         check_wait_q;

  assign rsp_now  = vec_wait_q && tile_lane_vec_rsp.valid;
  assign first_id = (touched_set_q != '0) ? lowest(touched_set_q) : lowest(touched_clear_q);

  always_comb begin
    match_rest = match_q;
    match_rest[compare_id_q] = 1'b0;
  end

  // A pair that needs a new ID while the pool is empty is deferred to the
  // fill pass. There a partial purge leaves it as it is.
  assign no_room = rsp_now && !tile_lane_vec_rsp.uncorrectable && !free_any_q &&
      ((vec_state_q == VEC_READ_WAIT && tile_lane_vec_rsp.changed && match_q == '0) ||
       (vec_state_q == VEC_COMPARE_WAIT && !tile_lane_vec_rsp.equal && match_rest == '0));
  assign pair_defer = no_room && !fill_q;
  assign pair_skip  = no_room && fill_q && engine_lane_greedy;
  assign pair_stay  = pair_skip || (rsp_now && !tile_lane_vec_rsp.uncorrectable &&
                                    vec_state_q == VEC_READ_WAIT && !tile_lane_vec_rsp.changed);

  assign pair_complete = pair_defer || pair_skip ||
      (rsp_now && !tile_lane_vec_rsp.uncorrectable &&
       ((vec_state_q == VEC_READ_WAIT && !tile_lane_vec_rsp.changed) ||
        (vec_state_q == VEC_COMPARE_WAIT && tile_lane_vec_rsp.equal) ||
        vec_state_q == VEC_WRITE_WAIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_first_q <= '0;
      free_any_q   <= 1'b0;
    end else begin
      free_first_q <= lowest(pool_ids);
      free_any_q   <= |pool_ids;
    end
  end

  for (genvar id = 0; id < VecIds; id++) begin : g_match
    assign match_next[id] = (referenced[id] || alloc_q[id]) && sig_q[id] == target_sig_q;
  end

  // ==========================================================================
  // Working-set updates, one register group per ID
  // ==========================================================================

  logic              alloc_take;
  logic              map_write;
  logic [VecIdW-1:0] map_value;
  logic              adjust_apply;

  assign alloc_take   = vec_state_q == VEC_WRITE_WAIT && tile_lane_vec_take &&
                        vec_req_q.op == VEC_WRITE;
  assign map_write    = rsp_now && !tile_lane_vec_rsp.uncorrectable &&
                        ((vec_state_q == VEC_COMPARE_WAIT && tile_lane_vec_rsp.equal) ||
                         vec_state_q == VEC_WRITE_WAIT);
  assign map_value    = (vec_state_q == VEC_COMPARE_WAIT) ? compare_id_q : write_id_q;
  assign adjust_apply = engine_lane_adjust && engine_lane_adjust_inc != engine_lane_adjust_dec;

  for (genvar id = 0; id < VecIds; id++) begin : g_working_set
    localparam logic [VecIdW-1:0] Id = VecIdW'(id);

    logic                 load_hit;
    logic                 pair_hit;
    logic [1:0]           walk_set;
    logic [1:0]           walk_clear;
    logic [1:0]           walk_keep;
    logic [2:0]           count_up;
    logic [2:0]           count_down;
    logic [RefCountW-1:0] shadow_count;

    assign load_hit = meta_load_valid && meta_load_pair == Id[VecIdW-1:1];
    assign pair_hit = pair_id_q == Id;

    for (genvar entry = 0; entry < 2; entry++) begin : g_walk
      assign walk_set[entry]   = walk_q && !word_error_q[entry] && entry_old[entry] == Id &&
                                 entry_match[entry];
      assign walk_clear[entry] = walk_q && !word_error_q[entry] && entry_old[entry] == Id &&
                                 !entry_match[entry] && engine_lane_purge_en && id != 0;
      assign walk_keep[entry]  = walk_q && !word_error_q[entry] && entry_old[entry] == Id &&
                                 !entry_match[entry] && !(engine_lane_purge_en && id != 0);
    end

    always_comb begin
      count_up   = 3'(count_change_q[0] && count_new_q[0] == Id) +
                   3'(count_change_q[1] && count_new_q[1] == Id) +
                   3'(adjust_apply && engine_lane_adjust_inc == Id);
      count_down = 3'(count_change_q[0] && count_old_q[0] == Id) +
                   3'(count_change_q[1] && count_old_q[1] == Id) +
                   3'(adjust_apply && engine_lane_adjust_dec == Id);
      shadow_count = count_q[engine_lane_shadow_bank][id] + RefCountW'(count_up) -
                     RefCountW'(count_down);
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
                     (count_up != count_down || engine_lane_clear_shadow)) begin
          count_q[bank][id] <= shadow_count;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sig_q[id] <= '0;
      end else if (load_hit) begin
        sig_q[id] <= meta_load_sig[id%2];
      end else if (alloc_take && write_id_q == Id) begin
        sig_q[id] <= target_sig_q;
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
        end else if (alloc_take && write_id_q == Id) begin
          alloc_q[id] <= 1'b1;
        end
        if (engine_lane_vec_fill) begin
          touched_set_q[id] <= deferred_set_q[id];
        end else if (|walk_set) begin
          touched_set_q[id] <= 1'b1;
        end else if (pair_complete && pair_hit && pair_bit_q) begin
          touched_set_q[id] <= 1'b0;
        end
        if (engine_lane_vec_fill) begin
          touched_clear_q[id] <= deferred_clear_q[id];
        end else if (|walk_clear) begin
          touched_clear_q[id] <= 1'b1;
        end else if (pair_complete && pair_hit && !pair_bit_q) begin
          touched_clear_q[id] <= 1'b0;
        end
        if (map_write && pair_hit && pair_bit_q) begin
          map_set_q[id] <= map_value;
        end
        if (map_write && pair_hit && !pair_bit_q) begin
          map_clear_q[id] <= map_value;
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
        end else if (pair_defer && pair_hit) begin
          if (pair_bit_q) begin
            deferred_set_q[id] <= 1'b1;
          end else begin
            deferred_clear_q[id] <= 1'b1;
          end
        end
        if (|walk_keep || (pair_stay && pair_hit)) begin
          stay_q[id] <= 1'b1;
        end
        if (map_write && map_value == Id) begin
          target_q[id] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Budget check of the deferred pairs
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_count_q <= '0;
      vacant_count_q   <= '0;
      check_wait_q     <= '0;
      fill_q           <= 1'b0;
    end else begin
      vacant_count_q <= (VecIdW + 1)'($countones(vacant));
      if (engine_lane_load || engine_lane_vec_fill) begin
        deferred_count_q <= '0;
      end else if (pair_defer) begin
        deferred_count_q <= deferred_count_q + 1'b1;
      end
      if (vec_state_q == VEC_CHECK) begin
        check_wait_q <= check_wait_q + 1'b1;
      end else begin
        check_wait_q <= '0;
      end
      if (engine_lane_vec_fill) begin
        fill_q <= 1'b1;
      end else if (engine_lane_load || engine_lane_discard || engine_lane_writeback) begin
        fill_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Vector sequence
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q      <= 1'b0;
      vec_state_q  <= VEC_IDLE;
      vec_req_q    <= '0;
      vec_wait_q   <= 1'b0;
      pair_id_q    <= '0;
      pair_bit_q   <= 1'b0;
      target_sig_q <= '0;
      match_q      <= '0;
      compare_id_q <= '0;
      write_id_q   <= '0;
    end else begin

      // Read errors of this command
      if (engine_lane_load) begin
        error_q <= 1'b0;
      end else if (meta_load_error ||
                   (walk_q && |word_error_q) ||
                   (rsp_now && tile_lane_vec_rsp.uncorrectable)) begin
        error_q <= 1'b1;
      end

      if (tile_lane_vec_take && vec_req_q.op != VEC_NOP) begin
        vec_wait_q <= 1'b1;
      end else if (tile_lane_vec_rsp.valid) begin
        vec_wait_q <= 1'b0;
      end
      if (tile_lane_vec_take) begin
        vec_req_q.op <= VEC_NOP;
      end

      unique case (vec_state_q)
        VEC_IDLE: begin
          if (engine_lane_vec_start) begin
            vec_state_q <= error_q ? VEC_DONE : VEC_PICK;
          end
        end

        VEC_PICK: begin
          if (touched_set_q != '0 || touched_clear_q != '0) begin
            pair_id_q    <= first_id;
            pair_bit_q   <= touched_set_q != '0;
            target_sig_q <= sig_q[first_id] ^ engine_lane_slot_sig;
            vec_state_q  <= VEC_READ;
          end else begin
            vec_state_q <= VEC_CHECK;
          end
        end

        VEC_READ: begin
          vec_req_q   <= '{op: VEC_READ_SET, id: pair_id_q, bit_value: pair_bit_q,
                           slot: engine_lane_slot};
          match_q     <= match_next;
          vec_state_q <= VEC_READ_WAIT;
        end

        // A changed vector is confirmed against the first signature match,
        // otherwise written into a free ID, without waiting a cycle
        VEC_READ_WAIT: begin
          if (rsp_now) begin
            if (tile_lane_vec_rsp.uncorrectable) begin
              vec_state_q <= VEC_DONE;
            end else if (tile_lane_vec_rsp.changed) begin
              if (match_q != '0) begin
                compare_id_q <= lowest(match_q);
                vec_req_q    <= '{op: VEC_COMPARE, id: lowest(match_q), bit_value: 1'b0,
                                  slot: engine_lane_slot};
                vec_state_q  <= VEC_COMPARE_WAIT;
              end else if (free_any_q) begin
                write_id_q  <= free_first_q;
                vec_req_q   <= '{op: VEC_WRITE, id: free_first_q, bit_value: 1'b0,
                                 slot: engine_lane_slot};
                vec_state_q <= VEC_WRITE_WAIT;
              end else if (fill_q && !engine_lane_greedy) begin
                vec_state_q <= VEC_FAIL;
              end
            end
          end
        end

        VEC_COMPARE_WAIT: begin
          if (rsp_now) begin
            if (tile_lane_vec_rsp.uncorrectable) begin
              vec_state_q <= VEC_DONE;
            end else if (!tile_lane_vec_rsp.equal) begin
              match_q[compare_id_q] <= 1'b0;
              if (match_rest != '0) begin
                compare_id_q <= lowest(match_rest);
                vec_req_q    <= '{op: VEC_COMPARE, id: lowest(match_rest), bit_value: 1'b0,
                                  slot: engine_lane_slot};
              end else if (free_any_q) begin
                write_id_q  <= free_first_q;
                vec_req_q   <= '{op: VEC_WRITE, id: free_first_q, bit_value: 1'b0,
                                 slot: engine_lane_slot};
                vec_state_q <= VEC_WRITE_WAIT;
              end else if (fill_q && !engine_lane_greedy) begin
                vec_state_q <= VEC_FAIL;
              end
            end
          end
        end

        VEC_WRITE_WAIT: begin
        end

        VEC_CHECK: begin
          if (check_wait_q == 2'd2) begin
            vec_state_q <= (deferred_count_q > vacant_count_q) ? VEC_FAIL : VEC_DONE;
          end
        end

        VEC_DONE, VEC_FAIL: begin
          if (engine_lane_discard || engine_lane_writeback || engine_lane_load) begin
            vec_state_q <= VEC_IDLE;
          end else if (engine_lane_vec_fill && !error_q) begin
            vec_state_q <= VEC_PICK;
          end
        end

        default: begin
          vec_state_q <= VEC_IDLE;
        end
      endcase

      // Pair finished: the next pair's read goes out in the same cycle when
      // its signature matches are ready, else it is picked afresh
      if (pair_complete) begin
        if (next_age_q == 2'd2 && !next_valid_q) begin
          vec_state_q <= VEC_CHECK;
        end else if (next_age_q == 2'd2) begin
          pair_id_q    <= next_id_q;
          pair_bit_q   <= next_bit_q;
          target_sig_q <= next_sig_q;
          match_q      <= next_match_q;
          vec_req_q    <= '{op: VEC_READ_SET, id: next_id_q, bit_value: next_bit_q,
                            slot: engine_lane_slot};
          vec_state_q  <= VEC_READ_WAIT;
        end else begin
          vec_state_q <= VEC_PICK;
        end
      end
    end
  end

  // ==========================================================================
  // Next pair look-ahead
  // ==========================================================================

  logic [VecIds-1:0] next_match;

  always_comb begin
    pending_set   = touched_set_q;
    pending_clear = touched_clear_q;
    if (pair_bit_q) begin
      pending_set[pair_id_q] = 1'b0;
    end else begin
      pending_clear[pair_id_q] = 1'b0;
    end
  end

  for (genvar id = 0; id < VecIds; id++) begin : g_next_match
    assign next_match[id] = (referenced[id] || alloc_q[id]) && sig_q[id] == next_sig_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_id_q    <= '0;
      next_bit_q   <= 1'b0;
      next_sig_q   <= '0;
      next_match_q <= '0;
      next_age_q   <= '0;
    end else begin
      next_valid_q <= pending_set != '0 || pending_clear != '0;
      next_bit_q   <= pending_set != '0;
      next_id_q    <= (pending_set != '0) ? lowest(pending_set) : lowest(pending_clear);
      next_sig_q   <= sig_q[(pending_set != '0) ? lowest(pending_set) : lowest(pending_clear)] ^
                      engine_lane_slot_sig;
      next_match_q <= next_match;
      if (vec_state_q == VEC_PICK || pair_complete) begin
        next_age_q <= '0;
      end else if (next_age_q != 2'd2) begin
        next_age_q <= next_age_q + 1'b1;
      end
    end
  end

  // Outputs
  assign lane_tile_vec_req    = vec_req_q;
  assign lane_engine_vec_done = vec_state_q == VEC_DONE || vec_state_q == VEC_FAIL;
  assign lane_engine_vec_fail = vec_state_q == VEC_FAIL;
  assign lane_engine_error    = error_q;
  assign lane_engine_busy     = meta_busy;

  logic unused_tiles;
  assign unused_tiles = (LaneTiles == 0) ^ tile_lane_chunk_rsp.repair_busy ^ stay_q[0] ^
                        target_q[0];

endmodule

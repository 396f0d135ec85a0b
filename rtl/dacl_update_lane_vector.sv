// ============================================================================
// dacl_update_lane_vector.sv : vector phase sequence of the update lane
// ============================================================================

module dacl_update_lane_vector
  import dacl_pkg::*;
  import dacl_update_lane_pkg::*;
#(
    parameter int unsigned LaneIds = VecIds
) (
    input  logic                           clk,
    input  logic                           rst_n,

    // Command context and phase strobes
    input  logic [SlotW-1:0]               lane_vector_slot,
    input  logic [SigW-1:0]                lane_vector_slot_sig,
    input  logic                           lane_vector_match_en,
    input  logic                           lane_vector_purge_en,
    input  logic                           lane_vector_greedy,
    input  logic                           lane_vector_load,
    input  logic                           lane_vector_start,
    input  logic                           lane_vector_fill,
    input  logic                           lane_vector_discard,
    input  logic                           lane_vector_writeback,
    input  logic                           lane_vector_read_error,

    // Working set
    input  lane_id_state_t [LaneIds-1:0]   lane_vector_ids,
    input  logic [LaneIds-1:0][ChunkW-1:0] lane_vector_first_value,
    input  logic [LaneIds-1:0][SigW-1:0]   lane_vector_sig,
    input  logic [VecIdW-1:0]              lane_vector_free_first,
    input  logic                           lane_vector_free_any,
    input  logic                           lane_vector_fill_pass,
    output lane_pair_t                     vector_lane_pair,
    output lane_vec_step_t                 vector_lane_step,
    output logic [LaneIds-1:0]             vector_lane_pending_set,
    output logic [LaneIds-1:0]             vector_lane_pending_clear,

    // Target tile vector port
    output vec_req_t                       vector_tile_req,
    input  logic                           tile_vector_take,
    input  vec_rsp_t                       tile_vector_rsp,

    // Status
    output logic                           vector_lane_done,
    output logic                           vector_lane_fail,
    output logic                           vector_lane_error
);

  // ==========================================================================
  // Pair state and response decode
  // ==========================================================================

  typedef enum logic [3:0] {
    VEC_IDLE,
    VEC_PICK,
    VEC_READ_WAIT,
    VEC_COMPARE_WAIT,
    VEC_WRITE_WAIT,
    VEC_DONE,
    VEC_FAIL,
    VEC_CHECK,
    VEC_CHAIN_WAIT
  } vec_state_e;

  // The next pair is chosen in two register stages and its signature
  // matches found in a third, so the look-ahead is ready three cycles after
  // the pending set last changed
  localparam logic [1:0]  LookAhead = 2'd3;
  localparam int unsigned LaneIdW   = $clog2(LaneIds);

  vec_state_e         vec_state_q;
  vec_req_t           vec_req_q;
  logic               vec_wait_q;
  logic               error_q;
  logic [VecIdW-1:0]  pair_id_q;
  logic               pair_bit_q;
  logic               pair_active;
  logic [SigW-1:0]    target_sig_q;
  logic [LaneIds-1:0] match_q;
  logic [VecIdW-1:0]  compare_id_q;
  logic [VecIdW-1:0]  write_id_q;
  logic               rsp_now;
  logic               rsp_clean;
  logic               rsp_equal;
  logic               fill_keep;
  logic               read_keep;
  logic               compare_keep;
  logic               pair_complete;
  logic [LaneIds-1:0] match_rest;
  logic               next_valid_q;
  logic [VecIdW-1:0]  next_id_q;
  logic               next_bit_q;
  logic [SigW-1:0]    next_sig_q;
  logic [LaneIds-1:0] next_match_q;
  logic [1:0]         next_age_q;
  logic               no_room;
  logic               pair_defer;
  logic               pair_skip;
  logic               pair_stay;
  logic [VecIdW:0]    deferred_count_q;
  logic [LaneIds-1:0] pair_excluded;
  logic [LaneIds-1:0] chain_excluded;
  logic [LaneIds-1:0] match_live;
  logic [LaneIds-1:0] chain_live;
  logic [LaneIds-1:0] next_onehot;
  logic               chain_ok;
  logic               chain_start;
  logic               chain_now;
  logic               chain_stay;
  logic               chain_defer;
  logic               chain_done;
  logic [VecIdW-1:0]  chain_id_q;
  logic               chain_bit_q;
  logic [SigW-1:0]    chain_sig_q;
  logic [LaneIds-1:0] chain_match_q;
  logic [VecIdW:0]    vacant_count_q;
  logic [1:0]         check_wait_q;
  logic [LaneIds-1:0] pending_set;
  logic [LaneIds-1:0] pending_clear;

  // Working-set flags by kind
  logic [LaneIds-1:0] touched_set;
  logic [LaneIds-1:0] touched_clear;
  logic [LaneIds-1:0] owned;
  logic [LaneIds-1:0] vacant;
  logic [LaneIds-1:0] bit_known;
  logic [LaneIds-1:0] bit_held;

  for (genvar id = 0; id < LaneIds; id++) begin : g_ids
    assign touched_set[id]   = lane_vector_ids[id].touched_set;
    assign touched_clear[id] = lane_vector_ids[id].touched_clear;
    assign owned[id]         = lane_vector_ids[id].owned;
    assign vacant[id]        = lane_vector_ids[id].vacant;
    assign bit_known[id]     = lane_vector_ids[id].bit_known;
    assign bit_held[id]      = lane_vector_ids[id].bit_held;
  end

  assign rsp_now     = vec_wait_q && tile_vector_rsp.valid;
  assign rsp_clean   = rsp_now && !tile_vector_rsp.uncorrectable;
  assign rsp_equal   = tile_vector_rsp.equal && !tile_vector_rsp.uncorrectable;

  // The fill pass of an insert may already have written given-up IDs and
  // the new action, so an uncorrectable answer there cannot refuse the
  // command. A pair whose vector reads uncorrectable keeps its ID, whose
  // lookups give the error result anyway, and a failed compare counts as
  // unequal. The tile reports the read.
  assign fill_keep    = lane_vector_fill_pass && lane_vector_match_en &&
                        rsp_now && tile_vector_rsp.uncorrectable;
  assign read_keep    = fill_keep && vec_state_q == VEC_READ_WAIT;
  assign compare_keep = fill_keep && vec_state_q == VEC_COMPARE_WAIT;
  assign pair_active = vec_state_q inside {VEC_READ_WAIT, VEC_COMPARE_WAIT, VEC_WRITE_WAIT,
                                           VEC_CHAIN_WAIT};

  // A compare is left out when the slot bit already read from the stored
  // vector differs from the candidate's, because it cannot be equal
  assign pair_excluded  = bit_known & (bit_held ^ {LaneIds{pair_bit_q}});
  assign chain_excluded = bit_known & (bit_held ^ {LaneIds{chain_bit_q}});
  assign match_live     = match_q & ~pair_excluded;
  assign chain_live     = chain_match_q & ~chain_excluded;

  always_comb begin
    match_rest = match_live;
    match_rest[LaneIdW'(compare_id_q)] = 1'b0;
  end

  // First compare candidates
  logic [VecIdW-1:0] live_first;
  logic [VecIdW-1:0] rest_first;
  logic [VecIdW-1:0] chain_first;

  assign live_first  = lowest(VecIds'(match_live));
  assign rest_first  = lowest(VecIds'(match_rest));
  assign chain_first = lowest(VecIds'(chain_live));

  for (genvar id = 0; id < LaneIds; id++) begin : g_next_onehot
    assign next_onehot[id] = next_id_q == VecIdW'(id);
  end

  // When the only match left is the next pair's ID and a failed compare
  // would defer the pair, the next pair's read stands in for the compare
  assign chain_ok = !lane_vector_fill_pass && !lane_vector_free_any && next_valid_q &&
                    next_age_q == LookAhead &&
                    next_id_q != pair_id_q && match_live == next_onehot;
  assign chain_start = rsp_now && !tile_vector_rsp.uncorrectable &&
                       vec_state_q == VEC_READ_WAIT && tile_vector_rsp.changed && chain_ok;

  assign chain_now   = rsp_now && !tile_vector_rsp.uncorrectable &&
                       vec_state_q == VEC_CHAIN_WAIT;
  assign chain_stay  = chain_now && !tile_vector_rsp.changed;
  assign chain_defer = chain_now && tile_vector_rsp.changed && chain_live == '0 &&
                       !lane_vector_free_any;
  assign chain_done  = chain_stay || chain_defer;

  // A pair that needs a new ID while the pool is empty is deferred to the
  // fill pass. There a partial purge leaves it as it is.
  assign no_room = !lane_vector_free_any &&
      ((rsp_clean && vec_state_q == VEC_READ_WAIT && tile_vector_rsp.changed &&
        match_live == '0) ||
       (rsp_clean && vec_state_q == VEC_COMPARE_WAIT && !tile_vector_rsp.equal &&
        match_rest == '0) ||
       (rsp_clean && vec_state_q == VEC_CHAIN_WAIT && !tile_vector_rsp.equal));
  assign pair_defer = no_room && !lane_vector_fill_pass;
  assign pair_skip  = no_room && lane_vector_fill_pass && lane_vector_greedy;
  assign pair_stay  = pair_skip || read_keep ||
                      (rsp_clean && vec_state_q == VEC_READ_WAIT && !tile_vector_rsp.changed);

  assign pair_complete = pair_defer || pair_skip || read_keep ||
      (rsp_now && !tile_vector_rsp.uncorrectable &&
       ((vec_state_q == VEC_READ_WAIT && !tile_vector_rsp.changed) ||
        ((vec_state_q == VEC_COMPARE_WAIT || vec_state_q == VEC_CHAIN_WAIT) &&
         tile_vector_rsp.equal) ||
        vec_state_q == VEC_WRITE_WAIT));

  // Working-set strobes
  logic              alloc_take;
  logic              read_now;
  logic              map_write;
  logic [VecIdW-1:0] map_value;

  assign alloc_take   = vec_state_q == VEC_WRITE_WAIT && tile_vector_take &&
                        vec_req_q.op == VEC_WRITE;
  assign map_write    = rsp_now && !tile_vector_rsp.uncorrectable &&
                        (((vec_state_q == VEC_COMPARE_WAIT || vec_state_q == VEC_CHAIN_WAIT) &&
                          tile_vector_rsp.equal) ||
                         vec_state_q == VEC_WRITE_WAIT);
  assign map_value    = (vec_state_q == VEC_WRITE_WAIT) ? write_id_q : compare_id_q;
  assign read_now     = rsp_now && !tile_vector_rsp.uncorrectable &&
                        vec_state_q == VEC_READ_WAIT;

  // ==========================================================================
  // Budget check of the deferred pairs
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_count_q <= '0;
      vacant_count_q   <= '0;
      check_wait_q     <= '0;
    end else begin
      vacant_count_q <= (VecIdW + 1)'($countones(vacant));
      if (lane_vector_load || lane_vector_fill) begin
        deferred_count_q <= '0;
      end else if (pair_defer || chain_defer) begin
        deferred_count_q <= deferred_count_q + (VecIdW + 1)'(pair_defer) +
                            (VecIdW + 1)'(chain_defer);
      end
      if (vec_state_q == VEC_CHECK) begin
        check_wait_q <= check_wait_q + 1'b1;
      end else begin
        check_wait_q <= '0;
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
      chain_id_q    <= '0;
      chain_bit_q   <= 1'b0;
      chain_sig_q   <= '0;
      chain_match_q <= '0;
    end else begin

      // Read errors of this command
      if (lane_vector_load) begin
        error_q <= 1'b0;
      end else if (lane_vector_read_error ||
                   (rsp_now && tile_vector_rsp.uncorrectable && !fill_keep)) begin
        error_q <= 1'b1;
      end

      if (tile_vector_take && vec_req_q.op != VEC_NOP) begin
        vec_wait_q <= 1'b1;
      end else if (tile_vector_rsp.valid) begin
        vec_wait_q <= 1'b0;
      end
      if (tile_vector_take) begin
        vec_req_q.op <= VEC_NOP;
      end

      unique case (vec_state_q)
        VEC_IDLE: begin
          if (lane_vector_start) begin
            vec_state_q <= error_q ? VEC_DONE : VEC_PICK;
          end
        end

        VEC_PICK: begin
          if (next_age_q == LookAhead && next_valid_q) begin
            pair_id_q    <= next_id_q;
            pair_bit_q   <= next_bit_q;
            target_sig_q <= next_sig_q;
            match_q      <= next_match_q;
            vec_req_q    <= '{op: VEC_READ_SET, id: next_id_q, bit_value: next_bit_q,
                              slot: lane_vector_slot};
            vec_state_q  <= VEC_READ_WAIT;
          end else if (next_age_q == LookAhead) begin
            vec_state_q <= VEC_CHECK;
          end
        end

        // A changed vector is confirmed against the first signature match,
        // otherwise written into a free ID, without waiting a cycle
        VEC_READ_WAIT: begin
          if (rsp_now) begin
            if (tile_vector_rsp.uncorrectable) begin
              if (!read_keep) begin
                vec_state_q <= VEC_DONE;
              end
            end else if (tile_vector_rsp.changed) begin
              if (chain_ok) begin
                compare_id_q  <= next_id_q;
                chain_id_q    <= next_id_q;
                chain_bit_q   <= next_bit_q;
                chain_sig_q   <= next_sig_q;
                chain_match_q <= next_match_q;
                vec_req_q     <= '{op: VEC_READ_SET, id: next_id_q, bit_value: next_bit_q,
                                   slot: lane_vector_slot};
                vec_state_q   <= VEC_CHAIN_WAIT;
              end else if (match_live != '0) begin
                compare_id_q <= live_first;
                vec_req_q    <= '{op: VEC_COMPARE, id: live_first, bit_value: 1'b0,
                                  slot: lane_vector_slot};
                vec_state_q  <= VEC_COMPARE_WAIT;
              end else if (lane_vector_free_any) begin
                write_id_q  <= lane_vector_free_first;
                vec_req_q   <= '{op: VEC_WRITE, id: lane_vector_free_first, bit_value: 1'b0,
                                 slot: lane_vector_slot};
                vec_state_q <= VEC_WRITE_WAIT;
              end else if (lane_vector_fill_pass && !lane_vector_greedy) begin
                vec_state_q <= VEC_FAIL;
              end
            end
          end
        end

        VEC_COMPARE_WAIT: begin
          if (rsp_now) begin
            if (tile_vector_rsp.uncorrectable && !compare_keep) begin
              vec_state_q <= VEC_DONE;
            end else if (!rsp_equal) begin
              match_q[LaneIdW'(compare_id_q)] <= 1'b0;
              if (match_rest != '0) begin
                compare_id_q <= rest_first;
                vec_req_q    <= '{op: VEC_COMPARE, id: rest_first, bit_value: 1'b0,
                                  slot: lane_vector_slot};
              end else if (lane_vector_free_any) begin
                write_id_q  <= lane_vector_free_first;
                vec_req_q   <= '{op: VEC_WRITE, id: lane_vector_free_first, bit_value: 1'b0,
                                 slot: lane_vector_slot};
                vec_state_q <= VEC_WRITE_WAIT;
              end else if (lane_vector_fill_pass && !lane_vector_greedy) begin
                vec_state_q <= VEC_FAIL;
              end
            end
          end
        end

        VEC_WRITE_WAIT: begin
        end

        // The response confirms or refutes the earlier pair's match and
        // carries the read of the chained pair, which then continues alone
        VEC_CHAIN_WAIT: begin
          if (rsp_now) begin
            if (tile_vector_rsp.uncorrectable) begin
              vec_state_q <= VEC_DONE;
            end else if (chain_done) begin
              if (next_age_q == LookAhead && !next_valid_q) begin
                vec_state_q <= VEC_CHECK;
              end else if (next_age_q == LookAhead) begin
                pair_id_q    <= next_id_q;
                pair_bit_q   <= next_bit_q;
                target_sig_q <= next_sig_q;
                match_q      <= next_match_q;
                vec_req_q    <= '{op: VEC_READ_SET, id: next_id_q, bit_value: next_bit_q,
                                  slot: lane_vector_slot};
                vec_state_q  <= VEC_READ_WAIT;
              end else begin
                vec_state_q <= VEC_PICK;
              end
            end else begin
              pair_id_q    <= chain_id_q;
              pair_bit_q   <= chain_bit_q;
              target_sig_q <= chain_sig_q;
              match_q      <= chain_match_q;
              if (chain_live != '0) begin
                compare_id_q <= chain_first;
                vec_req_q    <= '{op: VEC_COMPARE, id: chain_first, bit_value: 1'b0,
                                  slot: lane_vector_slot};
                vec_state_q  <= VEC_COMPARE_WAIT;
              end else begin
                write_id_q  <= lane_vector_free_first;
                vec_req_q   <= '{op: VEC_WRITE, id: lane_vector_free_first, bit_value: 1'b0,
                                 slot: lane_vector_slot};
                vec_state_q <= VEC_WRITE_WAIT;
              end
            end
          end
        end

        VEC_CHECK: begin
          if (check_wait_q == 2'd2) begin
            vec_state_q <= (deferred_count_q > vacant_count_q) ? VEC_FAIL : VEC_DONE;
          end
        end

        VEC_DONE, VEC_FAIL: begin
          if (lane_vector_discard || lane_vector_writeback || lane_vector_load) begin
            vec_state_q <= VEC_IDLE;
          end else if (lane_vector_fill && !error_q) begin
            vec_state_q <= VEC_PICK;
          end
        end

        default: begin
          vec_state_q <= VEC_IDLE;
        end
      endcase

      // Pair finished: the next pair's read goes out in the same cycle when
      // its signature matches are ready, else it is picked afresh
      if (pair_complete && vec_state_q != VEC_CHAIN_WAIT) begin
        if (next_age_q == LookAhead && !next_valid_q) begin
          vec_state_q <= VEC_CHECK;
        end else if (next_age_q == LookAhead) begin
          pair_id_q    <= next_id_q;
          pair_bit_q   <= next_bit_q;
          target_sig_q <= next_sig_q;
          match_q      <= next_match_q;
          vec_req_q    <= '{op: VEC_READ_SET, id: next_id_q, bit_value: next_bit_q,
                            slot: lane_vector_slot};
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

  logic [LaneIds-1:0] next_match;
  logic              purge_order;

  // A purge takes the vectors in ascending order of the lowest shadow entry
  // that holds each, which the ports can see. An insert takes them by ID.
  assign purge_order = lane_vector_purge_en && !lane_vector_match_en;

  always_comb begin
    pending_set   = touched_set;
    pending_clear = touched_clear;
    if (pair_active && pair_bit_q) begin
      pending_set[LaneIdW'(pair_id_q)] = 1'b0;
    end else if (pair_active) begin
      pending_clear[LaneIdW'(pair_id_q)] = 1'b0;
    end
    if (vec_state_q == VEC_CHAIN_WAIT && chain_bit_q) begin
      pending_set[LaneIdW'(chain_id_q)] = 1'b0;
    end else if (vec_state_q == VEC_CHAIN_WAIT) begin
      pending_clear[LaneIdW'(chain_id_q)] = 1'b0;
    end
  end

  // The search runs as one tree of pairwise picks, split after the group
  // leads to keep the path within the period. Node n of a tree has children
  // 2n+1 and 2n+2, and the leaves are in ID order, so the first tree stops
  // at the group leads (nodes 7 to 14). With no set pair pending every key
  // is zero, so the lowest ID wins.
  localparam int unsigned PickGroups = 8;

  logic                                  pick_set;
  logic                                  pick_start;
  lane_pick_t [2*LaneIds-2:PickGroups-1] pick_node;
  lane_pick_t [PickGroups-1:0]           pick_lead_q;
  lane_pick_t [2*PickGroups-2:0]         lead_node;
  logic                                  pick_set_q;
  logic [SigW-1:0]                       next_sig;

  assign pick_set = pending_set != '0;

  // A pair started from the pick state changes the pending set too, so the
  // look-ahead ages afresh. A vector response comes three cycles after the
  // request at the earliest, by when the look-ahead is ready again.
  assign pick_start = vec_state_q == VEC_PICK && next_age_q == LookAhead && next_valid_q;

  for (genvar id = 0; id < LaneIds; id++) begin : g_pick_leaf
    assign pick_node[LaneIds-1+id] = '{
        marked: pick_set ? pending_set[id] : pending_clear[id],
        key:    (purge_order && !pick_set) ? lane_vector_first_value[id] : '0,
        id:     VecIdW'(id)
    };
  end

  for (genvar node = PickGroups - 1; node < LaneIds - 1; node++) begin : g_pick_node
    assign pick_node[node] = pick_first(pick_node[2*node+1], pick_node[2*node+2]);
  end

  for (genvar group = 0; group < PickGroups; group++) begin : g_lead_leaf
    assign lead_node[PickGroups-1+group] = pick_lead_q[group];
  end

  for (genvar node = 0; node < PickGroups - 1; node++) begin : g_lead_node
    assign lead_node[node] = pick_first(lead_node[2*node+1], lead_node[2*node+2]);
  end

  assign next_sig = lane_vector_sig[LaneIdW'(next_id_q)] ^ lane_vector_slot_sig;

  for (genvar id = 0; id < LaneIds; id++) begin : g_next_match
    assign next_match[id] = owned[id] && lane_vector_sig[id] == next_sig;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_lead_q  <= '0;
      pick_set_q   <= 1'b0;
      next_valid_q <= 1'b0;
      next_id_q    <= '0;
      next_bit_q   <= 1'b0;
      next_sig_q   <= '0;
      next_match_q <= '0;
      next_age_q   <= '0;
    end else begin
      pick_lead_q  <= pick_node[PickGroups-1+:PickGroups];
      pick_set_q   <= pick_set;
      next_valid_q <= lead_node[0].marked;
      next_id_q    <= lead_node[0].id;
      next_bit_q   <= pick_set_q;
      next_sig_q   <= next_sig;
      next_match_q <= next_match;
      if (lane_vector_start || lane_vector_fill || pair_complete || chain_start ||
          pick_start) begin
        next_age_q <= '0;
      end else if (next_age_q != LookAhead) begin
        next_age_q <= next_age_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign vector_lane_pair = '{
      pair_id:   pair_id_q,
      pair_bit:  pair_bit_q,
      chain_id:  chain_id_q,
      chain_bit: chain_bit_q
  };

  assign vector_lane_step = '{
      read_now:      read_now,
      chain_now:     chain_now,
      pair_complete: pair_complete,
      pair_defer:    pair_defer,
      pair_stay:     pair_stay,
      chain_done:    chain_done,
      chain_defer:   chain_defer,
      chain_stay:    chain_stay,
      map_write:     map_write,
      map_value:     map_value,
      alloc_take:    alloc_take,
      alloc_id:      write_id_q,
      alloc_sig:     target_sig_q
  };

  assign vector_lane_pending_set   = pending_set;
  assign vector_lane_pending_clear = pending_clear;
  assign vector_tile_req           = vec_req_q;
  assign vector_lane_done          = vec_state_q == VEC_DONE || vec_state_q == VEC_FAIL;
  assign vector_lane_fail          = vec_state_q == VEC_FAIL;
  assign vector_lane_error         = error_q;

endmodule

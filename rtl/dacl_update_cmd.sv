// ============================================================================
// dacl_update_cmd.sv : command decode, checks and completion
// ============================================================================

module dacl_update_cmd
  import dacl_pkg::*;
  import dacl_update_pkg::*;
#(
    parameter int unsigned NumTiles    = 12,
    parameter int unsigned TcamEntries = 64
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 init_busy,
    input  logic                                 pipe_en,
    input  logic                                 lane_cmd_init_done,
    output logic                                 cmd_regs_busy,

    // Command and completion queues
    input  logic                                 queue_engine_cmd_valid,
    input  cmd_image_t                           queue_engine_cmd,
    input  logic                                 queue_engine_cmd_uncorrectable,
    input  logic                                 rebuild_cmd_hold,
    output logic                                 engine_queue_cmd_pop,
    output logic                                 engine_queue_cpl_push,
    output cpl_image_t                           engine_queue_cpl,
    input  logic                                 queue_engine_cpl_full,
    input  logic [SeqW-1:0]                      ingress_regs_hdr_seq,

    // Maintenance slots and epochs
    output logic                                 cmd_ingress_slot_req,
    input  logic                                 ingress_engine_slot_grant,
    output logic                                 engine_epoch_commit_req,
    input  logic                                 epoch_engine_commit_done,
    input  logic [EpochW-1:0]                    epoch_engine_commit_epoch,
    input  logic [SeqW-1:0]                      epoch_engine_commit_seq,
    input  logic                                 epoch_engine_resync_start,
    output logic                                 engine_epoch_resync_done,
    input  logic                                 epoch_unit_resync_busy,
    input  logic                                 shadow_bank,

    // Profiles
    input  profile_e [1:0][NumTiles-1:0]         profile_cmd_value,
    input  logic     [1:0][NumTiles-1:0]         profile_cmd_bad,
    output logic                                 cmd_profile_resync,

    // Command state seen by the other units
    output cmd_image_t                           cmd_unit_image,
    output logic                                 cmd_unit_delete,
    output slot_record_t                         cmd_unit_record_active,
    output slot_record_t                         cmd_unit_record_shadow,
    output tcam_bank_bits_t                      cmd_unit_tcam_active,
    output tcam_bank_bits_t                      cmd_unit_tcam_shadow,
    output logic                                 cmd_unit_tcam_active_error,
    output logic                                 cmd_unit_tcam_shadow_error,
    output logic                                 cmd_unit_action_pending,
    output logic                                 cmd_unit_counter_pending,

    // Command unit handshakes
    output logic                                 cmd_vector_start,
    input  logic                                 vector_cmd_done,
    input  status_e                              vector_cmd_status,
    input  action_wr_t                           vector_cmd_action,
    input  counter_req_t                         vector_cmd_counter,
    output logic                                 cmd_tcam_start,
    input  logic                                 tcam_cmd_done,
    input  status_e                              tcam_cmd_status,
    input  action_wr_t                           tcam_cmd_action,
    input  counter_req_t                         tcam_cmd_counter,
    output logic                                 cmd_bound_start,
    input  logic                                 bound_cmd_done,
    input  status_e                              bound_cmd_status,
    input  lane_set_t                            bound_cmd_lane_set,
    input  logic                                 bound_cmd_select_set,
    input  logic [NumTiles-1:0][TileChunks-1:0]  bound_cmd_select,
    output logic                                 cmd_profile_start,
    input  logic                                 profile_cmd_done,
    input  lane_set_t                            profile_cmd_lane_set,
    input  logic                                 profile_cmd_select_set,
    input  logic [NumTiles-1:0][TileChunks-1:0]  profile_cmd_select,

    // Lanes and table sequencer
    output logic                                 cmd_lane_mode,
    output logic [GangTiles-1:0][TileChunks-1:0] cmd_lane_active,
    output logic [1:0]                           cmd_lane_target,
    output logic                                 cmd_lane_match_en,
    output logic                                 cmd_lane_purge_en,
    output logic                                 cmd_lane_ipv6,
    output logic [SlotW-1:0]                     cmd_lane_slot,
    output logic [SigW-1:0]                      cmd_lane_slot_sig,
    output logic [IntervalW-1:0]                 cmd_lane_src_lo,
    output logic [IntervalW-1:0]                 cmd_lane_src_hi,
    output logic [IntervalW-1:0]                 cmd_lane_dst_lo,
    output logic [IntervalW-1:0]                 cmd_lane_dst_hi,
    output lane_strobe_t                         cmd_lane_strobe,
    output logic [NumTiles-1:0][TileChunks-1:0]  cmd_seq_select,
    output seq_start_t                           cmd_seq_start,
    input  logic                                 seq_cmd_done,
    input  logic                                 lane_cmd_busy,

    // Records, TCAM, boundaries, actions and counters
    output record_wr_t                           cmd_resolve_record_wr,
    output record_rd_t                           engine_resolve_record_rd,
    input  record_rsp_t                          resolve_engine_record_rsp,
    output logic                                 engine_tcam_rd_en,
    output logic [TcamIdxW-1:0]                  engine_tcam_rd_entry,
    input  tcam_rsp_t                            tcam_engine_rsp,
    output bound_req_t                           cmd_range_req,
    input  bound_rsp_t                           range_engine_rsp,
    output action_wr_t                           engine_action_wr,
    input  logic                                 action_engine_wr_take,
    output logic                                 engine_action_default_wr,
    output action_t                              engine_action_default,
    output counter_req_t                         engine_counter_req,
    input  logic                                 counter_engine_req_take,
    input  counter_rsp_t                         counter_engine_rsp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Positions      = GangTiles;
  localparam int unsigned SlotTrackDepth = StageCounter + 1;

  localparam logic [Slots-1:0][SigW-1:0] SlotSigs = build_slot_sigs();

  // ==========================================================================
  // Command latch
  // ==========================================================================

  cmd_state_e          state_q;
  cmd_image_t          cmd_q;
  cmd_head_t           head;
  rule_key_t           key;
  logic [RuleIdW-1:0]  rule_id;
  logic [TileIdW-1:0]  cmd_tile;
  tile_place_t         cmd_place;
  logic [SlotW-1:0]    cmd_slot;
  logic [TcamIdxW-1:0] tcam_entry;
  logic                active_bank;
  status_e             status_q;
  logic                settle_q;

  assign head         = cmd_head_t'(cmd_q.word[CmdWordHead]);
  assign key          = cmd_rule_key(cmd_q);
  assign rule_id      = head.rule_id;
  assign cmd_tile     = rule_id[RuleIdW-1 -: TileIdW];
  assign cmd_place    = tile_place(cmd_tile);
  assign cmd_slot     = rule_id[SlotW-1:0];
  assign tcam_entry   = TcamIdxW'(32'(rule_id) - TcamRuleBase);
  assign active_bank  = !shadow_bank;

  // ==========================================================================
  // Slot tracking for read-and-clear
  // ==========================================================================

  // One bit per stage up to the counter stage, shifted with the stage
  // enable. A read and clear must not ask for its slot while an earlier
  // engine slot can still take its counter request.
  logic [SlotTrackDepth-1:0] slot_track_q;
  logic                      slots_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_track_q <= '0;
    end else if (pipe_en) begin
      slot_track_q <= {slot_track_q[SlotTrackDepth-2:0], ingress_engine_slot_grant};
    end
  end

  assign slots_in_flight = slot_track_q != '0;

  // ==========================================================================
  // Decode and checks
  // ==========================================================================

  logic         cmd_error_q;
  slot_record_t record_active_q;
  slot_record_t record_shadow_q;
  logic         record_error_q;
  logic         range_error_q;
  logic         range_off_q;
  cmd_state_e   decode_state;
  status_e      decode_status;
  logic         decode_default;
  logic         decode_ipv6;
  cmd_state_e   check_state;
  status_e      check_status;

  dacl_update_decode #(
      .NumTiles    (NumTiles),
      .TcamEntries (TcamEntries)
  ) u_decode (
      .cmd_decode_image         (cmd_q),
      .cmd_decode_error         (cmd_error_q),
      .shadow_bank              (shadow_bank),
      .profile_decode_value     (profile_cmd_value),
      .profile_decode_bad       (profile_cmd_bad),
      .cmd_decode_record_shadow (record_shadow_q),
      .cmd_decode_record_error  (record_error_q),
      .cmd_decode_range_error   (range_error_q),
      .cmd_decode_range_off     (range_off_q),
      .decode_cmd_state         (decode_state),
      .decode_cmd_status        (decode_status),
      .decode_cmd_default       (decode_default),
      .decode_cmd_ipv6          (decode_ipv6),
      .check_cmd_state          (check_state),
      .check_cmd_status         (check_status)
  );

  // ==========================================================================
  // Unit starts and strobes
  // ==========================================================================

  logic resync_pending_q;
  logic decode_go;

  // A command taken in the cycle that ends the engine's own resync waits in
  // decode while the epoch controller is still in its resync, so that it
  // cannot write a slot record under the resolver's master resync. The pop
  // is not held, so a command behind a commit loses no cycle when the
  // resolver has finished first.
  assign decode_go = state_q == S_DECODE && !epoch_unit_resync_busy;

  assign cmd_vector_start  = state_q == S_CHECK && check_state == S_VECTOR;
  assign cmd_tcam_start    = state_q == S_TCAM_WAIT && tcam_engine_rsp.valid &&
                             head.opcode != OP_READ_COUNTERS;
  assign cmd_bound_start   = decode_go && decode_state == S_BOUND;
  assign cmd_profile_start = decode_go && decode_state == S_PROFILE;

  assign cmd_profile_resync = state_q == S_RESYNC_WAIT && resync_pending_q;

  always_comb begin
    cmd_lane_strobe        = '0;
    cmd_lane_strobe.resync = state_q == S_RESYNC && !settle_q;
    cmd_seq_start          = '{valid: state_q == S_RESYNC && !settle_q, kind: SEQ_RESYNC,
                               first: '0, last: TableAddrW'(TableWords - 1), down: 1'b0};
  end

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  tcam_bank_bits_t            tcam_active_q;
  tcam_bank_bits_t            tcam_shadow_q;
  logic                       tcam_active_error_q;
  logic                       tcam_shadow_error_q;
  logic [EpochW-1:0]          epoch_q;
  logic [SeqW-1:0]            cpl_seq_q;
  logic                       cpl_seq_valid_q;
  logic [1:0]                 cpl_gen_q;
  logic [1:0][PktCountW-1:0]  cpl_packets_q;
  logic [1:0][ByteCountW-1:0] cpl_bytes_q;
  logic                       action_pending_q;
  logic                       counter_pending_q;
  logic                       slot_wanted_q;
  logic                       commit_req_q;
  logic                       resync_done_q;
  logic                       default_wr_q;
  logic                       delete_q;
  logic                       pop_q;
  logic                       push_q;
  cpl_image_t                 cpl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                  <= S_INIT;
      cmd_q                    <= '0;
      status_q                 <= ST_DONE;
      settle_q                 <= 1'b0;
      cmd_lane_active          <= '0;
      cmd_lane_mode            <= 1'b0;
      cmd_lane_target          <= '0;
      cmd_lane_match_en        <= 1'b0;
      cmd_lane_purge_en        <= 1'b0;
      cmd_lane_ipv6            <= 1'b0;
      cmd_lane_slot            <= '0;
      cmd_lane_slot_sig        <= '0;
      cmd_lane_src_lo          <= '0;
      cmd_lane_src_hi          <= '0;
      cmd_lane_dst_lo          <= '0;
      cmd_lane_dst_hi          <= '0;
      cmd_seq_select           <= '0;
      record_active_q          <= '0;
      record_shadow_q          <= '0;
      record_error_q           <= 1'b0;
      tcam_active_q            <= '0;
      tcam_shadow_q            <= '0;
      tcam_active_error_q      <= 1'b0;
      tcam_shadow_error_q      <= 1'b0;
      range_error_q            <= 1'b0;
      range_off_q              <= 1'b0;
      cmd_error_q              <= 1'b0;
      epoch_q                  <= '0;
      cpl_seq_q                <= '0;
      cpl_seq_valid_q          <= 1'b0;
      cpl_gen_q                <= '0;
      cpl_packets_q            <= '0;
      cpl_bytes_q              <= '0;
      resync_pending_q         <= 1'b0;
      action_pending_q         <= 1'b0;
      counter_pending_q        <= 1'b0;
      slot_wanted_q            <= 1'b0;
      commit_req_q             <= 1'b0;
      resync_done_q            <= 1'b0;
      default_wr_q             <= 1'b0;
      delete_q                 <= 1'b0;
      pop_q                    <= 1'b0;
      push_q                   <= 1'b0;
      cpl_q                    <= '0;
      cmd_resolve_record_wr    <= '0;
      engine_resolve_record_rd <= '0;
      engine_tcam_rd_en        <= 1'b0;
      engine_tcam_rd_entry     <= '0;
      cmd_range_req            <= '0;
      engine_action_wr         <= '0;
      engine_action_default    <= '0;
      engine_counter_req       <= '0;
    end else begin
      settle_q                 <= 1'b0;
      pop_q                    <= 1'b0;
      push_q                   <= 1'b0;
      resync_done_q            <= 1'b0;
      default_wr_q             <= 1'b0;
      cmd_resolve_record_wr    <= '0;
      engine_resolve_record_rd <= '0;
      engine_tcam_rd_en        <= 1'b0;
      cmd_range_req            <= '0;

      if (epoch_engine_resync_start) begin
        resync_pending_q <= 1'b1;
      end

      // Action and counter requests wait for their maintenance slot
      if (action_engine_wr_take) begin
        engine_action_wr <= '0;
        action_pending_q <= 1'b0;
      end
      if (counter_engine_req_take) begin
        engine_counter_req <= '0;
        counter_pending_q  <= 1'b0;
      end
      if (vector_cmd_action.valid) begin
        engine_action_wr <= vector_cmd_action;
        action_pending_q <= 1'b1;
      end
      if (vector_cmd_counter.valid) begin
        engine_counter_req <= vector_cmd_counter;
        counter_pending_q  <= 1'b1;
      end
      if (tcam_cmd_action.valid) begin
        engine_action_wr <= tcam_cmd_action;
        action_pending_q <= 1'b1;
      end
      if (tcam_cmd_counter.valid) begin
        engine_counter_req <= tcam_cmd_counter;
        counter_pending_q  <= 1'b1;
      end

      // Lane selection of the boundary and profile commands
      if (bound_cmd_lane_set.active_set) begin
        cmd_lane_active <= bound_cmd_lane_set.active;
      end
      if (bound_cmd_lane_set.target_set) begin
        cmd_lane_target <= bound_cmd_lane_set.target;
      end
      if (bound_cmd_select_set) begin
        cmd_seq_select <= bound_cmd_select;
      end
      if (profile_cmd_lane_set.active_set) begin
        cmd_lane_active <= profile_cmd_lane_set.active;
      end
      if (profile_cmd_select_set) begin
        cmd_seq_select <= profile_cmd_select;
      end

      unique case (state_q)
        S_INIT: begin
          if (lane_cmd_init_done) begin
            state_q <= S_IDLE;
          end
        end

        // ------------------------------------------------------------------
        // Fetch and decode
        // ------------------------------------------------------------------
        S_IDLE: begin
          cmd_lane_mode   <= 1'b0;
          cmd_lane_active <= '0;
          if (queue_engine_cmd_valid && !init_busy && !pop_q && !rebuild_cmd_hold) begin
            cmd_q           <= queue_engine_cmd;
            pop_q           <= 1'b1;
            cmd_error_q     <= queue_engine_cmd_uncorrectable;
            cpl_seq_valid_q <= 1'b0;
            cpl_gen_q       <= '0;
            cpl_packets_q   <= '0;
            cpl_bytes_q     <= '0;
            record_error_q  <= 1'b0;
            tcam_active_error_q <= 1'b0;
            tcam_shadow_error_q <= 1'b0;
            range_error_q   <= 1'b0;
            range_off_q     <= 1'b0;
            delete_q        <= 1'b0;
            state_q         <= S_DECODE;
          end
        end

        S_DECODE: begin
          if (decode_go) begin
            cmd_lane_slot     <= cmd_slot;
            cmd_lane_slot_sig <= SlotSigs[cmd_slot];
            cmd_lane_target   <= cmd_place.gang;
            delete_q          <= !cmd_error_q && head.opcode == OP_DELETE;
            if (decode_state == S_REC_READ &&
                (head.opcode == OP_INSERT || head.opcode == OP_DELETE)) begin
              cmd_lane_ipv6 <= decode_ipv6;
            end
            if (decode_default) begin
              default_wr_q          <= 1'b1;
              engine_action_default <= action_t'(cmd_q.word[CmdWordAction]);
            end
            if (decode_state == S_CPL) begin
              status_q <= decode_status;
            end
            state_q <= decode_state;
          end
        end

        // ------------------------------------------------------------------
        // Record and TCAM reads
        // ------------------------------------------------------------------
        S_REC_READ: begin
          engine_resolve_record_rd <= '{rd_en: 1'b1, tile: cmd_tile, slot: cmd_slot};
          state_q <= S_REC_WAIT;
        end

        S_REC_WAIT: begin
          if (resolve_engine_record_rsp.valid) begin
            record_active_q <= resolve_engine_record_rsp.bank[active_bank];
            record_shadow_q <= resolve_engine_record_rsp.bank[shadow_bank];
            record_error_q  <= resolve_engine_record_rsp.uncorrectable;
            cpl_gen_q       <= {resolve_engine_record_rsp.bank[shadow_bank].counter_gen,
                                resolve_engine_record_rsp.bank[active_bank].counter_gen};
            unique case (head.opcode)
              OP_INSERT: begin
                state_q <= S_RANGE_SRC;
              end
              OP_READ_COUNTERS: begin
                state_q <= S_COUNT_QUIET;
              end
              default: begin
                state_q <= S_CHECK;
              end
            endcase
          end
        end

        S_TCAM_READ: begin
          engine_tcam_rd_en    <= 1'b1;
          engine_tcam_rd_entry <= tcam_entry;
          state_q              <= S_TCAM_WAIT;
        end

        S_TCAM_WAIT: begin
          if (tcam_engine_rsp.valid) begin
            tcam_active_q <= tcam_engine_rsp.bank[active_bank];
            tcam_shadow_q <= tcam_engine_rsp.bank[shadow_bank];
            tcam_active_error_q <= tcam_engine_rsp.uncorrectable[active_bank];
            tcam_shadow_error_q <= tcam_engine_rsp.uncorrectable[shadow_bank];
            cpl_gen_q     <= {tcam_engine_rsp.bank[shadow_bank].counter_gen,
                              tcam_engine_rsp.bank[active_bank].counter_gen};
            state_q       <= (head.opcode == OP_READ_COUNTERS) ? S_COUNT_QUIET : S_TCAM_WRITE;
          end
        end

        // ------------------------------------------------------------------
        // Port range translation
        // ------------------------------------------------------------------
        S_RANGE_SRC: begin
          cmd_range_req <= '{valid: 1'b1, op: BOUND_TRANSLATE, field: PORT_FIELD_SRC,
                             value: key.src_port_lo, value_hi: key.src_port_hi};
          state_q <= S_RANGE_SRC_WAIT;
        end

        S_RANGE_SRC_WAIT: begin
          if (range_engine_rsp.valid) begin
            cmd_lane_src_lo <= range_engine_rsp.lo_index;
            cmd_lane_src_hi <= range_engine_rsp.hi_index;
            range_off_q     <= !range_engine_rsp.on_boundaries;
            range_error_q   <= range_engine_rsp.uncorrectable;
            state_q         <= S_RANGE_DST;
          end
        end

        S_RANGE_DST: begin
          cmd_range_req <= '{valid: 1'b1, op: BOUND_TRANSLATE, field: PORT_FIELD_DST,
                             value: key.dst_port_lo, value_hi: key.dst_port_hi};
          state_q <= S_RANGE_DST_WAIT;
        end

        S_RANGE_DST_WAIT: begin
          if (range_engine_rsp.valid) begin
            cmd_lane_dst_lo <= range_engine_rsp.lo_index;
            cmd_lane_dst_hi <= range_engine_rsp.hi_index;
            if (!range_engine_rsp.on_boundaries) begin
              range_off_q <= 1'b1;
            end
            if (range_engine_rsp.uncorrectable) begin
              range_error_q <= 1'b1;
            end
            state_q <= S_CHECK;
          end
        end

        // ------------------------------------------------------------------
        // Checks and dispatch
        // ------------------------------------------------------------------
        S_CHECK: begin
          if (check_state == S_CPL) begin
            status_q <= check_status;
          end
          if (check_state == S_VECTOR) begin
            cmd_lane_match_en <= head.opcode == OP_INSERT;
            cmd_lane_purge_en <= head.opcode == OP_DELETE || record_shadow_q.stale;
          end
          if (check_state == S_MODIFY) begin
            engine_action_wr <= '{valid: 1'b1, rule_id: rule_id,
                                  column: !record_active_q.action_col,
                                  action: action_t'(cmd_q.word[CmdWordAction])};
            action_pending_q <= 1'b1;
          end
          for (int position = 0; position < Positions; position++) begin
            if (cmd_lane_ipv6 || 2'(position) == cmd_place.position) begin
              for (int chunk = 0; chunk < TileChunks; chunk++) begin
                cmd_lane_active[position][chunk] <= 32'(position) < NumTiles;
              end
            end
          end
          cmd_lane_mode <= 1'b1;
          state_q       <= check_state;
        end

        S_VECTOR: begin
          if (vector_cmd_done) begin
            status_q <= vector_cmd_status;
            state_q  <= S_CPL;
          end
        end

        S_MODIFY: begin
          if (!action_pending_q) begin
            cmd_resolve_record_wr <= '{wr_en: 1'b1, tile: cmd_tile, slot: cmd_slot,
                                       record: '{valid: 1'b1, stale: 1'b0,
                                                 prio: record_shadow_q.prio,
                                                 action_col: !record_active_q.action_col,
                                                 counter_gen: record_shadow_q.counter_gen}};
            status_q <= ST_DONE;
            state_q  <= S_CPL;
          end
        end

        S_TCAM_WRITE: begin
          if (tcam_cmd_done) begin
            status_q <= tcam_cmd_status;
            state_q  <= S_CPL;
          end
        end

        S_BOUND: begin
          if (bound_cmd_done) begin
            status_q <= bound_cmd_status;
            state_q  <= S_CPL;
          end
        end

        S_PROFILE: begin
          if (profile_cmd_done) begin
            status_q <= ST_DONE;
            state_q  <= S_CPL;
          end
        end

        // ------------------------------------------------------------------
        // Commit and resync
        // ------------------------------------------------------------------
        S_COMMIT_REQ: begin
          commit_req_q <= 1'b1;
          state_q      <= S_COMMIT_WAIT;
        end

        S_COMMIT_WAIT: begin
          if (epoch_engine_commit_done) begin
            commit_req_q    <= 1'b0;
            epoch_q         <= epoch_engine_commit_epoch;
            cpl_seq_q       <= epoch_engine_commit_seq;
            cpl_seq_valid_q <= 1'b1;
            status_q        <= ST_DONE;
            state_q         <= S_CPL;
          end
        end

        S_RESYNC_WAIT: begin
          if (resync_pending_q) begin
            resync_pending_q <= 1'b0;
            cmd_seq_select   <= '1;
            state_q          <= S_RESYNC;
          end
        end

        S_RESYNC: begin
          state_q  <= S_RESYNC_DRAIN;
          settle_q <= 1'b1;
        end

        S_RESYNC_DRAIN: begin
          if (!settle_q && seq_cmd_done && !lane_cmd_busy) begin
            resync_done_q  <= 1'b1;
            cmd_seq_select <= '0;
            state_q        <= S_IDLE;
          end
        end

        // ------------------------------------------------------------------
        // Read and clear counters
        // ------------------------------------------------------------------
        S_COUNT_QUIET: begin
          if (record_error_q || tcam_active_error_q || tcam_shadow_error_q) begin
            status_q <= ST_UNCORRECTABLE;
            state_q  <= S_CPL;
          end else if (!slots_in_flight && !ingress_engine_slot_grant) begin
            slot_wanted_q <= 1'b1;
            state_q       <= S_COUNT_SLOT;
          end
        end

        S_COUNT_SLOT: begin
          if (ingress_engine_slot_grant) begin
            slot_wanted_q      <= 1'b0;
            cpl_seq_q          <= ingress_regs_hdr_seq;
            cpl_seq_valid_q    <= 1'b1;
            engine_counter_req <= '{valid: 1'b1, read_clear: 1'b1, rule_id: rule_id,
                                    column: 1'b0};
            counter_pending_q  <= 1'b1;
            state_q            <= S_COUNT_TAKE;
          end
        end

        S_COUNT_TAKE: begin
          if (!counter_pending_q) begin
            state_q <= S_COUNT_WAIT;
          end
        end

        S_COUNT_WAIT: begin
          if (counter_engine_rsp.valid) begin
            cpl_packets_q <= counter_engine_rsp.packets;
            cpl_bytes_q   <= counter_engine_rsp.bytes;
            status_q      <= counter_engine_rsp.uncorrectable ? ST_UNCORRECTABLE : ST_DONE;
            state_q       <= S_CPL;
          end
        end

        // ------------------------------------------------------------------
        // Completion
        // ------------------------------------------------------------------
        S_CPL: begin
          cmd_lane_mode     <= 1'b0;
          cmd_lane_active   <= '0;
          cmd_lane_match_en <= 1'b0;
          cmd_lane_purge_en <= 1'b0;
          cmd_seq_select    <= '0;
          if (!queue_engine_cpl_full && !push_q) begin
            cpl_q <= '0;
            cpl_q.word[CplWordHead] <= 32'(cpl_head_t'{valid: 1'b1, reserved_hi: '0,
                                                        rule_id: rule_id, reserved_mid: '0,
                                                        opcode: head.opcode,
                                                        reserved_lo: '0, status: status_q});
            cpl_q.word[CplWordSeq]     <= cpl_seq_valid_q ? cpl_seq_q : ingress_regs_hdr_seq;
            cpl_q.word[CplWordInfo]    <= {22'd0,
                                           (head.opcode == OP_READ_COUNTERS) ? cpl_gen_q : 2'b00,
                                           epoch_q};
            cpl_q.word[CplWordPkts0]   <= cpl_packets_q[0];
            cpl_q.word[CplWordBytes0]  <= cpl_bytes_q[0][31:0];
            cpl_q.word[CplWordBytesHi] <= {cpl_bytes_q[1][47:32], cpl_bytes_q[0][47:32]};
            cpl_q.word[CplWordPkts1]   <= cpl_packets_q[1];
            cpl_q.word[CplWordBytes1]  <= cpl_bytes_q[1][31:0];
            push_q  <= 1'b1;

            // A commit refused for its image never flipped the epoch, so no
            // resync follows and the engine returns to idle.
            state_q <= (head.opcode == OP_COMMIT && !cmd_error_q) ? S_RESYNC_WAIT : S_IDLE;
          end
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign engine_queue_cmd_pop     = pop_q;
  assign engine_queue_cpl_push    = push_q;
  assign engine_queue_cpl         = cpl_q;
  assign engine_epoch_commit_req  = commit_req_q;
  assign engine_epoch_resync_done = resync_done_q;
  assign engine_action_default_wr = default_wr_q;
  assign cmd_regs_busy            = state_q != S_IDLE && state_q != S_INIT;
  assign cmd_ingress_slot_req     = action_pending_q || counter_pending_q || slot_wanted_q;

  assign cmd_unit_image             = cmd_q;
  assign cmd_unit_delete            = delete_q;
  assign cmd_unit_record_active     = record_active_q;
  assign cmd_unit_record_shadow     = record_shadow_q;
  assign cmd_unit_tcam_active       = tcam_active_q;
  assign cmd_unit_tcam_shadow       = tcam_shadow_q;
  assign cmd_unit_tcam_active_error = tcam_active_error_q;
  assign cmd_unit_tcam_shadow_error = tcam_shadow_error_q;
  assign cmd_unit_action_pending    = action_pending_q;
  assign cmd_unit_counter_pending   = counter_pending_q;

  logic unused_bits;
  assign unused_bits = ^{head.reserved_hi, head.reserved_lo, head.field_dst, key.src_value,
                         key.src_mask, key.dst_value, key.dst_mask, key.proto_value,
                         key.proto_mask, key.meta_value, key.meta_mask, head.ipv6, profile_cmd_lane_set.target,
                         profile_cmd_lane_set.target_set, range_engine_rsp.present,
                         range_engine_rsp.full, range_engine_rsp.position};

endmodule

// ============================================================================
// dacl_update_vector_cmd.sv : insert and purge of tile rules
// ============================================================================

module dacl_update_vector_cmd
  import dacl_pkg::*;
  import dacl_update_pkg::*;
  import dacl_update_lane_pkg::RereadRounds;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                                         clk,
    input  logic                                         rst_n,

    // Command unit
    input  logic                                         cmd_vector_start,
    input  logic                                         cmd_vector_delete,
    input  cmd_image_t                                   cmd_vector_image,
    input  slot_record_t                                 cmd_vector_record_active,
    input  slot_record_t                                 cmd_vector_record_shadow,
    input  logic                                         cmd_vector_action_pending,
    input  logic                                         cmd_vector_counter_pending,
    output logic                                         vector_cmd_done,
    output status_e                                      vector_cmd_status,
    output action_wr_t                                   vector_cmd_action,
    output counter_req_t                                 vector_cmd_counter,

    // Lanes and table sequencer
    input  logic                                         lane_vector_busy,
    input  logic                                         lane_vector_done,
    input  logic                                         lane_vector_fail,
    input  logic                                         lane_vector_error,
    input  logic                                         lane_vector_reread,
    input  logic                                         seq_vector_done,
    input  logic         [GangTiles-1:0][TileChunks-1:0] lane_vector_active,
    input  logic         [1:0]                           lane_vector_target,
    input  chunk_rsp_t   [NumTiles-1:0][TileChunks-1:0]  tile_vector_chunk_rsp,
    output lane_strobe_t                                 vector_lane_strobe,
    output logic                                         vector_lane_greedy,
    output seq_start_t                                   vector_seq_start,
    output logic                                         vector_ingress_slot_req,

    // Slot records
    output record_wr_t                                   vector_resolve_record_wr
);

  // ==========================================================================
  // Command fields
  // ==========================================================================

  typedef enum logic [3:0] {
    V_IDLE,
    V_DELETE_MARK,
    V_WALK,
    V_WALK_WAIT,
    V_REPAIR_WAIT,
    V_REREAD,
    V_REFUSE,
    V_VECTOR,
    V_BUDGET,
    V_FILL,
    V_REWRITE,
    V_REWRITE_WAIT,
    V_WRITEBACK,
    V_WRITEBACK_WAIT,
    V_FINISH
  } state_e;

  state_e             state_q;
  status_e            status_q;
  logic               settle_q;
  logic               greedy_q;
  cmd_head_t          head;
  logic [RuleIdW-1:0] rule_id;
  logic [TileIdW-1:0] cmd_tile;
  logic [SlotW-1:0]   cmd_slot;
  logic               delete_cmd;
  slot_record_t       record_active;
  slot_record_t       record_shadow;

  assign head          = cmd_head_t'(cmd_vector_image.word[CmdWordHead]);
  assign rule_id       = head.rule_id;
  assign cmd_tile      = rule_id[RuleIdW-1 -: TileIdW];
  assign cmd_slot      = rule_id[SlotW-1:0];
  assign delete_cmd      = cmd_vector_delete;
  assign record_active = cmd_vector_record_active;
  assign record_shadow = cmd_vector_record_shadow;

  // ==========================================================================
  // Walk words answered during a rebuild
  // ==========================================================================

  // The lanes keep the words their walk read uncorrectable while the tile's
  // repair was busy. After the walk, each round waits for every repair of
  // the walked chunks to end and reads the kept words again. A round takes
  // the strobe cycle, the second read, the answers and the lanes' register
  // stage, and the lanes' kept words and errors are known in its fifth
  // cycle.
  localparam logic [2:0] RereadLast = 3'd4;

  logic       repair_busy;
  logic [1:0] retry_count_q;
  logic [2:0] reread_age_q;

  always_comb begin
    repair_busy = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int chunk = 0; chunk < TileChunks; chunk++) begin
        if (32'(lane_vector_target) == tile / GangTiles &&
            lane_vector_active[tile%GangTiles][chunk]) begin
          repair_busy = repair_busy || tile_vector_chunk_rsp[tile][chunk].repair_busy;
        end
      end
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  always_comb begin
    vector_cmd_done   = 1'b0;
    vector_cmd_status = status_q;
    unique case (state_q)
      V_BUDGET: begin
        vector_cmd_done   = lane_vector_error || (lane_vector_fail && !delete_cmd);
        vector_cmd_status = !lane_vector_error ? ST_NO_VECTOR_SPACE :
                            delete_cmd           ? ST_DONE_STALE : ST_UNCORRECTABLE;
      end
      V_REFUSE: begin
        vector_cmd_done   = 1'b1;
        vector_cmd_status = delete_cmd ? ST_DONE_STALE : ST_UNCORRECTABLE;
      end
      V_FILL: begin
        vector_cmd_done   = settle_q && lane_vector_done && !delete_cmd &&
                            (lane_vector_error || lane_vector_fail);
        vector_cmd_status = ST_UNCORRECTABLE;
      end
      V_FINISH: begin
        vector_cmd_done = !cmd_vector_action_pending && !cmd_vector_counter_pending;
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Lane strobes and requests
  // ==========================================================================

  logic budget_pass;

  assign budget_pass = state_q == V_BUDGET && !lane_vector_error && !lane_vector_fail;

  always_comb begin
    vector_lane_strobe           = '0;
    vector_lane_strobe.load      = state_q == V_WALK && !settle_q;
    vector_lane_strobe.reread    = state_q == V_REREAD && reread_age_q == '0;
    vector_lane_strobe.vec_start = state_q == V_VECTOR && !settle_q;
    vector_lane_strobe.vec_fill  = state_q == V_FILL && !settle_q;
    vector_lane_strobe.discard   = state_q == V_REFUSE ||
                                   state_q == V_BUDGET &&
                                   (lane_vector_error || (lane_vector_fail && !delete_cmd));
    vector_lane_strobe.writeback = state_q == V_WRITEBACK && !settle_q;
  end

  assign vector_seq_start = '{
      valid: (state_q == V_WALK || state_q == V_REWRITE) && !settle_q,
      kind: (state_q == V_REWRITE) ? SEQ_REWRITE : SEQ_WALK,
      first: '0,
      last: TableAddrW'(TableWords - 1),
      down: 1'b0
  };

  // Action and counter of the new rule, written when the budget holds
  assign vector_cmd_action  = '{valid: budget_pass && !delete_cmd, rule_id: rule_id,
                                column: !record_active.action_col,
                                action: action_t'(cmd_vector_image.word[CmdWordAction])};
  assign vector_cmd_counter = '{valid: budget_pass && !delete_cmd, read_clear: 1'b0,
                                rule_id: rule_id, column: !record_active.counter_gen};

  assign vector_lane_greedy      = greedy_q;
  assign vector_ingress_slot_req = state_q == V_VECTOR || state_q == V_FILL ||
                                   (state_q == V_WALK_WAIT && lane_vector_reread) ||
                                   state_q == V_REREAD ||
                                   state_q == V_REPAIR_WAIT;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                  <= V_IDLE;
      status_q                 <= ST_DONE;
      settle_q                 <= 1'b0;
      greedy_q                 <= 1'b0;
      retry_count_q            <= '0;
      reread_age_q             <= '0;
      vector_resolve_record_wr <= '0;
    end else begin
      settle_q                 <= 1'b0;
      vector_resolve_record_wr <= '0;

      unique case (state_q)
        V_IDLE: begin
          if (cmd_vector_start) begin
            greedy_q      <= 1'b0;
            retry_count_q <= '0;
            state_q       <= delete_cmd ? V_DELETE_MARK : V_WALK;
          end
        end

        V_DELETE_MARK: begin
          vector_resolve_record_wr <= '{wr_en: 1'b1, tile: cmd_tile, slot: cmd_slot,
                                        record: '{valid: 1'b0, stale: 1'b1,
                                                  prio: record_shadow.prio,
                                                  action_col: record_shadow.action_col,
                                                  counter_gen: record_shadow.counter_gen}};
          state_q <= V_WALK;
        end

        // ------------------------------------------------------------------
        // Walk and vector phase
        // ------------------------------------------------------------------
        V_WALK: begin
          state_q  <= V_WALK_WAIT;
          settle_q <= 1'b1;
        end

        V_WALK_WAIT: begin
          if (!settle_q && seq_vector_done && !lane_vector_busy) begin
            state_q <= lane_vector_reread ? V_REPAIR_WAIT :
                       lane_vector_error  ? V_REFUSE : V_VECTOR;
          end
        end

        // The tile reads the lookup copy only in a maintenance slot, so
        // slots are requested until every rebuild has ended. The lanes then
        // read their kept words again, without a load or a second walk.
        V_REPAIR_WAIT: begin
          if (!repair_busy) begin
            retry_count_q <= retry_count_q + 1'b1;
            reread_age_q  <= '0;
            state_q       <= V_REREAD;
          end
        end

        // A lane still keeps a word only when its answer came during a
        // repair again, which the lanes allow in every round but the last
        V_REREAD: begin
          if (reread_age_q != RereadLast) begin
            reread_age_q <= reread_age_q + 1'b1;
          end else if (lane_vector_reread && 32'(retry_count_q) < RereadRounds) begin
            state_q <= V_REPAIR_WAIT;
          end else begin
            state_q <= lane_vector_error ? V_REFUSE : V_VECTOR;
          end
        end

        // A read error of the walk or its rounds refuses the command here.
        // Every lane is still idle in its vector sequence, where the discard
        // only clears the allocation and fill flags.
        V_REFUSE: begin
          state_q <= V_IDLE;
        end

        V_VECTOR: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (lane_vector_done) begin
            state_q <= V_BUDGET;
          end else begin
            settle_q <= 1'b1;
          end
        end

        // A purge that does not fit whole in every lane is filled as a
        // partial purge instead
        V_BUDGET: begin
          if (vector_cmd_done) begin
            state_q <= V_IDLE;
          end else if (lane_vector_fail) begin
            status_q <= ST_DONE_STALE;
            greedy_q <= 1'b1;
            state_q  <= V_FILL;
          end else begin
            status_q <= ST_DONE;
            state_q  <= V_FILL;
          end
        end

        V_FILL: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (!lane_vector_done) begin
            settle_q <= 1'b1;
          end else if (vector_cmd_done) begin
            state_q <= V_IDLE;
          end else begin
            if (lane_vector_error || lane_vector_fail) begin
              status_q <= ST_DONE_STALE;
            end
            state_q <= V_REWRITE;
          end
        end

        // ------------------------------------------------------------------
        // Table rewrite and lane writeback
        // ------------------------------------------------------------------
        V_REWRITE: begin
          state_q  <= V_REWRITE_WAIT;
          settle_q <= 1'b1;
        end

        V_REWRITE_WAIT: begin
          if (!settle_q && seq_vector_done) begin
            state_q <= V_WRITEBACK;
          end
        end

        V_WRITEBACK: begin
          state_q  <= V_WRITEBACK_WAIT;
          settle_q <= 1'b1;
        end

        V_WRITEBACK_WAIT: begin
          if (!settle_q && !lane_vector_busy) begin
            state_q <= V_FINISH;
          end
        end

        V_FINISH: begin
          if (vector_cmd_done) begin
            vector_resolve_record_wr <= '{wr_en: 1'b1, tile: cmd_tile, slot: cmd_slot,
                                          record: delete_cmd ?
                                              '{valid: 1'b0, stale: status_q == ST_DONE_STALE,
                                                prio: record_shadow.prio,
                                                action_col: record_shadow.action_col,
                                                counter_gen: record_shadow.counter_gen} :
                                              '{valid: 1'b1, stale: 1'b0,
                                                prio: cmd_vector_image.word[CmdWordArg][PrioW-1:0],
                                                action_col: !record_active.action_col,
                                                counter_gen: !record_active.counter_gen}};
            state_q <= V_IDLE;
          end
        end

        default: begin
          state_q <= V_IDLE;
        end
      endcase
    end
  end

  logic unused_bits;
  assign unused_bits = ^{head.reserved_hi, head.reserved_lo, head.field_dst, head.ipv6,
                         head.opcode, record_active.valid, record_active.stale,
                         record_active.prio, record_shadow.valid, record_shadow.stale,
                         tile_vector_chunk_rsp};

endmodule

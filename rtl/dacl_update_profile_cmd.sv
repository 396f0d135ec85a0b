// ============================================================================
// dacl_update_profile_cmd.sv : profile assignment and tile clear
// ============================================================================

module dacl_update_profile_cmd
  import dacl_pkg::*;
  import dacl_update_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                                clk,
    input  logic                                rst_n,

    // Command unit
    input  logic                                cmd_profile_start,
    input  cmd_image_t                          cmd_profile_image,
    output logic                                profile_cmd_done,
    output lane_set_t                           profile_cmd_lane_set,
    output logic                                profile_cmd_select_set,
    output logic [NumTiles-1:0][TileChunks-1:0] profile_cmd_select,

    // Profile store and slot records
    output logic [NumTiles-1:0]                 profile_store_wr_en,
    output record_wr_t                          profile_resolve_record_wr,

    // Lanes and table sequencer
    input  logic                                lane_profile_busy,
    input  logic                                seq_profile_done,
    output lane_strobe_t                        profile_lane_strobe,
    output seq_start_t                          profile_seq_start
);

  // ==========================================================================
  // Command fields
  // ==========================================================================

  typedef enum logic [2:0] {
    P_IDLE,
    P_CLEAR,
    P_LOAD,
    P_WB,
    P_WAIT
  } state_e;

  state_e              state_q;
  logic                settle_q;
  logic [TileIdW-1:0]  tile_q;
  logic [1:0]          tile_count_q;
  logic [SlotW-1:0]    record_index_q;
  logic                record_clear_q;
  cmd_head_t           head;
  logic [TileIdW-1:0]  cmd_tile;
  tile_place_t         cmd_place;
  logic                whole_gang;
  logic [NumTiles-1:0] profile_named;

  assign head       = cmd_head_t'(cmd_profile_image.word[CmdWordHead]);
  assign cmd_tile   = head.rule_id[RuleIdW-1 -: TileIdW];
  assign cmd_place  = tile_place(cmd_tile);
  assign whole_gang = cmd_profile_image.word[CmdWordArg][2];

  // Tiles named by the command
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_profile_named
    assign profile_named[tile] =
        (tile == 32'(cmd_tile)) ||
        (whole_gang && tile >= 32'(cmd_tile) && tile < 32'(cmd_tile) + GangTiles);
  end

  // ==========================================================================
  // Lane selection, strobes and sequencer starts
  // ==========================================================================

  always_comb begin
    profile_cmd_lane_set = '{active_set: state_q == P_CLEAR, active: '0, target_set: 1'b0,
                             target: '0};
    for (int position = 0; position < GangTiles; position++) begin
      if (whole_gang || 2'(position) == cmd_place.position) begin
        for (int chunk = 0; chunk < TileChunks; chunk++) begin
          profile_cmd_lane_set.active[position][chunk] = 32'(position) < NumTiles;
        end
      end
    end
  end

  assign profile_cmd_select_set = state_q == P_CLEAR;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_select
    assign profile_cmd_select[tile] = {TileChunks{profile_named[tile]}};
  end

  assign profile_store_wr_en = (state_q == P_CLEAR) ? profile_named : '0;

  always_comb begin
    profile_lane_strobe              = '0;
    profile_lane_strobe.load         = state_q == P_LOAD && !settle_q;
    profile_lane_strobe.writeback    = state_q == P_WB && !settle_q;
    profile_lane_strobe.clear_shadow = state_q == P_WB && !settle_q;
  end

  assign profile_seq_start = '{valid: state_q == P_CLEAR && !settle_q, kind: SEQ_CLEAR,
                               first: '0, last: TableAddrW'(TableWords - 1), down: 1'b0};

  assign profile_cmd_done = state_q == P_WAIT && !settle_q && !lane_profile_busy &&
                            seq_profile_done && !record_clear_q;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                   <= P_IDLE;
      settle_q                  <= 1'b0;
      tile_q                    <= '0;
      tile_count_q              <= '0;
      record_index_q            <= '0;
      record_clear_q            <= 1'b0;
      profile_resolve_record_wr <= '0;
    end else begin
      settle_q                  <= 1'b0;
      profile_resolve_record_wr <= '0;

      // Clear one slot record per cycle
      if (record_clear_q) begin
        profile_resolve_record_wr <= '{wr_en: 1'b1, tile: tile_q, slot: record_index_q,
                                       record: '0};
        if (record_index_q == '1) begin
          if (tile_count_q == '0) begin
            record_clear_q <= 1'b0;
          end else begin
            tile_count_q <= tile_count_q - 1'b1;
            tile_q       <= tile_q + 1'b1;
          end
        end
        record_index_q <= record_index_q + 1'b1;
      end

      unique case (state_q)
        P_IDLE: begin
          if (cmd_profile_start) begin
            state_q <= P_CLEAR;
          end
        end

        P_CLEAR: begin
          tile_q         <= cmd_tile;
          tile_count_q   <= whole_gang ? 2'd2 : 2'd0;
          record_index_q <= '0;
          record_clear_q <= 1'b1;
          state_q        <= P_LOAD;
        end

        P_LOAD: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (!lane_profile_busy) begin
            state_q <= P_WB;
          end else begin
            settle_q <= 1'b1;
          end
        end

        P_WB: begin
          state_q  <= P_WAIT;
          settle_q <= 1'b1;
        end

        P_WAIT: begin
          if (profile_cmd_done) begin
            state_q <= P_IDLE;
          end
        end

        default: begin
          state_q <= P_IDLE;
        end
      endcase
    end
  end

  logic unused_bits;
  assign unused_bits = ^{head.reserved_hi, head.reserved_lo, head.rule_id[SlotW-1:0],
                         head.field_dst, head.ipv6, head.opcode, cmd_place.gang};

endmodule

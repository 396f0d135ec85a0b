// ============================================================================
// dacl_update_decode.sv : command decode and status checks
// ============================================================================

module dacl_update_decode
  import dacl_pkg::*;
  import dacl_update_pkg::*;
#(
    parameter int unsigned NumTiles    = 12,
    parameter int unsigned TcamEntries = 64
) (
    // Command and profiles
    input  cmd_image_t                   cmd_decode_image,
    input  logic                         cmd_decode_error,
    input  logic                         shadow_bank,
    input  profile_e [1:0][NumTiles-1:0] profile_decode_value,
    input  logic     [1:0][NumTiles-1:0] profile_decode_bad,

    // Slot record and port ranges read by the command
    input  slot_record_t                 cmd_decode_record_shadow,
    input  logic                         cmd_decode_record_error,
    input  logic                         cmd_decode_range_error,
    input  logic                         cmd_decode_range_off,

    // Next step and status
    output cmd_state_e                   decode_cmd_state,
    output status_e                      decode_cmd_status,
    output logic                         decode_cmd_default,
    output logic                         decode_cmd_ipv6,
    output cmd_state_e                   check_cmd_state,
    output status_e                      check_cmd_status
);

  // ==========================================================================
  // Command fields
  // ==========================================================================

  localparam int unsigned TileRules = NumTiles * Slots;

  cmd_head_t          head;
  rule_key_t          key;
  logic [RuleIdW-1:0] rule_id;
  logic [TileIdW-1:0] cmd_tile;
  tile_place_t        cmd_place;
  logic               rule_in_tiles;
  logic               rule_in_tcam;
  logic               rule_default;
  logic               whole_gang;
  profile_e           new_profile;
  logic [31:0]        argument;
  logic               cmd_error;
  slot_record_t       record_shadow;
  logic               record_error;
  logic               range_error;
  logic               range_off;

  assign head          = cmd_head_t'(cmd_decode_image.word[CmdWordHead]);
  assign key           = cmd_rule_key(cmd_decode_image);
  assign rule_id       = head.rule_id;
  assign cmd_tile      = rule_id[RuleIdW-1 -: TileIdW];
  assign cmd_place     = tile_place(cmd_tile);
  assign rule_in_tiles = 32'(rule_id) < TileRules;
  assign rule_in_tcam  = 32'(rule_id) >= TcamRuleBase && 32'(rule_id) < TcamRuleBase + TcamEntries;
  assign rule_default  = 32'(rule_id) == DefaultRuleId;
  assign argument      = cmd_decode_image.word[CmdWordArg];
  assign whole_gang    = argument[2];
  assign new_profile   = profile_e'(argument[1:0]);
  assign cmd_error     = cmd_decode_error;
  assign record_shadow = cmd_decode_record_shadow;
  assign record_error  = cmd_decode_record_error;
  assign range_error   = cmd_decode_range_error;
  assign range_off     = cmd_decode_range_off;

  // ==========================================================================
  // Profile of the named tile
  // ==========================================================================

  profile_e   tile_profile;
  logic       tile_profile_bad;
  logic       tile_is_lead;

  assign tile_profile = (32'(cmd_tile) < NumTiles) ? profile_decode_value[shadow_bank][cmd_tile] :
                                                     PROFILE_DISABLED;

  always_comb begin
    tile_profile_bad = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (32'(cmd_tile) == tile) begin
        tile_profile_bad = profile_decode_bad[shadow_bank][tile];
      end
    end
  end

  assign tile_is_lead = cmd_place.position == 2'd0;

  // ==========================================================================
  // Decode
  // ==========================================================================

  always_comb begin
    decode_cmd_state   = S_CPL;
    decode_cmd_status  = ST_MALFORMED;
    decode_cmd_default = 1'b0;
    decode_cmd_ipv6    = head.ipv6;
    if (cmd_error) begin
      decode_cmd_status = ST_UNCORRECTABLE;
    end else begin
      unique case (head.opcode)
        OP_INSERT: begin
          if (argument[31:PrioW] != '0 ||
              (rule_in_tiles && (key.src_port_lo > key.src_port_hi ||
                                 key.dst_port_lo > key.dst_port_hi)) ||
              !(rule_in_tiles || rule_in_tcam)) begin
            decode_cmd_status = ST_MALFORMED;
          end else if (rule_in_tcam) begin
            decode_cmd_state = S_TCAM_READ;
          end else if (tile_profile_bad) begin
            decode_cmd_status = ST_UNCORRECTABLE;
          end else if (tile_profile == PROFILE_DISABLED ||
                       (tile_profile == PROFILE_IPV4 && head.ipv6) ||
                       (tile_profile == PROFILE_IPV6 && (!head.ipv6 || !tile_is_lead))) begin
            decode_cmd_status = ST_PROFILE_MISMATCH;
          end else begin
            decode_cmd_state = S_REC_READ;
          end
        end
        OP_DELETE: begin
          decode_cmd_ipv6 = tile_profile == PROFILE_IPV6;
          if (rule_in_tcam) begin
            decode_cmd_state = S_TCAM_READ;
          end else if (!rule_in_tiles) begin
            decode_cmd_status = ST_MALFORMED;
          end else if (tile_profile_bad) begin
            decode_cmd_status = ST_UNCORRECTABLE;
          end else if (tile_profile == PROFILE_DISABLED ||
                       (tile_profile == PROFILE_IPV6 && !tile_is_lead)) begin
            decode_cmd_status = ST_SLOT_EMPTY;
          end else begin
            decode_cmd_state = S_REC_READ;
          end
        end
        OP_MODIFY_ACTION: begin
          if (rule_default) begin
            decode_cmd_default = 1'b1;
            decode_cmd_status  = ST_DONE;
          end else if (rule_in_tcam) begin
            decode_cmd_state = S_TCAM_READ;
          end else if (rule_in_tiles) begin
            decode_cmd_state = S_REC_READ;
          end
        end
        OP_ADD_BOUNDARY, OP_REMOVE_BOUNDARY: begin
          if (head.opcode == OP_ADD_BOUNDARY && argument[15:0] == '0) begin
            decode_cmd_status = ST_MALFORMED;
          end else if (profile_decode_bad[shadow_bank] != '0) begin
            decode_cmd_status = ST_UNCORRECTABLE;
          end else begin
            decode_cmd_state = S_BOUND;
          end
        end
        OP_RESTORE_BOUNDARY: begin
          if (argument[31:23] != '0 || (argument[22:16] == 7'd127 && argument[15:7] != '0)) begin
            decode_cmd_status = ST_MALFORMED;
          end else begin
            decode_cmd_state = S_BOUND;
          end
        end
        OP_ASSIGN_PROFILE: begin
          if (32'(cmd_tile) >= NumTiles || argument[1:0] == 2'd3) begin
            decode_cmd_status = ST_MALFORMED;
          end else if (tile_profile_bad && !whole_gang && NumTiles >= GangTiles) begin
            decode_cmd_status = ST_UNCORRECTABLE;
          end else if ((new_profile == PROFILE_IPV6 && !whole_gang) ||
                       (whole_gang && (!tile_is_lead || 32'(cmd_tile) + GangTiles > NumTiles)) ||
                       (!whole_gang && !tile_profile_bad && tile_profile == PROFILE_IPV6)) begin
            decode_cmd_status = ST_GANG_NOT_ALIGNED;
          end else begin
            decode_cmd_state = S_PROFILE;
          end
        end
        OP_COMMIT: begin
          decode_cmd_state = S_COMMIT_REQ;
        end
        OP_READ_COUNTERS: begin
          if (rule_in_tiles) begin
            decode_cmd_state = S_REC_READ;
          end else if (rule_in_tcam) begin
            decode_cmd_state = S_TCAM_READ;
          end else if (rule_default) begin
            decode_cmd_state = S_COUNT_QUIET;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Checks before any table changes
  // ==========================================================================

  always_comb begin
    check_cmd_state  = S_CPL;
    check_cmd_status = ST_UNCORRECTABLE;
    unique case (head.opcode)
      OP_INSERT: begin
        if (!record_error && record_shadow.valid) begin
          check_cmd_status = ST_SLOT_OCCUPIED;
        end else if (range_off && !range_error) begin
          check_cmd_status = ST_RANGE_NOT_ON_BOUNDARIES;
        end else if (!record_error && !range_error) begin
          check_cmd_state = S_VECTOR;
        end
      end
      OP_DELETE: begin
        if (!record_error && !record_shadow.valid && !record_shadow.stale) begin
          check_cmd_status = ST_SLOT_EMPTY;
        end else if (!record_error) begin
          check_cmd_state = S_VECTOR;
        end
      end
      default: begin
        // Modify action of a tile rule
        if (!record_error && !record_shadow.valid) begin
          check_cmd_status = ST_SLOT_EMPTY;
        end else if (!record_error) begin
          check_cmd_state = S_MODIFY;
        end
      end
    endcase
  end


  logic unused_bits;
  assign unused_bits = ^{head.reserved_hi, head.reserved_lo, head.field_dst, key.src_value,
                         key.src_mask, key.dst_value, key.dst_mask, key.proto_value,
                         key.proto_mask, key.meta_value, key.meta_mask,
                         record_shadow.prio, record_shadow.action_col,
                         record_shadow.counter_gen, cmd_place.gang};

endmodule

// ============================================================================
// dacl_update_pkg.sv : types shared by the update engine units
// ============================================================================

package dacl_update_pkg;

  import dacl_pkg::*;

  // Table sequencer passes
  typedef enum logic [2:0] {
    SEQ_WALK,
    SEQ_REWRITE,
    SEQ_RESYNC,
    SEQ_CLEAR,
    SEQ_SCAN,
    SEQ_SHIFT_UP,
    SEQ_SHIFT_DOWN,
    SEQ_ZERO
  } seq_kind_e;

  // Match setting of one lane
  typedef struct packed {
    logic              range_mode;
    logic              range_dst;
    logic [ChunkW-1:0] value;
    logic [ChunkW-1:0] mask;
  } chunk_config_t;

  // ==========================================================================
  // Command unit handshakes
  // ==========================================================================

  // Start of one table sequencer pass
  typedef struct packed {
    logic                  valid;
    seq_kind_e             kind;
    logic [TableAddrW-1:0] first;
    logic [TableAddrW-1:0] last;
    logic                  down;
  } seq_start_t;

  // Lane phase strobes, gated per lane by its active bit
  typedef struct packed {
    logic load;
    logic reread;
    logic vec_start;
    logic vec_fill;
    logic discard;
    logic writeback;
    logic clear_shadow;
    logic adjust;
    logic resync;
  } lane_strobe_t;

  // Steps of the command sequence
  typedef enum logic [4:0] {
    S_INIT,
    S_IDLE,
    S_DECODE,
    S_REC_READ,
    S_REC_WAIT,
    S_TCAM_READ,
    S_TCAM_WAIT,
    S_RANGE_SRC,
    S_RANGE_SRC_WAIT,
    S_RANGE_DST,
    S_RANGE_DST_WAIT,
    S_CHECK,
    S_VECTOR,
    S_MODIFY,
    S_TCAM_WRITE,
    S_BOUND,
    S_PROFILE,
    S_COMMIT_REQ,
    S_COMMIT_WAIT,
    S_RESYNC_WAIT,
    S_RESYNC,
    S_RESYNC_DRAIN,
    S_COUNT_QUIET,
    S_COUNT_SLOT,
    S_COUNT_TAKE,
    S_COUNT_WAIT,
    S_CPL
  } cmd_state_e;

  // Lane selection written by the boundary and profile units
  typedef struct packed {
    logic                                 active_set;
    logic [GangTiles-1:0][TileChunks-1:0] active;
    logic                                 target_set;
    logic [1:0]                           target;
  } lane_set_t;

  // ==========================================================================
  // Command fields
  // ==========================================================================

  typedef struct packed {
    logic [AddrW-1:0]  src_value;
    logic [AddrW-1:0]  src_mask;
    logic [AddrW-1:0]  dst_value;
    logic [AddrW-1:0]  dst_mask;
    logic [PortW-1:0]  src_port_lo;
    logic [PortW-1:0]  src_port_hi;
    logic [PortW-1:0]  dst_port_lo;
    logic [PortW-1:0]  dst_port_hi;
    logic [ProtoW-1:0] proto_value;
    logic [ProtoW-1:0] proto_mask;
    logic [MetaW-1:0]  meta_value;
    logic [MetaW-1:0]  meta_mask;
  } rule_key_t;

  function automatic rule_key_t cmd_rule_key(input cmd_image_t cmd);
    rule_key_t key;
    key.src_value   = {cmd.word[CmdWordSrcValue+3], cmd.word[CmdWordSrcValue+2],
                       cmd.word[CmdWordSrcValue+1], cmd.word[CmdWordSrcValue]};
    key.src_mask    = {cmd.word[CmdWordSrcMask+3], cmd.word[CmdWordSrcMask+2],
                       cmd.word[CmdWordSrcMask+1], cmd.word[CmdWordSrcMask]};
    key.dst_value   = {cmd.word[CmdWordDstValue+3], cmd.word[CmdWordDstValue+2],
                       cmd.word[CmdWordDstValue+1], cmd.word[CmdWordDstValue]};
    key.dst_mask    = {cmd.word[CmdWordDstMask+3], cmd.word[CmdWordDstMask+2],
                       cmd.word[CmdWordDstMask+1], cmd.word[CmdWordDstMask]};
    key.src_port_lo = cmd.word[CmdWordSrcPort][15:0];
    key.src_port_hi = cmd.word[CmdWordSrcPort][31:16];
    key.dst_port_lo = cmd.word[CmdWordDstPort][15:0];
    key.dst_port_hi = cmd.word[CmdWordDstPort][31:16];
    key.proto_value = cmd.word[CmdWordProto][7:0];
    key.proto_mask  = cmd.word[CmdWordProto][15:8];
    key.meta_value  = cmd.word[CmdWordProto][31:16];
    key.meta_mask   = cmd.word[CmdWordMetaMask][15:0];
    return key;
  endfunction

  // ==========================================================================
  // Tile placement
  // ==========================================================================

  // Gang index and position in the gang of a tile number
  typedef struct packed {
    logic [1:0] gang;
    logic [1:0] position;
  } tile_place_t;

  // Codes 12 to 15 name no tile. They follow the same pattern with the gang
  // index cut to two bits, so a user that must not act on them checks the
  // code against NumTiles as well.
  function automatic tile_place_t tile_place(input logic [TileIdW-1:0] tile);
    tile_place_t place;
    unique case (tile)
      4'd0:  place = '{gang: 2'd0, position: 2'd0};
      4'd1:  place = '{gang: 2'd0, position: 2'd1};
      4'd2:  place = '{gang: 2'd0, position: 2'd2};
      4'd3:  place = '{gang: 2'd1, position: 2'd0};
      4'd4:  place = '{gang: 2'd1, position: 2'd1};
      4'd5:  place = '{gang: 2'd1, position: 2'd2};
      4'd6:  place = '{gang: 2'd2, position: 2'd0};
      4'd7:  place = '{gang: 2'd2, position: 2'd1};
      4'd8:  place = '{gang: 2'd2, position: 2'd2};
      4'd9:  place = '{gang: 2'd3, position: 2'd0};
      4'd10: place = '{gang: 2'd3, position: 2'd1};
      4'd11: place = '{gang: 2'd3, position: 2'd2};
      4'd12: place = '{gang: 2'd0, position: 2'd0};
      4'd13: place = '{gang: 2'd0, position: 2'd1};
      4'd14: place = '{gang: 2'd0, position: 2'd2};
      4'd15: place = '{gang: 2'd1, position: 2'd0};
    endcase
    return place;
  endfunction

  // ==========================================================================
  // Slot signatures
  // ==========================================================================

  // Linear signature constant of slot s, nonzero for every slot. The table
  // is built at elaboration so no multiplier reaches the netlist.
  function automatic logic [SigW-1:0] slot_sig(input int unsigned slot);
    logic [31:0]     mix;
    logic [SigW-1:0] sig;
    mix = (slot + 32'd1) * 32'h9E37_79B1;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h85EB_CA6B;
    sig = mix[31:16] ^ mix[15:0];
    return (sig == '0) ? SigW'(1) : sig;
  endfunction

  function automatic logic [Slots-1:0][SigW-1:0] build_slot_sigs();
    logic [Slots-1:0][SigW-1:0] table_sigs;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      table_sigs[slot] = slot_sig(slot);
    end
    return table_sigs;
  endfunction

endpackage

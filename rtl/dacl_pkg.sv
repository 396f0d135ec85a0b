// ============================================================================
// dacl_pkg.sv : shared widths, records and encodings
// ============================================================================

package dacl_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned MaxTiles        = 12;
  localparam int unsigned GangTiles       = 3;
  localparam int unsigned MaxGangs        = MaxTiles / GangTiles;
  localparam int unsigned TileIdW         = 4;
  localparam int unsigned Slots           = 256;
  localparam int unsigned SlotW           = 8;
  localparam int unsigned TileChunks      = 13;
  localparam int unsigned ChunkIdxW       = 4;
  localparam int unsigned ChunksV4        = 13;
  localparam int unsigned ChunksV6        = 37;
  localparam int unsigned GangChunks      = GangTiles * TileChunks;
  localparam int unsigned ChunkW          = 8;
  localparam int unsigned ChunkValues     = 256;
  localparam int unsigned TableWords      = 128;
  localparam int unsigned TableAddrW      = 7;
  localparam int unsigned VecIds          = 64;
  localparam int unsigned VecIdW          = 6;
  localparam int unsigned PrioW           = 14;
  localparam int unsigned RuleIdW         = 12;
  localparam int unsigned ActionW         = 32;
  localparam int unsigned EpochW          = 8;
  localparam int unsigned SeqW            = 32;
  localparam int unsigned MaxTcamEntries  = 64;
  localparam int unsigned TcamIdxW        = 6;
  localparam int unsigned TcamRuleBase    = 3072;
  localparam int unsigned DefaultRuleId   = 4095;
  localparam int unsigned Boundaries      = 127;
  localparam int unsigned BoundaryIdxW    = 7;
  localparam int unsigned IntervalW       = 7;
  localparam int unsigned PortW           = 16;
  localparam int unsigned AddrW           = 128;
  localparam int unsigned ProtoW          = 8;
  localparam int unsigned MetaW           = 16;
  localparam int unsigned InPortW         = 5;
  localparam int unsigned FrameLenW       = 16;
  localparam int unsigned TcamKeyW        = 312;
  localparam int unsigned HdrBytes        = 128;
  localparam int unsigned HdrW            = HdrBytes * 8;
  localparam int unsigned HdrUserW        = 24;
  localparam int unsigned ResultW         = 64;
  localparam int unsigned SigW            = 16;
  localparam int unsigned RefCountW       = 9;
  localparam int unsigned PktCountW       = 32;
  localparam int unsigned ByteCountW      = 48;
  localparam int unsigned QueueDepth      = 64;
  localparam int unsigned QueueLevelW     = 7;
  localparam int unsigned CmdWords        = 32;
  localparam int unsigned CplWords        = 8;
  localparam int unsigned CmdW            = CmdWords * 32;
  localparam int unsigned CplW            = CplWords * 32;
  localparam int unsigned AxilAddrW       = 12;
  localparam int unsigned AxilDataW       = 32;

  // ==========================================================================
  // Pipeline stages
  // ==========================================================================

  // Stage of the register that holds each unit's output. A header accepted
  // in cycle 0 is in the result register at StageResult and appears on the
  // result port LookupLatency cycles after acceptance when the output is
  // never stalled.
  localparam int unsigned StageIngress    = 0;
  localparam int unsigned StageFields     = 4;
  localparam int unsigned StageKey        = 6;
  localparam int unsigned StageChunkRead  = 7;
  localparam int unsigned StageVecRead    = 9;
  localparam int unsigned StageTileVec    = 11;
  localparam int unsigned StageTcamWin    = 16;
  localparam int unsigned StageWinner     = 19;
  localparam int unsigned StageActionRead = 20;
  localparam int unsigned StageCounter    = 21;
  localparam int unsigned StageResult     = 22;
  localparam int unsigned LookupLatency   = StageResult + 1;

  // ==========================================================================
  // SECDED sizing
  // ==========================================================================

  // Extended Hamming code: r parity bits with 2**r >= k + r + 1, plus one
  // overall parity bit. The all-zero word is a valid codeword.
  function automatic int unsigned secded_check_w(input int unsigned data_w);
    int unsigned parity_w;
    parity_w = 0;
    while ((1 << parity_w) < data_w + parity_w + 1) begin
      parity_w++;
    end
    return parity_w + 1;
  endfunction

  // ==========================================================================
  // Encodings
  // ==========================================================================

  typedef enum logic [1:0] {
    L3_NONE = 2'd0,
    L3_IPV4 = 2'd1,
    L3_IPV6 = 2'd2
  } l3_type_e;

  typedef enum logic [1:0] {
    PROFILE_DISABLED = 2'd0,
    PROFILE_IPV4     = 2'd1,
    PROFILE_IPV6     = 2'd2
  } profile_e;

  typedef enum logic [3:0] {
    OP_INSERT         = 4'd1,
    OP_DELETE         = 4'd2,
    OP_MODIFY_ACTION  = 4'd3,
    OP_ADD_BOUNDARY   = 4'd4,
    OP_REMOVE_BOUNDARY = 4'd5,
    OP_ASSIGN_PROFILE = 4'd6,
    OP_COMMIT         = 4'd7,
    OP_READ_COUNTERS  = 4'd8,
    OP_RESTORE_BOUNDARY = 4'd9
  } opcode_e;

  typedef enum logic [4:0] {
    ST_DONE             = 5'd0,
    ST_DONE_STALE       = 5'd1,
    ST_SLOT_OCCUPIED    = 5'd2,
    ST_SLOT_EMPTY       = 5'd3,
    ST_NO_VECTOR_SPACE  = 5'd4,
    ST_RANGE_NOT_ON_BOUNDARIES = 5'd5,
    ST_BOUNDARY_LIST_FULL = 5'd6,
    ST_BOUNDARY_PRESENT = 5'd7,
    ST_BOUNDARY_ABSENT  = 5'd8,
    ST_BOUNDARY_IN_USE  = 5'd9,
    ST_PROFILE_MISMATCH = 5'd10,
    ST_GANG_NOT_ALIGNED = 5'd11,
    ST_TCAM_ENTRY_BUSY  = 5'd12,
    ST_UNCORRECTABLE    = 5'd13,
    ST_MALFORMED        = 5'd14,
    ST_OUT_OF_ORDER     = 5'd15
  } status_e;

  typedef enum logic [1:0] {
    VEC_NOP      = 2'd0,
    VEC_READ_SET = 2'd1,
    VEC_COMPARE  = 2'd2,
    VEC_WRITE    = 2'd3
  } vec_op_e;

  typedef enum logic [2:0] {
    BOUND_TRANSLATE = 3'd0,
    BOUND_PROBE     = 3'd1,
    BOUND_INSERT    = 3'd2,
    BOUND_REMOVE    = 3'd3,
    BOUND_RESTORE   = 3'd4
  } bound_op_e;

  typedef enum logic [1:0] {
    PORT_FIELD_SRC = 2'd0,
    PORT_FIELD_DST = 2'd1
  } port_field_e;

  // Tables named by error injection, error logs and the scrubber.
  // TBL_CHUNK_BOTH is only sent to the units by the register block, for an
  // injection into both copies of a chunk table (ERR_INJECT.BOTH_COPIES).
  typedef enum logic [3:0] {
    TBL_CHUNK_L      = 4'd0,
    TBL_CHUNK_E      = 4'd1,
    TBL_VECTOR       = 4'd2,
    TBL_LANE_META    = 4'd3,
    TBL_SLOT_RECORD  = 4'd4,
    TBL_TCAM         = 4'd5,
    TBL_BOUNDARY     = 4'd6,
    TBL_ACTION       = 4'd7,
    TBL_COUNTER      = 4'd8,
    TBL_CMD_QUEUE    = 4'd9,
    TBL_CPL_QUEUE    = 4'd10,
    TBL_PROFILE      = 4'd11,
    TBL_SLOT_LOOKUP  = 4'd12,
    TBL_DEFAULT      = 4'd13,
    TBL_CHUNK_BOTH   = 4'd14
  } table_e;

  localparam int unsigned TableKinds = 14;

  // ==========================================================================
  // Action word
  // ==========================================================================

  typedef struct packed {
    logic [15:0] user;
    logic [7:0]  redirect_queue;
    logic [1:0]  reserved;
    logic        redirect;
    logic        mirror;
    logic [2:0]  traffic_class;
    logic        deny;
  } action_t;

  // ==========================================================================
  // Header input and fields
  // ==========================================================================

  // Header stream TUSER
  typedef struct packed {
    logic [2:0]           reserved;
    logic [InPortW-1:0]   in_port;
    logic [FrameLenW-1:0] frame_len;
  } hdr_user_t;

  typedef struct packed {
    logic [HdrW-1:0]      data;
    logic [HdrBytes-1:0]  keep;
    logic [InPortW-1:0]   in_port;
    logic [FrameLenW-1:0] frame_len;
  } hdr_beat_t;

  // Metadata word carried in chunks 11-12 (IPv4) and 35-36 (IPv6)
  typedef struct packed {
    logic [5:0]         dscp;
    logic               syn;
    logic               ack;
    logic               fin;
    logic               rst;
    logic               fragment;
    logic [InPortW-1:0] in_port;
  } meta_t;

  // IPv4 addresses sit in bits 31:0 with the upper bits zero
  typedef struct packed {
    l3_type_e          l3;
    logic [AddrW-1:0]  src_addr;
    logic [AddrW-1:0]  dst_addr;
    logic [PortW-1:0]  src_port;
    logic [PortW-1:0]  dst_port;
    logic [ProtoW-1:0] protocol;
    meta_t             meta;
  } hdr_fields_t;

  typedef struct packed {
    l3_type_e                       l3;
    logic [GangChunks-1:0][ChunkW-1:0] v6_chunk;
    logic [TileChunks-1:0][ChunkW-1:0] v4_chunk;
  } lookup_key_t;

  // ==========================================================================
  // Pipeline slot tag
  // ==========================================================================

  // error marks a header whose result must be the error result
  typedef struct packed {
    logic                 error;
    logic                 hdr_valid;
    logic                 maint_valid;
    logic [EpochW-1:0]    epoch;
    l3_type_e             l3;
    logic [FrameLenW-1:0] frame_len;
  } pipe_tag_t;

  // ==========================================================================
  // Rule records
  // ==========================================================================

  typedef struct packed {
    logic             valid;
    logic             stale;
    logic [PrioW-1:0] prio;
    logic             action_col;
    logic             counter_gen;
  } slot_record_t;

  localparam int unsigned SlotRecordW = $bits(slot_record_t);

  typedef struct packed {
    logic valid;
    logic action_col;
    logic counter_gen;
  } tcam_bank_bits_t;

  typedef struct packed {
    l3_type_e            l3;
    logic [PrioW-1:0]    prio;
    logic [TcamKeyW-1:0] value;
    logic [TcamKeyW-1:0] mask;
  } tcam_content_t;

  typedef struct packed {
    logic               hit;
    logic               error;
    logic [RuleIdW-1:0] rule_id;
    logic [PrioW-1:0]   prio;
    logic               action_col;
    logic               counter_gen;
  } winner_t;

  // ==========================================================================
  // Result record (result stream TDATA)
  // ==========================================================================

  typedef struct packed {
    logic [7:0]         reserved;
    logic [EpochW-1:0]  epoch;
    logic [1:0]         reserved_flags;
    logic               error;
    logic               hit;
    logic [RuleIdW-1:0] rule_id;
    action_t            action;
  } result_t;

  // ==========================================================================
  // Update-path ports of the lookup units
  // ==========================================================================

  // Chunk table word: entries v and v+128, each with one ID per bank
  typedef logic [1:0][1:0][VecIdW-1:0] chunk_word_t;

  // wr_poison: the half is written with an uncorrectable check word in both
  // copies, for a copy whose source half was read uncorrectable
  typedef struct packed {
    logic                  rd_en;
    logic [TableAddrW-1:0] rd_addr;
    logic                  wr_en;
    logic [TableAddrW-1:0] wr_addr;
    logic [1:0][1:0]       wr_mask;
    logic [1:0][1:0]       wr_poison;
    chunk_word_t           wr_data;
  } chunk_req_t;

  // repair_busy: the tile is rebuilding an engine-copy word from the lookup
  // copy. A read answered uncorrectable while it is high is read again once
  // it falls, and counts as uncorrectable only if it still is.
  typedef struct packed {
    logic            repair_busy;
    logic            rd_valid;
    chunk_word_t     rd_data;
    logic [1:0][1:0] rd_uncorrectable;
  } chunk_rsp_t;

  typedef struct packed {
    vec_op_e           op;
    logic [VecIdW-1:0] id;
    logic              bit_value;
    logic [SlotW-1:0]  slot;
  } vec_req_t;

  typedef struct packed {
    logic valid;
    logic equal;
    logic changed;
    logic uncorrectable;
  } vec_rsp_t;

  typedef struct packed {
    logic               wr_en;
    logic [TileIdW-1:0] tile;
    logic [SlotW-1:0]   slot;
    slot_record_t       record;
  } record_wr_t;

  typedef struct packed {
    logic               rd_en;
    logic [TileIdW-1:0] tile;
    logic [SlotW-1:0]   slot;
  } record_rd_t;

  typedef struct packed {
    logic               valid;
    slot_record_t [1:0] bank;
    logic               uncorrectable;
  } record_rsp_t;

  typedef struct packed {
    logic                content_wr;
    logic                bank_wr;
    logic [TcamIdxW-1:0] entry;
    tcam_content_t       content;
    tcam_bank_bits_t     bank_bits;
  } tcam_wr_t;

  typedef struct packed {
    logic                  valid;
    tcam_bank_bits_t [1:0] bank;
    logic            [1:0] uncorrectable;
  } tcam_rsp_t;

  typedef struct packed {
    logic             valid;
    bound_op_e        op;
    port_field_e      field;
    logic [PortW-1:0] value;
    logic [PortW-1:0] value_hi;
  } bound_req_t;

  // TRANSLATE: lo_index and hi_index of [value, value_hi] against the shadow
  // boundaries and whether both ends fall on boundaries. PROBE, INSERT and
  // REMOVE: present, full, and position, the count of shadow boundaries
  // below value. INSERT and REMOVE take the probe's position in value_hi and
  // answer uncorrectable when the list gives another. RESTORE takes the
  // position in value_hi and answers present
  // when that record carries no known-uncorrectable mark, and on_boundaries
  // when the value keeps the list in order.
  typedef struct packed {
    logic                   valid;
    logic                   on_boundaries;
    logic [IntervalW-1:0]   lo_index;
    logic [IntervalW-1:0]   hi_index;
    logic                   present;
    logic                   full;
    logic [BoundaryIdxW-1:0] position;
    logic                   uncorrectable;
  } bound_rsp_t;

  typedef struct packed {
    logic               valid;
    logic [RuleIdW-1:0] rule_id;
    logic               column;
    action_t            action;
  } action_wr_t;

  typedef struct packed {
    logic               valid;
    logic               read_clear;
    logic [RuleIdW-1:0] rule_id;
    logic               column;
  } counter_req_t;

  typedef struct packed {
    logic                             valid;
    logic [1:0][PktCountW-1:0]        packets;
    logic [1:0][ByteCountW-1:0]       bytes;
    logic                             uncorrectable;
  } counter_rsp_t;

  // ==========================================================================
  // Command image and completion record
  // ==========================================================================

  // Word 0 of every command
  typedef struct packed {
    logic [3:0]         reserved_hi;
    logic [RuleIdW-1:0] rule_id;
    logic [9:0]         reserved_lo;
    logic               field_dst;
    logic               ipv6;
    opcode_e            opcode;
  } cmd_head_t;

  typedef struct packed {
    logic [CmdWords-1:0][31:0] word;
  } cmd_image_t;

  // Command image word indexes
  localparam int unsigned CmdWordHead      = 0;
  localparam int unsigned CmdWordArg       = 1;
  localparam int unsigned CmdWordAction    = 2;
  localparam int unsigned CmdWordSrcPort   = 3;
  localparam int unsigned CmdWordDstPort   = 4;
  localparam int unsigned CmdWordProto     = 5;
  localparam int unsigned CmdWordMetaMask  = 6;
  localparam int unsigned CmdWordSrcValue  = 8;
  localparam int unsigned CmdWordSrcMask   = 12;
  localparam int unsigned CmdWordDstValue  = 16;
  localparam int unsigned CmdWordDstMask   = 20;

  typedef struct packed {
    logic               valid;
    logic [2:0]         reserved_hi;
    logic [RuleIdW-1:0] rule_id;
    logic [3:0]         reserved_mid;
    logic [3:0]         opcode;
    logic [2:0]         reserved_lo;
    status_e            status;
  } cpl_head_t;

  typedef struct packed {
    logic [CplWords-1:0][31:0] word;
  } cpl_image_t;

  localparam int unsigned CplWordHead     = 0;
  localparam int unsigned CplWordSeq      = 1;
  localparam int unsigned CplWordInfo     = 2;
  localparam int unsigned CplWordPkts0    = 3;
  localparam int unsigned CplWordBytes0   = 4;
  localparam int unsigned CplWordBytesHi  = 5;
  localparam int unsigned CplWordPkts1    = 6;
  localparam int unsigned CplWordBytes1   = 7;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam logic [AxilAddrW-1:0] RegId           = 12'h000;
  localparam logic [AxilAddrW-1:0] RegConfig       = 12'h004;
  localparam logic [AxilAddrW-1:0] RegVersion      = 12'h008;
  localparam logic [AxilAddrW-1:0] RegStatus       = 12'h010;
  localparam logic [AxilAddrW-1:0] RegEpoch        = 12'h014;
  localparam logic [AxilAddrW-1:0] RegQueueLevel   = 12'h018;
  localparam logic [AxilAddrW-1:0] RegHdrSeq       = 12'h01C;
  localparam logic [AxilAddrW-1:0] RegIrqStatus    = 12'h020;
  localparam logic [AxilAddrW-1:0] RegIrqMask      = 12'h024;
  localparam logic [AxilAddrW-1:0] RegIrqClear     = 12'h028;
  localparam logic [AxilAddrW-1:0] RegErrCorrLog   = 12'h030;
  localparam logic [AxilAddrW-1:0] RegErrUncorrLog = 12'h034;
  localparam logic [AxilAddrW-1:0] RegErrCounts    = 12'h038;
  localparam logic [AxilAddrW-1:0] RegErrInject    = 12'h040;
  localparam logic [AxilAddrW-1:0] RegStatTrunc    = 12'h050;
  localparam logic [AxilAddrW-1:0] RegStatNonIp    = 12'h054;
  localparam logic [AxilAddrW-1:0] RegScrubControl = 12'h060;
  localparam logic [AxilAddrW-1:0] RegScrubGuard   = 12'h064;
  localparam logic [AxilAddrW-1:0] RegScrubPasses  = 12'h068;
  localparam logic [AxilAddrW-1:0] RegScrubErrors  = 12'h06C;
  localparam logic [AxilAddrW-1:0] RegCmdPush      = 12'h080;
  localparam logic [AxilAddrW-1:0] RegCplPop       = 12'h084;
  localparam logic [AxilAddrW-1:0] RegStaging      = 12'h100;
  localparam logic [AxilAddrW-1:0] RegCompletion   = 12'h180;

  localparam logic [31:0] BlockId = 32'h4441_434C;

  // Release number read from RegVersion
  localparam logic [15:0] VersionMajor = 16'd1;
  localparam logic [15:0] VersionMinor = 16'd0;

  // Interrupt causes (bit positions of RegIrqStatus)
  localparam int unsigned IrqUncorrectable = 0;
  localparam int unsigned IrqCorrectable   = 1;
  localparam int unsigned IrqCmdOverflow   = 2;
  localparam int unsigned IrqCompletion    = 3;
  localparam int unsigned IrqInitDone      = 4;
  localparam int unsigned IrqCauses        = 5;

  // Error report from a unit to the register block. The flags say that at
  // least one error of each kind was found in the cycle, the counts say how
  // many, and the table and address name one of them.
  localparam int unsigned ErrReportCountW = 6;

  typedef struct packed {
    logic [ErrReportCountW-1:0] corrected_count;
    logic [ErrReportCountW-1:0] uncorrectable_count;
    logic         correctable;
    logic         uncorrectable;
    table_e       table_id;
    logic [15:0]  address;
  } err_report_t;

  // A tile report can count up to 13 x 16 errors of each kind in one cycle,
  // more than ErrReportCountW holds, so it is wider and names one error of
  // each kind
  localparam int unsigned TileErrCountW = 8;

  typedef struct packed {
    logic [TileErrCountW-1:0] corrected_count;
    logic [TileErrCountW-1:0] uncorrectable_count;
    logic                     correctable;
    logic                     uncorrectable;
    table_e                   corrected_table_id;
    logic [15:0]              corrected_address;
    table_e                   uncorrectable_table_id;
    logic [15:0]              uncorrectable_address;
  } tile_err_report_t;

  // Error injection request: flip check bits on the next write to a table
  // Tile tables are chosen by tile; other tables ignore the tile field
  // data set: the mask flips the low data bits of the word instead of its
  // check bits
  typedef struct packed {
    logic               data;
    logic               armed;
    table_e             table_id;
    logic [TileIdW-1:0] tile;
    logic [7:0]         flip_mask;
  } err_inject_t;

  // ==========================================================================
  // Scrubber ports
  // ==========================================================================

  // The scrubber holds a request until the owner of the table answers with
  // done. The owner checks the word (for a tile, that word of all 13 chunks),
  // writes back a corrected or rebuilt word unless the word was written after
  // the read, reports each error to the register block and gives the counts.
  typedef struct packed {
    logic         valid;
    table_e       table_id;
    logic [15:0]  address;
  } scrub_req_t;

  typedef struct packed {
    logic                       done;
    logic [ErrReportCountW-1:0] corrected;
    logic [ErrReportCountW-1:0] uncorrectable;
  } scrub_rsp_t;

  typedef struct packed {
    logic                     done;
    logic [TileErrCountW-1:0] corrected;
    logic [TileErrCountW-1:0] uncorrectable;
  } tile_scrub_rsp_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic lookup_key_t make_lookup_key(
    input hdr_fields_t          fields,
    input logic [IntervalW-1:0] src_interval,
    input logic [IntervalW-1:0] dst_interval
  );
    lookup_key_t key;
    key = '0;
    key.l3 = fields.l3;

    // IPv4: addresses, port intervals, protocol, metadata
    for (int i = 0; i < 4; i++) begin
      key.v4_chunk[i]     = fields.src_addr[31-8*i -: 8];
      key.v4_chunk[4 + i] = fields.dst_addr[31-8*i -: 8];
    end
    key.v4_chunk[8]  = {1'b0, src_interval};
    key.v4_chunk[9]  = {1'b0, dst_interval};
    key.v4_chunk[10] = fields.protocol;
    key.v4_chunk[11] = fields.meta[15:8];
    key.v4_chunk[12] = fields.meta[7:0];

    // IPv6: chunks 37 and 38 stay zero
    for (int i = 0; i < 16; i++) begin
      key.v6_chunk[i]      = fields.src_addr[127-8*i -: 8];
      key.v6_chunk[16 + i] = fields.dst_addr[127-8*i -: 8];
    end
    key.v6_chunk[32] = {1'b0, src_interval};
    key.v6_chunk[33] = {1'b0, dst_interval};
    key.v6_chunk[34] = fields.protocol;
    key.v6_chunk[35] = fields.meta[15:8];
    key.v6_chunk[36] = fields.meta[7:0];
    return key;
  endfunction

  // TCAM key layout, shared by both families:
  // {meta, protocol, dst_port, src_port, dst_addr, src_addr}
  function automatic logic [TcamKeyW-1:0] make_tcam_key(input hdr_fields_t fields);
    return {fields.meta, fields.protocol, fields.dst_port, fields.src_port,
            fields.dst_addr, fields.src_addr};
  endfunction

  // Rule ID to action and counter RAM address
  function automatic logic [RuleIdW-1:0] rule_address(
    input logic [RuleIdW-1:0] rule_id,
    input int unsigned        num_tiles
  );
    if (rule_id >= RuleIdW'(TcamRuleBase)) begin
      return RuleIdW'(num_tiles * Slots) + (rule_id - RuleIdW'(TcamRuleBase));
    end
    return rule_id;
  endfunction

endpackage

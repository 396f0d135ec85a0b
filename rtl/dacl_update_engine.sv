// ============================================================================
// dacl_update_engine.sv : command execution over the 39 update lanes
// ============================================================================

module dacl_update_engine
  import dacl_pkg::*;
  import dacl_update_pkg::*;
#(
    parameter int unsigned NumTiles    = 12,
    parameter int unsigned TcamEntries = 64
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 init_busy,
    input  logic                 pipe_en,
    output logic                 engine_top_init_done,

    // Command and completion queues
    input  logic                 queue_engine_cmd_valid,
    input  cmd_image_t           queue_engine_cmd,
    input  logic                 queue_engine_cmd_uncorrectable,
    output logic                 engine_queue_cmd_pop,
    output logic                 engine_queue_cpl_push,
    output cpl_image_t           engine_queue_cpl,
    input  logic                 queue_engine_cpl_full,
    input  logic [SeqW-1:0]      ingress_regs_hdr_seq,

    // Maintenance slots
    output logic                 engine_ingress_slot_req,
    input  logic                 ingress_engine_slot_grant,

    // Epochs
    output logic                 engine_epoch_commit_req,
    input  logic                 epoch_engine_commit_done,
    input  logic [EpochW-1:0]    epoch_engine_commit_epoch,
    input  logic [SeqW-1:0]      epoch_engine_commit_seq,
    input  logic                 epoch_engine_resync_start,
    output logic                 engine_epoch_resync_done,
    input  logic                 epoch_unit_shadow_bank,

    // Tiles
    output chunk_req_t [NumTiles-1:0][TileChunks-1:0] engine_tile_chunk_req,
    input  chunk_rsp_t [NumTiles-1:0][TileChunks-1:0] tile_engine_chunk_rsp,
    output vec_req_t   [NumTiles-1:0][TileChunks-1:0] engine_tile_vec_req,
    input  logic       [NumTiles-1:0]                 tile_engine_vec_take,
    input  vec_rsp_t   [NumTiles-1:0][TileChunks-1:0] tile_engine_vec_rsp,
    output profile_e   [1:0][NumTiles-1:0]            engine_unit_profile,
    output logic       [1:0]                          engine_resolve_profile_bad,

    // Records, TCAM, boundaries, actions and counters
    output record_wr_t           engine_resolve_record_wr,
    output record_rd_t           engine_resolve_record_rd,
    input  record_rsp_t          resolve_engine_record_rsp,
    output tcam_wr_t             engine_tcam_wr,
    output logic                 engine_tcam_rd_en,
    output logic [TcamIdxW-1:0]  engine_tcam_rd_entry,
    input  tcam_rsp_t            tcam_engine_rsp,
    output bound_req_t           engine_range_req,
    input  bound_rsp_t           range_engine_rsp,
    output action_wr_t           engine_action_wr,
    input  logic                 action_engine_wr_take,
    output logic                 engine_action_default_wr,
    output action_t              engine_action_default,
    output counter_req_t         engine_counter_req,
    input  logic                 counter_engine_req_take,
    input  counter_rsp_t         counter_engine_rsp,

    output logic                 engine_regs_busy,
    input  err_inject_t          regs_unit_inject,
    output logic                 engine_regs_inject_done,
    output err_report_t          engine_regs_err,

    // Scrub port
    input  scrub_req_t           scrub_engine_req,
    output scrub_rsp_t           engine_scrub_rsp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Positions = GangTiles;
  localparam int unsigned LocalTiles = MaxGangs;
  localparam int unsigned TileRules = NumTiles * Slots;
  localparam int unsigned SlotTrackDepth = StageCounter + 1;

  localparam logic [TableAddrW-1:0] LastWord = TableAddrW'(TableWords - 1);

  function automatic int unsigned position_tiles(input int unsigned position);
    int unsigned count;
    count = 0;
    for (int unsigned local_tile = 0; local_tile < LocalTiles; local_tile++) begin
      if (local_tile * Positions + position < NumTiles) begin
        count++;
      end
    end
    return count;
  endfunction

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

  localparam logic [Slots-1:0][SigW-1:0] SlotSigs = build_slot_sigs();

  // ==========================================================================
  // Command latch
  // ==========================================================================

  typedef enum logic [5:0] {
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
    S_DELETE_MARK,
    S_WALK,
    S_WALK_WAIT,
    S_VECTOR,
    S_BUDGET,
    S_FILL,
    S_REWRITE,
    S_REWRITE_WAIT,
    S_WRITEBACK,
    S_WRITEBACK_WAIT,
    S_FINISH,
    S_MODIFY,
    S_TCAM_WRITE,
    S_BOUND_PROBE,
    S_BOUND_PROBE_WAIT,
    S_BOUND_SCAN,
    S_BOUND_SCAN_WAIT,
    S_BOUND_SHIFT,
    S_BOUND_SHIFT_WAIT,
    S_BOUND_ZERO,
    S_BOUND_ZERO_WAIT,
    S_BOUND_ADJUST,
    S_BOUND_ADJUST_LOAD,
    S_BOUND_ADJUST_APPLY,
    S_BOUND_ADJUST_WB,
    S_BOUND_EDIT,
    S_BOUND_EDIT_WAIT,
    S_PROFILE_CLEAR,
    S_PROFILE_LOAD,
    S_PROFILE_WB,
    S_PROFILE_WAIT,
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
  } state_e;

  state_e             state_q;
  cmd_image_t         cmd_q;
  cmd_head_t          head;
  logic [RuleIdW-1:0] rule_id;
  logic [TileIdW-1:0] cmd_tile;
  logic [SlotW-1:0]   cmd_slot;
  logic               rule_in_tiles;
  logic               rule_in_tcam;
  logic               rule_default;
  logic [TcamIdxW-1:0] tcam_entry;
  logic               shadow_bank;
  logic               active_bank;
  status_e            status_q;
  logic               settle_q;

  assign head          = cmd_head_t'(cmd_q.word[CmdWordHead]);
  assign rule_id       = head.rule_id;
  assign cmd_tile      = rule_id[RuleIdW-1 -: TileIdW];
  assign cmd_slot      = rule_id[SlotW-1:0];
  assign rule_in_tiles = 32'(rule_id) < TileRules;
  assign rule_in_tcam  = 32'(rule_id) >= TcamRuleBase && 32'(rule_id) < TcamRuleBase + TcamEntries;
  assign rule_default  = 32'(rule_id) == DefaultRuleId;
  assign tcam_entry    = TcamIdxW'(32'(rule_id) - TcamRuleBase);
  assign shadow_bank   = epoch_unit_shadow_bank;
  assign active_bank   = !epoch_unit_shadow_bank;

  // ==========================================================================
  // Profiles
  // ==========================================================================

  profile_e [1:0][NumTiles-1:0] profile_q;
  logic     [1:0][NumTiles-1:0] profile_bad;
  logic     [NumTiles-1:0]      profile_wr_en;
  logic                         profile_resync;
  profile_e                     tile_profile;
  profile_e                     new_profile;
  logic                         tile_profile_bad;
  logic                         tile_is_lead;
  logic [1:0]                   target_local;
  logic                         profile_inject_done;
  err_report_t                  profile_err;

  dacl_update_profile #(
      .NumTiles (NumTiles)
  ) u_profile (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .shadow_bank                (shadow_bank),
      .engine_profile_wr_en       (profile_wr_en),
      .engine_profile_wr_data     (new_profile),
      .engine_profile_resync      (profile_resync),
      .profile_unit_value         (profile_q),
      .profile_unit_bad           (profile_bad),
      .engine_resolve_profile_bad (engine_resolve_profile_bad),
      .regs_unit_inject           (regs_unit_inject),
      .profile_regs_inject_done   (profile_inject_done),
      .profile_regs_err           (profile_err)
  );

  assign engine_unit_profile = profile_q;
  assign tile_profile  = (32'(cmd_tile) < NumTiles) ? profile_q[shadow_bank][cmd_tile] :
                                                      PROFILE_DISABLED;

  always_comb begin
    tile_profile_bad = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (32'(cmd_tile) == tile) begin
        tile_profile_bad = profile_bad[shadow_bank][tile];
      end
    end
  end
  assign tile_is_lead  = (32'(cmd_tile) % GangTiles) == 0;
  assign target_local  = 2'(32'(cmd_tile) / GangTiles);

  // ==========================================================================
  // Lane configuration
  // ==========================================================================

  logic [AddrW-1:0] src_value;
  logic [AddrW-1:0] src_mask;
  logic [AddrW-1:0] dst_value;
  logic [AddrW-1:0] dst_mask;
  logic [PortW-1:0] src_port_lo;
  logic [PortW-1:0] src_port_hi;
  logic [PortW-1:0] dst_port_lo;
  logic [PortW-1:0] dst_port_hi;
  logic [ProtoW-1:0] proto_value;
  logic [ProtoW-1:0] proto_mask;
  logic [MetaW-1:0] meta_value;
  logic [MetaW-1:0] meta_mask;

  assign src_value   = {cmd_q.word[CmdWordSrcValue+3], cmd_q.word[CmdWordSrcValue+2],
                        cmd_q.word[CmdWordSrcValue+1], cmd_q.word[CmdWordSrcValue]};
  assign src_mask    = {cmd_q.word[CmdWordSrcMask+3], cmd_q.word[CmdWordSrcMask+2],
                        cmd_q.word[CmdWordSrcMask+1], cmd_q.word[CmdWordSrcMask]};
  assign dst_value   = {cmd_q.word[CmdWordDstValue+3], cmd_q.word[CmdWordDstValue+2],
                        cmd_q.word[CmdWordDstValue+1], cmd_q.word[CmdWordDstValue]};
  assign dst_mask    = {cmd_q.word[CmdWordDstMask+3], cmd_q.word[CmdWordDstMask+2],
                        cmd_q.word[CmdWordDstMask+1], cmd_q.word[CmdWordDstMask]};
  assign src_port_lo = cmd_q.word[CmdWordSrcPort][15:0];
  assign src_port_hi = cmd_q.word[CmdWordSrcPort][31:16];
  assign dst_port_lo = cmd_q.word[CmdWordDstPort][15:0];
  assign dst_port_hi = cmd_q.word[CmdWordDstPort][31:16];
  assign proto_value = cmd_q.word[CmdWordProto][7:0];
  assign proto_mask  = cmd_q.word[CmdWordProto][15:8];
  assign meta_value  = cmd_q.word[CmdWordProto][31:16];
  assign meta_mask   = cmd_q.word[CmdWordMetaMask][15:0];


  // ==========================================================================
  // Table sequencer
  // ==========================================================================

  logic                  seq_start;
  seq_kind_e             seq_start_kind;
  logic [TableAddrW-1:0] seq_start_first;
  logic [TableAddrW-1:0] seq_start_last;
  logic                  seq_start_down;

  logic                  seq_done;
  logic                  seq_rsp_q;
  seq_kind_e             seq_rsp_kind_q;
  logic [TableAddrW-1:0] seq_rsp_addr_q;

  // ==========================================================================
  // Lane wiring
  // ==========================================================================

  logic [Positions-1:0][TileChunks-1:0] lane_active_q;
  logic [Positions-1:0][TileChunks-1:0] lane_present;
  logic [Positions-1:0][TileChunks-1:0] lane_init_done;
  logic [Positions-1:0][TileChunks-1:0] lane_busy;
  logic [Positions-1:0][TileChunks-1:0] lane_vec_done;
  logic [Positions-1:0][TileChunks-1:0] lane_vec_fail;
  logic [Positions-1:0][TileChunks-1:0] lane_error;
  logic [Positions-1:0][TileChunks-1:0] lane_inject_done;
  logic [Positions-1:0][TileChunks-1:0] lane_corrected;
  logic [Positions-1:0][TileChunks-1:0] lane_uncorrectable;
  logic [Positions-1:0][TileChunks-1:0] lane_scrub_start;
  logic [Positions-1:0][TileChunks-1:0] lane_scrub_done;
  logic [Positions-1:0][TileChunks-1:0][2:0] lane_scrub_corrected;
  logic [Positions-1:0][TileChunks-1:0][2:0] lane_scrub_uncorrectable;
  logic [VecIdW-1:0]                    lane_scrub_id;
  logic [Positions-1:0][TileChunks-1:0] lane_rebuild_req;
  logic [Positions-1:0][TileChunks-1:0][1:0] lane_rebuild_tile;
  logic [Positions-1:0][TileChunks-1:0][VecIdW-2:0] lane_rebuild_pair;
  logic [Positions-1:0][TileChunks-1:0] lane_rebuild_write;
  logic [Positions-1:0][TileChunks-1:0] lane_rebuild_drop;
  logic [TileChunks-1:0][1:0][1:0][RefCountW-1:0] lane_rebuild_count;
  logic [TileChunks-1:0][1:0][SigW-1:0]           lane_rebuild_sig;
  logic [Positions-1:0][TileChunks-1:0] lane_wr_en;
  logic [Positions-1:0][TileChunks-1:0][TableAddrW-1:0] lane_wr_addr;
  logic [Positions-1:0][TileChunks-1:0][1:0][1:0]       lane_wr_mask;
  chunk_word_t [Positions-1:0][TileChunks-1:0]          lane_wr_data;
  vec_req_t    [Positions-1:0][TileChunks-1:0]          lane_vec_req;
  chunk_config_t [Positions-1:0][TileChunks-1:0]        lane_config;

  logic                  lane_mode_q;
  logic [1:0]            lane_target_q;
  logic                  lane_match_en_q;
  logic                  lane_purge_en_q;
  logic                  lane_ipv6_q;
  logic [SlotW-1:0]      lane_slot_q;
  logic [SigW-1:0]       lane_slot_sig_q;
  logic [IntervalW-1:0]  src_lo_q;
  logic [IntervalW-1:0]  src_hi_q;
  logic [IntervalW-1:0]  dst_lo_q;
  logic [IntervalW-1:0]  dst_hi_q;
  logic                  lane_load;
  logic                  lane_vec_start;
  logic                  lane_vec_fill;
  logic                  lane_greedy_q;
  logic                  lane_discard;
  logic                  lane_writeback;
  logic                  lane_clear_shadow;
  logic                  lane_adjust;
  logic                  lane_resync;
  logic [MaxTiles-1:0][VecIdW-1:0] adjust_inc_q;
  logic [MaxTiles-1:0][VecIdW-1:0] adjust_dec_q;
  logic                  inject_lane;

  assign inject_lane = regs_unit_inject.armed && regs_unit_inject.table_id == TBL_LANE_META;

  dacl_update_lane_config u_lane_config (
      .engine_config_ipv6        (lane_ipv6_q),
      .engine_config_src_value   (src_value),
      .engine_config_src_mask    (src_mask),
      .engine_config_dst_value   (dst_value),
      .engine_config_dst_mask    (dst_mask),
      .engine_config_proto_value (proto_value),
      .engine_config_proto_mask  (proto_mask),
      .engine_config_meta_value  (meta_value),
      .engine_config_meta_mask   (meta_mask),
      .config_lane_setting       (lane_config)
  );

  for (genvar position = 0; position < Positions; position++) begin : g_position
    for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_chunk
      if (position < NumTiles) begin : g_lane
        chunk_rsp_t table_rsp;
        logic       vec_take;
        vec_rsp_t   vec_rsp;
        logic       active;
        logic [TileIdW-1:0] target_tile;

        assign lane_present[position][chunk] = 1'b1;
        assign active      = lane_active_q[position][chunk];
        assign target_tile = TileIdW'(32'(lane_target_q) * GangTiles + position);

        always_comb begin
          table_rsp = '0;
          vec_take  = 1'b0;
          vec_rsp   = '0;
          for (int local_tile = 0; local_tile < LocalTiles; local_tile++) begin
            if (local_tile * Positions + position < NumTiles &&
                lane_target_q == 2'(local_tile)) begin
              table_rsp = tile_engine_chunk_rsp[local_tile * Positions + position][chunk];
              vec_take  = tile_engine_vec_take[local_tile * Positions + position];
              vec_rsp   = tile_engine_vec_rsp[local_tile * Positions + position][chunk];
            end
          end
        end

        dacl_update_lane #(
            .LaneTiles(position_tiles(position))
        ) u_lane (
            .clk                       (clk),
            .rst_n                     (rst_n),
            .lane_init_done            (lane_init_done[position][chunk]),
            .engine_lane_target        (lane_target_q),
            .engine_lane_shadow_bank   (shadow_bank),
            .engine_lane_slot          (lane_slot_q),
            .engine_lane_slot_sig      (lane_slot_sig_q),
            .engine_lane_match_en      (lane_match_en_q),
            .engine_lane_purge_en      (lane_purge_en_q),
            .engine_lane_range_mode    (lane_config[position][chunk].range_mode),
            .engine_lane_value         (lane_config[position][chunk].value),
            .engine_lane_mask          (lane_config[position][chunk].mask),
            .engine_lane_range_lo      (lane_config[position][chunk].range_dst ? dst_lo_q : src_lo_q),
            .engine_lane_range_hi      (lane_config[position][chunk].range_dst ? dst_hi_q : src_hi_q),
            .engine_lane_load          (lane_load && active),
            .engine_lane_walk_rsp      (active && seq_rsp_q && seq_rsp_kind_q == SEQ_WALK),
            .engine_lane_rewrite_rsp   (active && seq_rsp_q && seq_rsp_kind_q == SEQ_REWRITE),
            .engine_lane_rsp_addr      (seq_rsp_addr_q),
            .engine_lane_vec_start     (lane_vec_start && active),
            .engine_lane_vec_fill      (lane_vec_fill && active),
            .engine_lane_greedy        (lane_greedy_q),
            .engine_lane_discard       (lane_discard && active),
            .engine_lane_writeback     (lane_writeback && active),
            .engine_lane_clear_shadow  (lane_clear_shadow && active),
            .engine_lane_adjust        (lane_adjust && active),
            .engine_lane_adjust_inc    (adjust_inc_q[target_tile]),
            .engine_lane_adjust_dec    (adjust_dec_q[target_tile]),
            .engine_lane_resync        (lane_resync),
            .tile_lane_chunk_rsp       (table_rsp),
            .lane_tile_wr_en           (lane_wr_en[position][chunk]),
            .lane_tile_wr_addr         (lane_wr_addr[position][chunk]),
            .lane_tile_wr_mask         (lane_wr_mask[position][chunk]),
            .lane_tile_wr_data         (lane_wr_data[position][chunk]),
            .lane_tile_vec_req         (lane_vec_req[position][chunk]),
            .tile_lane_vec_take        (vec_take && active),
            .tile_lane_vec_rsp         (active ? vec_rsp : '0),
            .lane_engine_busy          (lane_busy[position][chunk]),
            .lane_engine_vec_done      (lane_vec_done[position][chunk]),
            .lane_engine_vec_fail      (lane_vec_fail[position][chunk]),
            .lane_engine_error         (lane_error[position][chunk]),
            .engine_lane_scrub_start         (lane_scrub_start[position][chunk]),
            .engine_lane_scrub_id            (lane_scrub_id),
            .lane_engine_scrub_done          (lane_scrub_done[position][chunk]),
            .lane_engine_scrub_corrected     (lane_scrub_corrected[position][chunk]),
            .lane_engine_scrub_uncorrectable (lane_scrub_uncorrectable[position][chunk]),
            .lane_engine_rebuild_req         (lane_rebuild_req[position][chunk]),
            .lane_engine_rebuild_tile        (lane_rebuild_tile[position][chunk]),
            .lane_engine_rebuild_pair        (lane_rebuild_pair[position][chunk]),
            .engine_lane_rebuild_write       (lane_rebuild_write[position][chunk]),
            .engine_lane_rebuild_drop        (lane_rebuild_drop[position][chunk]),
            .engine_lane_rebuild_count       (lane_rebuild_count[chunk]),
            .engine_lane_rebuild_sig         (lane_rebuild_sig[chunk]),
            .engine_lane_inject        (inject_lane &&
                                      32'(regs_unit_inject.tile) % GangTiles == position),
            .engine_lane_inject_tile   (2'(32'(regs_unit_inject.tile) / GangTiles)),
            .engine_lane_inject_mask   (regs_unit_inject.flip_mask),
            .lane_engine_inject_done   (lane_inject_done[position][chunk]),
            .lane_engine_corrected     (lane_corrected[position][chunk]),
            .lane_engine_uncorrectable (lane_uncorrectable[position][chunk])
        );
      end else begin : g_no_lane
        assign lane_present[position][chunk]       = 1'b0;
        assign lane_init_done[position][chunk]     = 1'b1;
        assign lane_busy[position][chunk]          = 1'b0;
        assign lane_vec_done[position][chunk]      = 1'b1;
        assign lane_vec_fail[position][chunk]      = 1'b0;
        assign lane_error[position][chunk]         = 1'b0;
        assign lane_inject_done[position][chunk]   = 1'b0;
        assign lane_corrected[position][chunk]     = 1'b0;
        assign lane_uncorrectable[position][chunk] = 1'b0;
        assign lane_scrub_done[position][chunk]    = 1'b0;
        assign lane_rebuild_req[position][chunk]   = 1'b0;
        assign lane_rebuild_tile[position][chunk]  = '0;
        assign lane_rebuild_pair[position][chunk]  = '0;
        assign lane_scrub_corrected[position][chunk]     = '0;
        assign lane_scrub_uncorrectable[position][chunk] = '0;
        assign lane_wr_en[position][chunk]         = 1'b0;
        assign lane_wr_addr[position][chunk]       = '0;
        assign lane_wr_mask[position][chunk]       = '0;
        assign lane_wr_data[position][chunk]       = '0;
        assign lane_vec_req[position][chunk]       = '0;

        logic unused_lane;
        assign unused_lane = lane_scrub_start[position][chunk] ^
                             lane_rebuild_write[position][chunk] ^
                             lane_rebuild_drop[position][chunk];
      end
    end
  end

  logic lanes_busy;
  logic lanes_vec_done;
  logic lanes_vec_fail;
  logic lanes_error;

  assign lanes_busy     = |(lane_busy & lane_present);
  assign lanes_vec_done = &(lane_vec_done | ~lane_active_q);
  assign lanes_vec_fail = |(lane_vec_fail & lane_active_q);
  assign lanes_error    = |(lane_error & lane_active_q);

  assign engine_top_init_done    = &lane_init_done;
  assign engine_regs_inject_done = |lane_inject_done || profile_inject_done;

  // Scrub steps and rebuilds start only while no command runs or waits, and
  // a rebuild stops when one arrives
  logic                                      engine_idle;
  logic                                      rebuild_slot_req;
  logic       [NumTiles-1:0]                 rebuild_select;
  chunk_req_t [NumTiles-1:0][TileChunks-1:0] rebuild_chunk_req;
  vec_req_t   [NumTiles-1:0][TileChunks-1:0] rebuild_vec_req;

  assign engine_idle = engine_top_init_done && !engine_regs_busy && !queue_engine_cmd_valid;

  dacl_update_rebuild #(
      .NumTiles (NumTiles)
  ) u_rebuild (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_rebuild_idle      (engine_idle),
      .lane_rebuild_req         (lane_rebuild_req),
      .lane_rebuild_tile        (lane_rebuild_tile),
      .lane_rebuild_pair        (lane_rebuild_pair),
      .rebuild_lane_write       (lane_rebuild_write),
      .rebuild_lane_drop        (lane_rebuild_drop),
      .rebuild_lane_count       (lane_rebuild_count),
      .rebuild_lane_sig         (lane_rebuild_sig),
      .rebuild_tile_select      (rebuild_select),
      .rebuild_tile_chunk_req   (rebuild_chunk_req),
      .tile_rebuild_chunk_rsp   (tile_engine_chunk_rsp),
      .rebuild_tile_vec_req     (rebuild_vec_req),
      .tile_rebuild_vec_take    (tile_engine_vec_take),
      .tile_rebuild_vec_rsp     (tile_engine_vec_rsp),
      .rebuild_ingress_slot_req (rebuild_slot_req)
  );

  dacl_update_scrub #(
      .NumTiles (NumTiles)
  ) u_scrub (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_scrub_idle        (engine_idle),
      .scrub_engine_req         (scrub_engine_req),
      .engine_scrub_rsp         (engine_scrub_rsp),
      .scrub_lane_start         (lane_scrub_start),
      .scrub_lane_id            (lane_scrub_id),
      .lane_scrub_done          (lane_scrub_done),
      .lane_scrub_corrected     (lane_scrub_corrected),
      .lane_scrub_uncorrectable (lane_scrub_uncorrectable),
      .profile_scrub_bad        (profile_bad)
  );

  dacl_update_err_report u_err_report (
      .lane_report_corrected     (lane_corrected),
      .lane_report_uncorrectable (lane_uncorrectable),
      .profile_report_err        (profile_err),
      .engine_regs_err           (engine_regs_err)
  );

  // ==========================================================================
  // Table ports
  // ==========================================================================

  logic [NumTiles-1:0][TileChunks-1:0] table_select_q;
  chunk_req_t [NumTiles-1:0][TileChunks-1:0] seq_chunk_req;
  vec_req_t   [NumTiles-1:0][TileChunks-1:0] seq_vec_req;

  dacl_update_table_seq #(
      .NumTiles (NumTiles)
  ) u_table_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_start             (seq_start),
      .seq_start_kind        (seq_start_kind),
      .seq_start_first       (seq_start_first),
      .seq_start_last        (seq_start_last),
      .seq_start_down        (seq_start_down),
      .seq_done              (seq_done),
      .seq_rsp_q             (seq_rsp_q),
      .seq_rsp_kind_q        (seq_rsp_kind_q),
      .seq_rsp_addr_q        (seq_rsp_addr_q),
      .shadow_bank           (shadow_bank),
      .table_select_q        (table_select_q),
      .lane_mode_q           (lane_mode_q),
      .lane_active_q         (lane_active_q),
      .lane_target_q         (lane_target_q),
      .lane_wr_en            (lane_wr_en),
      .lane_wr_addr          (lane_wr_addr),
      .lane_wr_mask          (lane_wr_mask),
      .lane_wr_data          (lane_wr_data),
      .lane_vec_req          (lane_vec_req),
      .engine_tile_chunk_req (seq_chunk_req),
      .tile_engine_chunk_rsp (tile_engine_chunk_rsp),
      .engine_tile_vec_req   (seq_vec_req)
  );

  // A rebuild takes the ports of its tile
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_rebuild_port
    assign engine_tile_chunk_req[tile] = rebuild_select[tile] ? rebuild_chunk_req[tile] :
                                                                 seq_chunk_req[tile];
    assign engine_tile_vec_req[tile]   = rebuild_select[tile] ? rebuild_vec_req[tile] :
                                                                 seq_vec_req[tile];
  end

  // ==========================================================================
  // Boundary scan captures
  // ==========================================================================

  logic [BoundaryIdxW-1:0]            bound_position_q;
  logic                               field_dst;
  logic [NumTiles-1:0]                port_eligible;
  logic [NumTiles-1:0][ChunkIdxW-1:0] port_chunk;
  logic [NumTiles-1:0][VecIdW-1:0]    capture_low;
  logic [NumTiles-1:0][VecIdW-1:0]    capture_high;
  logic [NumTiles-1:0][VecIdW-1:0]    capture_top;
  logic                               scan_error;
  logic                               scan_differ;
  logic                               scan_reset;

  assign field_dst = head.field_dst;

  dacl_update_bound_scan #(
      .NumTiles (NumTiles)
  ) u_bound_scan (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .shadow_bank               (shadow_bank),
      .engine_scan_profile       (profile_q[shadow_bank]),
      .engine_scan_field_dst     (field_dst),
      .engine_scan_position      (bound_position_q),
      .engine_scan_reset         (scan_reset),
      .seq_scan_rsp              (seq_rsp_q),
      .seq_scan_rsp_kind         (seq_rsp_kind_q),
      .seq_scan_rsp_addr         (seq_rsp_addr_q),
      .tile_scan_chunk_rsp       (tile_engine_chunk_rsp),
      .scan_engine_port_eligible (port_eligible),
      .scan_engine_port_chunk    (port_chunk),
      .scan_engine_low           (capture_low),
      .scan_engine_high          (capture_high),
      .scan_engine_top           (capture_top),
      .scan_engine_error         (scan_error),
      .scan_engine_differ        (scan_differ)
  );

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
  // Main sequence
  // ==========================================================================

  slot_record_t        record_active_q;
  slot_record_t        record_shadow_q;
  logic                record_error_q;
  tcam_bank_bits_t     tcam_active_q;
  tcam_bank_bits_t     tcam_shadow_q;
  logic                tcam_error_q;
  logic                range_error_q;
  logic                range_off_q;
  logic                cmd_error_q;
  logic [EpochW-1:0]   epoch_q;
  logic [SeqW-1:0]     cpl_seq_q;
  logic                cpl_seq_valid_q;
  logic [1:0]          cpl_gen_q;
  logic [1:0][PktCountW-1:0]  cpl_packets_q;
  logic [1:0][ByteCountW-1:0] cpl_bytes_q;
  logic                resync_pending_q;
  logic                action_pending_q;
  logic                counter_pending_q;
  logic                slot_wanted_q;
  logic [1:0]          adjust_local_q;
  logic [TileIdW-1:0]  profile_tile_q;
  logic [1:0]          profile_count_q;
  logic [SlotW-1:0]    record_index_q;
  logic                record_clear_q;
  logic                commit_req_q;
  logic                resync_done_q;
  logic                default_wr_q;
  logic                delete_q;
  logic                pop_q;
  logic                push_q;
  cpl_image_t          cpl_q;
  logic                whole_gang;

  logic [NumTiles-1:0]                  profile_named;
  logic [Positions-1:0][TileChunks-1:0] adjust_lanes;

  assign new_profile    = profile_e'(cmd_q.word[CmdWordArg][1:0]);
  assign profile_wr_en  = (state_q == S_PROFILE_CLEAR) ? profile_named : '0;
  assign profile_resync = state_q == S_RESYNC_WAIT && resync_pending_q;

  // Tiles named by a profile command and lanes of one boundary count edit
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_profile_named
    assign profile_named[tile] =
        (tile == 32'(cmd_tile)) ||
        (whole_gang && tile >= 32'(cmd_tile) && tile < 32'(cmd_tile) + GangTiles);
  end

  always_comb begin
    adjust_lanes = '0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (32'(adjust_local_q) == tile / GangTiles && port_eligible[tile]) begin
        adjust_lanes[tile%GangTiles][port_chunk[tile]] = 1'b1;
      end
    end
  end
  assign whole_gang  = cmd_q.word[CmdWordArg][2];

  // Lane phase strobes
  assign lane_load         = (state_q == S_WALK || state_q == S_PROFILE_LOAD ||
                              state_q == S_BOUND_ADJUST_LOAD) && !settle_q;
  assign lane_vec_start    = state_q == S_VECTOR && !settle_q;
  assign lane_vec_fill     = state_q == S_FILL && !settle_q;
  assign lane_discard      = state_q == S_BUDGET && (lanes_error || (lanes_vec_fail && !delete_q));
  assign lane_writeback    = (state_q == S_WRITEBACK || state_q == S_PROFILE_WB ||
                              state_q == S_BOUND_ADJUST_WB) && !settle_q;
  assign lane_clear_shadow = state_q == S_PROFILE_WB && !settle_q;
  assign lane_adjust       = state_q == S_BOUND_ADJUST_APPLY;
  assign lane_resync       = state_q == S_RESYNC && !settle_q;
  assign scan_reset        = state_q == S_BOUND_PROBE;

  // Sequencer starts
  always_comb begin
    seq_start       = 1'b0;
    seq_start_kind  = SEQ_WALK;
    seq_start_first = '0;
    seq_start_last  = LastWord;
    seq_start_down  = 1'b0;
    if (!settle_q) begin
      unique case (state_q)
        S_WALK: begin
          seq_start = 1'b1;
        end
        S_REWRITE: begin
          seq_start      = 1'b1;
          seq_start_kind = SEQ_REWRITE;
        end
        S_RESYNC: begin
          seq_start      = 1'b1;
          seq_start_kind = SEQ_RESYNC;
        end
        S_PROFILE_CLEAR: begin
          seq_start      = 1'b1;
          seq_start_kind = SEQ_CLEAR;
        end
        S_BOUND_SCAN: begin
          seq_start       = 1'b1;
          seq_start_kind  = SEQ_SCAN;
          seq_start_first = TableAddrW'(bound_position_q);
        end
        S_BOUND_SHIFT: begin
          seq_start = 1'b1;
          if (head.opcode == OP_ADD_BOUNDARY) begin
            seq_start_kind  = SEQ_SHIFT_UP;
            seq_start_first = LastWord - 1'b1;
            seq_start_last  = TableAddrW'(bound_position_q);
            seq_start_down  = 1'b1;
          end else begin
            seq_start_kind  = SEQ_SHIFT_DOWN;
            seq_start_first = TableAddrW'(bound_position_q) + TableAddrW'(2);
            // Removing the highest boundary leaves no word to move
            if (bound_position_q == BoundaryIdxW'(Boundaries - 1)) begin
              seq_start = 1'b0;
            end
          end
        end
        S_BOUND_ZERO: begin
          seq_start       = 1'b1;
          seq_start_kind  = SEQ_ZERO;
          seq_start_first = LastWord;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= S_INIT;
      cmd_q             <= '0;
      status_q          <= ST_DONE;
      settle_q          <= 1'b0;
      lane_active_q     <= '0;
      lane_mode_q       <= 1'b0;
      lane_target_q     <= '0;
      lane_match_en_q   <= 1'b0;
      lane_purge_en_q   <= 1'b0;
      lane_ipv6_q       <= 1'b0;
      lane_greedy_q     <= 1'b0;
      lane_slot_q       <= '0;
      lane_slot_sig_q   <= '0;
      src_lo_q          <= '0;
      src_hi_q          <= '0;
      dst_lo_q          <= '0;
      dst_hi_q          <= '0;
      table_select_q    <= '0;
      adjust_inc_q      <= '0;
      adjust_dec_q      <= '0;
      bound_position_q  <= '0;
      record_active_q   <= '0;
      record_shadow_q   <= '0;
      record_error_q    <= 1'b0;
      tcam_active_q     <= '0;
      tcam_shadow_q     <= '0;
      tcam_error_q      <= 1'b0;
      range_error_q     <= 1'b0;
      range_off_q       <= 1'b0;
      cmd_error_q       <= 1'b0;
      epoch_q           <= '0;
      cpl_seq_q         <= '0;
      cpl_seq_valid_q   <= 1'b0;
      cpl_gen_q         <= '0;
      cpl_packets_q     <= '0;
      cpl_bytes_q       <= '0;
      resync_pending_q  <= 1'b0;
      action_pending_q  <= 1'b0;
      counter_pending_q <= 1'b0;
      slot_wanted_q     <= 1'b0;
      adjust_local_q    <= '0;
      profile_tile_q    <= '0;
      profile_count_q   <= '0;
      record_index_q    <= '0;
      record_clear_q    <= 1'b0;
      commit_req_q      <= 1'b0;
      resync_done_q     <= 1'b0;
      default_wr_q      <= 1'b0;
      delete_q          <= 1'b0;
      pop_q             <= 1'b0;
      push_q            <= 1'b0;
      cpl_q             <= '0;
      engine_resolve_record_wr <= '0;
      engine_resolve_record_rd <= '0;
      engine_tcam_wr    <= '0;
      engine_tcam_rd_en <= 1'b0;
      engine_tcam_rd_entry <= '0;
      engine_range_req  <= '0;
      engine_action_wr  <= '0;
      engine_action_default <= '0;
      engine_counter_req <= '0;
    end else begin
      settle_q      <= 1'b0;
      pop_q         <= 1'b0;
      push_q        <= 1'b0;
      resync_done_q <= 1'b0;
      default_wr_q  <= 1'b0;
      engine_resolve_record_wr <= '0;
      engine_resolve_record_rd <= '0;
      engine_tcam_wr    <= '0;
      engine_tcam_rd_en <= 1'b0;
      engine_range_req  <= '0;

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

      // Profile clear writes one slot record per cycle
      if (record_clear_q) begin
        engine_resolve_record_wr <= '{
            wr_en: 1'b1,
            tile: profile_tile_q,
            slot: record_index_q,
            record: '0
        };
        if (record_index_q == '1) begin
          if (profile_count_q == '0) begin
            record_clear_q <= 1'b0;
          end else begin
            profile_count_q <= profile_count_q - 1'b1;
            profile_tile_q  <= profile_tile_q + 1'b1;
          end
        end
        record_index_q <= record_index_q + 1'b1;
      end

      unique case (state_q)
        S_INIT: begin
          if (engine_top_init_done) begin
            state_q <= S_IDLE;
          end
        end

        // ------------------------------------------------------------------
        // Fetch and decode
        // ------------------------------------------------------------------
        S_IDLE: begin
          lane_mode_q   <= 1'b0;
          lane_active_q <= '0;
          if (queue_engine_cmd_valid && !init_busy && !pop_q) begin
            cmd_q           <= queue_engine_cmd;
            pop_q           <= 1'b1;
            cmd_error_q     <= queue_engine_cmd_uncorrectable;
            cpl_seq_valid_q <= 1'b0;
            cpl_gen_q       <= '0;
            cpl_packets_q   <= '0;
            cpl_bytes_q     <= '0;
            record_error_q  <= 1'b0;
            tcam_error_q    <= 1'b0;
            range_error_q   <= 1'b0;
            range_off_q     <= 1'b0;
            delete_q        <= 1'b0;
            lane_greedy_q   <= 1'b0;
            state_q         <= S_DECODE;
          end
        end

        S_DECODE: begin
          lane_slot_q     <= cmd_slot;
          lane_slot_sig_q <= SlotSigs[cmd_slot];
          lane_target_q   <= target_local;
          if (cmd_error_q) begin
            status_q <= ST_UNCORRECTABLE;
            state_q  <= S_CPL;
          end else begin
            unique case (head.opcode)
              OP_INSERT: begin
                if (cmd_q.word[CmdWordArg][31:PrioW] != '0 ||
                    (rule_in_tiles && (src_port_lo > src_port_hi || dst_port_lo > dst_port_hi)) ||
                    !(rule_in_tiles || rule_in_tcam)) begin
                  status_q <= ST_MALFORMED;
                  state_q  <= S_CPL;
                end else if (rule_in_tcam) begin
                  state_q <= S_TCAM_READ;
                end else if (tile_profile_bad) begin
                  status_q <= ST_UNCORRECTABLE;
                  state_q  <= S_CPL;
                end else if (tile_profile == PROFILE_DISABLED ||
                             (tile_profile == PROFILE_IPV4 && head.ipv6) ||
                             (tile_profile == PROFILE_IPV6 && (!head.ipv6 || !tile_is_lead))) begin
                  status_q <= ST_PROFILE_MISMATCH;
                  state_q  <= S_CPL;
                end else begin
                  lane_ipv6_q <= head.ipv6;
                  state_q     <= S_REC_READ;
                end
              end
              OP_DELETE: begin
                delete_q <= 1'b1;
                if (rule_in_tcam) begin
                  state_q <= S_TCAM_READ;
                end else if (!rule_in_tiles) begin
                  status_q <= ST_MALFORMED;
                  state_q  <= S_CPL;
                end else if (tile_profile_bad) begin
                  status_q <= ST_UNCORRECTABLE;
                  state_q  <= S_CPL;
                end else if (tile_profile == PROFILE_DISABLED ||
                             (tile_profile == PROFILE_IPV6 && !tile_is_lead)) begin
                  status_q <= ST_SLOT_EMPTY;
                  state_q  <= S_CPL;
                end else begin
                  lane_ipv6_q <= tile_profile == PROFILE_IPV6;
                  state_q     <= S_REC_READ;
                end
              end
              OP_MODIFY_ACTION: begin
                if (rule_default) begin
                  default_wr_q          <= 1'b1;
                  engine_action_default <= action_t'(cmd_q.word[CmdWordAction]);
                  status_q              <= ST_DONE;
                  state_q               <= S_CPL;
                end else if (rule_in_tcam) begin
                  state_q <= S_TCAM_READ;
                end else if (rule_in_tiles) begin
                  state_q <= S_REC_READ;
                end else begin
                  status_q <= ST_MALFORMED;
                  state_q  <= S_CPL;
                end
              end
              OP_ADD_BOUNDARY, OP_REMOVE_BOUNDARY: begin
                if (head.opcode == OP_ADD_BOUNDARY && cmd_q.word[CmdWordArg][15:0] == '0) begin
                  status_q <= ST_MALFORMED;
                  state_q  <= S_CPL;
                end else if (profile_bad[shadow_bank] != '0) begin
                  status_q <= ST_UNCORRECTABLE;
                  state_q  <= S_CPL;
                end else begin
                  state_q <= S_BOUND_PROBE;
                end
              end
              OP_ASSIGN_PROFILE: begin
                if (32'(cmd_tile) >= NumTiles || cmd_q.word[CmdWordArg][1:0] == 2'd3) begin
                  status_q <= ST_MALFORMED;
                  state_q  <= S_CPL;
                end else if (tile_profile_bad && !whole_gang) begin
                  status_q <= ST_UNCORRECTABLE;
                  state_q  <= S_CPL;
                end else if ((new_profile == PROFILE_IPV6 && !whole_gang) ||
                             (whole_gang && (!tile_is_lead ||
                                             32'(cmd_tile) + GangTiles > NumTiles)) ||
                             (!whole_gang && tile_profile == PROFILE_IPV6)) begin
                  status_q <= ST_GANG_NOT_ALIGNED;
                  state_q  <= S_CPL;
                end else begin
                  state_q <= S_PROFILE_CLEAR;
                end
              end
              OP_COMMIT: begin
                state_q <= S_COMMIT_REQ;
              end
              OP_READ_COUNTERS: begin
                if (rule_in_tiles) begin
                  state_q <= S_REC_READ;
                end else if (rule_in_tcam) begin
                  state_q <= S_TCAM_READ;
                end else if (rule_default) begin
                  state_q <= S_COUNT_QUIET;
                end else begin
                  status_q <= ST_MALFORMED;
                  state_q  <= S_CPL;
                end
              end
              default: begin
                status_q <= ST_MALFORMED;
                state_q  <= S_CPL;
              end
            endcase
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
            tcam_error_q  <= tcam_engine_rsp.uncorrectable;
            cpl_gen_q     <= {tcam_engine_rsp.bank[shadow_bank].counter_gen,
                              tcam_engine_rsp.bank[active_bank].counter_gen};
            state_q       <= (head.opcode == OP_READ_COUNTERS) ? S_COUNT_QUIET : S_TCAM_WRITE;
          end
        end

        // ------------------------------------------------------------------
        // Port range translation
        // ------------------------------------------------------------------
        S_RANGE_SRC: begin
          engine_range_req <= '{valid: 1'b1, op: BOUND_TRANSLATE, field: PORT_FIELD_SRC,
                                value: src_port_lo, value_hi: src_port_hi};
          state_q <= S_RANGE_SRC_WAIT;
        end

        S_RANGE_SRC_WAIT: begin
          if (range_engine_rsp.valid) begin
            src_lo_q      <= range_engine_rsp.lo_index;
            src_hi_q      <= range_engine_rsp.hi_index;
            range_off_q   <= !range_engine_rsp.on_boundaries;
            range_error_q <= range_engine_rsp.uncorrectable;
            state_q       <= S_RANGE_DST;
          end
        end

        S_RANGE_DST: begin
          engine_range_req <= '{valid: 1'b1, op: BOUND_TRANSLATE, field: PORT_FIELD_DST,
                                value: dst_port_lo, value_hi: dst_port_hi};
          state_q <= S_RANGE_DST_WAIT;
        end

        S_RANGE_DST_WAIT: begin
          if (range_engine_rsp.valid) begin
            dst_lo_q <= range_engine_rsp.lo_index;
            dst_hi_q <= range_engine_rsp.hi_index;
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
        // Status checks before any table changes
        // ------------------------------------------------------------------
        S_CHECK: begin
          unique case (head.opcode)
            OP_INSERT: begin
              if (!record_error_q && record_shadow_q.valid) begin
                status_q <= ST_SLOT_OCCUPIED;
                state_q  <= S_CPL;
              end else if (range_off_q && !range_error_q) begin
                status_q <= ST_RANGE_NOT_ON_BOUNDARIES;
                state_q  <= S_CPL;
              end else if (record_error_q || range_error_q) begin
                status_q <= ST_UNCORRECTABLE;
                state_q  <= S_CPL;
              end else begin
                lane_match_en_q <= 1'b1;
                lane_purge_en_q <= record_shadow_q.stale;
                state_q         <= S_WALK;
                settle_q        <= 1'b0;
              end
            end
            OP_DELETE: begin
              if (record_error_q) begin
                status_q <= ST_UNCORRECTABLE;
                state_q  <= S_CPL;
              end else if (!record_shadow_q.valid && !record_shadow_q.stale) begin
                status_q <= ST_SLOT_EMPTY;
                state_q  <= S_CPL;
              end else begin
                lane_match_en_q <= 1'b0;
                lane_purge_en_q <= 1'b1;
                state_q         <= S_DELETE_MARK;
              end
            end
            default: begin
              // Modify action of a tile rule
              if (record_error_q) begin
                status_q <= ST_UNCORRECTABLE;
                state_q  <= S_CPL;
              end else if (!record_shadow_q.valid) begin
                status_q <= ST_SLOT_EMPTY;
                state_q  <= S_CPL;
              end else begin
                engine_action_wr <= '{valid: 1'b1, rule_id: rule_id,
                                      column: !record_active_q.action_col,
                                      action: action_t'(cmd_q.word[CmdWordAction])};
                action_pending_q <= 1'b1;
                state_q          <= S_MODIFY;
              end
            end
          endcase
          for (int position = 0; position < Positions; position++) begin
            if (lane_ipv6_q || 32'(position) == 32'(cmd_tile) % GangTiles) begin
              for (int chunk = 0; chunk < TileChunks; chunk++) begin
                lane_active_q[position][chunk] <= 32'(position) < NumTiles;
              end
            end
          end
          lane_mode_q <= 1'b1;
        end

        S_DELETE_MARK: begin
          engine_resolve_record_wr <= '{wr_en: 1'b1, tile: cmd_tile, slot: cmd_slot,
                                        record: '{valid: 1'b0, stale: 1'b1,
                                                  prio: record_shadow_q.prio,
                                                  action_col: record_shadow_q.action_col,
                                                  counter_gen: record_shadow_q.counter_gen}};
          state_q <= S_WALK;
        end

        // ------------------------------------------------------------------
        // Insert and purge
        // ------------------------------------------------------------------
        S_WALK: begin
          state_q  <= S_WALK_WAIT;
          settle_q <= 1'b1;
        end

        S_WALK_WAIT: begin
          if (!settle_q && seq_done && !lanes_busy) begin
            state_q <= S_VECTOR;
          end
        end

        S_VECTOR: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (lanes_vec_done) begin
            state_q <= S_BUDGET;
          end else begin
            settle_q <= 1'b1;
          end
        end

        // A purge that does not fit whole in every lane is filled as a
        // partial purge instead
        S_BUDGET: begin
          if (lanes_error) begin
            status_q <= delete_q ? ST_DONE_STALE : ST_UNCORRECTABLE;
            state_q  <= S_CPL;
          end else if (lanes_vec_fail && delete_q) begin
            status_q      <= ST_DONE_STALE;
            lane_greedy_q <= 1'b1;
            state_q       <= S_FILL;
          end else if (lanes_vec_fail) begin
            status_q <= ST_NO_VECTOR_SPACE;
            state_q  <= S_CPL;
          end else begin
            status_q <= ST_DONE;
            if (!delete_q) begin
              engine_action_wr   <= '{valid: 1'b1, rule_id: rule_id,
                                      column: !record_active_q.action_col,
                                      action: action_t'(cmd_q.word[CmdWordAction])};
              engine_counter_req <= '{valid: 1'b1, read_clear: 1'b0, rule_id: rule_id,
                                      column: !record_active_q.counter_gen};
              action_pending_q   <= 1'b1;
              counter_pending_q  <= 1'b1;
            end
            state_q <= S_FILL;
          end
        end

        S_FILL: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (!lanes_vec_done) begin
            settle_q <= 1'b1;
          end else if (lanes_error || lanes_vec_fail) begin
            status_q <= delete_q ? ST_DONE_STALE : ST_UNCORRECTABLE;
            state_q  <= delete_q ? S_REWRITE : S_CPL;
          end else begin
            state_q <= S_REWRITE;
          end
        end

        S_REWRITE: begin
          state_q  <= S_REWRITE_WAIT;
          settle_q <= 1'b1;
        end

        S_REWRITE_WAIT: begin
          if (!settle_q && seq_done) begin
            state_q <= S_WRITEBACK;
          end
        end

        S_WRITEBACK: begin
          state_q  <= S_WRITEBACK_WAIT;
          settle_q <= 1'b1;
        end

        S_WRITEBACK_WAIT: begin
          if (!settle_q && !lanes_busy) begin
            state_q <= S_FINISH;
          end
        end

        S_FINISH: begin
          if (!action_pending_q && !counter_pending_q && rule_in_tcam) begin
            engine_tcam_wr <= '{content_wr: 1'b0, bank_wr: 1'b1, entry: tcam_entry,
                                content: '0, bank_bits: tcam_shadow_q};
            state_q        <= S_CPL;
          end else if (!action_pending_q && !counter_pending_q) begin
            engine_resolve_record_wr <= '{wr_en: 1'b1, tile: cmd_tile, slot: cmd_slot,
                                          record: delete_q ?
                                              '{valid: 1'b0, stale: status_q == ST_DONE_STALE,
                                                prio: record_shadow_q.prio,
                                                action_col: record_shadow_q.action_col,
                                                counter_gen: record_shadow_q.counter_gen} :
                                              '{valid: 1'b1, stale: 1'b0,
                                                prio: cmd_q.word[CmdWordArg][PrioW-1:0],
                                                action_col: !record_active_q.action_col,
                                                counter_gen: !record_active_q.counter_gen}};
            state_q <= S_CPL;
          end
        end

        // ------------------------------------------------------------------
        // Modify action and TCAM rules
        // ------------------------------------------------------------------
        S_MODIFY: begin
          if (!action_pending_q) begin
            engine_resolve_record_wr <= '{wr_en: 1'b1, tile: cmd_tile, slot: cmd_slot,
                                          record: '{valid: 1'b1, stale: 1'b0,
                                                    prio: record_shadow_q.prio,
                                                    action_col: !record_active_q.action_col,
                                                    counter_gen: record_shadow_q.counter_gen}};
            status_q <= ST_DONE;
            state_q  <= S_CPL;
          end
        end

        S_TCAM_WRITE: begin
          if (tcam_error_q) begin
            status_q <= ST_UNCORRECTABLE;
            state_q  <= S_CPL;
          end else if (head.opcode == OP_INSERT) begin
            if (tcam_shadow_q.valid) begin
              status_q <= ST_SLOT_OCCUPIED;
              state_q  <= S_CPL;
            end else if (tcam_active_q.valid) begin
              status_q <= ST_TCAM_ENTRY_BUSY;
              state_q  <= S_CPL;
            end else begin
              engine_tcam_wr <= '{content_wr: 1'b1, bank_wr: 1'b0, entry: tcam_entry,
                                  content: '{l3: head.ipv6 ? L3_IPV6 : L3_IPV4,
                                             prio: cmd_q.word[CmdWordArg][PrioW-1:0],
                                             value: {meta_value, proto_value, dst_port_lo,
                                                     src_port_lo,
                                                     head.ipv6 ? dst_value : {96'd0, dst_value[31:0]},
                                                     head.ipv6 ? src_value : {96'd0, src_value[31:0]}},
                                             mask: {meta_mask, proto_mask, dst_port_hi,
                                                    src_port_hi,
                                                    head.ipv6 ? dst_mask : {96'd0, dst_mask[31:0]},
                                                    head.ipv6 ? src_mask : {96'd0, src_mask[31:0]}}},
                                  bank_bits: '0};
              engine_action_wr   <= '{valid: 1'b1, rule_id: rule_id,
                                      column: !tcam_active_q.action_col,
                                      action: action_t'(cmd_q.word[CmdWordAction])};
              engine_counter_req <= '{valid: 1'b1, read_clear: 1'b0, rule_id: rule_id,
                                      column: !tcam_active_q.counter_gen};
              action_pending_q   <= 1'b1;
              counter_pending_q  <= 1'b1;
              tcam_shadow_q      <= '{valid: 1'b1, action_col: !tcam_active_q.action_col,
                                      counter_gen: !tcam_active_q.counter_gen};
              status_q           <= ST_DONE;
              state_q            <= S_FINISH;
            end
          end else if (head.opcode == OP_DELETE) begin
            if (!tcam_shadow_q.valid) begin
              status_q <= ST_SLOT_EMPTY;
              state_q  <= S_CPL;
            end else begin
              engine_tcam_wr <= '{content_wr: 1'b0, bank_wr: 1'b1, entry: tcam_entry,
                                  content: '0,
                                  bank_bits: '{valid: 1'b0,
                                               action_col: tcam_shadow_q.action_col,
                                               counter_gen: tcam_shadow_q.counter_gen}};
              status_q <= ST_DONE;
              state_q  <= S_CPL;
            end
          end else begin
            if (!tcam_shadow_q.valid) begin
              status_q <= ST_SLOT_EMPTY;
              state_q  <= S_CPL;
            end else begin
              engine_action_wr <= '{valid: 1'b1, rule_id: rule_id,
                                    column: !tcam_active_q.action_col,
                                    action: action_t'(cmd_q.word[CmdWordAction])};
              action_pending_q <= 1'b1;
              tcam_shadow_q    <= '{valid: 1'b1, action_col: !tcam_active_q.action_col,
                                    counter_gen: tcam_shadow_q.counter_gen};
              status_q         <= ST_DONE;
              state_q          <= S_FINISH;
            end
          end
        end

        // ------------------------------------------------------------------
        // Port boundaries
        // ------------------------------------------------------------------
        S_BOUND_PROBE: begin
          engine_range_req <= '{
              valid: 1'b1,
              op: BOUND_PROBE,
              field: field_dst ? PORT_FIELD_DST : PORT_FIELD_SRC,
              value: cmd_q.word[CmdWordArg][15:0],
              value_hi: '0
          };
          for (int tile = 0; tile < NumTiles; tile++) begin
            for (int chunk = 0; chunk < TileChunks; chunk++) begin
              table_select_q[tile][chunk] <= port_eligible[tile] &&
                                             port_chunk[tile] == ChunkIdxW'(chunk);
            end
          end
          state_q <= S_BOUND_PROBE_WAIT;
        end

        S_BOUND_PROBE_WAIT: begin
          if (range_engine_rsp.valid) begin
            bound_position_q <= range_engine_rsp.position;
            if (range_engine_rsp.uncorrectable) begin
              status_q <= ST_UNCORRECTABLE;
              state_q  <= S_CPL;
            end else if (head.opcode == OP_ADD_BOUNDARY && range_engine_rsp.present) begin
              status_q <= ST_BOUNDARY_PRESENT;
              state_q  <= S_CPL;
            end else if (head.opcode == OP_ADD_BOUNDARY && range_engine_rsp.full) begin
              status_q <= ST_BOUNDARY_LIST_FULL;
              state_q  <= S_CPL;
            end else if (head.opcode == OP_REMOVE_BOUNDARY && !range_engine_rsp.present) begin
              status_q <= ST_BOUNDARY_ABSENT;
              state_q  <= S_CPL;
            end else begin
              state_q <= S_BOUND_SCAN;
            end
          end
        end

        S_BOUND_SCAN: begin
          state_q  <= S_BOUND_SCAN_WAIT;
          settle_q <= 1'b1;
        end

        S_BOUND_SCAN_WAIT: begin
          if (!settle_q && seq_done) begin
            if (scan_error) begin
              status_q <= ST_UNCORRECTABLE;
              state_q  <= S_CPL;
            end else if (head.opcode == OP_REMOVE_BOUNDARY && scan_differ) begin
              status_q <= ST_BOUNDARY_IN_USE;
              state_q  <= S_CPL;
            end else begin
              adjust_local_q <= '0;
              for (int tile = 0; tile < NumTiles; tile++) begin
                if (head.opcode == OP_ADD_BOUNDARY) begin
                  adjust_inc_q[tile] <= capture_low[tile];
                  adjust_dec_q[tile] <= capture_top[tile];
                end else begin
                  adjust_inc_q[tile] <= '0;
                  adjust_dec_q[tile] <= capture_high[tile];
                end
              end
              state_q <= S_BOUND_SHIFT;
            end
          end
        end

        S_BOUND_SHIFT: begin
          state_q  <= S_BOUND_SHIFT_WAIT;
          settle_q <= 1'b1;
        end

        S_BOUND_SHIFT_WAIT: begin
          if (!settle_q && seq_done) begin
            state_q <= (head.opcode == OP_ADD_BOUNDARY) ? S_BOUND_ADJUST : S_BOUND_ZERO;
          end
        end

        S_BOUND_ZERO: begin
          state_q  <= S_BOUND_ZERO_WAIT;
          settle_q <= 1'b1;
        end

        S_BOUND_ZERO_WAIT: begin
          if (!settle_q && seq_done) begin
            adjust_local_q <= '0;
            state_q        <= S_BOUND_ADJUST;
          end
        end

        // Count edits run one local tile index at a time
        S_BOUND_ADJUST: begin
          lane_target_q <= adjust_local_q;
          lane_active_q <= adjust_lanes;
          state_q       <= S_BOUND_ADJUST_LOAD;
        end

        S_BOUND_ADJUST_LOAD: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (!lanes_busy) begin
            state_q <= S_BOUND_ADJUST_APPLY;
          end else begin
            settle_q <= 1'b1;
          end
        end

        S_BOUND_ADJUST_APPLY: begin
          state_q <= S_BOUND_ADJUST_WB;
        end

        S_BOUND_ADJUST_WB: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (!lanes_busy) begin
            if (32'(adjust_local_q) * GangTiles + GangTiles >= NumTiles) begin
              lane_active_q <= '0;
              state_q       <= S_BOUND_EDIT;
            end else begin
              adjust_local_q <= adjust_local_q + 1'b1;
              state_q        <= S_BOUND_ADJUST;
            end
          end else begin
            settle_q <= 1'b1;
          end
        end

        S_BOUND_EDIT: begin
          engine_range_req <= '{valid: 1'b1,
                                op: (head.opcode == OP_ADD_BOUNDARY) ? BOUND_INSERT : BOUND_REMOVE,
                                field: field_dst ? PORT_FIELD_DST : PORT_FIELD_SRC,
                                value: cmd_q.word[CmdWordArg][15:0], value_hi: '0};
          state_q <= S_BOUND_EDIT_WAIT;
        end

        S_BOUND_EDIT_WAIT: begin
          if (range_engine_rsp.valid) begin
            status_q <= range_engine_rsp.uncorrectable ? ST_UNCORRECTABLE : ST_DONE;
            state_q  <= S_CPL;
          end
        end

        // ------------------------------------------------------------------
        // Profiles
        // ------------------------------------------------------------------
        S_PROFILE_CLEAR: begin
          for (int tile = 0; tile < NumTiles; tile++) begin
            for (int chunk = 0; chunk < TileChunks; chunk++) begin
              table_select_q[tile][chunk] <= profile_named[tile];
            end
          end
          for (int position = 0; position < Positions; position++) begin
            if (whole_gang || 32'(position) == 32'(cmd_tile) % GangTiles) begin
              for (int chunk = 0; chunk < TileChunks; chunk++) begin
                lane_active_q[position][chunk] <= 32'(position) < NumTiles;
              end
            end
          end
          profile_tile_q  <= cmd_tile;
          profile_count_q <= whole_gang ? 2'd2 : 2'd0;
          record_index_q  <= '0;
          record_clear_q  <= 1'b1;
          state_q         <= S_PROFILE_LOAD;
        end

        S_PROFILE_LOAD: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (!lanes_busy) begin
            state_q <= S_PROFILE_WB;
          end else begin
            settle_q <= 1'b1;
          end
        end

        S_PROFILE_WB: begin
          state_q  <= S_PROFILE_WAIT;
          settle_q <= 1'b1;
        end

        S_PROFILE_WAIT: begin
          if (!settle_q && !lanes_busy && seq_done && !record_clear_q) begin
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
            table_select_q   <= '1;
            state_q <= S_RESYNC;
          end
        end

        S_RESYNC: begin
          state_q  <= S_RESYNC_DRAIN;
          settle_q <= 1'b1;
        end

        S_RESYNC_DRAIN: begin
          if (!settle_q && seq_done && !lanes_busy) begin
            resync_done_q  <= 1'b1;
            table_select_q <= '0;
            state_q        <= S_IDLE;
          end
        end

        // ------------------------------------------------------------------
        // Read and clear counters
        // ------------------------------------------------------------------
        S_COUNT_QUIET: begin
          if (record_error_q || tcam_error_q) begin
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
          lane_mode_q     <= 1'b0;
          lane_active_q   <= '0;
          lane_match_en_q <= 1'b0;
          lane_purge_en_q <= 1'b0;
          table_select_q  <= '0;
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
            state_q <= (head.opcode == OP_COMMIT) ? S_RESYNC_WAIT : S_IDLE;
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
  assign engine_regs_busy         = state_q != S_IDLE && state_q != S_INIT;
  logic unused_bits;
  assign unused_bits = ^{regs_unit_inject.data,
                         tile_engine_chunk_rsp, lane_config, head.reserved_hi, head.reserved_lo, record_active_q.valid,
                         record_active_q.stale, record_active_q.prio, tcam_shadow_q.counter_gen};

  assign engine_ingress_slot_req  = (lane_mode_q && (state_q == S_VECTOR || state_q == S_FILL)) ||
                                    action_pending_q || counter_pending_q || slot_wanted_q ||
                                    rebuild_slot_req;

endmodule

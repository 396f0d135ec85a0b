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
    input  logic                 epoch_unit_resync_busy,
    input  logic                 epoch_unit_shadow_bank,

    // Tiles
    output chunk_req_t [NumTiles-1:0][TileChunks-1:0] engine_tile_chunk_req,
    input  chunk_rsp_t [NumTiles-1:0][TileChunks-1:0] tile_engine_chunk_rsp,
    output vec_req_t   [NumTiles-1:0][TileChunks-1:0] engine_tile_vec_req,
    output logic       [NumTiles-1:0]                 engine_tile_vec_go,
    input  logic       [NumTiles-1:0]                 tile_engine_vec_slot,
    input  logic       [NumTiles-1:0][TileChunks-1:0] tile_engine_vec_busy,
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

  // ==========================================================================
  // Command image
  // ==========================================================================

  cmd_image_t cmd_image;
  cmd_head_t  head;
  rule_key_t  key;
  logic       shadow_bank;

  assign head        = cmd_head_t'(cmd_image.word[CmdWordHead]);
  assign key         = cmd_rule_key(cmd_image);
  assign shadow_bank = epoch_unit_shadow_bank;

  // ==========================================================================
  // Profiles
  // ==========================================================================

  profile_e [1:0][NumTiles-1:0] profile_q;
  logic     [1:0][NumTiles-1:0] profile_bad;
  logic     [1:0][NumTiles-1:0] profile_single;
  logic     [1:0]               profile_repair;
  logic     [NumTiles-1:0]      profile_wr_en;
  logic                         profile_resync;
  logic                         profile_inject_done;
  err_report_t                  profile_err;

  dacl_update_profile #(
      .NumTiles (NumTiles)
  ) u_profile (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .shadow_bank                (shadow_bank),
      .engine_profile_wr_en       (profile_wr_en),
      .engine_profile_wr_data     (profile_e'(cmd_image.word[CmdWordArg][1:0])),
      .engine_profile_resync      (profile_resync),
      .profile_unit_value         (profile_q),
      .profile_unit_bad           (profile_bad),
      .engine_resolve_profile_bad (engine_resolve_profile_bad),
      .profile_scrub_single       (profile_single),
      .scrub_profile_repair       (profile_repair),
      .regs_unit_inject           (regs_unit_inject),
      .profile_regs_inject_done   (profile_inject_done),
      .profile_regs_err           (profile_err)
  );

  assign engine_unit_profile = profile_q;

  // ==========================================================================
  // Table sequencer
  // ==========================================================================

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
  logic [Positions-1:0][TileChunks-1:0]                 lane_rd_en;
  logic [Positions-1:0][TileChunks-1:0][TableAddrW-1:0] lane_rd_addr;
  logic [Positions-1:0][TileChunks-1:0]                 lane_reread;
  vec_req_t    [Positions-1:0][TileChunks-1:0]          lane_vec_req;
  logic        [NumTiles-1:0]                           tile_vec_take;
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
  logic                  lane_greedy_q;
  lane_strobe_t          lane_strobe;
  logic [MaxTiles-1:0][VecIdW-1:0] adjust_inc_q;
  logic [MaxTiles-1:0][VecIdW-1:0] adjust_dec_q;
  logic                  inject_lane;
  tile_place_t           inject_place;

  // Codes from NumTiles up name no tile of the block, but their placement
  // still matches lanes that exist, so they are refused here
  assign inject_lane  = regs_unit_inject.armed && regs_unit_inject.table_id == TBL_LANE_META &&
                        32'(regs_unit_inject.tile) < NumTiles;
  assign inject_place = tile_place(regs_unit_inject.tile);

  dacl_update_lane_config u_lane_config (
      .engine_config_ipv6        (lane_ipv6_q),
      .engine_config_src_value   (key.src_value),
      .engine_config_src_mask    (key.src_mask),
      .engine_config_dst_value   (key.dst_value),
      .engine_config_dst_mask    (key.dst_mask),
      .engine_config_proto_value (key.proto_value),
      .engine_config_proto_mask  (key.proto_mask),
      .engine_config_meta_value  (key.meta_value),
      .engine_config_meta_mask   (key.meta_mask),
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
              vec_take  = tile_vec_take[local_tile * Positions + position];
              vec_rsp   = tile_engine_vec_rsp[local_tile * Positions + position][chunk];
            end
          end
        end

        dacl_update_lane #(
            .LaneTiles((NumTiles - position + Positions - 1) / Positions)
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
            .engine_lane_load          (lane_strobe.load && active),
            .engine_lane_walk_rsp      (active && seq_rsp_q && seq_rsp_kind_q == SEQ_WALK),
            .engine_lane_rewrite_rsp   (active && seq_rsp_q && seq_rsp_kind_q == SEQ_REWRITE),
            .engine_lane_rsp_addr      (seq_rsp_addr_q),
            .engine_lane_reread        (lane_strobe.reread && active),
            .engine_lane_vec_start     (lane_strobe.vec_start && active),
            .engine_lane_vec_fill      (lane_strobe.vec_fill && active),
            .engine_lane_greedy        (lane_greedy_q),
            .engine_lane_discard       (lane_strobe.discard && active),
            .engine_lane_writeback     (lane_strobe.writeback && active),
            .engine_lane_clear_shadow  (lane_strobe.clear_shadow && active),
            .engine_lane_adjust        (lane_strobe.adjust && active),
            .engine_lane_adjust_inc    (adjust_inc_q[target_tile]),
            .engine_lane_adjust_dec    (adjust_dec_q[target_tile]),
            .engine_lane_resync        (lane_strobe.resync),
            .tile_lane_chunk_rsp       (table_rsp),
            .lane_tile_wr_en           (lane_wr_en[position][chunk]),
            .lane_tile_wr_addr         (lane_wr_addr[position][chunk]),
            .lane_tile_wr_mask         (lane_wr_mask[position][chunk]),
            .lane_tile_wr_data         (lane_wr_data[position][chunk]),
            .lane_tile_rd_en           (lane_rd_en[position][chunk]),
            .lane_tile_rd_addr         (lane_rd_addr[position][chunk]),
            .lane_tile_vec_req         (lane_vec_req[position][chunk]),
            .tile_lane_vec_take        (vec_take && active),
            .tile_lane_vec_rsp         (active ? vec_rsp : '0),
            .lane_engine_busy          (lane_busy[position][chunk]),
            .lane_engine_vec_done      (lane_vec_done[position][chunk]),
            .lane_engine_vec_fail      (lane_vec_fail[position][chunk]),
            .lane_engine_error         (lane_error[position][chunk]),
            .lane_engine_reread        (lane_reread[position][chunk]),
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
            .engine_lane_inject        (inject_lane && inject_place.position == 2'(position)),
            .engine_lane_inject_tile   (inject_place.gang),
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
        assign lane_rd_en[position][chunk]         = 1'b0;
        assign lane_rd_addr[position][chunk]       = '0;
        assign lane_reread[position][chunk]        = 1'b0;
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
  logic lanes_reread;

  assign lanes_busy     = |(lane_busy & lane_present);
  assign lanes_vec_done = &(lane_vec_done | ~lane_active_q);
  assign lanes_vec_fail = |(lane_vec_fail & lane_active_q);
  assign lanes_error    = |(lane_error & lane_active_q);
  assign lanes_reread   = |(lane_reread & lane_active_q);

  assign engine_top_init_done    = &lane_init_done;
  assign engine_regs_inject_done = |lane_inject_done || profile_inject_done;

  // Scrub steps and rebuilds start only while no command runs or waits, and
  // a rebuild pauses when one arrives
  logic engine_idle;
  logic engine_ready;
  logic rebuild_hold;
  logic rebuild_slot_req;
  logic seq_slot_req;

  assign engine_ready = engine_top_init_done && !engine_regs_busy;
  assign engine_idle  = engine_ready && !queue_engine_cmd_valid;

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
      .profile_scrub_single     (profile_single),
      .profile_scrub_bad        (profile_bad),
      .scrub_profile_repair     (profile_repair)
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
  seq_start_t                          seq_start_any;

  dacl_update_tile_port #(
      .NumTiles (NumTiles)
  ) u_tile_port (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_start_any            (seq_start_any),
      .seq_done                 (seq_done),
      .seq_rsp_q                (seq_rsp_q),
      .seq_rsp_kind_q           (seq_rsp_kind_q),
      .seq_rsp_addr_q           (seq_rsp_addr_q),
      .seq_slot_req             (seq_slot_req),
      .shadow_bank              (shadow_bank),
      .table_select_q           (table_select_q),
      .lane_mode_q              (lane_mode_q),
      .lane_active_q            (lane_active_q),
      .lane_target_q            (lane_target_q),
      .lane_wr_en               (lane_wr_en),
      .lane_wr_addr             (lane_wr_addr),
      .lane_wr_mask             (lane_wr_mask),
      .lane_wr_data             (lane_wr_data),
      .lane_rd_en               (lane_rd_en),
      .lane_rd_addr             (lane_rd_addr),
      .lane_vec_req             (lane_vec_req),
      .engine_rebuild_ready     (engine_ready),
      .queue_rebuild_cmd_valid  (queue_engine_cmd_valid),
      .rebuild_cmd_hold         (rebuild_hold),
      .profile_rebuild_wr_en    (profile_wr_en),
      .lane_rebuild_resync      (lane_strobe.resync),
      .lane_rebuild_req         (lane_rebuild_req),
      .lane_rebuild_tile        (lane_rebuild_tile),
      .lane_rebuild_pair        (lane_rebuild_pair),
      .rebuild_lane_write       (lane_rebuild_write),
      .rebuild_lane_drop        (lane_rebuild_drop),
      .rebuild_lane_count       (lane_rebuild_count),
      .rebuild_lane_sig         (lane_rebuild_sig),
      .rebuild_ingress_slot_req (rebuild_slot_req),
      .engine_tile_chunk_req    (engine_tile_chunk_req),
      .tile_engine_chunk_rsp    (tile_engine_chunk_rsp),
      .engine_tile_vec_req      (engine_tile_vec_req),
      .tile_engine_vec_take     (tile_vec_take),
      .tile_engine_vec_rsp      (tile_engine_vec_rsp)
  );

  // ==========================================================================
  // Vector takes
  // ==========================================================================

  // The take is decided here from the final requests and the tile's flop
  // flags, so no path leaves for a tile and returns in the same cycle
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_vec_take
    logic vec_pending;
    logic vec_busy_wait;

    always_comb begin
      vec_pending   = 1'b0;
      vec_busy_wait = 1'b0;
      for (int chunk = 0; chunk < TileChunks; chunk++) begin
        vec_pending   |= engine_tile_vec_req[tile][chunk].op != VEC_NOP;
        vec_busy_wait |= tile_engine_vec_busy[tile][chunk] &&
                         (engine_tile_vec_req[tile][chunk].op inside {VEC_WRITE, VEC_COMPARE});
      end
    end

    assign engine_tile_vec_go[tile] = tile_engine_vec_slot[tile] && vec_pending && !vec_busy_wait;
    assign tile_vec_take[tile]      = pipe_en && engine_tile_vec_go[tile];
  end

  // ==========================================================================
  // Command units
  // ==========================================================================

  slot_record_t    record_active;
  slot_record_t    record_shadow;
  tcam_bank_bits_t tcam_active;
  tcam_bank_bits_t tcam_shadow;
  logic            tcam_active_error;
  logic            tcam_shadow_error;
  logic            delete_cmd;
  logic            action_pending;
  logic            counter_pending;

  logic            vector_start;
  logic            vector_done;
  status_e         vector_status;
  action_wr_t      vector_action;
  counter_req_t    vector_counter;
  logic            vector_slot_req;
  lane_strobe_t    vector_strobe;
  seq_start_t      vector_seq_start;
  record_wr_t      vector_record_wr;

  logic            tcam_start;
  logic            tcam_done;
  status_e         tcam_status;
  action_wr_t      tcam_action;
  counter_req_t    tcam_counter;

  logic            bound_start;
  logic            bound_done;
  status_e         bound_status;
  lane_set_t       bound_lane_set;
  logic            bound_select_set;
  logic [NumTiles-1:0][TileChunks-1:0] bound_select;
  lane_strobe_t    bound_strobe;
  seq_start_t      bound_seq_start;
  bound_req_t      bound_range_req;
  logic            bound_slot_req;

  logic            profile_start;
  logic            profile_done;
  lane_set_t       profile_lane_set;
  logic            profile_select_set;
  logic [NumTiles-1:0][TileChunks-1:0] profile_select;
  lane_strobe_t    profile_strobe;
  seq_start_t      profile_seq_start;
  record_wr_t      profile_record_wr;

  logic            cmd_slot_req;
  lane_strobe_t    cmd_strobe;
  seq_start_t      cmd_seq_start;
  record_wr_t      cmd_record_wr;
  bound_req_t      cmd_range_req;

  dacl_update_cmd #(
      .NumTiles    (NumTiles),
      .TcamEntries (TcamEntries)
  ) u_cmd (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .init_busy                      (init_busy),
      .pipe_en                        (pipe_en),
      .lane_cmd_init_done             (engine_top_init_done),
      .cmd_regs_busy                  (engine_regs_busy),
      .queue_engine_cmd_valid         (queue_engine_cmd_valid),
      .queue_engine_cmd               (queue_engine_cmd),
      .queue_engine_cmd_uncorrectable (queue_engine_cmd_uncorrectable),
      .rebuild_cmd_hold               (rebuild_hold),
      .engine_queue_cmd_pop           (engine_queue_cmd_pop),
      .engine_queue_cpl_push          (engine_queue_cpl_push),
      .engine_queue_cpl               (engine_queue_cpl),
      .queue_engine_cpl_full          (queue_engine_cpl_full),
      .ingress_regs_hdr_seq           (ingress_regs_hdr_seq),
      .cmd_ingress_slot_req           (cmd_slot_req),
      .ingress_engine_slot_grant      (ingress_engine_slot_grant),
      .engine_epoch_commit_req        (engine_epoch_commit_req),
      .epoch_engine_commit_done       (epoch_engine_commit_done),
      .epoch_engine_commit_epoch      (epoch_engine_commit_epoch),
      .epoch_engine_commit_seq        (epoch_engine_commit_seq),
      .epoch_engine_resync_start      (epoch_engine_resync_start),
      .engine_epoch_resync_done       (engine_epoch_resync_done),
      .epoch_unit_resync_busy         (epoch_unit_resync_busy),
      .shadow_bank                    (shadow_bank),
      .profile_cmd_value              (profile_q),
      .profile_cmd_bad                (profile_bad),
      .cmd_profile_resync             (profile_resync),
      .cmd_unit_image                 (cmd_image),
      .cmd_unit_delete                (delete_cmd),
      .cmd_unit_record_active         (record_active),
      .cmd_unit_record_shadow         (record_shadow),
      .cmd_unit_tcam_active           (tcam_active),
      .cmd_unit_tcam_shadow           (tcam_shadow),
      .cmd_unit_tcam_active_error     (tcam_active_error),
      .cmd_unit_tcam_shadow_error     (tcam_shadow_error),
      .cmd_unit_action_pending        (action_pending),
      .cmd_unit_counter_pending       (counter_pending),
      .cmd_vector_start               (vector_start),
      .vector_cmd_done                (vector_done),
      .vector_cmd_status              (vector_status),
      .vector_cmd_action              (vector_action),
      .vector_cmd_counter             (vector_counter),
      .cmd_tcam_start                 (tcam_start),
      .tcam_cmd_done                  (tcam_done),
      .tcam_cmd_status                (tcam_status),
      .tcam_cmd_action                (tcam_action),
      .tcam_cmd_counter               (tcam_counter),
      .cmd_bound_start                (bound_start),
      .bound_cmd_done                 (bound_done),
      .bound_cmd_status               (bound_status),
      .bound_cmd_lane_set             (bound_lane_set),
      .bound_cmd_select_set           (bound_select_set),
      .bound_cmd_select               (bound_select),
      .cmd_profile_start              (profile_start),
      .profile_cmd_done               (profile_done),
      .profile_cmd_lane_set           (profile_lane_set),
      .profile_cmd_select_set         (profile_select_set),
      .profile_cmd_select             (profile_select),
      .cmd_lane_mode                  (lane_mode_q),
      .cmd_lane_active                (lane_active_q),
      .cmd_lane_target                (lane_target_q),
      .cmd_lane_match_en              (lane_match_en_q),
      .cmd_lane_purge_en              (lane_purge_en_q),
      .cmd_lane_ipv6                  (lane_ipv6_q),
      .cmd_lane_slot                  (lane_slot_q),
      .cmd_lane_slot_sig              (lane_slot_sig_q),
      .cmd_lane_src_lo                (src_lo_q),
      .cmd_lane_src_hi                (src_hi_q),
      .cmd_lane_dst_lo                (dst_lo_q),
      .cmd_lane_dst_hi                (dst_hi_q),
      .cmd_lane_strobe                (cmd_strobe),
      .cmd_seq_select                 (table_select_q),
      .cmd_seq_start                  (cmd_seq_start),
      .seq_cmd_done                   (seq_done),
      .lane_cmd_busy                  (lanes_busy),
      .cmd_resolve_record_wr          (cmd_record_wr),
      .engine_resolve_record_rd       (engine_resolve_record_rd),
      .resolve_engine_record_rsp      (resolve_engine_record_rsp),
      .engine_tcam_rd_en              (engine_tcam_rd_en),
      .engine_tcam_rd_entry           (engine_tcam_rd_entry),
      .tcam_engine_rsp                (tcam_engine_rsp),
      .cmd_range_req                  (cmd_range_req),
      .range_engine_rsp               (range_engine_rsp),
      .engine_action_wr               (engine_action_wr),
      .action_engine_wr_take          (action_engine_wr_take),
      .engine_action_default_wr       (engine_action_default_wr),
      .engine_action_default          (engine_action_default),
      .engine_counter_req             (engine_counter_req),
      .counter_engine_req_take        (counter_engine_req_take),
      .counter_engine_rsp             (counter_engine_rsp)
  );

  dacl_update_vector_cmd #(
      .NumTiles (NumTiles)
  ) u_vector_cmd (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cmd_vector_start           (vector_start),
      .cmd_vector_delete          (delete_cmd),
      .cmd_vector_image           (cmd_image),
      .cmd_vector_record_active   (record_active),
      .cmd_vector_record_shadow   (record_shadow),
      .cmd_vector_action_pending  (action_pending),
      .cmd_vector_counter_pending (counter_pending),
      .vector_cmd_done            (vector_done),
      .vector_cmd_status          (vector_status),
      .vector_cmd_action          (vector_action),
      .vector_cmd_counter         (vector_counter),
      .lane_vector_busy           (lanes_busy),
      .lane_vector_done           (lanes_vec_done),
      .lane_vector_fail           (lanes_vec_fail),
      .lane_vector_error          (lanes_error),
      .lane_vector_reread         (lanes_reread),
      .seq_vector_done            (seq_done),
      .lane_vector_active         (lane_active_q),
      .lane_vector_target         (lane_target_q),
      .tile_vector_chunk_rsp      (tile_engine_chunk_rsp),
      .vector_lane_strobe         (vector_strobe),
      .vector_lane_greedy         (lane_greedy_q),
      .vector_seq_start           (vector_seq_start),
      .vector_ingress_slot_req    (vector_slot_req),
      .vector_resolve_record_wr   (vector_record_wr)
  );

  dacl_update_tcam_cmd u_tcam_cmd (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cmd_tcam_start           (tcam_start),
      .cmd_tcam_image           (cmd_image),
      .cmd_tcam_active          (tcam_active),
      .cmd_tcam_shadow          (tcam_shadow),
      .cmd_tcam_active_error    (tcam_active_error),
      .cmd_tcam_shadow_error    (tcam_shadow_error),
      .cmd_tcam_action_pending  (action_pending),
      .cmd_tcam_counter_pending (counter_pending),
      .tcam_cmd_done            (tcam_done),
      .tcam_cmd_status          (tcam_status),
      .tcam_cmd_action          (tcam_action),
      .tcam_cmd_counter         (tcam_counter),
      .engine_tcam_wr           (engine_tcam_wr)
  );

  dacl_update_bound_cmd #(
      .NumTiles (NumTiles)
  ) u_bound_cmd (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cmd_bound_start          (bound_start),
      .cmd_bound_image          (cmd_image),
      .bound_cmd_done           (bound_done),
      .bound_cmd_status         (bound_status),
      .bound_cmd_lane_set       (bound_lane_set),
      .bound_cmd_select_set     (bound_select_set),
      .bound_cmd_select         (bound_select),
      .bound_range_req          (bound_range_req),
      .range_engine_rsp         (range_engine_rsp),
      .shadow_bank              (shadow_bank),
      .profile_bound_shadow     (profile_q[shadow_bank]),
      .seq_bound_rsp            (seq_rsp_q),
      .seq_bound_rsp_kind       (seq_rsp_kind_q),
      .seq_bound_rsp_addr       (seq_rsp_addr_q),
      .tile_bound_chunk_rsp     (tile_engine_chunk_rsp),
      .lane_bound_busy          (lanes_busy),
      .seq_bound_done           (seq_done),
      .bound_lane_strobe        (bound_strobe),
      .bound_lane_adjust_inc    (adjust_inc_q),
      .bound_lane_adjust_dec    (adjust_dec_q),
      .bound_seq_start          (bound_seq_start),
      .bound_ingress_slot_req   (bound_slot_req)
  );

  dacl_update_profile_cmd #(
      .NumTiles (NumTiles)
  ) u_profile_cmd (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cmd_profile_start         (profile_start),
      .cmd_profile_image         (cmd_image),
      .profile_cmd_done          (profile_done),
      .profile_cmd_lane_set      (profile_lane_set),
      .profile_cmd_select_set    (profile_select_set),
      .profile_cmd_select        (profile_select),
      .profile_store_wr_en       (profile_wr_en),
      .profile_resolve_record_wr (profile_record_wr),
      .lane_profile_busy         (lanes_busy),
      .seq_profile_done          (seq_done),
      .profile_lane_strobe       (profile_strobe),
      .profile_seq_start         (profile_seq_start)
  );

  // ==========================================================================
  // Merged strobes and requests
  // ==========================================================================

  // Only the running unit drives its strobes and requests, so they are ORed
  assign lane_strobe       = cmd_strobe | vector_strobe | bound_strobe | profile_strobe;

  assign seq_start_any   = vector_seq_start.valid  ? vector_seq_start  :
                           bound_seq_start.valid   ? bound_seq_start   :
                           profile_seq_start.valid ? profile_seq_start : cmd_seq_start;

  assign engine_resolve_record_wr = cmd_record_wr | vector_record_wr | profile_record_wr;
  assign engine_range_req         = cmd_range_req | bound_range_req;
  assign engine_ingress_slot_req  = cmd_slot_req || vector_slot_req || bound_slot_req ||
                                    rebuild_slot_req || seq_slot_req;

  logic unused_bits;
  assign unused_bits = ^{regs_unit_inject.data, tile_engine_chunk_rsp, lane_config,
                         head.reserved_hi, head.reserved_lo, head.rule_id, head.ipv6,
                         head.opcode, head.field_dst, tcam_shadow.counter_gen, key.src_port_lo, key.src_port_hi,
                         key.dst_port_lo, key.dst_port_hi};

endmodule

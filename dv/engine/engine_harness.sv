// ============================================================================
// engine_harness.sv : update engine testbench with the real lookup units
// ============================================================================

module engine_harness
  import dacl_pkg::*;
#(
  parameter int unsigned NumTiles    = 12,
  parameter int unsigned TcamEntries = 64
) (
  input  logic                 clk,
  input  logic                 rst_n,

  // Header stream
  input  logic                 s_axis_hdr_tvalid,
  output logic                 s_axis_hdr_tready,
  input  logic [HdrW-1:0]      s_axis_hdr_tdata,
  input  logic [HdrBytes-1:0]  s_axis_hdr_tkeep,
  input  logic                 s_axis_hdr_tlast,
  input  logic [HdrUserW-1:0]  s_axis_hdr_tuser,

  // Result stream
  output logic                 m_axis_res_tvalid,
  input  logic                 m_axis_res_tready,
  output logic [ResultW-1:0]   m_axis_res_tdata,

  // Command level
  input  logic                 cmd_valid,
  input  logic [CmdW-1:0]      cmd_image,
  input  logic                 cmd_uncorrectable,
  output logic                 cmd_pop,
  output logic                 cpl_push,
  output logic [CplW-1:0]      cpl_image,
  input  logic                 cpl_full,
  input  err_inject_t          inject,
  output logic                 slot_grant,
  output logic [SeqW-1:0]      hdr_seq,
  output logic                 engine_busy,
  output logic                 ready,
  output logic                 resync_busy,

  // Engine walk steps
  input  scrub_req_t           scrub_req,
  output scrub_rsp_t           scrub_rsp,

  // Host registers (unused)
  input  logic                 s_axil_awvalid,
  output logic                 s_axil_awready,
  input  logic [AxilAddrW-1:0] s_axil_awaddr,
  input  logic [2:0]           s_axil_awprot,
  input  logic                 s_axil_wvalid,
  output logic                 s_axil_wready,
  input  logic [AxilDataW-1:0] s_axil_wdata,
  input  logic [3:0]           s_axil_wstrb,
  output logic                 s_axil_bvalid,
  input  logic                 s_axil_bready,
  output logic [1:0]           s_axil_bresp,
  input  logic                 s_axil_arvalid,
  output logic                 s_axil_arready,
  input  logic [AxilAddrW-1:0] s_axil_araddr,
  input  logic [2:0]           s_axil_arprot,
  output logic                 s_axil_rvalid,
  input  logic                 s_axil_rready,
  output logic [AxilDataW-1:0] s_axil_rdata,
  output logic [1:0]           s_axil_rresp,

  output logic                 irq
);

  // ==========================================================================
  // Error report sources
  // ==========================================================================

  localparam int unsigned ErrSrcTiles   = 0;
  localparam int unsigned ErrSrcResolve = NumTiles;
  localparam int unsigned ErrSrcRange   = NumTiles + 2;
  localparam int unsigned ErrSrcTcam    = NumTiles + 3;
  localparam int unsigned ErrSrcAction  = NumTiles + 4;
  localparam int unsigned ErrSrcCounter = NumTiles + 5;
  localparam int unsigned ErrSrcEngine  = NumTiles + 6;
  localparam int unsigned ErrSrcQueue   = NumTiles + 7;
  localparam int unsigned ErrSources    = NumTiles + 8;

  // ==========================================================================
  // Nets
  // ==========================================================================

  logic                      rst_n_sync;
  logic                      pipe_en;
  logic                      init_busy;

  // Init completion per RAM owner
  logic [NumTiles-1:0]       tile_top_init_done;
  logic                      engine_top_init_done;
  logic                      action_top_init_done;
  logic                      counter_top_init_done;
  logic                      resolve_top_init_done;
  logic                      epoch_unit_resync_busy;
  logic                      resolve_epoch_resync_busy;

  // Lookup path
  hdr_beat_t                 ingress_extract_beat_p0;
  pipe_tag_t                 ingress_extract_tag_p0;
  hdr_fields_t               extract_range_fields_p4;
  pipe_tag_t                 extract_range_tag_p4;
  logic                      extract_regs_trunc;
  logic                      extract_regs_nonip;
  lookup_key_t               range_tile_key_p6;
  pipe_tag_t                 range_tile_tag_p6;
  logic [NumTiles-1:0][Slots-1:0] tile_resolve_vector_p11;
  logic [NumTiles-1:0]       tile_resolve_error_p11;
  pipe_tag_t [NumTiles-1:0]  tile_resolve_tag_p11;
  winner_t                   tcam_resolve_winner_p16;
  winner_t                   resolve_action_winner_p19;
  pipe_tag_t                 resolve_action_tag_p19;

  // Slot grants
  logic                      engine_ingress_slot_req;
  logic                      ingress_engine_slot_grant;
  logic                      resolve_ingress_slot_req;
  logic                      maint_slot_req;

  // Epochs
  logic [EpochW-1:0]         epoch_ingress_active;
  logic                      epoch_ingress_flip;
  logic                      ingress_epoch_flip_done;
  logic [SeqW-1:0]           ingress_epoch_flip_seq;
  logic                      ingress_epoch_accept;
  logic                      ingress_epoch_accept_bank;
  logic                      action_epoch_retire;
  logic                      action_epoch_retire_bank;
  logic [SeqW-1:0]           ingress_regs_hdr_seq;
  logic                      engine_epoch_commit_req;
  logic                      epoch_engine_commit_done;
  logic [EpochW-1:0]         epoch_engine_commit_epoch;
  logic [SeqW-1:0]           epoch_engine_commit_seq;
  logic                      epoch_engine_resync_start;
  logic                      engine_epoch_resync_done;
  logic                      epoch_unit_resync;
  logic                      epoch_unit_shadow_bank;
  logic                      epoch_regs_busy;

  // Engine ports into the lookup units
  chunk_req_t [NumTiles-1:0][TileChunks-1:0] engine_tile_chunk_req;
  chunk_rsp_t [NumTiles-1:0][TileChunks-1:0] tile_engine_chunk_rsp;
  vec_req_t   [NumTiles-1:0][TileChunks-1:0] engine_tile_vec_req;
  logic       [NumTiles-1:0]                 engine_tile_vec_go;
  logic       [NumTiles-1:0]                 tile_engine_vec_slot;
  logic       [NumTiles-1:0][TileChunks-1:0] tile_engine_vec_busy;
  vec_rsp_t   [NumTiles-1:0][TileChunks-1:0] tile_engine_vec_rsp;
  profile_e   [1:0][NumTiles-1:0]            engine_unit_profile;
  record_wr_t                engine_resolve_record_wr;
  record_rd_t                engine_resolve_record_rd;
  logic [1:0]                engine_resolve_profile_bad;
  record_rsp_t               resolve_engine_record_rsp;
  tcam_wr_t                  engine_tcam_wr;
  logic                      engine_tcam_rd_en;
  logic [TcamIdxW-1:0]       engine_tcam_rd_entry;
  tcam_rsp_t                 tcam_engine_rsp;
  bound_req_t                engine_range_req;
  bound_rsp_t                range_engine_rsp;
  action_wr_t                engine_action_wr;
  logic                      action_engine_wr_take;
  logic                      engine_action_default_wr;
  action_t                   engine_action_default;
  counter_req_t              engine_counter_req;
  logic                      counter_engine_req_take;
  counter_rsp_t              counter_engine_rsp;
  logic                      engine_regs_busy;

  // Command and completion queues
  logic                      queue_engine_cmd_valid;
  cmd_image_t                queue_engine_cmd;
  logic                      engine_queue_cmd_pop;
  logic                      queue_engine_cmd_uncorrectable;
  logic                      engine_queue_cpl_push;
  cpl_image_t                engine_queue_cpl;
  logic                      queue_engine_cpl_full;

  // Errors, injection and interrupts
  tile_err_report_t [NumTiles-1:0] tile_regs_err;
  err_report_t [ErrSources-1:ErrSrcResolve] unit_regs_err;
  err_inject_t               regs_unit_inject;
  logic [ErrSources-1:0]     unit_regs_inject_done;
  logic                      action_regs_lookup_error;
  logic                      action_counter_error_p21;

  // ==========================================================================
  // Reset
  // ==========================================================================

  dacl_reset_sync u_reset_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_sync (rst_n_sync)
  );

  assign init_busy = !(&tile_top_init_done && engine_top_init_done &&
                       action_top_init_done && counter_top_init_done &&
                       resolve_top_init_done);

  // ==========================================================================
  // Lookup path
  // ==========================================================================

  dacl_ingress u_ingress (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .pipe_en                   (pipe_en),
    .init_busy                 (init_busy),
    .s_axis_hdr_tvalid         (s_axis_hdr_tvalid),
    .s_axis_hdr_tready         (s_axis_hdr_tready),
    .s_axis_hdr_tdata          (s_axis_hdr_tdata),
    .s_axis_hdr_tkeep          (s_axis_hdr_tkeep),
    .s_axis_hdr_tlast          (s_axis_hdr_tlast),
    .s_axis_hdr_tuser          (s_axis_hdr_tuser),
    .ingress_extract_beat_p0   (ingress_extract_beat_p0),
    .ingress_extract_tag_p0    (ingress_extract_tag_p0),
    .engine_ingress_slot_req   (maint_slot_req),
    .ingress_engine_slot_grant (ingress_engine_slot_grant),
    .scrub_ingress_slot_req    (1'b0),
    .ingress_scrub_slot_grant  (),
    .regs_ingress_scrub_guard  ('0),
    .epoch_ingress_active      (epoch_ingress_active),
    .epoch_ingress_flip        (epoch_ingress_flip),
    .ingress_epoch_flip_done   (ingress_epoch_flip_done),
    .ingress_epoch_flip_seq    (ingress_epoch_flip_seq),
    .ingress_epoch_accept      (ingress_epoch_accept),
    .ingress_epoch_accept_bank (ingress_epoch_accept_bank),
    .ingress_regs_hdr_seq      (ingress_regs_hdr_seq)
  );

  dacl_key_extract u_key_extract (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .pipe_en                 (pipe_en),
    .ingress_extract_beat_p0 (ingress_extract_beat_p0),
    .ingress_extract_tag_p0  (ingress_extract_tag_p0),
    .extract_range_fields_p4 (extract_range_fields_p4),
    .extract_range_tag_p4    (extract_range_tag_p4),
    .extract_regs_trunc      (extract_regs_trunc),
    .extract_regs_nonip      (extract_regs_nonip)
  );

  dacl_port_range u_port_range (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .pipe_en                 (pipe_en),
    .extract_range_fields_p4 (extract_range_fields_p4),
    .extract_range_tag_p4    (extract_range_tag_p4),
    .range_tile_key_p6       (range_tile_key_p6),
    .range_tile_tag_p6       (range_tile_tag_p6),
    .engine_range_req        (engine_range_req),
    .range_engine_rsp        (range_engine_rsp),
    .epoch_unit_resync       (epoch_unit_resync),
    .epoch_unit_resync_busy  (epoch_unit_resync_busy),
    .epoch_unit_shadow_bank  (epoch_unit_shadow_bank),
    .regs_unit_inject        (regs_unit_inject),
    .range_regs_inject_done  (unit_regs_inject_done[ErrSrcRange]),
    .range_regs_err          (unit_regs_err[ErrSrcRange])
  );

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
    dacl_tile u_tile (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .pipe_en                 (pipe_en),
      .tile_index              (TileIdW'(tile)),
      .range_tile_key_p6       (range_tile_key_p6),
      .range_tile_tag_p6       (range_tile_tag_p6),
      .engine_tile_profile     ({engine_unit_profile[1][tile],
                                 engine_unit_profile[0][tile]}),
      .tile_resolve_vector_p11 (tile_resolve_vector_p11[tile]),
      .tile_resolve_error_p11  (tile_resolve_error_p11[tile]),
      .tile_resolve_tag_p11    (tile_resolve_tag_p11[tile]),
      .engine_tile_chunk_req   (engine_tile_chunk_req[tile]),
      .tile_engine_chunk_rsp   (tile_engine_chunk_rsp[tile]),
      .engine_tile_vec_req     (engine_tile_vec_req[tile]),
      .engine_tile_vec_go      (engine_tile_vec_go[tile]),
      .tile_engine_vec_slot    (tile_engine_vec_slot[tile]),
      .tile_engine_vec_busy    (tile_engine_vec_busy[tile]),
      .tile_engine_vec_rsp     (tile_engine_vec_rsp[tile]),
      .tile_top_init_done      (tile_top_init_done[tile]),
      .scrub_tile_req          ('0),
      .tile_scrub_rsp          (),
      .epoch_unit_resync_busy  (epoch_unit_resync_busy),
      .regs_unit_inject        (regs_unit_inject),
      .tile_regs_inject_done   (unit_regs_inject_done[ErrSrcTiles + tile]),
      .tile_regs_err           (tile_regs_err[tile])
    );
  end

  dacl_tcam #(
    .TcamEntries (TcamEntries)
  ) u_tcam (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .pipe_en                 (pipe_en),
    .extract_tcam_fields_p4  (extract_range_fields_p4),
    .extract_tcam_tag_p4     (extract_range_tag_p4),
    .tcam_resolve_winner_p16 (tcam_resolve_winner_p16),
    .engine_tcam_wr          (engine_tcam_wr),
    .engine_tcam_rd_en       (engine_tcam_rd_en),
    .engine_tcam_rd_entry    (engine_tcam_rd_entry),
    .tcam_engine_rsp         (tcam_engine_rsp),
    .epoch_unit_resync       (epoch_unit_resync),
    .epoch_unit_resync_busy  (epoch_unit_resync_busy),
    .epoch_unit_shadow_bank  (epoch_unit_shadow_bank),
    .regs_unit_inject        (regs_unit_inject),
    .tcam_regs_inject_done   (unit_regs_inject_done[ErrSrcTcam]),
    .tcam_regs_err           (unit_regs_err[ErrSrcTcam])
  );

  // Resolver slot requests share the engine's, as in the top level
  assign maint_slot_req = engine_ingress_slot_req || resolve_ingress_slot_req;

  dacl_prio_resolve #(
    .NumTiles (NumTiles)
  ) u_prio_resolve (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .pipe_en                   (pipe_en),
    .tile_resolve_vector_p11   (tile_resolve_vector_p11),
    .tile_resolve_error_p11    (tile_resolve_error_p11),
    .tile_resolve_tag_p11      (tile_resolve_tag_p11[0]),
    .engine_unit_profile       (engine_unit_profile),
    .tcam_resolve_winner_p16   (tcam_resolve_winner_p16),
    .resolve_action_winner_p19 (resolve_action_winner_p19),
    .resolve_action_tag_p19    (resolve_action_tag_p19),
    .engine_resolve_record_wr  (engine_resolve_record_wr),
    .engine_resolve_record_rd  (engine_resolve_record_rd),
    .resolve_engine_record_rsp (resolve_engine_record_rsp),
    .engine_resolve_profile_bad(engine_resolve_profile_bad),
    .epoch_unit_resync         (epoch_unit_resync),
    .epoch_unit_shadow_bank    (epoch_unit_shadow_bank),
    .epoch_unit_resync_busy    (epoch_unit_resync_busy),
    .resolve_epoch_resync_busy (resolve_epoch_resync_busy),
    .resolve_top_init_done     (resolve_top_init_done),
    .resolve_ingress_slot_req  (resolve_ingress_slot_req),
    .ingress_resolve_slot_grant(ingress_engine_slot_grant),
    .regs_unit_inject          (regs_unit_inject),
    .resolve_regs_inject_done  (unit_regs_inject_done[ErrSrcResolve]),
    .resolve_regs_err          (unit_regs_err[ErrSrcResolve+1:ErrSrcResolve])
  );

  // The resolver takes two report sources, one per error kind, so that each
  // log names its own first error. Injection is done through the first.
  assign unit_regs_inject_done[ErrSrcResolve+1] = 1'b0;

  dacl_action_format #(
    .NumTiles    (NumTiles),
    .TcamEntries (TcamEntries)
  ) u_action_format (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .pipe_en                   (pipe_en),
    .resolve_action_winner_p19 (resolve_action_winner_p19),
    .resolve_action_tag_p19    (resolve_action_tag_p19),
    .m_axis_res_tvalid         (m_axis_res_tvalid),
    .m_axis_res_tready         (m_axis_res_tready),
    .m_axis_res_tdata          (m_axis_res_tdata),
    .action_unit_pipe_en       (pipe_en),
    .action_epoch_retire       (action_epoch_retire),
    .action_epoch_retire_bank  (action_epoch_retire_bank),
    .engine_action_wr          (engine_action_wr),
    .action_engine_wr_take     (action_engine_wr_take),
    .engine_action_default_wr  (engine_action_default_wr),
    .engine_action_default     (engine_action_default),
    .epoch_unit_resync         (epoch_unit_resync),
    .epoch_unit_shadow_bank    (epoch_unit_shadow_bank),
    .action_top_init_done      (action_top_init_done),
    .action_regs_lookup_error  (action_regs_lookup_error),
    .action_counter_error_p21  (action_counter_error_p21),
    .regs_unit_inject          (regs_unit_inject),
    .action_regs_inject_done   (unit_regs_inject_done[ErrSrcAction]),
    .action_regs_err           (unit_regs_err[ErrSrcAction]),
    .scrub_action_req          ('0),
    .action_scrub_rsp          ()
  );

  dacl_counters #(
    .NumTiles    (NumTiles),
    .TcamEntries (TcamEntries)
  ) u_counters (
    .clk                        (clk),
    .rst_n                      (rst_n_sync),
    .pipe_en                    (pipe_en),
    .resolve_counter_winner_p19 (resolve_action_winner_p19),
    .resolve_counter_tag_p19    (resolve_action_tag_p19),
    .action_counter_error_p21   (action_counter_error_p21),
    .engine_counter_req         (engine_counter_req),
    .counter_engine_req_take    (counter_engine_req_take),
    .counter_engine_rsp         (counter_engine_rsp),
    .counter_top_init_done      (counter_top_init_done),
    .regs_unit_inject           (regs_unit_inject),
    .counter_regs_inject_done   (unit_regs_inject_done[ErrSrcCounter]),
    .counter_regs_err           (unit_regs_err[ErrSrcCounter]),
    .scrub_counter_req          ('0),
    .counter_scrub_rsp          ()
  );

  // ==========================================================================
  // Update path
  // ==========================================================================

  // A case can hold the resync busy as the engine sees it, to stand in for a
  // resolver resync that ends after the engine's. It is a variable written
  // from the testbench rather than an input, so that cases which never touch
  // it do not start from a random value.
  logic resync_hold = 1'b0;

  // Command source replaces the register block and queues
  assign queue_engine_cmd_valid         = cmd_valid;
  assign queue_engine_cmd               = cmd_image_t'(cmd_image);
  assign queue_engine_cmd_uncorrectable = cmd_uncorrectable;
  assign cmd_pop                        = engine_queue_cmd_pop;
  assign cpl_push                       = engine_queue_cpl_push;
  assign cpl_image                      = CplW'(engine_queue_cpl);
  assign queue_engine_cpl_full          = cpl_full;
  assign regs_unit_inject               = inject;
  assign slot_grant                     = ingress_engine_slot_grant;
  assign hdr_seq                        = ingress_regs_hdr_seq;
  assign engine_busy                    = engine_regs_busy;
  assign resync_busy                    = epoch_unit_resync_busy;
  assign ready                          = !init_busy;
  assign irq                            = 1'b0;
  assign s_axil_awready                 = 1'b0;
  assign s_axil_wready                  = 1'b0;
  assign s_axil_bvalid                  = 1'b0;
  assign s_axil_bresp                   = '0;
  assign s_axil_arready                 = 1'b0;
  assign s_axil_rvalid                  = 1'b0;
  assign s_axil_rdata                   = '0;
  assign s_axil_rresp                   = '0;

  // The command source stands in for the queue's error source
  assign unit_regs_err[ErrSrcQueue]         = '0;
  assign unit_regs_inject_done[ErrSrcQueue] = 1'b0;

  dacl_update_engine #(
    .NumTiles    (NumTiles),
    .TcamEntries (TcamEntries)
  ) u_update_engine (
    .clk                            (clk),
    .pipe_en                        (pipe_en),
    .rst_n                          (rst_n_sync),
    .init_busy                      (init_busy),
    .engine_top_init_done           (engine_top_init_done),
    .queue_engine_cmd_valid         (queue_engine_cmd_valid),
    .queue_engine_cmd               (queue_engine_cmd),
    .queue_engine_cmd_uncorrectable (queue_engine_cmd_uncorrectable),
    .engine_queue_cmd_pop           (engine_queue_cmd_pop),
    .engine_queue_cpl_push          (engine_queue_cpl_push),
    .engine_queue_cpl               (engine_queue_cpl),
    .queue_engine_cpl_full          (queue_engine_cpl_full),
    .ingress_regs_hdr_seq           (ingress_regs_hdr_seq),
    .engine_ingress_slot_req        (engine_ingress_slot_req),
    .ingress_engine_slot_grant      (ingress_engine_slot_grant),
    .engine_epoch_commit_req        (engine_epoch_commit_req),
    .epoch_engine_commit_done       (epoch_engine_commit_done),
    .epoch_engine_commit_epoch      (epoch_engine_commit_epoch),
    .epoch_engine_commit_seq        (epoch_engine_commit_seq),
    .epoch_engine_resync_start      (epoch_engine_resync_start),
    .engine_epoch_resync_done       (engine_epoch_resync_done),
    .epoch_unit_resync_busy         (epoch_unit_resync_busy || resync_hold),
    .epoch_unit_shadow_bank         (epoch_unit_shadow_bank),
    .engine_tile_chunk_req          (engine_tile_chunk_req),
    .tile_engine_chunk_rsp          (tile_engine_chunk_rsp),
    .engine_tile_vec_req            (engine_tile_vec_req),
    .engine_tile_vec_go             (engine_tile_vec_go),
    .tile_engine_vec_slot           (tile_engine_vec_slot),
    .tile_engine_vec_busy           (tile_engine_vec_busy),
    .tile_engine_vec_rsp            (tile_engine_vec_rsp),
    .engine_unit_profile            (engine_unit_profile),
    .engine_resolve_record_wr       (engine_resolve_record_wr),
    .engine_resolve_record_rd       (engine_resolve_record_rd),
    .engine_resolve_profile_bad     (engine_resolve_profile_bad),
    .resolve_engine_record_rsp      (resolve_engine_record_rsp),
    .engine_tcam_wr                 (engine_tcam_wr),
    .engine_tcam_rd_en              (engine_tcam_rd_en),
    .engine_tcam_rd_entry           (engine_tcam_rd_entry),
    .tcam_engine_rsp                (tcam_engine_rsp),
    .engine_range_req               (engine_range_req),
    .range_engine_rsp               (range_engine_rsp),
    .engine_action_wr               (engine_action_wr),
    .action_engine_wr_take          (action_engine_wr_take),
    .engine_action_default_wr       (engine_action_default_wr),
    .engine_action_default          (engine_action_default),
    .engine_counter_req             (engine_counter_req),
    .counter_engine_req_take        (counter_engine_req_take),
    .counter_engine_rsp             (counter_engine_rsp),
    .engine_regs_busy               (engine_regs_busy),
    .regs_unit_inject               (regs_unit_inject),
    .engine_regs_inject_done        (unit_regs_inject_done[ErrSrcEngine]),
    .engine_regs_err                (unit_regs_err[ErrSrcEngine]),
    .scrub_engine_req               (scrub_req),
    .engine_scrub_rsp               (scrub_rsp)
  );

  dacl_epoch_ctrl u_epoch_ctrl (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .engine_epoch_commit_req   (engine_epoch_commit_req),
    .epoch_engine_commit_done  (epoch_engine_commit_done),
    .epoch_engine_commit_epoch (epoch_engine_commit_epoch),
    .epoch_engine_commit_seq   (epoch_engine_commit_seq),
    .epoch_ingress_active      (epoch_ingress_active),
    .epoch_ingress_flip        (epoch_ingress_flip),
    .ingress_epoch_flip_done   (ingress_epoch_flip_done),
    .ingress_epoch_flip_seq    (ingress_epoch_flip_seq),
    .ingress_epoch_accept      (ingress_epoch_accept),
    .ingress_epoch_accept_bank (ingress_epoch_accept_bank),
    .action_epoch_retire       (action_epoch_retire),
    .action_epoch_retire_bank  (action_epoch_retire_bank),
    .epoch_engine_resync_start (epoch_engine_resync_start),
    .engine_epoch_resync_done  (engine_epoch_resync_done),
    .resolve_epoch_resync_busy (resolve_epoch_resync_busy),
    .epoch_unit_resync         (epoch_unit_resync),
    .epoch_unit_resync_busy    (epoch_unit_resync_busy),
    .epoch_unit_shadow_bank    (epoch_unit_shadow_bank),
    .epoch_regs_busy           (epoch_regs_busy)
  );

endmodule

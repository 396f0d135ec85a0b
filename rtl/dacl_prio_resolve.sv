// ============================================================================
// dacl_prio_resolve.sv : per-tile slices and their merge
// ============================================================================

module dacl_prio_resolve
  import dacl_pkg::*;
#(
    parameter  int unsigned NumTiles   = 12,
    parameter  int unsigned SliceSlots = Slots,
    localparam int unsigned SliceSlotW = $clog2(SliceSlots),
    localparam int unsigned ErrKinds   = 2
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    // Lookup path
    input  logic      [NumTiles-1:0][SliceSlots-1:0] tile_resolve_vector_p11,
    input  logic      [NumTiles-1:0]                 tile_resolve_error_p11,
    input  pipe_tag_t                                tile_resolve_tag_p11,
    input  profile_e  [         1:0][  NumTiles-1:0] engine_unit_profile,
    input  logic      [         1:0]                 engine_resolve_profile_bad,
    input  winner_t                                  tcam_resolve_winner_p16,
    output winner_t                                  resolve_action_winner_p19,
    output pipe_tag_t                                resolve_action_tag_p19,

    // Engine record port
    input  record_wr_t  engine_resolve_record_wr,
    input  record_rd_t  engine_resolve_record_rd,
    output record_rsp_t resolve_engine_record_rsp,

    // Epochs and initialization
    input  logic epoch_unit_resync,
    input  logic epoch_unit_shadow_bank,
    input  logic epoch_unit_resync_busy,
    output logic resolve_epoch_resync_busy,
    output logic resolve_top_init_done,

    // Maintenance slots for the master rebuild
    output logic resolve_ingress_slot_req,
    input  logic ingress_resolve_slot_grant,

    // Error injection and reporting
    input  err_inject_t                regs_unit_inject,
    output logic                       resolve_regs_inject_done,
    output err_report_t [ErrKinds-1:0] resolve_regs_err
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned MasterCheckW = secded_check_w(SlotRecordW);
  localparam int unsigned CodeW = SlotRecordW + MasterCheckW;
  localparam int unsigned LookupW = PrioW + 4;
  localparam int unsigned WordSlots = 4;
  localparam int unsigned MasterW = WordSlots * 2 * CodeW;
  localparam int unsigned WordW = SlotW - $clog2(WordSlots);
  localparam int unsigned SliceWordW = SliceSlotW - $clog2(WordSlots);

  // ==========================================================================
  // Slice and merge wiring
  // ==========================================================================

  logic [NumTiles-1:0]                 match_bad_p13;
  logic [NumTiles-1:0]                 winner_valid_p16;
  logic [NumTiles-1:0][     PrioW-1:0] winner_prio_p16;
  logic [NumTiles-1:0][     SlotW-1:0] winner_slot_p16;
  logic [NumTiles-1:0]                 winner_action_col_p17;
  logic [NumTiles-1:0]                 winner_counter_gen_p17;
  logic [NumTiles-1:0]                 winner_bad_p17;
  logic [NumTiles-1:0]                 slice_wr_en;
  logic [   CodeW-1:0]                 slice_wr_code;
  logic [ LookupW-1:0]                 slice_wr_lookup;
  logic [NumTiles-1:0]                 slice_rd_en;
  logic [NumTiles-1:0][   MasterW-1:0] slice_master_word;
  logic [NumTiles-1:0]                 slice_resync_busy;
  logic [NumTiles-1:0]                 slice_init_done;
  logic [NumTiles-1:0]                 slice_slot_req;
  logic [NumTiles-1:0][           2:0] slice_corrected;
  logic [NumTiles-1:0][           2:0] slice_uncorrectable;
  logic [NumTiles-1:0]                 slice_corrected_lookup;
  logic [NumTiles-1:0][     SlotW-1:0] slice_corrected_slot;
  logic [NumTiles-1:0]                 slice_corrected_bank;
  logic [NumTiles-1:0][     SlotW-1:0] slice_uncorrectable_slot;
  logic [NumTiles-1:0]                 slice_uncorrectable_bank;
  logic [NumTiles-1:0][SliceSlotW-1:0] narrow_winner_slot_p16;
  logic [NumTiles-1:0][SliceSlotW-1:0] narrow_corrected_slot;
  logic [NumTiles-1:0][SliceSlotW-1:0] narrow_uncorrectable_slot;

  // A slice of fewer slots than the package takes only the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   SlotW-1:0]                 slice_wr_slot;
  logic [   WordW-1:0]                 slice_rd_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Slices
  // ==========================================================================

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_slice
    localparam bit GangLead = ((tile % GangTiles) == 0) && (tile + GangTiles <= NumTiles);

    logic     [GangTiles-1:0][SliceSlots-1:0] gang_vectors;
    profile_e [          1:0]                 profile;

    if (GangLead) begin : g_lead
      assign gang_vectors = tile_resolve_vector_p11[tile+GangTiles-1:tile];
    end else begin : g_member
      assign gang_vectors = '0;
    end

    assign profile = {engine_unit_profile[1][tile], engine_unit_profile[0][tile]};

    // The merge takes slot numbers of the full width
    assign winner_slot_p16[tile] = SlotW'(narrow_winner_slot_p16[tile]);
    assign slice_corrected_slot[tile] = SlotW'(narrow_corrected_slot[tile]);
    assign slice_uncorrectable_slot[tile] = SlotW'(narrow_uncorrectable_slot[tile]);

    dacl_prio_slice #(
        .SliceSlots(SliceSlots)
    ) u_slice (
        .clk                           (clk),
        .rst_n                         (rst_n),
        .pipe_en                       (pipe_en),
        .gang_lead                     (GangLead),
        .tile_slice_vector_p11         (tile_resolve_vector_p11[tile]),
        .tile_slice_gang_vectors_p11   (gang_vectors),
        .tile_slice_bank_p11           (tile_resolve_tag_p11.epoch[0]),
        .tile_slice_l3_p11             (tile_resolve_tag_p11.l3),
        .engine_slice_profile          (profile),
        .slice_merge_match_bad_p13     (match_bad_p13[tile]),
        .slice_merge_valid_p16         (winner_valid_p16[tile]),
        .slice_merge_prio_p16          (winner_prio_p16[tile]),
        .slice_merge_slot_p16          (narrow_winner_slot_p16[tile]),
        .slice_merge_action_col_p17    (winner_action_col_p17[tile]),
        .slice_merge_counter_gen_p17   (winner_counter_gen_p17[tile]),
        .slice_merge_bad_p17           (winner_bad_p17[tile]),
        .merge_slice_wr_en             (slice_wr_en[tile]),
        .merge_slice_wr_slot           (slice_wr_slot[SliceSlotW-1:0]),
        .merge_slice_wr_code           (slice_wr_code),
        .merge_slice_wr_lookup         (slice_wr_lookup),
        .merge_slice_rd_en             (slice_rd_en[tile]),
        .merge_slice_rd_word           (slice_rd_word[SliceWordW-1:0]),
        .slice_merge_rd_word           (slice_master_word[tile]),
        .epoch_unit_resync             (epoch_unit_resync),
        .epoch_unit_shadow_bank        (epoch_unit_shadow_bank),
        .epoch_unit_resync_busy        (epoch_unit_resync_busy),
        .slice_merge_resync_busy       (slice_resync_busy[tile]),
        .slice_merge_init_done         (slice_init_done[tile]),
        .slice_ingress_slot_req        (slice_slot_req[tile]),
        .ingress_slice_slot_grant      (ingress_resolve_slot_grant),
        .slice_merge_corrected         (slice_corrected[tile]),
        .slice_merge_uncorrectable     (slice_uncorrectable[tile]),
        .slice_merge_corrected_lookup  (slice_corrected_lookup[tile]),
        .slice_merge_corrected_slot    (narrow_corrected_slot[tile]),
        .slice_merge_corrected_bank    (slice_corrected_bank[tile]),
        .slice_merge_uncorrectable_slot(narrow_uncorrectable_slot[tile]),
        .slice_merge_uncorrectable_bank(slice_uncorrectable_bank[tile])
    );
  end

  // ==========================================================================
  // Merge
  // ==========================================================================

  dacl_prio_merge #(
      .NumTiles(NumTiles)
  ) u_merge (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .pipe_en                       (pipe_en),
      .tile_resolve_error_p11        (tile_resolve_error_p11),
      .tile_resolve_tag_p11          (tile_resolve_tag_p11),
      .engine_unit_profile           (engine_unit_profile),
      .engine_resolve_profile_bad    (engine_resolve_profile_bad),
      .tcam_resolve_winner_p16       (tcam_resolve_winner_p16),
      .resolve_action_winner_p19     (resolve_action_winner_p19),
      .resolve_action_tag_p19        (resolve_action_tag_p19),
      .slice_merge_match_bad_p13     (match_bad_p13),
      .slice_merge_valid_p16         (winner_valid_p16),
      .slice_merge_prio_p16          (winner_prio_p16),
      .slice_merge_slot_p16          (winner_slot_p16),
      .slice_merge_action_col_p17    (winner_action_col_p17),
      .slice_merge_counter_gen_p17   (winner_counter_gen_p17),
      .slice_merge_bad_p17           (winner_bad_p17),
      .merge_slice_wr_en             (slice_wr_en),
      .merge_slice_wr_slot           (slice_wr_slot),
      .merge_slice_wr_code           (slice_wr_code),
      .merge_slice_wr_lookup         (slice_wr_lookup),
      .merge_slice_rd_en             (slice_rd_en),
      .merge_slice_rd_word           (slice_rd_word),
      .slice_merge_rd_word           (slice_master_word),
      .slice_merge_resync_busy       (slice_resync_busy),
      .slice_merge_init_done         (slice_init_done),
      .slice_ingress_slot_req        (slice_slot_req),
      .slice_merge_corrected         (slice_corrected),
      .slice_merge_uncorrectable     (slice_uncorrectable),
      .slice_merge_corrected_lookup  (slice_corrected_lookup),
      .slice_merge_corrected_slot    (slice_corrected_slot),
      .slice_merge_corrected_bank    (slice_corrected_bank),
      .slice_merge_uncorrectable_slot(slice_uncorrectable_slot),
      .slice_merge_uncorrectable_bank(slice_uncorrectable_bank),
      .engine_resolve_record_wr      (engine_resolve_record_wr),
      .engine_resolve_record_rd      (engine_resolve_record_rd),
      .resolve_engine_record_rsp     (resolve_engine_record_rsp),
      .resolve_epoch_resync_busy     (resolve_epoch_resync_busy),
      .resolve_top_init_done         (resolve_top_init_done),
      .resolve_ingress_slot_req      (resolve_ingress_slot_req),
      .regs_unit_inject              (regs_unit_inject),
      .resolve_regs_inject_done      (resolve_regs_inject_done),
      .resolve_regs_err              (resolve_regs_err)
  );

endmodule

// ============================================================================
// dacl_update_profile.sv : tile profiles of both banks under SECDED
// ============================================================================

module dacl_update_profile
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                              clk,
    input  logic                              rst_n,

    // Writes
    input  logic                              shadow_bank,
    input  logic [NumTiles-1:0]               engine_profile_wr_en,
    input  profile_e                          engine_profile_wr_data,
    input  logic                              engine_profile_resync,

    // Decoded profiles
    output profile_e [1:0][NumTiles-1:0]      profile_unit_value,
    output logic     [1:0][NumTiles-1:0]      profile_unit_bad,
    output logic     [1:0]                    engine_resolve_profile_bad,

    // Scrub repair
    output logic     [1:0][NumTiles-1:0]      profile_scrub_single,
    input  logic     [1:0]                    scrub_profile_repair,

    // Error injection and reports
    input  err_inject_t                       regs_unit_inject,
    output logic                              profile_regs_inject_done,
    output err_report_t                       profile_regs_err
);

  // ==========================================================================
  // Word layout
  // ==========================================================================

  localparam int unsigned ProfileW = $bits(profile_e);
  localparam int unsigned CheckW = secded_check_w(ProfileW);
  localparam int unsigned WordW = ProfileW + CheckW;

  typedef struct packed {
    logic [CheckW-1:0]   check;
    logic [ProfileW-1:0] data;
  } profile_word_t;

  // ==========================================================================
  // Encode
  // ==========================================================================

  // Every bank and tile is written with the same data in one cycle, so a
  // single encoder serves all named writes
  logic [CheckW-1:0] wr_check;
  logic [CheckW-1:0] reset_check;
  profile_word_t     wr_word;
  logic              inject;
  logic              flip;

  dacl_secded_enc #(
      .DataW (ProfileW)
  ) u_encode (
      .data  (ProfileW'(engine_profile_wr_data)),
      .check (wr_check)
  );

  dacl_secded_enc #(
      .DataW (ProfileW)
  ) u_encode_reset (
      .data  (ProfileW'(PROFILE_IPV4)),
      .check (reset_check)
  );

  assign inject = regs_unit_inject.armed && regs_unit_inject.table_id == TBL_PROFILE;
  assign flip   = inject && (engine_profile_wr_en != '0 || engine_profile_resync);

  always_comb begin
    wr_word = '{check: wr_check, data: ProfileW'(engine_profile_wr_data)};
  end

  assign profile_regs_inject_done = flip;

  // ==========================================================================
  // Storage
  // ==========================================================================

  profile_word_t [1:0][NumTiles-1:0] word_q;
  profile_word_t [NumTiles-1:0]      written;
  profile_word_t [1:0][NumTiles-1:0] fixed;
  logic          [1:0][NumTiles-1:0] repair;
  logic          [1:0][NumTiles-1:0] single;
  logic          [1:0][NumTiles-1:0] double;
  logic          [1:0][NumTiles-1:0] restore;
  logic          [NumTiles-1:0]      edited_q;
  logic          [NumTiles-1:0]      unedited_q;
  logic          [NumTiles-1:0]      edited;

  // Words edited since the previous resync. Every flag is held twice, the
  // second copy inverted, and a word counts as edited when either copy says
  // so. An upset that clears one copy is then masked, and the inverted copy
  // keeps synthesis from merging the two flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edited_q   <= '0;
      unedited_q <= '1;
    end else if (engine_profile_resync) begin
      edited_q   <= '0;
      unedited_q <= '1;
    end else begin
      edited_q   <= edited_q | engine_profile_wr_en;
      unedited_q <= unedited_q & ~engine_profile_wr_en;
    end
  end

  assign edited = edited_q | ~unedited_q;

  // A resync copies a single-bit word of the active bank corrected. An
  // uncorrectable active word is copied as it is only when it was edited,
  // and otherwise the shadow word is kept, because both held the same
  // value. An injection flips the lowest tile written in its cycle.
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (!engine_profile_resync) begin
        written[tile] = wr_word;
      end else if (double[!shadow_bank][tile] && edited[tile]) begin
        written[tile] = word_q[!shadow_bank][tile];
      end else if (double[!shadow_bank][tile]) begin
        written[tile] = word_q[shadow_bank][tile];
      end else begin
        written[tile] = fixed[!shadow_bank][tile];
      end
      if (flip && !taken && (engine_profile_resync || engine_profile_wr_en[tile])) begin
        taken = 1'b1;
        if (regs_unit_inject.data) begin
          written[tile].data = written[tile].data ^ regs_unit_inject.flip_mask[ProfileW-1:0];
        end else begin
          written[tile].check = written[tile].check ^ regs_unit_inject.flip_mask[CheckW-1:0];
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_q[bank][tile] <= '{check: reset_check, data: ProfileW'(PROFILE_IPV4)};
        end else if (shadow_bank == 1'(bank) &&
                     (engine_profile_resync || engine_profile_wr_en[tile])) begin
          word_q[bank][tile] <= written[tile];
        end else if (restore[bank][tile]) begin
          word_q[bank][tile] <= fixed[1-bank][tile];
        end else if (repair[bank][tile]) begin
          word_q[bank][tile] <= fixed[bank][tile];
        end
      end
    end
  end

  // ==========================================================================
  // Decode on every use
  // ==========================================================================

  logic [1:0][NumTiles-1:0] seen_q;
  logic [1:0][NumTiles-1:0] report_new;

  for (genvar bank = 0; bank < 2; bank++) begin : g_decode_bank
    for (genvar tile = 0; tile < NumTiles; tile++) begin : g_decode_tile
      logic [ProfileW-1:0] corrected;

      dacl_secded_dec #(
          .DataW (ProfileW)
      ) u_decode (
          .data           (word_q[bank][tile].data),
          .check          (word_q[bank][tile].check),
          .data_corrected (corrected),
          .single_error   (single[bank][tile]),
          .double_error   (double[bank][tile])
      );

      dacl_secded_enc #(
          .DataW (ProfileW)
      ) u_encode_fixed (
          .data  (corrected),
          .check (fixed[bank][tile].check)
      );

      // A single-bit error stays in the word until a scrub step of its bank
      // writes it back, and an uncorrectable unedited word is restored from
      // the other bank in that step. An engine write of the word wins.
      assign fixed[bank][tile].data  = corrected;
      assign repair[bank][tile]      = single[bank][tile] && scrub_profile_repair[bank];
      assign restore[bank][tile]     = double[bank][tile] && !double[1-bank][tile] &&
                                       !edited[tile] && scrub_profile_repair[bank];

      assign profile_unit_value[bank][tile] = profile_e'(corrected);
      assign profile_unit_bad[bank][tile]   = double[bank][tile];
    end

    assign engine_resolve_profile_bad[bank] = |double[bank];
  end

  assign profile_scrub_single = single;

  // A word is reported once per error, in the first cycle it is seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      seen_q <= single | double;
    end
  end

  assign report_new = (single | double) & ~seen_q;

  always_comb begin
    profile_regs_err          = '0;
    profile_regs_err.table_id = TBL_PROFILE;
    for (int bank = 0; bank < 2; bank++) begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (report_new[bank][tile]) begin
          profile_regs_err.address = 16'(bank * MaxTiles + tile);
        end
      end
    end
    profile_regs_err.correctable         = |(single & report_new);
    profile_regs_err.uncorrectable       = |(double & report_new);
    profile_regs_err.corrected_count     = ErrReportCountW'($countones(single & report_new));
    profile_regs_err.uncorrectable_count = ErrReportCountW'($countones(double & report_new));
  end

  logic unused_bits;
  assign unused_bits = ^{regs_unit_inject.tile, regs_unit_inject.flip_mask, WordW[0]};

endmodule

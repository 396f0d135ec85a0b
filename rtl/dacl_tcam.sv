// ============================================================================
// dacl_tcam.sv : ternary overflow entries with pipelined minimum
// ============================================================================

module dacl_tcam
  import dacl_pkg::*;
#(
    parameter int unsigned TcamEntries = 64
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    input  hdr_fields_t extract_tcam_fields_p4,
    input  pipe_tag_t   extract_tcam_tag_p4,
    output winner_t     tcam_resolve_winner_p16,

    input  tcam_wr_t                 engine_tcam_wr,
    input  logic                     engine_tcam_rd_en,
    input  logic      [TcamIdxW-1:0] engine_tcam_rd_entry,
    output tcam_rsp_t                tcam_engine_rsp,

    input logic epoch_unit_resync,
    input logic epoch_unit_shadow_bank,

    input  err_inject_t regs_unit_inject,
    output logic        tcam_regs_inject_done,
    output err_report_t tcam_regs_err
);

  localparam int unsigned Banks = 2;
  localparam int unsigned ContentW = $bits(tcam_content_t);
  localparam int unsigned ContentCheckW = secded_check_w(ContentW);
  localparam int unsigned BankBitsW = $bits(tcam_bank_bits_t);
  localparam int unsigned BankCheckW = secded_check_w(BankBitsW);
  localparam int unsigned KeyGroups = 8;
  localparam int unsigned GroupW = TcamKeyW / KeyGroups;
  localparam int unsigned TreeLeaves = MaxTcamEntries;
  localparam int unsigned DelayStages = StageTcamWin - 9;
  localparam int unsigned EntryIdxW = (TcamEntries > 1) ? $clog2(TcamEntries) : 1;

  typedef struct packed {
    logic                hit;
    logic [PrioW-1:0]    prio;
    logic [TcamIdxW-1:0] entry;
    logic                action_col;
    logic                counter_gen;
  } candidate_t;

  // Lower priority wins. On a tie the left (lower) entry is kept.
  function automatic candidate_t pick(input candidate_t left, input candidate_t right);
    if (left.hit && (!right.hit || left.prio <= right.prio)) begin
      return left;
    end
    return right;
  endfunction

  // ==========================================================================
  // Entry storage
  // ==========================================================================

  tcam_content_t   [TcamEntries-1:0]                                    content_q;
  logic            [TcamEntries-1:0][ContentCheckW-1:0]                 content_check_q;
  tcam_bank_bits_t [TcamEntries-1:0][        Banks-1:0]                 bank_bits_q;
  logic            [TcamEntries-1:0][        Banks-1:0][BankCheckW-1:0] bank_check_q;
  logic            [TcamEntries-1:0]                                    poisoned_q;

  // ==========================================================================
  // Match (p5, p6)
  // ==========================================================================

  logic            [   TcamKeyW-1:0]                                    key_p4;
  logic                                                                 bank_p4;
  logic                                                                 header_p4;
  logic            [TcamEntries-1:0][    KeyGroups-1:0]                 group_match_p4;
  logic            [TcamEntries-1:0]                                    family_p4;
  logic            [TcamEntries-1:0]                                    eligible_p4;
  logic            [TcamEntries-1:0][    KeyGroups-1:0]                 group_match_p5;
  logic            [TcamEntries-1:0]                                    family_p5;
  logic            [TcamEntries-1:0]                                    eligible_p5;
  logic                                                                 bank_p5;

  assign key_p4    = make_tcam_key(extract_tcam_fields_p4);
  assign bank_p4   = extract_tcam_tag_p4.epoch[0];
  assign header_p4 = extract_tcam_tag_p4.hdr_valid &&
                     extract_tcam_fields_p4.l3 != L3_NONE;

  always_comb begin
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      for (int unsigned g = 0; g < KeyGroups; g++) begin
        group_match_p4[e][g] = ((key_p4[g*GroupW+:GroupW] ^ content_q[e].value[g*GroupW+:GroupW]) &
                                content_q[e].mask[g*GroupW+:GroupW]) == '0;
      end
      family_p4[e]   = header_p4 && content_q[e].l3 == extract_tcam_fields_p4.l3;
      eligible_p4[e] = family_p4[e] && bank_bits_q[e][bank_p4].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      family_p5   <= '0;
      eligible_p5 <= '0;
      bank_p5     <= 1'b0;
    end else if (pipe_en) begin
      family_p5   <= family_p4;
      eligible_p5 <= eligible_p4;
      bank_p5     <= bank_p4;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      group_match_p5 <= group_match_p4;
    end
  end

  // Priority and bank bits are read one stage after the match. The engine
  // rewrites content only in entries invalid in both banks and bank bits
  // only in the shadow bank, so neither moves under a header that uses it.
  candidate_t [ TreeLeaves-1:0] leaf_p5;
  logic       [TcamEntries-1:0] poison_match_p5;

  always_comb begin
    leaf_p5 = '0;
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      leaf_p5[e].hit         = eligible_p5[e] && &group_match_p5[e];
      leaf_p5[e].prio        = content_q[e].prio;
      leaf_p5[e].entry       = TcamIdxW'(e);
      leaf_p5[e].action_col  = bank_bits_q[e][bank_p5].action_col;
      leaf_p5[e].counter_gen = bank_bits_q[e][bank_p5].counter_gen;
      poison_match_p5[e]     = poisoned_q[e] && family_p5[e] && &group_match_p5[e];
    end
  end

  candidate_t [TreeLeaves-1:0] leaf_p6;
  logic                        error_p6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_p6  <= '0;
      error_p6 <= 1'b0;
    end else if (pipe_en) begin
      leaf_p6  <= leaf_p5;
      error_p6 <= |poison_match_p5;
    end
  end

  // ==========================================================================
  // Minimum tree (p7 to p9, two levels per stage)
  // ==========================================================================

  candidate_t [ TreeLeaves/2-1:0] level1_p6;
  candidate_t [ TreeLeaves/4-1:0] level2_p6;
  candidate_t [ TreeLeaves/4-1:0] level2_p7;
  candidate_t [ TreeLeaves/8-1:0] level3_p7;
  candidate_t [TreeLeaves/16-1:0] level4_p7;
  candidate_t [TreeLeaves/16-1:0] level4_p8;
  candidate_t [TreeLeaves/32-1:0] level5_p8;
  candidate_t                     level6_p8;
  candidate_t                     best_p9;
  logic                           error_p7;
  logic                           error_p8;
  logic                           error_p9;

  always_comb begin
    for (int unsigned i = 0; i < TreeLeaves / 2; i++) begin
      level1_p6[i] = pick(leaf_p6[2*i], leaf_p6[2*i+1]);
    end
    for (int unsigned i = 0; i < TreeLeaves / 4; i++) begin
      level2_p6[i] = pick(level1_p6[2*i], level1_p6[2*i+1]);
    end
    for (int unsigned i = 0; i < TreeLeaves / 8; i++) begin
      level3_p7[i] = pick(level2_p7[2*i], level2_p7[2*i+1]);
    end
    for (int unsigned i = 0; i < TreeLeaves / 16; i++) begin
      level4_p7[i] = pick(level3_p7[2*i], level3_p7[2*i+1]);
    end
    for (int unsigned i = 0; i < TreeLeaves / 32; i++) begin
      level5_p8[i] = pick(level4_p8[2*i], level4_p8[2*i+1]);
    end
    level6_p8 = pick(level5_p8[0], level5_p8[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level2_p7 <= '0;
      level4_p8 <= '0;
      best_p9   <= '0;
      error_p7  <= 1'b0;
      error_p8  <= 1'b0;
      error_p9  <= 1'b0;
    end else if (pipe_en) begin
      level2_p7 <= level2_p6;
      level4_p8 <= level4_p7;
      best_p9   <= level6_p8;
      error_p7  <= error_p6;
      error_p8  <= error_p7;
      error_p9  <= error_p8;
    end
  end

  // ==========================================================================
  // Winner delay (p10 to p16)
  // ==========================================================================

  winner_t                   winner_p9;
  winner_t [DelayStages-1:0] winner_delay_q;

  always_comb begin
    winner_p9             = '0;
    winner_p9.hit         = best_p9.hit;
    winner_p9.error       = error_p9;
    winner_p9.rule_id     = RuleIdW'(TcamRuleBase) + RuleIdW'(best_p9.entry);
    winner_p9.prio        = best_p9.prio;
    winner_p9.action_col  = best_p9.action_col;
    winner_p9.counter_gen = best_p9.counter_gen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winner_delay_q <= '0;
    end else if (pipe_en) begin
      winner_delay_q[0] <= winner_p9;
      for (int unsigned s = 1; s < DelayStages; s++) begin
        winner_delay_q[s] <= winner_delay_q[s-1];
      end
    end
  end

  assign tcam_resolve_winner_p16 = winner_delay_q[DelayStages-1];

  // ==========================================================================
  // Engine writes and error injection
  // ==========================================================================

  logic                     shadow_bank;
  logic                     inject_armed;
  logic                     inject_content;
  logic                     inject_bank;
  logic [ContentCheckW-1:0] write_content_check;
  logic [   BankCheckW-1:0] write_bank_check;

  logic [    EntryIdxW-1:0] write_index;
  logic [    EntryIdxW-1:0] read_index;

  assign write_index = EntryIdxW'(engine_tcam_wr.entry);
  assign read_index = EntryIdxW'(engine_tcam_rd_entry);
  assign shadow_bank = epoch_unit_shadow_bank;
  assign inject_armed = regs_unit_inject.armed && regs_unit_inject.table_id == TBL_TCAM;
  assign inject_content = inject_armed && engine_tcam_wr.content_wr;
  assign inject_bank = inject_armed && engine_tcam_wr.bank_wr && !engine_tcam_wr.content_wr;
  assign tcam_regs_inject_done = inject_content || inject_bank;

  logic unused_inputs;
  assign unused_inputs = ^{regs_unit_inject.tile, regs_unit_inject.data, extract_tcam_tag_p4.error,
                           extract_tcam_tag_p4.maint_valid,
                           extract_tcam_tag_p4.epoch[EpochW-1:1], extract_tcam_tag_p4.l3,
                           extract_tcam_tag_p4.frame_len};

  dacl_secded_enc #(
      .DataW(ContentW)
  ) u_content_enc (
      .data (engine_tcam_wr.content),
      .check(write_content_check)
  );

  dacl_secded_enc #(
      .DataW(BankBitsW)
  ) u_bank_enc (
      .data (engine_tcam_wr.bank_bits),
      .check(write_bank_check)
  );

  // ==========================================================================
  // Engine read
  // ==========================================================================

  logic            [TcamEntries-1:0]                 read_select;
  tcam_bank_bits_t [      Banks-1:0]                 read_raw_bits;
  logic            [      Banks-1:0][BankCheckW-1:0] read_raw_check;
  logic                                              read_poisoned;
  tcam_bank_bits_t [      Banks-1:0]                 read_bits;
  logic            [      Banks-1:0]                 read_single;
  logic            [      Banks-1:0]                 read_double;

  always_comb begin
    read_raw_bits  = '0;
    read_raw_check = '0;
    read_poisoned  = 1'b0;
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      read_select[e] = read_index == EntryIdxW'(e);
      read_raw_bits |= {Banks * BankBitsW{read_select[e]}} & bank_bits_q[e];
      read_raw_check |= {Banks * BankCheckW{read_select[e]}} & bank_check_q[e];
      read_poisoned |= read_select[e] && poisoned_q[e];
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_read_dec
    dacl_secded_dec #(
        .DataW(BankBitsW)
    ) u_read_dec (
        .data          (read_raw_bits[b]),
        .check         (read_raw_check[b]),
        .data_corrected(read_bits[b]),
        .single_error  (read_single[b]),
        .double_error  (read_double[b])
    );
  end

  logic unused_read_single;
  assign unused_read_single = ^read_single;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcam_engine_rsp <= '0;
    end else begin
      tcam_engine_rsp.valid         <= engine_tcam_rd_en;
      tcam_engine_rsp.bank          <= read_bits;
      tcam_engine_rsp.uncorrectable <= read_poisoned || |read_double;
    end
  end

  // ==========================================================================
  // Sweep
  // ==========================================================================

  logic            [    EntryIdxW-1:0]                 sweep_entry_q;
  logic            [    EntryIdxW-1:0]                 sweep_addr_q;
  logic            [    EntryIdxW-1:0]                 sweep_fix_addr_q;
  logic                                                sweep_loaded_q;
  logic                                                sweep_checked_q;
  logic                                                table_written;
  logic                                                table_written_q;
  logic                                                table_written_2q;
  tcam_content_t                                       sweep_content_q;
  logic            [ContentCheckW-1:0]                 sweep_content_check_q;
  tcam_bank_bits_t [        Banks-1:0]                 sweep_bits_q;
  logic            [        Banks-1:0][BankCheckW-1:0] sweep_bits_check_q;
  tcam_content_t                                       sweep_content_fixed;
  logic                                                sweep_content_single;
  logic                                                sweep_content_double;
  tcam_bank_bits_t [        Banks-1:0]                 sweep_bits_fixed;
  logic            [        Banks-1:0]                 sweep_bits_single;
  logic            [        Banks-1:0]                 sweep_bits_double;
  tcam_content_t                                       sweep_content_fixed_q;
  tcam_bank_bits_t [        Banks-1:0]                 sweep_bits_fixed_q;
  logic                                                sweep_single_q;
  logic                                                sweep_double_q;
  logic            [ContentCheckW-1:0]                 sweep_content_recheck;
  logic            [        Banks-1:0][BankCheckW-1:0] sweep_bits_recheck;
  logic                                                sweep_stale;
  logic            [  TcamEntries-1:0]                 sweep_read_select;
  logic            [  TcamEntries-1:0]                 sweep_fix_select;
  tcam_content_t                                       sweep_read_content;
  logic            [ContentCheckW-1:0]                 sweep_read_check;
  tcam_bank_bits_t [        Banks-1:0]                 sweep_read_bits;
  logic            [        Banks-1:0][BankCheckW-1:0] sweep_read_bits_check;
  logic                                                sweep_poisoned_before;
  logic                                                sweep_repair;
  logic                                                sweep_poison;

  assign table_written = engine_tcam_wr.content_wr || engine_tcam_wr.bank_wr || epoch_unit_resync;

  // Read, decode and repair take one cycle each, because the 640-bit decode
  // and the re-encode do not fit in one stage together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_entry_q    <= '0;
      sweep_addr_q     <= '0;
      sweep_fix_addr_q <= '0;
      sweep_loaded_q   <= 1'b0;
      sweep_checked_q  <= 1'b0;
      sweep_single_q   <= 1'b0;
      sweep_double_q   <= 1'b0;
      table_written_q  <= 1'b0;
      table_written_2q <= 1'b0;
    end else begin
      sweep_entry_q    <= (sweep_entry_q == EntryIdxW'(TcamEntries - 1)) ? '0 :
                          sweep_entry_q + EntryIdxW'(1);
      sweep_addr_q <= sweep_entry_q;
      sweep_fix_addr_q <= sweep_addr_q;
      sweep_loaded_q <= 1'b1;
      sweep_checked_q <= sweep_loaded_q;
      sweep_single_q <= sweep_content_single || |sweep_bits_single;
      sweep_double_q <= sweep_content_double || |sweep_bits_double;
      table_written_q <= table_written;
      table_written_2q <= table_written_q;
    end
  end

  // Entry decodes and word read
  always_comb begin
    sweep_read_content    = '0;
    sweep_read_check      = '0;
    sweep_read_bits       = '0;
    sweep_read_bits_check = '0;
    sweep_poisoned_before = 1'b0;
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      sweep_read_select[e] = sweep_entry_q == EntryIdxW'(e);
      sweep_fix_select[e]  = sweep_fix_addr_q == EntryIdxW'(e);
      sweep_read_content |= {ContentW{sweep_read_select[e]}} & content_q[e];
      sweep_read_check |= {ContentCheckW{sweep_read_select[e]}} & content_check_q[e];
      sweep_read_bits |= {Banks * BankBitsW{sweep_read_select[e]}} & bank_bits_q[e];
      sweep_read_bits_check |= {Banks * BankCheckW{sweep_read_select[e]}} & bank_check_q[e];
      sweep_poisoned_before |= sweep_fix_select[e] && poisoned_q[e];
    end
  end

  always_ff @(posedge clk) begin
    sweep_content_q       <= sweep_read_content;
    sweep_content_check_q <= sweep_read_check;
    sweep_bits_q          <= sweep_read_bits;
    sweep_bits_check_q    <= sweep_read_bits_check;
    sweep_content_fixed_q <= sweep_content_fixed;
    sweep_bits_fixed_q    <= sweep_bits_fixed;
  end

  dacl_secded_dec #(
      .DataW(ContentW)
  ) u_sweep_content_dec (
      .data          (sweep_content_q),
      .check         (sweep_content_check_q),
      .data_corrected(sweep_content_fixed),
      .single_error  (sweep_content_single),
      .double_error  (sweep_content_double)
  );

  dacl_secded_enc #(
      .DataW(ContentW)
  ) u_sweep_content_enc (
      .data (sweep_content_fixed_q),
      .check(sweep_content_recheck)
  );

  for (genvar b = 0; b < Banks; b++) begin : g_sweep_bank
    dacl_secded_dec #(
        .DataW(BankBitsW)
    ) u_sweep_bits_dec (
        .data          (sweep_bits_q[b]),
        .check         (sweep_bits_check_q[b]),
        .data_corrected(sweep_bits_fixed[b]),
        .single_error  (sweep_bits_single[b]),
        .double_error  (sweep_bits_double[b])
    );

    dacl_secded_enc #(
        .DataW(BankBitsW)
    ) u_sweep_bits_enc (
        .data (sweep_bits_fixed_q[b]),
        .check(sweep_bits_recheck[b])
    );
  end

  // A word captured around an engine write or a resync may be stale, so
  // its repair is skipped and left to the next pass.
  assign sweep_stale  = table_written || table_written_q || table_written_2q;
  assign sweep_repair = sweep_checked_q && !sweep_stale && sweep_single_q && !sweep_double_q;
  assign sweep_poison = sweep_checked_q && !sweep_stale && sweep_double_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcam_regs_err <= '0;
    end else begin
      tcam_regs_err.correctable <= sweep_repair;
      tcam_regs_err.uncorrectable <= sweep_poison && !sweep_poisoned_before;
      tcam_regs_err.corrected_count <= ErrReportCountW'(sweep_repair);
      tcam_regs_err.uncorrectable_count <= ErrReportCountW'(sweep_poison && !sweep_poisoned_before);
      tcam_regs_err.table_id <= TBL_TCAM;
      tcam_regs_err.address <= 16'(sweep_fix_addr_q);
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================

  // A resync copies the active bank bits into the shadow bank. Otherwise an
  // engine write goes to one entry, and with no write the sweep repairs or
  // poisons one entry.
  logic                                                           engine_write;
  logic            [  TcamEntries-1:0]                            write_select;
  logic            [  TcamEntries-1:0]                            content_en;
  tcam_content_t                                                  content_d;
  logic            [ContentCheckW-1:0]                            content_check_d;
  logic            [  TcamEntries-1:0]                            poisoned_en;
  logic            [  TcamEntries-1:0][Banks-1:0]                 bits_en;
  tcam_bank_bits_t [  TcamEntries-1:0][Banks-1:0]                 bits_d;
  logic            [  TcamEntries-1:0][Banks-1:0][BankCheckW-1:0] bits_check_d;
  logic            [   BankCheckW-1:0]                            write_bank_word_check;
  logic            [ContentCheckW-1:0]                            write_content_word_check;

  assign engine_write = engine_tcam_wr.content_wr || engine_tcam_wr.bank_wr;
  assign write_content_word_check = write_content_check ^
      (inject_content ? ContentCheckW'(regs_unit_inject.flip_mask) : '0);
  assign write_bank_word_check = write_bank_check ^
      (inject_bank ? BankCheckW'(regs_unit_inject.flip_mask) : '0);

  // Shared write data
  always_comb begin
    if (engine_write) begin
      content_d       = engine_tcam_wr.content;
      content_check_d = write_content_word_check;
    end else begin
      content_d       = sweep_content_fixed_q;
      content_check_d = sweep_content_recheck;
    end
  end

  // Entry enables and bank bits
  always_comb begin
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      write_select[e] = write_index == EntryIdxW'(e);
      content_en[e]   = 1'b0;
      poisoned_en[e]  = 1'b0;
      if (!epoch_unit_resync) begin
        if (engine_write) begin
          content_en[e]  = write_select[e] && engine_tcam_wr.content_wr;
          poisoned_en[e] = write_select[e] && engine_tcam_wr.content_wr;
        end else if (sweep_repair) begin
          content_en[e] = sweep_fix_select[e];
        end else if (sweep_poison) begin
          poisoned_en[e] = sweep_fix_select[e];
        end
      end

      for (int unsigned b = 0; b < Banks; b++) begin
        bits_en[e][b]      = 1'b0;
        bits_d[e][b]       = engine_tcam_wr.bank_bits;
        bits_check_d[e][b] = write_bank_word_check;
        if (epoch_unit_resync) begin
          bits_en[e][b]      = shadow_bank == 1'(b);
          bits_d[e][b]       = bank_bits_q[e][Banks-1-b];
          bits_check_d[e][b] = bank_check_q[e][Banks-1-b];
        end else if (engine_write) begin
          bits_en[e][b] = write_select[e] && engine_tcam_wr.bank_wr && shadow_bank == 1'(b);
        end else if (sweep_repair) begin
          bits_en[e][b]      = sweep_fix_select[e];
          bits_d[e][b]       = sweep_bits_fixed_q[b];
          bits_check_d[e][b] = sweep_bits_recheck[b];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < TcamEntries; e++) begin
        content_q[e]       <= '0;
        content_check_q[e] <= '0;
        bank_bits_q[e]     <= '0;
        bank_check_q[e]    <= '0;
      end
      poisoned_q <= '0;
    end else begin
      for (int unsigned e = 0; e < TcamEntries; e++) begin
        if (content_en[e]) begin
          content_q[e]       <= content_d;
          content_check_q[e] <= content_check_d;
        end
        // A content write clears the flag and a sweep poison sets it
        if (poisoned_en[e]) begin
          poisoned_q[e] <= !engine_write;
        end
        for (int unsigned b = 0; b < Banks; b++) begin
          if (bits_en[e][b]) begin
            bank_bits_q[e][b]  <= bits_d[e][b];
            bank_check_q[e][b] <= bits_check_d[e][b];
          end
        end
      end
    end
  end

endmodule

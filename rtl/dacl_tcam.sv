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
    input logic epoch_unit_resync_busy,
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
  localparam int unsigned TreeLeaves = MaxTcamEntries;
  localparam int unsigned DelayStages = StageTcamWin - 8;
  localparam int unsigned EntryIdxW = (TcamEntries > 1) ? $clog2(TcamEntries) : 1;

  typedef struct packed {
    logic                hit;
    logic [PrioW-1:0]    prio;
    logic [TcamIdxW-1:0] entry;
    logic                action_col;
    logic                counter_gen;
  } candidate_t;

  typedef struct packed {
    logic             hit;
    logic [PrioW-1:0] prio;
    logic             action_col;
    logic             counter_gen;
  } leaf_t;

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
  logic            [TcamEntries-1:0]                                    content_poisoned_q;
  logic            [TcamEntries-1:0][        Banks-1:0]                 bits_poisoned_q;
  logic            [TcamEntries-1:0]                                    content_odd;
  logic            [TcamEntries-1:0][        Banks-1:0]                 bits_odd;
  logic            [TcamEntries-1:0]                                    content_bad_q;
  logic            [TcamEntries-1:0][        Banks-1:0]                 bits_bad_q;
  logic            [TcamEntries-1:0]                                    written_q;
  logic            [TcamEntries-1:0]                                    unwritten_q;
  logic            [TcamEntries-1:0]                                    bits_written;

  always_comb begin
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      content_odd[e] = ^{content_q[e], content_check_q[e]};
      for (int unsigned b = 0; b < Banks; b++) begin
        bits_odd[e][b] = ^{bank_bits_q[e][b], bank_check_q[e][b]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      content_bad_q <= '0;
      bits_bad_q    <= '0;
    end else begin
      content_bad_q <= content_odd;
      bits_bad_q    <= bits_odd;
    end
  end

  // ==========================================================================
  // Match (p5)
  // ==========================================================================

  logic  [   TcamKeyW-1:0] key_p4;
  logic                    bank_p4;
  logic                    header_p4;
  logic  [TcamEntries-1:0] entry_bad_p4;
  logic                    error_p4;
  leaf_t [TcamEntries-1:0] leaf_p4;
  leaf_t [TcamEntries-1:0] leaf_p5;
  logic                    error_p5;

  assign key_p4    = make_tcam_key(extract_tcam_fields_p4);
  assign bank_p4   = extract_tcam_tag_p4.epoch[0];
  assign header_p4 = extract_tcam_tag_p4.hdr_valid &&
                     extract_tcam_fields_p4.l3 != L3_NONE;

  // Every part of an entry that a header uses is read in this one cycle,
  // and the parity of the same cycle decides its error bit. The bank bits
  // count whatever their valid and family bits say. The content counts only
  // for an entry valid in the header's bank, which those bits vouch for.
  always_comb begin
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      leaf_p4[e].hit = header_p4 && content_q[e].l3 == extract_tcam_fields_p4.l3 &&
                       ((key_p4 ^ content_q[e].value) & content_q[e].mask) == '0 &&
                       bank_bits_q[e][bank_p4].valid;
      leaf_p4[e].prio = content_q[e].prio;
      leaf_p4[e].action_col = bank_bits_q[e][bank_p4].action_col;
      leaf_p4[e].counter_gen = bank_bits_q[e][bank_p4].counter_gen;
      entry_bad_p4[e] = bits_odd[e][bank_p4] || bits_poisoned_q[e][bank_p4] ||
                        (bank_bits_q[e][bank_p4].valid &&
                         (content_odd[e] || content_poisoned_q[e]));
    end
  end

  assign error_p4 = header_p4 && |entry_bad_p4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_p5  <= '0;
      error_p5 <= 1'b0;
    end else if (pipe_en) begin
      leaf_p5  <= leaf_p4;
      error_p5 <= error_p4;
    end
  end

  // ==========================================================================
  // Minimum tree (p6 to p8, two levels per stage)
  // ==========================================================================

  candidate_t [   TreeLeaves-1:0] candidate_p5;
  candidate_t [ TreeLeaves/2-1:0] level1_p5;
  candidate_t [ TreeLeaves/4-1:0] level2_p5;
  candidate_t [ TreeLeaves/4-1:0] level2_p6;
  candidate_t [ TreeLeaves/8-1:0] level3_p6;
  candidate_t [TreeLeaves/16-1:0] level4_p6;
  candidate_t [TreeLeaves/16-1:0] level4_p7;
  candidate_t [TreeLeaves/32-1:0] level5_p7;
  candidate_t                     level6_p7;
  candidate_t                     best_p8;
  logic                           error_p6;
  logic                           error_p7;
  logic                           error_p8;

  always_comb begin
    candidate_p5 = '0;
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      candidate_p5[e].hit         = leaf_p5[e].hit;
      candidate_p5[e].prio        = leaf_p5[e].prio;
      candidate_p5[e].entry       = TcamIdxW'(e);
      candidate_p5[e].action_col  = leaf_p5[e].action_col;
      candidate_p5[e].counter_gen = leaf_p5[e].counter_gen;
    end
    for (int unsigned i = 0; i < TreeLeaves / 2; i++) begin
      level1_p5[i] = pick(candidate_p5[2*i], candidate_p5[2*i+1]);
    end
    for (int unsigned i = 0; i < TreeLeaves / 4; i++) begin
      level2_p5[i] = pick(level1_p5[2*i], level1_p5[2*i+1]);
    end
    for (int unsigned i = 0; i < TreeLeaves / 8; i++) begin
      level3_p6[i] = pick(level2_p6[2*i], level2_p6[2*i+1]);
    end
    for (int unsigned i = 0; i < TreeLeaves / 16; i++) begin
      level4_p6[i] = pick(level3_p6[2*i], level3_p6[2*i+1]);
    end
    for (int unsigned i = 0; i < TreeLeaves / 32; i++) begin
      level5_p7[i] = pick(level4_p7[2*i], level4_p7[2*i+1]);
    end
    level6_p7 = pick(level5_p7[0], level5_p7[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level2_p6 <= '0;
      level4_p7 <= '0;
      best_p8   <= '0;
      error_p6  <= 1'b0;
      error_p7  <= 1'b0;
      error_p8  <= 1'b0;
    end else if (pipe_en) begin
      level2_p6 <= level2_p5;
      level4_p7 <= level4_p6;
      best_p8   <= level6_p7;
      error_p6  <= error_p5;
      error_p7  <= error_p6;
      error_p8  <= error_p7;
    end
  end

  // ==========================================================================
  // Winner delay (p9 to p16)
  // ==========================================================================

  winner_t                   winner_p8;
  winner_t [DelayStages-1:0] winner_delay_q;

  always_comb begin
    winner_p8             = '0;
    winner_p8.hit         = best_p8.hit;
    winner_p8.error       = error_p8;
    winner_p8.rule_id     = RuleIdW'(TcamRuleBase) + RuleIdW'(best_p8.entry);
    winner_p8.prio        = best_p8.prio;
    winner_p8.action_col  = best_p8.action_col;
    winner_p8.counter_gen = best_p8.counter_gen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winner_delay_q <= '0;
    end else if (pipe_en) begin
      winner_delay_q[0] <= winner_p8;
      for (int unsigned s = 1; s < DelayStages; s++) begin
        winner_delay_q[s] <= winner_delay_q[s-1];
      end
    end
  end

  assign tcam_resolve_winner_p16 = winner_delay_q[DelayStages-1];

  // ==========================================================================
  // Engine writes and error injection
  // ==========================================================================

  logic                                shadow_bank;
  logic                                engine_write;
  logic                                inject_armed;
  logic                                inject_content;
  logic                                inject_bank;
  logic                                inject_data;
  tcam_content_t                       write_content;
  tcam_bank_bits_t                     write_bits;
  logic            [ContentCheckW-1:0] write_content_check;
  logic            [   BankCheckW-1:0] write_bank_check;
  logic            [ContentCheckW-1:0] write_content_word_check;
  logic            [   BankCheckW-1:0] write_bank_word_check;
  logic            [    EntryIdxW-1:0] write_index;

  assign write_index = EntryIdxW'(engine_tcam_wr.entry);
  assign shadow_bank = epoch_unit_shadow_bank;
  assign engine_write = engine_tcam_wr.content_wr || engine_tcam_wr.bank_wr;

  // A content write takes the flip when both parts are written
  assign inject_armed = regs_unit_inject.armed && regs_unit_inject.table_id == TBL_TCAM;
  assign inject_content = inject_armed && engine_tcam_wr.content_wr;
  assign inject_bank = inject_armed && engine_tcam_wr.bank_wr && !engine_tcam_wr.content_wr;
  assign inject_data = regs_unit_inject.data;
  assign tcam_regs_inject_done = inject_content || inject_bank;

  logic unused_inputs;
  assign unused_inputs = ^{regs_unit_inject.tile, extract_tcam_tag_p4.error,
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

  assign write_content = engine_tcam_wr.content ^
      ((inject_content && inject_data) ? ContentW'(regs_unit_inject.flip_mask) : '0);
  assign write_bits = engine_tcam_wr.bank_bits ^
      ((inject_bank && inject_data) ? BankBitsW'(regs_unit_inject.flip_mask) : '0);
  assign write_content_word_check = write_content_check ^
      ((inject_content && !inject_data) ? ContentCheckW'(regs_unit_inject.flip_mask) : '0);
  assign write_bank_word_check = write_bank_check ^
      ((inject_bank && !inject_data) ? BankCheckW'(regs_unit_inject.flip_mask) : '0);

  // ==========================================================================
  // Engine read
  // ==========================================================================

  // A read whose bits decode as uncorrectable in a bank without a mark
  // waits, and the repair port takes its entry next. The port restores or
  // marks those bits, so only marked bits are answered uncorrectable.
  tcam_bank_bits_t [    Banks-1:0]                 read_raw_bits;
  logic            [    Banks-1:0][BankCheckW-1:0] read_raw_check;
  logic            [    Banks-1:0]                 read_poisoned;
  tcam_bank_bits_t [    Banks-1:0]                 read_bits;
  logic            [    Banks-1:0]                 read_single;
  logic            [    Banks-1:0]                 read_double;
  logic            [    Banks-1:0]                 read_unsettled;
  logic                                            read_wait_q;
  logic            [EntryIdxW-1:0]                 read_entry_q;
  logic            [EntryIdxW-1:0]                 read_index;
  logic                                            read_busy;
  logic                                            read_ready;
  logic                                            read_want;

  assign read_index     = read_wait_q ? read_entry_q : EntryIdxW'(engine_tcam_rd_entry);
  assign read_raw_bits  = bank_bits_q[read_index];
  assign read_raw_check = bank_check_q[read_index];
  assign read_poisoned  = bits_poisoned_q[read_index];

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

  assign read_unsettled = read_double & ~read_poisoned;
  assign read_busy      = engine_tcam_rd_en || read_wait_q;
  assign read_ready     = read_busy && read_unsettled == '0;
  assign read_want      = read_wait_q && read_unsettled != '0;

  logic unused_read_single;
  assign unused_read_single = ^read_single;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q     <= 1'b0;
      read_entry_q    <= '0;
      tcam_engine_rsp <= '0;
    end else begin
      read_wait_q <= read_busy && !read_ready;
      if (engine_tcam_rd_en) begin
        read_entry_q <= read_index;
      end
      tcam_engine_rsp.valid         <= read_ready;
      tcam_engine_rsp.bank          <= read_bits;
      tcam_engine_rsp.uncorrectable <= read_poisoned;
    end
  end

  // ==========================================================================
  // Repair port and sweep
  // ==========================================================================

  // One entry at a time: select, read, decode, then re-encode and write
  // back. A bad flag wins over the sweep. The decode and the re-encode of
  // the content word each take a whole cycle.
  typedef enum logic [1:0] {
    PHASE_SELECT = 2'd0,
    PHASE_READ   = 2'd1,
    PHASE_DECODE = 2'd2,
    PHASE_WRITE  = 2'd3
  } phase_e;

  phase_e                   phase_q;
  logic   [  EntryIdxW-1:0] op_entry_q;
  logic   [  EntryIdxW-1:0] sweep_entry_q;
  logic                     op_stale_q;
  logic                     wrote_q;
  logic   [TcamEntries-1:0] repair_candidate;
  logic                     repair_want;
  logic   [  EntryIdxW-1:0] repair_entry;
  logic                     scan_allowed;
  logic                     entry_written;

  // The entry just written keeps a stale flag for one more cycle
  always_comb begin
    repair_want  = 1'b0;
    repair_entry = '0;
    for (int e = TcamEntries - 1; e >= 0; e--) begin
      repair_candidate[e] = (content_bad_q[e] && !content_poisoned_q[e]) ||
                            (bits_bad_q[e][0] && !bits_poisoned_q[e][0]) ||
                            (bits_bad_q[e][1] && !bits_poisoned_q[e][1]);
      if (wrote_q && op_entry_q == EntryIdxW'(e)) begin
        repair_candidate[e] = 1'b0;
      end
      if (repair_candidate[e]) begin
        repair_want  = 1'b1;
        repair_entry = EntryIdxW'(e);
      end
    end

    // A waiting engine read goes first
    if (read_want) begin
      repair_want  = 1'b1;
      repair_entry = read_entry_q;
    end
  end

  assign scan_allowed = !epoch_unit_resync_busy && !epoch_unit_resync;
  assign entry_written = (engine_write && write_index == op_entry_q) || epoch_unit_resync ||
                         epoch_unit_resync_busy;

  tcam_content_t                                       word_content_q;
  logic            [ContentCheckW-1:0]                 word_content_check_q;
  tcam_bank_bits_t [        Banks-1:0]                 word_bits_q;
  logic            [        Banks-1:0][BankCheckW-1:0] word_bits_check_q;
  tcam_content_t                                       fixed_content;
  logic                                                content_single;
  logic                                                content_double;
  tcam_bank_bits_t [        Banks-1:0]                 fixed_bits;
  logic            [        Banks-1:0]                 bits_single;
  logic            [        Banks-1:0]                 bits_double;
  logic                                                content_single_q;
  logic                                                content_double_q;
  logic            [        Banks-1:0]                 bits_single_q;
  logic            [        Banks-1:0]                 bits_double_q;
  logic            [ContentCheckW-1:0]                 fixed_content_check;
  logic            [        Banks-1:0][BankCheckW-1:0] fixed_bits_check;

  dacl_secded_dec #(
      .DataW(ContentW)
  ) u_content_dec (
      .data          (word_content_q),
      .check         (word_content_check_q),
      .data_corrected(fixed_content),
      .single_error  (content_single),
      .double_error  (content_double)
  );

  dacl_secded_enc #(
      .DataW(ContentW)
  ) u_fixed_content_enc (
      .data (word_content_q),
      .check(fixed_content_check)
  );

  for (genvar b = 0; b < Banks; b++) begin : g_repair_bank
    dacl_secded_dec #(
        .DataW(BankBitsW)
    ) u_bits_dec (
        .data          (word_bits_q[b]),
        .check         (word_bits_check_q[b]),
        .data_corrected(fixed_bits[b]),
        .single_error  (bits_single[b]),
        .double_error  (bits_double[b])
    );

    dacl_secded_enc #(
        .DataW(BankBitsW)
    ) u_fixed_bits_enc (
        .data (word_bits_q[b]),
        .check(fixed_bits_check[b])
    );
  end

  logic             op_write;
  logic             fix_content;
  logic             poison_content;
  logic [Banks-1:0] restore_bits;
  logic [Banks-1:0] fix_bits;
  logic [Banks-1:0] poison_bits;
  logic [Banks-1:0] new_bits_poison;
  logic             new_content_poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q              <= PHASE_SELECT;
      op_entry_q           <= '0;
      sweep_entry_q        <= '0;
      op_stale_q           <= 1'b0;
      wrote_q              <= 1'b0;
      word_content_q       <= '0;
      word_content_check_q <= '0;
      word_bits_q          <= '0;
      word_bits_check_q    <= '0;
      content_single_q     <= 1'b0;
      content_double_q     <= 1'b0;
      bits_single_q        <= '0;
      bits_double_q        <= '0;
    end else begin
      wrote_q <= fix_content || |fix_bits;
      unique case (phase_q)
        PHASE_SELECT: begin
          if (scan_allowed) begin
            phase_q    <= PHASE_READ;
            op_stale_q <= 1'b0;
            if (repair_want) begin
              op_entry_q <= repair_entry;
            end else begin
              op_entry_q <= sweep_entry_q;
              sweep_entry_q <= (sweep_entry_q == EntryIdxW'(TcamEntries - 1)) ? '0 :
                               sweep_entry_q + EntryIdxW'(1);
            end
          end
        end
        PHASE_READ: begin
          phase_q              <= PHASE_DECODE;
          op_stale_q           <= entry_written;
          word_content_q       <= content_q[op_entry_q];
          word_content_check_q <= content_check_q[op_entry_q];
          word_bits_q          <= bank_bits_q[op_entry_q];
          word_bits_check_q    <= bank_check_q[op_entry_q];
        end
        PHASE_DECODE: begin
          phase_q          <= PHASE_WRITE;
          op_stale_q       <= op_stale_q || entry_written;
          word_content_q   <= fixed_content;
          word_bits_q      <= fixed_bits;
          content_single_q <= content_single;
          content_double_q <= content_double;
          bits_single_q    <= bits_single;
          bits_double_q    <= bits_double;
        end
        default: begin
          phase_q <= PHASE_SELECT;
        end
      endcase
    end
  end

  // Write back (PHASE_WRITE)

  // The content write port is shared, so any engine write drops the
  // write-back and the flag brings the entry back later
  assign op_write = phase_q == PHASE_WRITE && !op_stale_q && !entry_written && !engine_write;
  assign fix_content = op_write && content_single_q;
  assign poison_content = op_write && content_double_q;

  // Bank bits unwritten since the resync equal those of the other bank, so
  // an uncorrectable bank takes the other one when that decodes
  for (genvar b = 0; b < Banks; b++) begin : g_restore
    assign restore_bits[b] = op_write && bits_double_q[b] && !bits_written[op_entry_q] &&
                             !bits_double_q[Banks-1-b] && !bits_poisoned_q[op_entry_q][Banks-1-b];
  end

  assign fix_bits = ({Banks{op_write}} & bits_single_q) | restore_bits;
  assign poison_bits = {Banks{op_write}} & bits_double_q & ~restore_bits;
  assign new_content_poison = poison_content && !content_poisoned_q[op_entry_q];
  assign new_bits_poison = poison_bits & ~bits_poisoned_q[op_entry_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcam_regs_err <= '0;
    end else begin
      tcam_regs_err.correctable <= fix_content || |fix_bits;
      tcam_regs_err.uncorrectable <= new_content_poison || |new_bits_poison;
      tcam_regs_err.corrected_count <= ErrReportCountW'(fix_content) +
                                       ErrReportCountW'(fix_bits[0]) +
                                       ErrReportCountW'(fix_bits[1]);
      tcam_regs_err.uncorrectable_count <= ErrReportCountW'(new_content_poison) +
                                           ErrReportCountW'(new_bits_poison[0]) +
                                           ErrReportCountW'(new_bits_poison[1]);
      tcam_regs_err.table_id <= TBL_TCAM;
      tcam_regs_err.address <= 16'(op_entry_q);
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================

  // A resync copies the active bank bits of every entry written since the
  // previous resync into the shadow bank. An engine write goes to one entry,
  // and a write-back to the entry of the repair port, which never coincides
  // with an engine write or a resync there.
  logic            [  TcamEntries-1:0]                            write_select;
  logic            [  TcamEntries-1:0]                            fix_select;
  logic            [  TcamEntries-1:0]                            content_en;
  tcam_content_t                                                  content_d;
  logic            [ContentCheckW-1:0]                            content_check_d;
  logic            [  TcamEntries-1:0][Banks-1:0]                 bits_en;
  tcam_bank_bits_t [  TcamEntries-1:0][Banks-1:0]                 bits_d;
  logic            [  TcamEntries-1:0][Banks-1:0][BankCheckW-1:0] bits_check_d;

  // Shared content write data
  always_comb begin
    if (engine_tcam_wr.content_wr) begin
      content_d       = write_content;
      content_check_d = write_content_word_check;
    end else begin
      content_d       = word_content_q;
      content_check_d = fixed_content_check;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < TcamEntries; e++) begin
      write_select[e] = write_index == EntryIdxW'(e);
      fix_select[e] = op_entry_q == EntryIdxW'(e);
      content_en[e]   = (write_select[e] && engine_tcam_wr.content_wr) ||
                        (fix_select[e] && fix_content);
      for (int unsigned b = 0; b < Banks; b++) begin
        bits_en[e][b]      = 1'b0;
        bits_d[e][b]       = write_bits;
        bits_check_d[e][b] = write_bank_word_check;
        if (epoch_unit_resync) begin
          bits_en[e][b]      = shadow_bank == 1'(b) && bits_written[e];
          bits_d[e][b]       = bank_bits_q[e][Banks-1-b];
          bits_check_d[e][b] = bank_check_q[e][Banks-1-b];
        end else if (write_select[e] && engine_tcam_wr.bank_wr && shadow_bank == 1'(b)) begin
          bits_en[e][b] = 1'b1;
        end else if (fix_select[e] && fix_bits[b]) begin
          bits_en[e][b]      = 1'b1;
          bits_d[e][b]       = restore_bits[b] ? word_bits_q[Banks-1-b] : word_bits_q[b];
          bits_check_d[e][b] = restore_bits[b] ? fixed_bits_check[Banks-1-b] : fixed_bits_check[b];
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
    end else begin
      for (int unsigned e = 0; e < TcamEntries; e++) begin
        if (content_en[e]) begin
          content_q[e]       <= content_d;
          content_check_q[e] <= content_check_d;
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

  // Written flags. Every flag is held twice, the second copy inverted, and
  // an entry counts as written when either copy says so. An upset that
  // clears one copy is then masked, and the inverted copy keeps synthesis
  // from merging the two flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q   <= '0;
      unwritten_q <= '1;
    end else if (epoch_unit_resync) begin
      written_q   <= '0;
      unwritten_q <= '1;
    end else if (engine_tcam_wr.bank_wr) begin
      written_q[write_index]   <= 1'b1;
      unwritten_q[write_index] <= 1'b0;
    end
  end

  assign bits_written = written_q | ~unwritten_q;

  // Known-uncorrectable marks. An engine write or a write-back of a record
  // clears its mark, and a resync copies the marks of the bits it copies.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      content_poisoned_q <= '0;
      bits_poisoned_q    <= '0;
    end else begin
      for (int unsigned e = 0; e < TcamEntries; e++) begin
        if (write_select[e] && engine_tcam_wr.content_wr) begin
          content_poisoned_q[e] <= 1'b0;
        end else if (fix_select[e] && poison_content) begin
          content_poisoned_q[e] <= 1'b1;
        end else if (fix_select[e] && fix_content) begin
          content_poisoned_q[e] <= 1'b0;
        end
        for (int unsigned b = 0; b < Banks; b++) begin
          if (epoch_unit_resync) begin
            if (shadow_bank == 1'(b) && bits_written[e]) begin
              bits_poisoned_q[e][b] <= bits_poisoned_q[e][Banks-1-b];
            end
          end else if (write_select[e] && engine_tcam_wr.bank_wr && shadow_bank == 1'(b)) begin
            bits_poisoned_q[e][b] <= 1'b0;
          end else if (fix_select[e] && poison_bits[b]) begin
            bits_poisoned_q[e][b] <= 1'b1;
          end else if (fix_select[e] && fix_bits[b]) begin
            bits_poisoned_q[e][b] <= 1'b0;
          end
        end
      end
    end
  end

endmodule

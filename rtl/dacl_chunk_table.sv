// ============================================================================
// dacl_chunk_table.sv : double-banked chunk table, lookup and engine copies
// ============================================================================

module dacl_chunk_table
  import dacl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    // Lookup read, issued as the header moves from p6 to p7
    input  logic              lookup_read_p6,
    input  logic [ChunkW-1:0] lookup_value_p6,
    input  logic              lookup_bank_p6,
    output logic [VecIdW-1:0] lookup_id_p8,
    output logic              lookup_single_error_p8,
    output logic              lookup_double_error_p8,

    // Engine port
    input  chunk_req_t            engine_chunk_req,
    output chunk_rsp_t            chunk_engine_rsp,
    output logic       [1:0][1:0] engine_single_error,

    // Scrub and repair
    input  logic                  lookup_read_free,
    input  logic                  epoch_unit_resync_busy,
    input  logic                  scrub_valid,
    input  logic                  scrub_engine_copy,
    input  logic [TableAddrW-1:0] scrub_addr,
    output logic                  scrub_done,
    output logic [           2:0] report_single_count,
    output logic [           2:0] report_double_count,
    output logic                  report_engine_copy,
    output logic [    ChunkW-1:0] report_address,
    output logic                  report_scrub,

    // Flips for the next engine write of each copy
    input logic              inject_lookup_copy,
    input logic              inject_engine_copy,
    input logic              inject_data,
    input logic [VecIdW-1:0] inject_flip_mask,

    output logic init_done
);

  // ==========================================================================
  // Word layout
  // ==========================================================================

  localparam int unsigned HalfCheckW = secded_check_w(VecIdW);
  localparam int unsigned HalfW = VecIdW + HalfCheckW;
  localparam int unsigned Halves = 4;
  localparam int unsigned WordW = Halves * HalfW;

  // Half h = 2 * entry + bank holds {check, id}
  typedef logic [Halves-1:0][HalfW-1:0] table_word_t;
  typedef logic [Halves-1:0][VecIdW-1:0] half_ids_t;

  typedef enum logic [3:0] {
    REPAIR_IDLE,
    REPAIR_READ_FIRST,
    REPAIR_CAPTURE_FIRST,
    REPAIR_DECIDE_FIRST,
    REPAIR_READ_OTHER,
    REPAIR_CAPTURE_OTHER,
    REPAIR_DECIDE_OTHER,
    REPAIR_WRITE,
    REPAIR_FINISH
  } repair_state_e;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  logic [TableAddrW-1:0] init_addr_q;
  logic                  init_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr_q <= '0;
      init_busy_q <= 1'b1;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == TableAddrW'(TableWords - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy_q;

  // ==========================================================================
  // Repair state
  // ==========================================================================

  repair_state_e                                  repair_state_q;
  logic                                           repair_engine_copy_q;
  logic                                           repair_scrub_q;
  logic                                           repair_stale_q;
  logic                                           repair_resync_q;
  logic          [TableAddrW-1:0]                 repair_addr_q;
  half_ids_t                                      first_ids_q;
  logic          [    Halves-1:0]                 first_single_q;
  logic          [    Halves-1:0]                 first_double_q;
  half_ids_t                                      other_ids_q;
  logic          [    Halves-1:0]                 other_single_q;
  logic          [    Halves-1:0]                 other_double_q;
  logic          [    Halves-1:0]                 write_halves_q;
  logic                                           poison_valid_q;
  logic          [TableAddrW-1:0]                 poison_addr_q;
  logic          [    Halves-1:0]                 poison_halves_q;
  logic                                           held_valid_q;
  logic          [TableAddrW-1:0]                 held_addr_q;
  logic          [    Halves-1:0]                 held_fixed_q;
  half_ids_t                                      held_ids_q;
  logic          [TableAddrW-1:0]                 engine_rd_addr_q;
  logic                                           engine_rd_written_q;

  logic                                           repair_idle;
  logic                                           repair_read;
  logic                                           repair_read_engine_copy;
  logic                                           repair_read_lookup;
  logic                                           repair_read_engine;
  logic                                           repair_write;
  logic                                           repair_write_drop;
  logic                                           engine_write_hit;
  logic                                           engine_trigger;
  logic                                           scrub_accept;
  logic          [    Halves-1:0]                 fixed_halves;
  logic          [    Halves-1:0]                 poisoned_halves;
  logic          [    Halves-1:0]                 engine_write_halves;
  logic          [    Halves-1:0]                 poison_hit_halves;
  logic          [    Halves-1:0]                 held_halves;
  logic                                           held_set;

  // ==========================================================================
  // Write encode
  // ==========================================================================

  logic          [    Halves-1:0][HalfCheckW-1:0] write_check;
  half_ids_t                                      write_ids;
  table_word_t                                    write_word_clean;
  table_word_t                                    write_word_lookup;
  table_word_t                                    write_word_engine;
  table_word_t                                    write_half_mask;
  logic                                           lookup_write_en;
  logic                                           engine_write_en;
  logic          [TableAddrW-1:0]                 write_addr;
  logic          [     WordW-1:0]                 write_mask;
  logic          [     HalfW-1:0]                 lookup_flip;
  logic          [     HalfW-1:0]                 engine_flip;
  logic          [     HalfW-1:0]                 inject_flip;
  logic          [    Halves-1:0]                 write_poison;

  // Two Hamming check bits inverted give a double-error syndrome
  localparam logic [HalfCheckW-1:0] PoisonFlip = HalfCheckW'(2'b11);

  // Data flips reach ID bits 5:0, check flips reach check bits 4:0
  assign inject_flip = inject_data ? HalfW'(inject_flip_mask) :
                                     {inject_flip_mask[HalfCheckW-1:0], {VecIdW{1'b0}}};
  assign lookup_flip = inject_lookup_copy ? inject_flip : '0;
  assign engine_flip = inject_engine_copy ? inject_flip : '0;

  for (genvar half = 0; half < Halves; half++) begin : g_encode
    assign write_ids[half] = repair_write ? first_ids_q[half] :
                                            engine_chunk_req.wr_data[half/2][half%2];

    dacl_secded_enc #(
        .DataW(VecIdW)
    ) u_encode (
        .data (write_ids[half]),
        .check(write_check[half])
    );

    // A poisoned half takes no injection, which could bring it back to a
    // correctable word
    assign write_poison[half] = !repair_write && engine_chunk_req.wr_en &&
                                engine_chunk_req.wr_mask[half/2][half%2] &&
                                engine_chunk_req.wr_poison[half/2][half%2];
    assign write_word_clean[half] = {
      write_check[half] ^ (write_poison[half] ? PoisonFlip : '0), write_ids[half]
    };
    assign write_word_lookup[half] = write_poison[half] ? write_word_clean[half] :
                                                          write_word_clean[half] ^ lookup_flip;
    assign write_word_engine[half] = write_poison[half] ? write_word_clean[half] :
                                                          write_word_clean[half] ^ engine_flip;
    assign engine_write_halves[half] = engine_chunk_req.wr_en &&
                                       engine_chunk_req.wr_mask[half/2][half%2];
    assign write_half_mask[half]   = repair_write ?
                                     {HalfW{write_halves_q[half]}} :
                                     {HalfW{engine_chunk_req.wr_mask[half/2][half%2]}};
  end

  // Initialization owns the write port. Zero data with zero check bits is a
  // valid codeword, so the whole word is written as zero.
  assign lookup_write_en = init_busy_q || engine_chunk_req.wr_en ||
                           (repair_write && !repair_engine_copy_q);
  assign engine_write_en = init_busy_q || engine_chunk_req.wr_en ||
                           (repair_write && repair_engine_copy_q);
  assign write_addr = init_busy_q ? init_addr_q :
                      repair_write ? repair_addr_q : engine_chunk_req.wr_addr;
  assign write_mask = init_busy_q ? '1 : WordW'(write_half_mask);

  // ==========================================================================
  // Lookup copy L
  // ==========================================================================

  table_word_t lookup_word_p7;

  dacl_ram_1r1w #(
      .Width(WordW),
      .Depth(TableWords)
  ) u_lookup_copy (
      .clk    (clk),
      .wr_en  (lookup_write_en),
      .wr_addr(write_addr),
      .wr_data(init_busy_q ? '0 : WordW'(write_word_lookup)),
      .wr_mask(write_mask),
      .rd_en  ((lookup_read_p6 && pipe_en) || repair_read_lookup),
      .rd_addr(repair_read_lookup ? repair_addr_q : lookup_value_p6[TableAddrW-1:0]),
      .rd_data(lookup_word_p7)
  );

  // ==========================================================================
  // Engine copy E
  // ==========================================================================

  table_word_t engine_word;
  logic        engine_rd_valid_q;

  dacl_ram_1r1w #(
      .Width(WordW),
      .Depth(TableWords)
  ) u_engine_copy (
      .clk    (clk),
      .wr_en  (engine_write_en),
      .wr_addr(write_addr),
      .wr_data(init_busy_q ? '0 : WordW'(write_word_engine)),
      .wr_mask(write_mask),
      .rd_en  (engine_chunk_req.rd_en || repair_read_engine),
      .rd_addr(repair_read_engine ? repair_addr_q : engine_chunk_req.rd_addr),
      .rd_data(engine_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_rd_valid_q <= 1'b0;
    end else begin
      engine_rd_valid_q <= engine_chunk_req.rd_en && !init_busy_q;
    end
  end

  // A write in the read cycle makes the read data stale for a repair
  always_ff @(posedge clk) begin
    if (engine_chunk_req.rd_en) begin
      engine_rd_addr_q <= engine_chunk_req.rd_addr;
      engine_rd_written_q <= engine_chunk_req.wr_en &&
                             (engine_chunk_req.wr_addr == engine_chunk_req.rd_addr);
    end
  end

  // ==========================================================================
  // Engine copy decode
  // ==========================================================================

  half_ids_t              engine_ids;
  logic      [Halves-1:0] engine_single;
  logic      [Halves-1:0] engine_double;
  half_ids_t              answer_ids;
  logic      [Halves-1:0] answer_double;

  assign held_halves = (held_valid_q && (held_addr_q == engine_rd_addr_q)) ? held_fixed_q : '0;

  for (genvar half = 0; half < Halves; half++) begin : g_engine_decode
    dacl_secded_dec #(
        .DataW(VecIdW)
    ) u_decode (
        .data          (engine_word[half][VecIdW-1:0]),
        .check         (engine_word[half][HalfW-1:VecIdW]),
        .data_corrected(engine_ids[half]),
        .single_error  (engine_single[half]),
        .double_error  (engine_double[half])
    );

    // Halves taken from L by a rebuild during a resync, which leaves E as it is
    assign answer_ids[half] = held_halves[half] ? held_ids_q[half] : engine_ids[half];
    assign answer_double[half] = engine_double[half] && !held_halves[half];

    assign chunk_engine_rsp.rd_data[half/2][half%2] = answer_ids[half];
    assign chunk_engine_rsp.rd_uncorrectable[half/2][half%2] = answer_double[half];
    assign engine_single_error[half/2][half%2] = engine_single[half] && !held_halves[half];
  end

  assign chunk_engine_rsp.rd_valid    = engine_rd_valid_q;
  assign chunk_engine_rsp.repair_busy = !repair_idle || engine_trigger;

  // ==========================================================================
  // Lookup copy decode
  // ==========================================================================

  half_ids_t              lookup_ids;
  logic      [Halves-1:0] lookup_single;
  logic      [Halves-1:0] lookup_double;
  logic                   lookup_entry_p7;
  logic                   lookup_bank_p7;

  for (genvar half = 0; half < Halves; half++) begin : g_lookup_decode
    dacl_secded_dec #(
        .DataW(VecIdW)
    ) u_decode (
        .data          (lookup_word_p7[half][VecIdW-1:0]),
        .check         (lookup_word_p7[half][HalfW-1:VecIdW]),
        .data_corrected(lookup_ids[half]),
        .single_error  (lookup_single[half]),
        .double_error  (lookup_double[half])
    );
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      lookup_entry_p7 <= lookup_value_p6[ChunkW-1];
      lookup_bank_p7  <= lookup_bank_p6;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      lookup_id_p8           <= lookup_ids[{lookup_entry_p7, lookup_bank_p7}];
      lookup_single_error_p8 <= lookup_single[{lookup_entry_p7, lookup_bank_p7}];
      lookup_double_error_p8 <= lookup_double[{lookup_entry_p7, lookup_bank_p7}];
    end
  end

  // ==========================================================================
  // Repair control
  // ==========================================================================

  // A word is first read from the copy being checked. Halves that copy cannot
  // correct are taken from the other copy, and the checked copy is rewritten.
  assign repair_idle = repair_state_q == REPAIR_IDLE;
  assign repair_read_engine_copy = repair_engine_copy_q ^ (repair_state_q == REPAIR_READ_OTHER);
  assign repair_read = (repair_state_q == REPAIR_READ_FIRST) ||
                       (repair_state_q == REPAIR_READ_OTHER);
  assign repair_read_lookup = repair_read && !repair_read_engine_copy && lookup_read_free;
  assign repair_read_engine = repair_read && repair_read_engine_copy && !engine_chunk_req.rd_en;

  assign engine_write_hit = engine_chunk_req.wr_en && (engine_chunk_req.wr_addr == repair_addr_q);
  assign repair_write_drop = (repair_state_q == REPAIR_WRITE) &&
                             (repair_stale_q || repair_resync_q || engine_write_hit ||
                              epoch_unit_resync_busy);
  assign repair_write = (repair_state_q == REPAIR_WRITE) && !repair_write_drop &&
                        !engine_chunk_req.wr_en;

  // An engine read that finds E uncorrectable starts a rebuild from L, once
  // per poisoned half. During a resync the rebuild only reads L, and the
  // halves it takes from there answer the engine's next read of the word.
  assign poison_hit_halves = (poison_valid_q && (poison_addr_q == engine_rd_addr_q)) ?
                             poison_halves_q : '0;
  assign engine_trigger = repair_idle && engine_rd_valid_q &&
                          ((answer_double & ~poison_hit_halves) != '0);
  assign scrub_accept = repair_idle && scrub_valid && !engine_trigger;

  assign fixed_halves = first_double_q & ~other_double_q;
  assign poisoned_halves = first_double_q & other_double_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_state_q <= REPAIR_IDLE;
    end else begin
      unique case (repair_state_q)
        REPAIR_IDLE: begin
          if (engine_trigger) begin
            repair_state_q <= REPAIR_DECIDE_FIRST;
          end else if (scrub_accept) begin
            repair_state_q <= REPAIR_READ_FIRST;
          end
        end
        REPAIR_READ_FIRST: begin
          if (repair_read_lookup || repair_read_engine) begin
            repair_state_q <= REPAIR_CAPTURE_FIRST;
          end
        end
        REPAIR_CAPTURE_FIRST: repair_state_q <= REPAIR_DECIDE_FIRST;
        REPAIR_DECIDE_FIRST: begin
          if (first_double_q != '0) begin
            repair_state_q <= REPAIR_READ_OTHER;
          end else if (first_single_q != '0) begin
            repair_state_q <= REPAIR_WRITE;
          end else begin
            repair_state_q <= REPAIR_FINISH;
          end
        end
        REPAIR_READ_OTHER: begin
          if (repair_read_lookup || repair_read_engine) begin
            repair_state_q <= REPAIR_CAPTURE_OTHER;
          end
        end
        REPAIR_CAPTURE_OTHER: repair_state_q <= REPAIR_DECIDE_OTHER;
        REPAIR_DECIDE_OTHER: begin
          if ((first_single_q | fixed_halves) != '0) begin
            repair_state_q <= REPAIR_WRITE;
          end else begin
            repair_state_q <= REPAIR_FINISH;
          end
        end
        REPAIR_WRITE: begin
          if (repair_write || repair_write_drop) begin
            repair_state_q <= REPAIR_FINISH;
          end
        end
        REPAIR_FINISH: repair_state_q <= REPAIR_IDLE;
        default: repair_state_q <= REPAIR_IDLE;
      endcase
    end
  end

  // Request and read data
  always_ff @(posedge clk) begin
    if (engine_trigger) begin
      repair_engine_copy_q <= 1'b1;
      repair_scrub_q       <= 1'b0;
      repair_addr_q        <= engine_rd_addr_q;
      first_ids_q          <= answer_ids;
      first_single_q       <= engine_single & ~held_halves;
      first_double_q       <= answer_double;
    end else if (scrub_accept) begin
      repair_engine_copy_q <= scrub_engine_copy;
      repair_scrub_q       <= 1'b1;
      repair_addr_q        <= scrub_addr;
    end

    if (repair_state_q == REPAIR_CAPTURE_FIRST) begin
      first_ids_q    <= repair_engine_copy_q ? engine_ids : lookup_ids;
      first_single_q <= repair_engine_copy_q ? engine_single : lookup_single;
      first_double_q <= repair_engine_copy_q ? engine_double : lookup_double;
    end

    if (repair_state_q == REPAIR_CAPTURE_OTHER) begin
      other_ids_q    <= repair_engine_copy_q ? lookup_ids : engine_ids;
      other_single_q <= repair_engine_copy_q ? lookup_single : engine_single;
      other_double_q <= repair_engine_copy_q ? lookup_double : engine_double;
    end

    if (repair_state_q == REPAIR_DECIDE_FIRST) begin
      write_halves_q <= first_single_q;
    end

    // Halves bad in both copies keep their bad data and are not written
    if (repair_state_q == REPAIR_DECIDE_OTHER) begin
      write_halves_q <= first_single_q | fixed_halves;
      for (int half = 0; half < Halves; half++) begin
        if (fixed_halves[half]) begin
          first_ids_q[half] <= other_ids_q[half];
        end
      end
    end
  end

  // Any engine write to the word after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_stale_q <= 1'b0;
    end else if (engine_trigger) begin
      repair_stale_q <= engine_rd_written_q ||
                        (engine_chunk_req.wr_en && (engine_chunk_req.wr_addr == engine_rd_addr_q));
    end else if (scrub_accept) begin
      repair_stale_q <= 1'b0;
    end else if (!repair_idle && engine_write_hit) begin
      repair_stale_q <= 1'b1;
    end
  end

  // Any resync after the read, which stops the rewrite only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_resync_q <= 1'b0;
    end else if (engine_trigger || scrub_accept) begin
      repair_resync_q <= epoch_unit_resync_busy;
    end else if (!repair_idle && epoch_unit_resync_busy) begin
      repair_resync_q <= 1'b1;
    end
  end

  // Last word found bad in both copies, so that the engine's second read of
  // it gets its uncorrectable answer instead of another rebuild. A write
  // clears the mark of the halves it writes, except those it poisons.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid_q  <= 1'b0;
      poison_addr_q   <= '0;
      poison_halves_q <= '0;
    end else if ((repair_state_q == REPAIR_DECIDE_OTHER) && (poisoned_halves != '0) &&
                 !repair_stale_q && !engine_write_hit) begin
      poison_valid_q  <= 1'b1;
      poison_addr_q   <= repair_addr_q;
      poison_halves_q <= poisoned_halves;
    end else if (engine_chunk_req.wr_en && (engine_chunk_req.wr_addr == poison_addr_q)) begin
      poison_valid_q  <= ((poison_halves_q & ~engine_write_halves) | write_poison) != '0;
      poison_halves_q <= (poison_halves_q & ~engine_write_halves) | write_poison;
    end
  end

  // Halves that a rebuild during a resync took from L, kept until they are
  // written or the resync ends
  assign held_set = (repair_state_q == REPAIR_DECIDE_OTHER) && !repair_scrub_q &&
                    (fixed_halves != '0) && !repair_stale_q && !engine_write_hit &&
                    epoch_unit_resync_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (!epoch_unit_resync_busy) begin
      held_valid_q <= 1'b0;
    end else if (held_set) begin
      held_valid_q <= 1'b1;
    end else if (engine_chunk_req.wr_en && (engine_chunk_req.wr_addr == held_addr_q) &&
                 ((held_fixed_q & ~engine_write_halves) == '0)) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (held_set) begin
      held_addr_q  <= repair_addr_q;
      held_fixed_q <= fixed_halves;
      held_ids_q   <= other_ids_q;
    end else if (engine_chunk_req.wr_en && (engine_chunk_req.wr_addr == held_addr_q)) begin
      held_fixed_q <= held_fixed_q & ~engine_write_halves;
    end
  end

  assign scrub_done = (repair_state_q == REPAIR_FINISH) && repair_scrub_q;

  // ==========================================================================
  // Repair error report
  // ==========================================================================

  // The engine's own read of E is reported by the tile, so a rebuild it
  // starts reports only what it finds in L
  logic              report_first;
  logic              report_other;
  logic [Halves-1:0] report_single;
  logic [Halves-1:0] report_double;
  logic              report_entry;

  assign report_first = (repair_state_q == REPAIR_DECIDE_FIRST) && repair_scrub_q;
  assign report_other = repair_state_q == REPAIR_DECIDE_OTHER;
  assign report_single = report_first ? first_single_q : report_other ? other_single_q : '0;
  assign report_double = report_first ? first_double_q : report_other ? other_double_q : '0;
  // Entry of the lowest bad half, the entry bit of the L address
  assign report_entry = (report_double != '0) ? (report_double[1:0] == '0) :
                                                (report_single[1:0] == '0);

  assign report_single_count = 3'($countones(report_single));
  assign report_double_count = 3'($countones(report_double));
  assign report_engine_copy = repair_engine_copy_q ^ report_other;
  assign report_address = {report_engine_copy ? 1'b0 : report_entry, repair_addr_q};
  assign report_scrub = repair_scrub_q;

endmodule

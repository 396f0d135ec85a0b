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

    // Check-bit flips for the next write of each copy
    input logic       inject_lookup_copy,
    input logic       inject_engine_copy,
    input logic [4:0] inject_flip_mask,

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
  // Write encode
  // ==========================================================================

  logic        [    Halves-1:0][HalfCheckW-1:0] write_check;
  table_word_t                                  write_word_clean;
  table_word_t                                  write_word_lookup;
  table_word_t                                  write_word_engine;
  table_word_t                                  write_half_mask;
  logic                                         write_en;
  logic        [TableAddrW-1:0]                 write_addr;
  logic        [     WordW-1:0]                 write_mask;
  logic        [HalfCheckW-1:0]                 lookup_flip;
  logic        [HalfCheckW-1:0]                 engine_flip;

  assign lookup_flip = inject_lookup_copy ? inject_flip_mask : '0;
  assign engine_flip = inject_engine_copy ? inject_flip_mask : '0;

  for (genvar half = 0; half < Halves; half++) begin : g_encode
    dacl_secded_enc #(
        .DataW(VecIdW)
    ) u_encode (
        .data (engine_chunk_req.wr_data[half/2][half%2]),
        .check(write_check[half])
    );

    assign write_word_clean[half]  = {write_check[half], engine_chunk_req.wr_data[half/2][half%2]};
    assign write_word_lookup[half] = write_word_clean[half] ^ {lookup_flip, {VecIdW{1'b0}}};
    assign write_word_engine[half] = write_word_clean[half] ^ {engine_flip, {VecIdW{1'b0}}};
    assign write_half_mask[half]   = {HalfW{engine_chunk_req.wr_mask[half/2][half%2]}};
  end

  // Initialization owns the write port. Zero data with zero check bits is a
  // valid codeword, so the whole word is written as zero.
  assign write_en   = init_busy_q || engine_chunk_req.wr_en;
  assign write_addr = init_busy_q ? init_addr_q : engine_chunk_req.wr_addr;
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
      .wr_en  (write_en),
      .wr_addr(write_addr),
      .wr_data(init_busy_q ? '0 : WordW'(write_word_lookup)),
      .wr_mask(write_mask),
      .rd_en  (lookup_read_p6 && pipe_en),
      .rd_addr(lookup_value_p6[TableAddrW-1:0]),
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
      .wr_en  (write_en),
      .wr_addr(write_addr),
      .wr_data(init_busy_q ? '0 : WordW'(write_word_engine)),
      .wr_mask(write_mask),
      .rd_en  (engine_chunk_req.rd_en),
      .rd_addr(engine_chunk_req.rd_addr),
      .rd_data(engine_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_rd_valid_q <= 1'b0;
    end else begin
      engine_rd_valid_q <= engine_chunk_req.rd_en && !init_busy_q;
    end
  end

  // ==========================================================================
  // Engine read decode
  // ==========================================================================

  for (genvar half = 0; half < Halves; half++) begin : g_engine_decode
    dacl_secded_dec #(
        .DataW(VecIdW)
    ) u_decode (
        .data          (engine_word[half][VecIdW-1:0]),
        .check         (engine_word[half][HalfW-1:VecIdW]),
        .data_corrected(chunk_engine_rsp.rd_data[half/2][half%2]),
        .single_error  (engine_single_error[half/2][half%2]),
        .double_error  (chunk_engine_rsp.rd_uncorrectable[half/2][half%2])
    );
  end

  assign chunk_engine_rsp.rd_valid    = engine_rd_valid_q;
  assign chunk_engine_rsp.repair_busy = 1'b0;

  // ==========================================================================
  // Lookup select and decode
  // ==========================================================================

  logic              lookup_entry_p7;
  logic              lookup_bank_p7;
  logic [ HalfW-1:0] lookup_half_p7;
  logic [VecIdW-1:0] lookup_id_corrected;
  logic              lookup_single_error;
  logic              lookup_double_error;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      lookup_entry_p7 <= lookup_value_p6[ChunkW-1];
      lookup_bank_p7  <= lookup_bank_p6;
    end
  end

  assign lookup_half_p7 = lookup_word_p7[{lookup_entry_p7, lookup_bank_p7}];

  dacl_secded_dec #(
      .DataW(VecIdW)
  ) u_lookup_decode (
      .data          (lookup_half_p7[VecIdW-1:0]),
      .check         (lookup_half_p7[HalfW-1:VecIdW]),
      .data_corrected(lookup_id_corrected),
      .single_error  (lookup_single_error),
      .double_error  (lookup_double_error)
  );

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      lookup_id_p8           <= lookup_id_corrected;
      lookup_single_error_p8 <= lookup_single_error;
      lookup_double_error_p8 <= lookup_double_error;
    end
  end

endmodule

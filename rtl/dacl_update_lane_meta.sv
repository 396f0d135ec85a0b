// ============================================================================
// dacl_update_lane_meta.sv : lane metadata RAMs under SECDED
// ============================================================================

module dacl_update_lane_meta
  import dacl_pkg::*;
#(
    parameter int unsigned LaneTiles = 4,
    parameter int unsigned LaneIds   = VecIds
) (
    input  logic                                   clk,
    input  logic                                   rst_n,

    output logic                                   meta_lane_init_done,
    output logic                                   meta_lane_busy,

    // Command context and phase strobes
    input  logic [1:0]                             lane_meta_target,
    input  logic                                   lane_meta_shadow_bank,
    input  logic                                   lane_meta_load,
    input  logic                                   lane_meta_writeback,
    input  logic                                   lane_meta_resync,

    // Working set written back
    input  logic [1:0][LaneIds-1:0][RefCountW-1:0] lane_meta_count,
    input  logic [LaneIds-1:0][SigW-1:0]           lane_meta_sig,

    // Words loaded, one ID pair per cycle
    output logic                                   meta_lane_load_valid,
    output logic [VecIdW-2:0]                      meta_lane_load_pair,
    output logic [1:0][1:0][RefCountW-1:0]         meta_lane_load_count,
    output logic [1:0][SigW-1:0]                   meta_lane_load_sig,
    output logic                                   meta_lane_load_error,

    // Scrub of one ID in every tile
    input  logic                                   lane_meta_scrub_start,
    input  logic [VecIdW-1:0]                      lane_meta_scrub_id,
    output logic                                   meta_lane_scrub_done,
    output logic [2:0]                             meta_lane_scrub_corrected,
    output logic [2:0]                             meta_lane_scrub_uncorrectable,

    // Rebuild of an uncorrectable word
    output logic                                   meta_lane_rebuild_req,
    output logic [1:0]                             meta_lane_rebuild_tile,
    output logic [VecIdW-2:0]                      meta_lane_rebuild_pair,
    input  logic                                   lane_meta_rebuild_write,
    input  logic                                   lane_meta_rebuild_drop,
    input  logic [1:0][1:0][RefCountW-1:0]         lane_meta_rebuild_count,
    input  logic [1:0][SigW-1:0]                   lane_meta_rebuild_sig,

    // Error injection and reports
    input  logic                                   lane_meta_inject,
    input  logic [1:0]                             lane_meta_inject_tile,
    input  logic [7:0]                             lane_meta_inject_mask,
    output logic                                   meta_lane_inject_done,
    output logic                                   meta_lane_corrected,
    output logic                                   meta_lane_uncorrectable
);

  // ==========================================================================
  // Word layout
  // ==========================================================================

  localparam int unsigned MetaDataW  = 2 * RefCountW + SigW;
  localparam int unsigned MetaCheckW = secded_check_w(MetaDataW);
  localparam int unsigned MetaWordW  = MetaDataW + MetaCheckW;
  localparam int unsigned MetaWords  = 128;
  localparam int unsigned MetaAddrW  = 7;
  localparam int unsigned PairW      = MetaAddrW - 2;
  localparam int unsigned HalfIds    = LaneIds / 2;
  localparam int unsigned HalfIdW    = $clog2(HalfIds);

  typedef struct packed {
    logic [SigW-1:0]           sig;
    logic [1:0][RefCountW-1:0] count;
  } lane_meta_t;

  localparam logic [RefCountW-1:0] FullCount = RefCountW'(ChunkValues);

  // ==========================================================================
  // Sequence
  // ==========================================================================

  typedef enum logic [2:0] {
    META_INIT,
    META_IDLE,
    META_LOAD,
    META_WRITEBACK,
    META_RESYNC
  } meta_state_e;

  meta_state_e                 meta_state_q;
  logic [MetaAddrW:0]          meta_index_q;
  logic                        meta_rd_en;
  logic [MetaAddrW-1:0]        meta_rd_addr;
  logic                        meta_rd_valid_q;
  logic                        meta_load_valid_q;
  logic                        meta_resync_valid_q;
  logic [MetaAddrW-1:0]        meta_rd_addr_q;
  logic                        meta_wr_en;
  logic [MetaAddrW-1:0]        meta_wr_addr;
  logic [1:0][MetaDataW-1:0]   meta_wr_data;
  logic [1:0]                  ram_wr_en;
  logic [MetaAddrW-1:0]        ram_wr_addr;
  logic [1:0][MetaDataW-1:0]   ram_wr_data;
  logic [1:0][MetaWordW-1:0]   meta_wr_word;
  logic [1:0][MetaWordW-1:0]   meta_rd_word;
  logic [1:0][MetaDataW-1:0]   meta_rd_data;
  logic [1:0]                  meta_single;
  logic [1:0]                  meta_double;
  logic [1:0][MetaCheckW-1:0]  meta_check;
  logic                        meta_flip;
  logic                        resync_wr_q;
  logic [1:0]                  resync_poison_q;
  logic [MetaAddrW-1:0]        resync_wr_addr_q;
  logic [1:0][MetaDataW-1:0]   resync_wr_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_state_q <= META_INIT;
      meta_index_q <= '0;
    end else begin
      unique case (meta_state_q)
        META_INIT: begin
          meta_index_q <= meta_index_q + 1'b1;
          if (meta_index_q == (MetaAddrW + 1)'(MetaWords - 1)) begin
            meta_state_q <= META_IDLE;
            meta_index_q <= '0;
          end
        end
        META_IDLE: begin
          meta_index_q <= '0;
          if (lane_meta_load) begin
            meta_state_q <= META_LOAD;
          end else if (lane_meta_writeback) begin
            meta_state_q <= META_WRITEBACK;
          end else if (lane_meta_resync) begin
            meta_state_q <= META_RESYNC;
          end
        end
        META_LOAD, META_WRITEBACK: begin
          meta_index_q <= meta_index_q + 1'b1;
          if (meta_index_q == (MetaAddrW + 1)'(HalfIds - 1)) begin
            meta_state_q <= META_IDLE;
          end
        end
        META_RESYNC: begin
          meta_index_q <= meta_index_q + 1'b1;
          if (meta_index_q == (MetaAddrW + 1)'(MetaWords + 1)) begin
            meta_state_q <= META_IDLE;
          end
        end
        default: begin
          meta_state_q <= META_IDLE;
        end
      endcase
    end
  end

  assign meta_lane_init_done = meta_state_q != META_INIT;
  assign meta_lane_busy      = meta_state_q != META_IDLE || meta_load_valid_q;

  // ==========================================================================
  // Scrub reads
  // ==========================================================================

  // A scrub reads one word per tile and checks the half of its ID. It reads
  // only in idle cycles, so a command is never held up by it. Done and the
  // next read do not wait for a correction. A read overlaps the correction
  // write only at another address, because the RAM returns old data on a
  // read of the word being written.
  logic                  scrub_active_q;
  logic                  scrub_more_q;
  logic [VecIdW-1:0]     scrub_id_q;
  logic [1:0]            scrub_tile_q;
  logic                  scrub_check_q;
  logic                  scrub_rd_en;
  logic [2:0]            scrub_corrected_q;
  logic [2:0]            scrub_uncorrectable_q;
  logic                  scrub_done_q;
  logic                  scrub_single;
  logic                  scrub_double;
  logic                  fix_valid_q;
  logic                  fix_half_q;
  logic [MetaAddrW-1:0]  fix_addr_q;
  logic [MetaDataW-1:0]  fix_data_q;
  logic                  fix_start;
  logic                  rebuild_write;
  logic                  fix_write;
  logic                  fix_overwritten;
  logic [MetaAddrW-1:0]  scrub_rd_addr;
  logic                  fix_clear;

  assign scrub_rd_addr = {scrub_tile_q, scrub_id_q[VecIdW-1:1]};
  assign fix_clear     = !fix_valid_q || (fix_write && fix_addr_q != scrub_rd_addr);
  assign scrub_rd_en   = scrub_active_q && scrub_more_q && !scrub_check_q && fix_clear &&
                         meta_state_q == META_IDLE;
  assign scrub_single = scrub_check_q && meta_single[scrub_id_q[0]];
  assign scrub_double = scrub_check_q && meta_double[scrub_id_q[0]];
  assign fix_start    = scrub_single && !(meta_wr_en && meta_wr_addr == meta_rd_addr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_active_q        <= 1'b0;
      scrub_more_q          <= 1'b0;
      scrub_id_q            <= '0;
      scrub_tile_q          <= '0;
      scrub_check_q         <= 1'b0;
      scrub_corrected_q     <= '0;
      scrub_uncorrectable_q <= '0;
      scrub_done_q          <= 1'b0;
    end else begin
      scrub_check_q <= scrub_rd_en;
      scrub_done_q  <= 1'b0;
      if (lane_meta_scrub_start && !scrub_active_q) begin
        scrub_active_q        <= 1'b1;
        scrub_more_q          <= 1'b1;
        scrub_id_q            <= lane_meta_scrub_id;
        scrub_tile_q          <= '0;
        scrub_corrected_q     <= '0;
        scrub_uncorrectable_q <= '0;
      end else if (scrub_active_q) begin
        if (scrub_rd_en) begin
          scrub_tile_q <= scrub_tile_q + 1'b1;
          if (32'(scrub_tile_q) == LaneTiles - 1) begin
            scrub_more_q <= 1'b0;
          end
        end
        if (scrub_single) begin
          scrub_corrected_q <= scrub_corrected_q + 1'b1;
        end
        if (scrub_double) begin
          scrub_uncorrectable_q <= scrub_uncorrectable_q + 1'b1;
        end
        if (!scrub_more_q && !fix_valid_q) begin
          scrub_active_q <= 1'b0;
          scrub_done_q   <= 1'b1;
        end
      end
    end
  end

  assign meta_lane_scrub_done          = scrub_done_q;
  assign meta_lane_scrub_corrected     = scrub_corrected_q;
  assign meta_lane_scrub_uncorrectable = scrub_uncorrectable_q;

  // A correction waits for a cycle without a sequence write and is dropped
  // once its word has been written since the scrub read. A resync rewrites
  // every word from corrected data, so it drops the correction too.
  assign fix_write = fix_valid_q && !meta_wr_en && !rebuild_write && meta_state_q != META_RESYNC;
  assign fix_overwritten = (meta_wr_en && meta_wr_addr == fix_addr_q) ||
                           meta_state_q == META_RESYNC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_q <= 1'b0;
      fix_half_q  <= 1'b0;
      fix_addr_q  <= '0;
      fix_data_q  <= '0;
    end else if (fix_start) begin
      fix_valid_q <= 1'b1;
      fix_half_q  <= scrub_id_q[0];
      fix_addr_q  <= meta_rd_addr_q;
      fix_data_q  <= meta_rd_data[scrub_id_q[0]];
    end else if (fix_write || fix_overwritten) begin
      fix_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Rebuild
  // ==========================================================================

  // The first uncorrectable word read is held until it is rebuilt. A resync
  // drops a rebuilt word still waiting, because the shadow counts change
  // under it.
  logic                      bad_valid_q;
  logic [MetaAddrW-1:0]      bad_addr_q;
  logic                      bad_found;
  logic                      rebuild_valid_q;
  logic [1:0][MetaDataW-1:0] rebuild_data_q;
  logic [1:0]                report_halves;

  assign bad_found     = meta_rd_valid_q && |(meta_double & report_halves);
  assign rebuild_write = rebuild_valid_q && !meta_wr_en && meta_state_q != META_RESYNC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_valid_q     <= 1'b0;
      bad_addr_q      <= '0;
      rebuild_valid_q <= 1'b0;
      rebuild_data_q  <= '0;
    end else begin
      if (!bad_valid_q && bad_found) begin
        bad_valid_q <= 1'b1;
        bad_addr_q  <= meta_rd_addr_q;
      end else if (rebuild_write || lane_meta_rebuild_drop) begin
        bad_valid_q <= 1'b0;
      end

      if (lane_meta_rebuild_write && bad_valid_q) begin
        rebuild_valid_q <= 1'b1;
        for (int half = 0; half < 2; half++) begin
          rebuild_data_q[half] <= MetaDataW'(lane_meta_t'{
              sig: lane_meta_rebuild_sig[half],
              count: lane_meta_rebuild_count[half]
          });
        end
      end else if (rebuild_write || meta_state_q == META_RESYNC ||
                   (meta_wr_en && meta_wr_addr == bad_addr_q)) begin
        rebuild_valid_q <= 1'b0;
      end
    end
  end

  // Some commands write back a working set whose load was uncorrectable.
  // Those words are marked here and written back uncorrectable.
  logic [HalfIds-1:0] load_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_bad_q <= '0;
    end else if (lane_meta_load) begin
      load_bad_q <= '0;
    end else if (meta_load_valid_q && meta_double != '0) begin
      load_bad_q[meta_rd_addr_q[HalfIdW-1:0]] <= 1'b1;
    end
  end

  assign meta_lane_rebuild_req  = bad_valid_q && !rebuild_valid_q;
  assign meta_lane_rebuild_tile = bad_addr_q[MetaAddrW-1 -: 2];
  assign meta_lane_rebuild_pair = bad_addr_q[PairW-1:0];

  // ==========================================================================
  // Read side
  // ==========================================================================

  always_comb begin
    meta_rd_en   = 1'b0;
    meta_rd_addr = '0;
    if (meta_state_q == META_LOAD) begin
      meta_rd_en   = 1'b1;
      meta_rd_addr = {lane_meta_target, meta_index_q[PairW-1:0]};
    end else if (meta_state_q == META_RESYNC && meta_index_q < (MetaAddrW + 1)'(MetaWords)) begin
      meta_rd_en   = 1'b1;
      meta_rd_addr = meta_index_q[MetaAddrW-1:0];
    end else if (scrub_rd_en) begin
      meta_rd_en   = 1'b1;
      meta_rd_addr = scrub_rd_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_rd_valid_q     <= 1'b0;
      meta_load_valid_q   <= 1'b0;
      meta_resync_valid_q <= 1'b0;
      meta_rd_addr_q      <= '0;
    end else begin
      meta_rd_valid_q     <= meta_rd_en;
      meta_load_valid_q   <= meta_rd_en && meta_state_q == META_LOAD;
      meta_resync_valid_q <= meta_rd_en && meta_state_q == META_RESYNC;
      meta_rd_addr_q      <= meta_rd_addr;
    end
  end

  // Resync copies the active count over the shadow count of every word
  lane_meta_t [1:0] resync_word;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      resync_word[half] = lane_meta_t'(meta_rd_data[half]);
      resync_word[half].count[lane_meta_shadow_bank] =
          resync_word[half].count[!lane_meta_shadow_bank];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_wr_q      <= 1'b0;
      resync_poison_q  <= '0;
      resync_wr_addr_q <= '0;
      resync_wr_data_q <= '0;
    end else begin
      resync_wr_q      <= meta_resync_valid_q;
      resync_poison_q  <= meta_resync_valid_q ? meta_double : '0;
      resync_wr_addr_q <= meta_rd_addr_q;
      resync_wr_data_q <= resync_word;
    end
  end

  // ==========================================================================
  // Write side
  // ==========================================================================

  always_comb begin
    meta_wr_en   = 1'b0;
    meta_wr_addr = '0;
    meta_wr_data = '0;
    unique case (meta_state_q)
      META_INIT: begin
        meta_wr_en   = 1'b1;
        meta_wr_addr = meta_index_q[MetaAddrW-1:0];
        if (meta_index_q[PairW-1:0] == '0) begin
          meta_wr_data[0] = MetaDataW'(lane_meta_t'{sig: '0, count: {FullCount, FullCount}});
        end
      end
      META_WRITEBACK: begin
        meta_wr_en   = 1'b1;
        meta_wr_addr = {lane_meta_target, meta_index_q[PairW-1:0]};
        for (int half = 0; half < 2; half++) begin
          meta_wr_data[half] = MetaDataW'(lane_meta_t'{
              sig: lane_meta_sig[{meta_index_q[HalfIdW-1:0], 1'(half)}],
              count: {
                lane_meta_count[1][{meta_index_q[HalfIdW-1:0], 1'(half)}],
                lane_meta_count[0][{meta_index_q[HalfIdW-1:0], 1'(half)}]
              }
          });
        end
      end
      META_RESYNC: begin
        meta_wr_en   = resync_wr_q;
        meta_wr_addr = resync_wr_addr_q;
        meta_wr_data = resync_wr_data_q;
      end
      default: begin
      end
    endcase
  end

  // Rebuilt words write both halves, scrub corrections the checked half
  always_comb begin
    ram_wr_en   = {2{meta_wr_en}};
    ram_wr_addr = meta_wr_addr;
    ram_wr_data = meta_wr_data;
    if (rebuild_write) begin
      ram_wr_en   = 2'b11;
      ram_wr_addr = bad_addr_q;
      ram_wr_data = rebuild_data_q;
    end else if (fix_write) begin
      ram_wr_en[fix_half_q]   = 1'b1;
      ram_wr_addr             = fix_addr_q;
      ram_wr_data[fix_half_q] = fix_data_q;
    end
  end

  assign meta_flip = lane_meta_inject && meta_wr_en && meta_state_q != META_INIT &&
                     meta_wr_addr[MetaAddrW-1 -: 2] == lane_meta_inject_tile;
  assign meta_lane_inject_done = meta_flip;

  // ==========================================================================
  // RAMs, even and odd IDs
  // ==========================================================================

  for (genvar half = 0; half < 2; half++) begin : g_meta_ram
    dacl_secded_enc #(
        .DataW(MetaDataW)
    ) u_encode (
        .data  (ram_wr_data[half]),
        .check (meta_check[half])
    );

    logic [MetaCheckW-1:0] check_flip;

    // A resync or a write-back writes a word it read uncorrectable with two
    // check bits inverted, so that it stays uncorrectable until rebuilt
    always_comb begin
      check_flip = meta_flip ? lane_meta_inject_mask[MetaCheckW-1:0] : '0;
      if ((meta_state_q == META_RESYNC && meta_wr_en && resync_poison_q[half]) ||
          (meta_state_q == META_WRITEBACK && load_bad_q[meta_index_q[HalfIdW-1:0]])) begin
        check_flip = MetaCheckW'(2'b11);
      end
    end

    assign meta_wr_word[half] = {meta_check[half] ^ check_flip, ram_wr_data[half]};

    dacl_ram_1r1w #(
        .Width (MetaWordW),
        .Depth (MetaWords)
    ) u_meta_ram (
        .clk     (clk),
        .wr_en   (ram_wr_en[half]),
        .wr_addr (ram_wr_addr),
        .wr_data (meta_wr_word[half]),
        .wr_mask ('1),
        .rd_en   (meta_rd_en),
        .rd_addr (meta_rd_addr),
        .rd_data (meta_rd_word[half])
    );

    dacl_secded_dec #(
        .DataW(MetaDataW)
    ) u_decode (
        .data           (meta_rd_word[half][MetaDataW-1:0]),
        .check          (meta_rd_word[half][MetaWordW-1:MetaDataW]),
        .data_corrected (meta_rd_data[half]),
        .single_error   (meta_single[half]),
        .double_error   (meta_double[half])
    );
  end

  // ==========================================================================
  // Load outputs and reports
  // ==========================================================================

  lane_meta_t [1:0] load_word;

  assign load_word[0] = lane_meta_t'(meta_rd_data[0]);
  assign load_word[1] = lane_meta_t'(meta_rd_data[1]);

  assign meta_lane_load_valid    = meta_load_valid_q;
  assign meta_lane_load_pair     = meta_rd_addr_q[PairW-1:0];
  assign meta_lane_load_count[0] = load_word[0].count;
  assign meta_lane_load_count[1] = load_word[1].count;
  assign meta_lane_load_sig[0]   = load_word[0].sig;
  assign meta_lane_load_sig[1]   = load_word[1].sig;
  assign meta_lane_load_error    = meta_load_valid_q && |meta_double;

  // A scrub read reports the half it checks, other reads the whole word
  assign report_halves = scrub_check_q ? 2'(1 << scrub_id_q[0]) : 2'b11;

  // A rebuilt word is reported as corrected when it is written
  assign meta_lane_corrected     = (meta_rd_valid_q && |(meta_single & report_halves)) ||
                                   rebuild_write;
  assign meta_lane_uncorrectable = meta_rd_valid_q && |(meta_double & report_halves);

  logic unused_mask;
  assign unused_mask = ^lane_meta_inject_mask[7:MetaCheckW];

endmodule

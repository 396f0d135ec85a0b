// ============================================================================
// dacl_update_table_seq.sv : chunk-table passes and tile port selection
// ============================================================================

module dacl_update_table_seq
  import dacl_pkg::*;
  import dacl_update_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                  clk,
    input  logic                  rst_n,

    // Pass start
    input  logic                  seq_start,
    input  seq_kind_e             seq_start_kind,
    input  logic [TableAddrW-1:0] seq_start_first,
    input  logic [TableAddrW-1:0] seq_start_last,
    input  logic                  seq_start_down,
    output logic                  seq_done,
    output logic                  seq_rsp_q,
    output seq_kind_e             seq_rsp_kind_q,
    output logic [TableAddrW-1:0] seq_rsp_addr_q,
    output logic                  seq_slot_req,

    // Table and lane selection
    input  logic                                   shadow_bank,
    input  logic [NumTiles-1:0][TileChunks-1:0]    table_select_q,
    input  logic                                   lane_mode_q,
    input  logic [GangTiles-1:0][TileChunks-1:0]   lane_active_q,
    input  logic [1:0]                             lane_target_q,

    // Lane requests
    input  logic [GangTiles-1:0][TileChunks-1:0]                  lane_wr_en,
    input  logic [GangTiles-1:0][TileChunks-1:0][TableAddrW-1:0]  lane_wr_addr,
    input  logic [GangTiles-1:0][TileChunks-1:0][1:0][1:0]        lane_wr_mask,
    input  chunk_word_t [GangTiles-1:0][TileChunks-1:0]           lane_wr_data,
    input  logic [GangTiles-1:0][TileChunks-1:0]                  lane_rd_en,
    input  logic [GangTiles-1:0][TileChunks-1:0][TableAddrW-1:0]  lane_rd_addr,
    input  vec_req_t    [GangTiles-1:0][TileChunks-1:0]           lane_vec_req,

    // Tiles
    output chunk_req_t [NumTiles-1:0][TileChunks-1:0] engine_tile_chunk_req,
    input  chunk_rsp_t [NumTiles-1:0][TileChunks-1:0] tile_engine_chunk_rsp,
    output vec_req_t   [NumTiles-1:0][TileChunks-1:0] engine_tile_vec_req
);

  localparam int unsigned Positions = GangTiles;
  localparam int unsigned SeqDrain = 5;

  localparam logic [TableAddrW-1:0] LastWord = TableAddrW'(TableWords - 1);

  // ==========================================================================
  // Address sequence
  // ==========================================================================

  seq_kind_e             seq_kind_q;
  logic                  seq_busy_q;
  logic                  seq_hold_q;
  logic [TableAddrW-1:0] seq_addr_q;
  logic [TableAddrW-1:0] seq_last_q;
  logic                  seq_down_q;
  logic [2:0]            seq_drain_q;
  logic                  seq_rsp_live;
  logic                  seq_retry;
  logic                  seq_repair_busy;
  logic                  seq_read;

  logic [NumTiles-1:0][TileChunks-1:0] chunk_retry;
  logic [NumTiles-1:0][TileChunks-1:0] chunk_repair_busy;

  // Answers to reads issued before a hold carry no write
  assign seq_rsp_live = seq_rsp_q && !seq_hold_q;
  assign seq_read     = seq_busy_q && !seq_hold_q;

  assign seq_retry       = chunk_retry != '0;
  assign seq_repair_busy = chunk_repair_busy != '0;
  assign seq_slot_req    = seq_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy_q     <= 1'b0;
      seq_hold_q     <= 1'b0;
      seq_kind_q     <= SEQ_WALK;
      seq_addr_q     <= '0;
      seq_last_q     <= '0;
      seq_down_q     <= 1'b0;
      seq_drain_q    <= '0;
      seq_rsp_q      <= 1'b0;
      seq_rsp_kind_q <= SEQ_WALK;
      seq_rsp_addr_q <= '0;
    end else begin
      seq_rsp_q      <= seq_read;
      seq_rsp_kind_q <= seq_kind_q;
      seq_rsp_addr_q <= seq_addr_q;
      if (seq_start) begin
        seq_busy_q  <= 1'b1;
        seq_kind_q  <= seq_start_kind;
        seq_addr_q  <= seq_start_first;
        seq_last_q  <= seq_start_last;
        seq_down_q  <= seq_start_down;
        seq_drain_q <= 3'(SeqDrain);

      // A copy source answered uncorrectable during a rebuild is read again
      // after it, from that word on
      end else if (seq_retry) begin
        seq_busy_q  <= 1'b1;
        seq_hold_q  <= 1'b1;
        seq_addr_q  <= seq_rsp_addr_q;
        seq_drain_q <= 3'(SeqDrain);
      end else if (seq_hold_q) begin
        if (!seq_repair_busy) begin
          seq_hold_q <= 1'b0;
        end
      end else if (seq_busy_q) begin
        if (seq_addr_q == seq_last_q) begin
          seq_busy_q <= 1'b0;
        end else begin
          seq_addr_q <= seq_down_q ? seq_addr_q - 1'b1 : seq_addr_q + 1'b1;
        end
      end else if (seq_drain_q != '0) begin
        seq_drain_q <= seq_drain_q - 1'b1;
      end
    end
  end

  assign seq_done = !seq_start && !seq_busy_q && seq_drain_q == '0;

  // ==========================================================================
  // Table ports
  // ==========================================================================

  chunk_req_t [NumTiles-1:0][TileChunks-1:0] engine_write_q;
  logic                                      active_bank;

  assign active_bank = !shadow_bank;

  // Engine-generated writes take the response one cycle later
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_table_tile
    for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_table_chunk
      localparam int unsigned Position = tile % Positions;
      localparam int unsigned LocalTile = tile / Positions;
      logic lane_owned;

      assign lane_owned = lane_mode_q && lane_active_q[Position][chunk] &&
                          lane_target_q == 2'(LocalTile);

      chunk_req_t      write;
      chunk_word_t     rsp_word;
      logic [1:0][1:0] rsp_bad;
      logic [1:0]      source_bad;
      logic            copy_rsp;

      assign rsp_word = tile_engine_chunk_rsp[tile][chunk].rd_data;
      assign rsp_bad  = tile_engine_chunk_rsp[tile][chunk].rd_uncorrectable;

      // Halves that the pass copies into another half
      always_comb begin
        source_bad = '0;
        unique case (seq_rsp_kind_q)
          SEQ_RESYNC: begin
            source_bad[0] = rsp_bad[0][active_bank];
            source_bad[1] = rsp_bad[1][active_bank];
          end
          SEQ_SHIFT_UP, SEQ_SHIFT_DOWN: begin
            source_bad[0] = rsp_bad[0][shadow_bank];
          end
          default: begin
          end
        endcase
      end

      assign copy_rsp = seq_rsp_live && table_select_q[tile][chunk] &&
                        tile_engine_chunk_rsp[tile][chunk].rd_valid;
      assign chunk_retry[tile][chunk] = copy_rsp && source_bad != '0 &&
                                        tile_engine_chunk_rsp[tile][chunk].repair_busy;
      assign chunk_repair_busy[tile][chunk] = table_select_q[tile][chunk] &&
                                              tile_engine_chunk_rsp[tile][chunk].repair_busy;

      // A source half still uncorrectable after any rebuild is final, and
      // its copy is written poisoned so that it never reads as clean data
      always_comb begin
        write = '0;
        if (seq_rsp_live && table_select_q[tile][chunk] && !chunk_retry[tile][chunk]) begin
          unique case (seq_rsp_kind_q)
            SEQ_RESYNC: begin
              write.wr_en   = 1'b1;
              write.wr_addr = seq_rsp_addr_q;
              for (int entry = 0; entry < 2; entry++) begin
                write.wr_mask[entry][shadow_bank]   = 1'b1;
                write.wr_poison[entry][shadow_bank] = source_bad[entry];
                write.wr_data[entry][shadow_bank]   = rsp_word[entry][active_bank];
              end
            end
            SEQ_CLEAR: begin
              write.wr_en   = 1'b1;
              write.wr_addr = seq_rsp_addr_q;
              write.wr_mask[0][shadow_bank] = 1'b1;
              write.wr_mask[1][shadow_bank] = 1'b1;
            end
            SEQ_SHIFT_UP: begin
              write.wr_en   = seq_rsp_addr_q != LastWord;
              write.wr_addr = seq_rsp_addr_q + 1'b1;
              write.wr_mask[0][shadow_bank]   = 1'b1;
              write.wr_poison[0][shadow_bank] = source_bad[0];
              write.wr_data[0][shadow_bank]   = rsp_word[0][shadow_bank];
            end
            SEQ_SHIFT_DOWN: begin
              write.wr_en   = 1'b1;
              write.wr_addr = seq_rsp_addr_q - 1'b1;
              write.wr_mask[0][shadow_bank]   = 1'b1;
              write.wr_poison[0][shadow_bank] = source_bad[0];
              write.wr_data[0][shadow_bank]   = rsp_word[0][shadow_bank];
            end
            SEQ_ZERO: begin
              write.wr_en   = 1'b1;
              write.wr_addr = LastWord;
              write.wr_mask[0][shadow_bank] = 1'b1;
            end
            default: begin
            end
          endcase
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          engine_write_q[tile][chunk] <= '0;
        end else begin
          engine_write_q[tile][chunk] <= write;
        end
      end

      // A lane reads its kept words again only while no pass runs, so its
      // read takes the port's read alone
      always_comb begin
        engine_tile_chunk_req[tile][chunk] = '0;
        if (lane_owned) begin
          engine_tile_chunk_req[tile][chunk].rd_en   = seq_read || lane_rd_en[Position][chunk];
          engine_tile_chunk_req[tile][chunk].rd_addr = lane_rd_en[Position][chunk] ?
                                                       lane_rd_addr[Position][chunk] : seq_addr_q;
          engine_tile_chunk_req[tile][chunk].wr_en   = lane_wr_en[Position][chunk];
          engine_tile_chunk_req[tile][chunk].wr_addr = lane_wr_addr[Position][chunk];
          engine_tile_chunk_req[tile][chunk].wr_mask = lane_wr_mask[Position][chunk];
          engine_tile_chunk_req[tile][chunk].wr_data = lane_wr_data[Position][chunk];
        end else begin
          engine_tile_chunk_req[tile][chunk]         = engine_write_q[tile][chunk];
          engine_tile_chunk_req[tile][chunk].rd_en   = seq_read && table_select_q[tile][chunk] &&
                                                       seq_kind_q != SEQ_CLEAR &&
                                                       seq_kind_q != SEQ_ZERO;
          engine_tile_chunk_req[tile][chunk].rd_addr = seq_addr_q;
        end
      end

      always_comb begin
        engine_tile_vec_req[tile][chunk] = '0;
        if (lane_mode_q && lane_active_q[Position][chunk] && lane_target_q == 2'(LocalTile)) begin
          engine_tile_vec_req[tile][chunk] = lane_vec_req[Position][chunk];
        end
      end
    end
  end

endmodule

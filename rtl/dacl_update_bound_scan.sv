// ============================================================================
// dacl_update_bound_scan.sv : port tables and captures of a boundary scan
// ============================================================================

module dacl_update_bound_scan
  import dacl_pkg::*;
  import dacl_update_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                                      clk,
    input  logic                                      rst_n,

    // Command and shadow profiles
    input  logic                                      shadow_bank,
    input  profile_e   [NumTiles-1:0]                 engine_scan_profile,
    input  logic                                      engine_scan_field_dst,
    input  logic       [BoundaryIdxW-1:0]             engine_scan_position,
    input  logic                                      engine_scan_reset,

    // Sequencer reads
    input  logic                                      seq_scan_rsp,
    input  seq_kind_e                                 seq_scan_rsp_kind,
    input  logic       [TableAddrW-1:0]               seq_scan_rsp_addr,
    input  chunk_rsp_t [NumTiles-1:0][TileChunks-1:0] tile_scan_chunk_rsp,

    // Port chunk of every tile and the captured IDs
    output logic       [NumTiles-1:0]                 scan_engine_port_eligible,
    output logic       [NumTiles-1:0][ChunkIdxW-1:0]  scan_engine_port_chunk,
    output logic       [NumTiles-1:0][VecIdW-1:0]     scan_engine_low,
    output logic       [NumTiles-1:0][VecIdW-1:0]     scan_engine_high,
    output logic       [NumTiles-1:0][VecIdW-1:0]     scan_engine_top,
    output logic                                      scan_engine_error,
    output logic                                      scan_engine_retry,
    output logic                                      scan_engine_repair_busy,
    output logic                                      scan_engine_differ
);

  localparam logic [TableAddrW-1:0] LastWord = TableAddrW'(TableWords - 1);

  // ==========================================================================
  // Port tables
  // ==========================================================================

  // An IPv6 gang carries its ports in the third tile
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_port_table
    assign scan_engine_port_eligible[tile] =
        engine_scan_profile[tile] == PROFILE_IPV4 ||
        (engine_scan_profile[tile] == PROFILE_IPV6 && (tile % GangTiles) == 2);
    assign scan_engine_port_chunk[tile] =
        (engine_scan_profile[tile] == PROFILE_IPV4) ?
            ChunkIdxW'(engine_scan_field_dst ? 9 : 8) : ChunkIdxW'(engine_scan_field_dst ? 7 : 6);
  end

  // ==========================================================================
  // Captures
  // ==========================================================================

  logic [NumTiles-1:0][VecIdW-1:0] rsp_id;
  logic [NumTiles-1:0]             rsp_error;
  logic [NumTiles-1:0]             rsp_repair;
  logic [NumTiles-1:0][VecIdW-1:0] low_q;
  logic [NumTiles-1:0][VecIdW-1:0] high_q;
  logic [NumTiles-1:0][VecIdW-1:0] top_q;
  logic                            error_q;
  logic                            retry_q;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_port_rsp
    assign rsp_id[tile] =
        tile_scan_chunk_rsp[tile][scan_engine_port_chunk[tile]].rd_data[0][shadow_bank];
    assign rsp_error[tile] =
        tile_scan_chunk_rsp[tile][scan_engine_port_chunk[tile]].rd_uncorrectable[0][shadow_bank];
    assign rsp_repair[tile] = tile_scan_chunk_rsp[tile][scan_engine_port_chunk[tile]].repair_busy;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      high_q  <= '0;
      top_q   <= '0;
      error_q <= 1'b0;
      retry_q <= 1'b0;
    end else if (engine_scan_reset) begin
      error_q <= 1'b0;
      retry_q <= 1'b0;
    end else if (seq_scan_rsp && seq_scan_rsp_kind == SEQ_SCAN) begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (scan_engine_port_eligible[tile]) begin
          // A word read while the tile rebuilds it is read again later
          if (rsp_error[tile] && rsp_repair[tile]) begin
            retry_q <= 1'b1;
          end else if (rsp_error[tile]) begin
            error_q <= 1'b1;
          end
          if (seq_scan_rsp_addr == TableAddrW'(engine_scan_position)) begin
            low_q[tile] <= rsp_id[tile];
          end
          if (seq_scan_rsp_addr == TableAddrW'(engine_scan_position) + 1'b1) begin
            high_q[tile] <= rsp_id[tile];
          end
          if (seq_scan_rsp_addr == LastWord) begin
            top_q[tile] <= rsp_id[tile];
          end
        end
      end
    end
  end

  always_comb begin
    scan_engine_differ = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (scan_engine_port_eligible[tile] && low_q[tile] != high_q[tile]) begin
        scan_engine_differ = 1'b1;
      end
    end
  end

  assign scan_engine_low   = low_q;
  assign scan_engine_high  = high_q;
  assign scan_engine_top   = top_q;
  assign scan_engine_error = error_q;
  assign scan_engine_retry = retry_q;

  assign scan_engine_repair_busy = |(rsp_repair & scan_engine_port_eligible);

endmodule

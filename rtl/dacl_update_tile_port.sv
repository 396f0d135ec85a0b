// ============================================================================
// dacl_update_tile_port.sv : engine tile ports, table passes and rebuild
// ============================================================================

module dacl_update_tile_port
  import dacl_pkg::*;
  import dacl_update_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                                      clk,
    input  logic                                      rst_n,

    // Table passes
    input  seq_start_t                                seq_start_any,
    output logic                                      seq_done,
    output logic                                      seq_rsp_q,
    output seq_kind_e                                 seq_rsp_kind_q,
    output logic [TableAddrW-1:0]                     seq_rsp_addr_q,
    output logic                                      seq_slot_req,
    input  logic                                      shadow_bank,
    input  logic [NumTiles-1:0][TileChunks-1:0]       table_select_q,
    input  logic                                      lane_mode_q,
    input  logic [GangTiles-1:0][TileChunks-1:0]      lane_active_q,
    input  logic [1:0]                                lane_target_q,

    // Lane requests
    input  logic [GangTiles-1:0][TileChunks-1:0]                 lane_wr_en,
    input  logic [GangTiles-1:0][TileChunks-1:0][TableAddrW-1:0] lane_wr_addr,
    input  logic [GangTiles-1:0][TileChunks-1:0][1:0][1:0]       lane_wr_mask,
    input  chunk_word_t [GangTiles-1:0][TileChunks-1:0]          lane_wr_data,
    input  logic [GangTiles-1:0][TileChunks-1:0]                 lane_rd_en,
    input  logic [GangTiles-1:0][TileChunks-1:0][TableAddrW-1:0] lane_rd_addr,
    input  vec_req_t    [GangTiles-1:0][TileChunks-1:0]          lane_vec_req,

    // Rebuild
    input  logic                                      engine_rebuild_ready,
    input  logic                                      queue_rebuild_cmd_valid,
    output logic                                      rebuild_cmd_hold,
    input  logic [NumTiles-1:0]                       profile_rebuild_wr_en,
    input  logic                                      lane_rebuild_resync,
    input  logic [GangTiles-1:0][TileChunks-1:0]      lane_rebuild_req,
    input  logic [GangTiles-1:0][TileChunks-1:0][1:0] lane_rebuild_tile,
    input  logic [GangTiles-1:0][TileChunks-1:0][VecIdW-2:0] lane_rebuild_pair,
    output logic [GangTiles-1:0][TileChunks-1:0]      rebuild_lane_write,
    output logic [GangTiles-1:0][TileChunks-1:0]      rebuild_lane_drop,
    output logic [TileChunks-1:0][1:0][1:0][RefCountW-1:0] rebuild_lane_count,
    output logic [TileChunks-1:0][1:0][SigW-1:0]      rebuild_lane_sig,
    output logic                                      rebuild_ingress_slot_req,

    // Tiles
    output chunk_req_t [NumTiles-1:0][TileChunks-1:0] engine_tile_chunk_req,
    input  chunk_rsp_t [NumTiles-1:0][TileChunks-1:0] tile_engine_chunk_rsp,
    output vec_req_t   [NumTiles-1:0][TileChunks-1:0] engine_tile_vec_req,
    input  logic       [NumTiles-1:0]                 tile_engine_vec_take,
    input  vec_rsp_t   [NumTiles-1:0][TileChunks-1:0] tile_engine_vec_rsp
);

  logic       [NumTiles-1:0]                 rebuild_select;
  chunk_req_t [NumTiles-1:0][TileChunks-1:0] rebuild_chunk_req;
  vec_req_t   [NumTiles-1:0][TileChunks-1:0] rebuild_vec_req;
  chunk_req_t [NumTiles-1:0][TileChunks-1:0] seq_chunk_req;
  vec_req_t   [NumTiles-1:0][TileChunks-1:0] seq_vec_req;

  dacl_update_table_seq #(
      .NumTiles (NumTiles)
  ) u_table_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_start             (seq_start_any.valid),
      .seq_start_kind        (seq_start_any.kind),
      .seq_start_first       (seq_start_any.first),
      .seq_start_last        (seq_start_any.last),
      .seq_start_down        (seq_start_any.down),
      .seq_done              (seq_done),
      .seq_rsp_q             (seq_rsp_q),
      .seq_rsp_kind_q        (seq_rsp_kind_q),
      .seq_rsp_addr_q        (seq_rsp_addr_q),
      .seq_slot_req          (seq_slot_req),
      .shadow_bank           (shadow_bank),
      .table_select_q        (table_select_q),
      .lane_mode_q           (lane_mode_q),
      .lane_active_q         (lane_active_q),
      .lane_target_q         (lane_target_q),
      .lane_wr_en            (lane_wr_en),
      .lane_wr_addr          (lane_wr_addr),
      .lane_wr_mask          (lane_wr_mask),
      .lane_wr_data          (lane_wr_data),
      .lane_rd_en            (lane_rd_en),
      .lane_rd_addr          (lane_rd_addr),
      .lane_vec_req          (lane_vec_req),
      .engine_tile_chunk_req (seq_chunk_req),
      .tile_engine_chunk_rsp (tile_engine_chunk_rsp),
      .engine_tile_vec_req   (seq_vec_req)
  );

  dacl_update_rebuild #(
      .NumTiles (NumTiles)
  ) u_rebuild (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_rebuild_ready     (engine_rebuild_ready),
      .queue_rebuild_cmd_valid  (queue_rebuild_cmd_valid),
      .rebuild_cmd_hold         (rebuild_cmd_hold),
      .seq_rebuild_chunk_req    (seq_chunk_req),
      .seq_rebuild_vec_req      (seq_vec_req),
      .profile_rebuild_wr_en    (profile_rebuild_wr_en),
      .lane_rebuild_resync      (lane_rebuild_resync),
      .lane_rebuild_req         (lane_rebuild_req),
      .lane_rebuild_tile        (lane_rebuild_tile),
      .lane_rebuild_pair        (lane_rebuild_pair),
      .rebuild_lane_write       (rebuild_lane_write),
      .rebuild_lane_drop        (rebuild_lane_drop),
      .rebuild_lane_count       (rebuild_lane_count),
      .rebuild_lane_sig         (rebuild_lane_sig),
      .rebuild_tile_select      (rebuild_select),
      .rebuild_tile_chunk_req   (rebuild_chunk_req),
      .tile_rebuild_chunk_rsp   (tile_engine_chunk_rsp),
      .rebuild_tile_vec_req     (rebuild_vec_req),
      .tile_rebuild_vec_take    (tile_engine_vec_take),
      .tile_rebuild_vec_rsp     (tile_engine_vec_rsp),
      .rebuild_ingress_slot_req (rebuild_ingress_slot_req)
  );

  // A rebuild takes the ports of its tile
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_rebuild_port
    assign engine_tile_chunk_req[tile] = rebuild_select[tile] ? rebuild_chunk_req[tile] :
                                                                 seq_chunk_req[tile];
    assign engine_tile_vec_req[tile]   = rebuild_select[tile] ? rebuild_vec_req[tile] :
                                                                 seq_vec_req[tile];
  end

endmodule

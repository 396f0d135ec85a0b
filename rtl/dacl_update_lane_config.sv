// ============================================================================
// dacl_update_lane_config.sv : match setting of every update lane
// ============================================================================

module dacl_update_lane_config
  import dacl_pkg::*;
  import dacl_update_pkg::*;
(
    input  logic              engine_config_ipv6,
    input  logic [AddrW-1:0]  engine_config_src_value,
    input  logic [AddrW-1:0]  engine_config_src_mask,
    input  logic [AddrW-1:0]  engine_config_dst_value,
    input  logic [AddrW-1:0]  engine_config_dst_mask,
    input  logic [ProtoW-1:0] engine_config_proto_value,
    input  logic [ProtoW-1:0] engine_config_proto_mask,
    input  logic [MetaW-1:0]  engine_config_meta_value,
    input  logic [MetaW-1:0]  engine_config_meta_mask,

    output chunk_config_t [GangTiles-1:0][TileChunks-1:0] config_lane_setting
);

  // ==========================================================================
  // Key chunk of one lane
  // ==========================================================================

  function automatic chunk_config_t chunk_config(
      input logic ipv6, input int unsigned chunk, input logic [AddrW-1:0] src_v,
      input logic [AddrW-1:0] src_m, input logic [AddrW-1:0] dst_v, input logic [AddrW-1:0] dst_m,
      input logic [ProtoW-1:0] pr_v, input logic [ProtoW-1:0] pr_m, input logic [MetaW-1:0] me_v,
      input logic [MetaW-1:0] me_m);
    chunk_config_t config_word;
    config_word = '0;
    if (!ipv6) begin
      if (chunk < 4) begin
        config_word.value = src_v[31-8*chunk -: 8];
        config_word.mask  = src_m[31-8*chunk -: 8];
      end else if (chunk < 8) begin
        config_word.value = dst_v[31-8*(chunk-4) -: 8];
        config_word.mask  = dst_m[31-8*(chunk-4) -: 8];
      end else if (chunk < 10) begin
        config_word.range_mode = 1'b1;
        config_word.range_dst  = chunk == 9;
      end else if (chunk == 10) begin
        config_word.value = pr_v;
        config_word.mask  = pr_m;
      end else if (chunk == 11) begin
        config_word.value = me_v[15:8];
        config_word.mask  = me_m[15:8];
      end else begin
        config_word.value = me_v[7:0];
        config_word.mask  = me_m[7:0];
      end
    end else begin
      if (chunk < 16) begin
        config_word.value = src_v[127-8*chunk -: 8];
        config_word.mask  = src_m[127-8*chunk -: 8];
      end else if (chunk < 32) begin
        config_word.value = dst_v[127-8*(chunk-16) -: 8];
        config_word.mask  = dst_m[127-8*(chunk-16) -: 8];
      end else if (chunk < 34) begin
        config_word.range_mode = 1'b1;
        config_word.range_dst  = chunk == 33;
      end else if (chunk == 34) begin
        config_word.value = pr_v;
        config_word.mask  = pr_m;
      end else if (chunk == 35) begin
        config_word.value = me_v[15:8];
        config_word.mask  = me_m[15:8];
      end else if (chunk == 36) begin
        config_word.value = me_v[7:0];
        config_word.mask  = me_m[7:0];
      end
      // Chunks 37 and 38 are outside the key and stay fully wildcarded
    end
    return config_word;
  endfunction

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // A gang numbers its chunks across the three positions
  for (genvar position = 0; position < GangTiles; position++) begin : g_position
    for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_chunk
      assign config_lane_setting[position][chunk] = chunk_config(
          engine_config_ipv6,
          engine_config_ipv6 ? position * TileChunks + chunk : chunk,
          engine_config_src_value,
          engine_config_src_mask,
          engine_config_dst_value,
          engine_config_dst_mask,
          engine_config_proto_value,
          engine_config_proto_mask,
          engine_config_meta_value,
          engine_config_meta_mask
      );
    end
  end

endmodule

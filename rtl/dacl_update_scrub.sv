// ============================================================================
// dacl_update_scrub.sv : scrub port of the update engine
// ============================================================================

module dacl_update_scrub
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 engine_scrub_idle,

    // Scrubber
    input  scrub_req_t                           scrub_engine_req,
    output scrub_rsp_t                           engine_scrub_rsp,

    // Lanes
    output logic [GangTiles-1:0][TileChunks-1:0] scrub_lane_start,
    output logic [VecIdW-1:0]                    scrub_lane_id,
    input  logic [GangTiles-1:0][TileChunks-1:0] lane_scrub_done,
    input  logic [GangTiles-1:0][TileChunks-1:0][2:0] lane_scrub_corrected,
    input  logic [GangTiles-1:0][TileChunks-1:0][2:0] lane_scrub_uncorrectable,

    // Profile words
    input  logic [1:0][NumTiles-1:0]             profile_scrub_single,
    input  logic [1:0][NumTiles-1:0]             profile_scrub_bad,
    output logic [1:0]                           scrub_profile_repair
);

  localparam int unsigned Positions = GangTiles;
  localparam int unsigned LaneW = 6;

  // ==========================================================================
  // Lane decode
  // ==========================================================================

  // Address bits 11:6 name the lane (position x 13 + chunk), bits 5:0 the ID
  logic [LaneW-1:0]                     lane_index;
  logic [Positions-1:0][TileChunks-1:0] lane_hit;

  assign lane_index = scrub_engine_req.address[VecIdW +: LaneW];

  for (genvar position = 0; position < Positions; position++) begin : g_hit_position
    for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_hit_chunk
      assign lane_hit[position][chunk] = position < NumTiles &&
          lane_index == LaneW'(position * TileChunks + chunk);
    end
  end

  // ==========================================================================
  // Lane steps
  // ==========================================================================

  logic                                 step_busy_q;
  logic [Positions-1:0][TileChunks-1:0] step_lane_q;
  logic                                 empty_done_q;
  logic                                 lane_request;
  logic                                 lane_accept;
  logic                                 lane_answered;
  logic [2:0]                           found_corrected;
  logic [2:0]                           found_uncorrectable;

  // A step starts only while the engine is idle. An address without a lane
  // is answered in the next cycle with no errors.
  assign lane_request  = scrub_engine_req.valid && scrub_engine_req.table_id != TBL_PROFILE;
  assign lane_accept   = lane_request && engine_scrub_idle && !step_busy_q && !empty_done_q;
  assign lane_answered = |(lane_scrub_done & step_lane_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_busy_q  <= 1'b0;
      step_lane_q  <= '0;
      empty_done_q <= 1'b0;
    end else begin
      empty_done_q <= 1'b0;
      if (lane_accept && scrub_engine_req.table_id == TBL_LANE_META && lane_hit != '0) begin
        step_busy_q <= 1'b1;
        step_lane_q <= lane_hit;
      end else if (lane_accept) begin
        empty_done_q <= 1'b1;
      end else if (lane_answered) begin
        step_busy_q <= 1'b0;
        step_lane_q <= '0;
      end
    end
  end

  assign scrub_lane_start = (lane_accept && scrub_engine_req.table_id == TBL_LANE_META) ?
                            lane_hit : '0;
  assign scrub_lane_id    = scrub_engine_req.address[VecIdW-1:0];

  always_comb begin
    found_corrected     = '0;
    found_uncorrectable = '0;
    for (int position = 0; position < Positions; position++) begin
      for (int chunk = 0; chunk < TileChunks; chunk++) begin
        if (step_lane_q[position][chunk]) begin
          found_corrected     = found_corrected | lane_scrub_corrected[position][chunk];
          found_uncorrectable = found_uncorrectable | lane_scrub_uncorrectable[position][chunk];
        end
      end
    end
  end

  // ==========================================================================
  // Profiles and response
  // ==========================================================================

  // A profile step reads the words of its bank and has the single-bit ones
  // written back in the same cycle. Both kinds were logged when they
  // appeared, so the step only counts them.
  scrub_rsp_t profile_rsp_q;
  logic       profile_take;
  logic       profile_bank;

  assign profile_take = scrub_engine_req.valid && scrub_engine_req.table_id == TBL_PROFILE &&
                        !profile_rsp_q.done;
  assign profile_bank = scrub_engine_req.address[0];

  assign scrub_profile_repair = profile_take ? 2'(1 << profile_bank) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_rsp_q <= '0;
    end else begin
      profile_rsp_q.done <= profile_take;
      if (profile_take) begin
        profile_rsp_q.corrected     <=
            ErrReportCountW'($countones(profile_scrub_single[profile_bank]));
        profile_rsp_q.uncorrectable <=
            ErrReportCountW'($countones(profile_scrub_bad[profile_bank]));
      end
    end
  end

  always_comb begin
    engine_scrub_rsp      = profile_rsp_q;
    engine_scrub_rsp.done = profile_rsp_q.done || lane_answered || empty_done_q;
    if (lane_answered) begin
      engine_scrub_rsp.corrected     = ErrReportCountW'(found_corrected);
      engine_scrub_rsp.uncorrectable = ErrReportCountW'(found_uncorrectable);
    end else if (!profile_rsp_q.done) begin
      engine_scrub_rsp.corrected     = '0;
      engine_scrub_rsp.uncorrectable = '0;
    end
  end

  logic unused_address;
  assign unused_address = ^scrub_engine_req.address[15:VecIdW+LaneW];

endmodule

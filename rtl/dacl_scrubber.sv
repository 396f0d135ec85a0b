// ============================================================================
// dacl_scrubber.sv : background SECDED scrub of every table
// ============================================================================

module dacl_scrubber
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles      = 12,
    parameter int unsigned TcamEntries   = 64,
    parameter int unsigned LaneMetaWords = 3 * TileChunks * VecIds,
    parameter int unsigned ProfileWords  = 2,
    parameter int unsigned ScrubCountW   = 10
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,
    input logic epoch_unit_resync_busy,

    // Register block
    input  logic                   regs_scrub_enable,
    input  logic [           15:0] regs_scrub_interval,
    output logic                   scrub_regs_pass_done,
    output logic [ScrubCountW-1:0] scrub_regs_corrected,
    output logic [ScrubCountW-1:0] scrub_regs_uncorrectable,

    // Table owners
    output scrub_req_t      [NumTiles-1:0] scrub_tile_req,
    input  tile_scrub_rsp_t [NumTiles-1:0] tile_scrub_rsp,
    output scrub_req_t                     scrub_action_req,
    input  scrub_rsp_t                     action_scrub_rsp,
    output scrub_req_t                     scrub_counter_req,
    input  scrub_rsp_t                     counter_scrub_rsp,
    output scrub_req_t                     scrub_queue_req,
    input  scrub_rsp_t                     queue_scrub_rsp,
    output scrub_req_t                     scrub_engine_req,
    input  scrub_rsp_t                     engine_scrub_rsp,

    // Ingress
    output logic scrub_ingress_slot_req,
    input  logic ingress_scrub_slot_grant
);

  localparam int unsigned Walks = 5;
  localparam int unsigned WalkTiles = 0;
  localparam int unsigned WalkAction = 1;
  localparam int unsigned WalkCounters = 2;
  localparam int unsigned WalkQueues = 3;
  localparam int unsigned WalkEngine = 4;
  localparam int unsigned Segments = 3;
  localparam int unsigned SegmentW = 2;
  localparam int unsigned IndexW = 16;
  localparam int unsigned WaitW = 16;
  localparam int unsigned ActionWords = NumTiles * Slots + TcamEntries;
  localparam int unsigned CounterWords = NumTiles * Slots + TcamEntries + 1;
  localparam int unsigned TileIdShift = 12;

  // ==========================================================================
  // Walk layout
  // ==========================================================================

  // Words of each segment, in walk order. A zero ends the walk.
  function automatic int unsigned segment_words(input int unsigned walk,
                                                input int unsigned segment);
    case (walk)
      WalkTiles: return (segment == 2) ? VecIds : TableWords;
      WalkAction: return (segment == 2) ? 2 : ActionWords;
      WalkCounters: return (segment == 0) ? CounterWords : 0;
      WalkQueues: return (segment == 2) ? 0 : QueueDepth;
      default: return (segment == 0) ? LaneMetaWords : (segment == 1) ? ProfileWords : 0;
    endcase
  endfunction

  function automatic table_e segment_table(input int unsigned walk, input int unsigned segment);
    case (walk)
      WalkTiles: return (segment == 0) ? TBL_CHUNK_L : (segment == 1) ? TBL_CHUNK_E : TBL_VECTOR;
      WalkAction: return (segment == 2) ? TBL_DEFAULT : TBL_ACTION;
      WalkCounters: return TBL_COUNTER;
      WalkQueues: return (segment == 0) ? TBL_CMD_QUEUE : TBL_CPL_QUEUE;
      default: return (segment == 0) ? TBL_LANE_META : TBL_PROFILE;
    endcase
  endfunction

  // Error-log address of word i: base | (i << shift)
  function automatic logic [15:0] segment_base(input int unsigned walk, input int unsigned segment);
    if (walk == WalkAction && segment == 1) begin
      return 16'(1 << RuleIdW);
    end
    if (walk == WalkAction && segment == 2) begin
      return 16'(DefaultRuleId);
    end
    return '0;
  endfunction

  function automatic int unsigned segment_shift(input int unsigned walk,
                                                input int unsigned segment);
    return (walk == WalkAction && segment == 2) ? RuleIdW : 0;
  endfunction

  // ==========================================================================
  // Pass control
  // ==========================================================================

  logic                      pass_running_q;
  logic                      pass_start;
  logic                      pass_end;
  logic                      issue_allowed;
  logic       [   Walks-1:0] walk_busy;
  scrub_req_t [   Walks-1:0] walk_req;
  scrub_rsp_t [   Walks-1:0] walk_rsp;
  logic       [NumTiles-1:0] tile_done_q;
  logic       [NumTiles-1:0] tile_done_now;
  logic                      tiles_done;

  assign issue_allowed = regs_scrub_enable && !init_busy && !epoch_unit_resync_busy;
  assign pass_start    = !pass_running_q && regs_scrub_enable && !init_busy;
  assign pass_end      = pass_running_q && (walk_busy == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_running_q <= 1'b0;
    end else if (pass_start || pass_end) begin
      pass_running_q <= pass_start;
    end
  end

  // ==========================================================================
  // Walks
  // ==========================================================================

  for (genvar walk = 0; walk < Walks; walk++) begin : g_walk
    localparam int unsigned Words0 = segment_words(walk, 0);
    localparam int unsigned Words1 = segment_words(walk, 1);
    localparam int unsigned Words2 = segment_words(walk, 2);

    logic                active_q;
    logic                request_q;
    logic [SegmentW-1:0] segment_q;
    logic [  IndexW-1:0] index_q;
    logic [   WaitW-1:0] wait_q;
    logic [  IndexW-1:0] last_index;
    logic                last_segment;
    logic                last_word;
    logic                done;
    logic                back_to_back;
    logic [SegmentW-1:0] next_segment;

    always_comb begin
      case (segment_q)
        2'd0: last_index = IndexW'(Words0 - 1);
        2'd1: last_index = IndexW'(Words1 - 1);
        default: last_index = IndexW'(Words2 - 1);
      endcase
    end

    assign next_segment = segment_q + 1'b1;
    assign last_segment = (segment_q == 2'(Segments - 1)) ||
                          (segment_q == 2'd0 && Words1 == 0) ||
                          (segment_q == 2'd1 && Words2 == 0);
    assign last_word = (index_q == last_index) && last_segment;
    assign done = request_q && walk_rsp[walk].done;
    assign back_to_back = (regs_scrub_interval == '0) && issue_allowed && !last_word;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q  <= 1'b0;
        request_q <= 1'b0;
        segment_q <= '0;
        index_q   <= '0;
        wait_q    <= '0;
      end else if (pass_start) begin
        active_q  <= 1'b1;
        request_q <= 1'b0;
        segment_q <= '0;
        index_q   <= '0;
        wait_q    <= '0;
      end else if (done) begin
        request_q <= back_to_back;
        wait_q    <= (regs_scrub_interval == '0) ? '0 : regs_scrub_interval - 1'b1;
        if (last_word) begin
          active_q <= 1'b0;
        end else if (index_q == last_index) begin
          segment_q <= next_segment;
          index_q   <= '0;
        end else begin
          index_q <= index_q + 1'b1;
        end
      end else if (!request_q && active_q) begin
        if (wait_q != '0) begin
          wait_q <= wait_q - 1'b1;
        end else if (issue_allowed) begin
          request_q <= 1'b1;
        end
      end
    end

    always_comb begin
      walk_req[walk].valid = request_q;
      case (segment_q)
        2'd0: begin
          walk_req[walk].table_id = segment_table(walk, 0);
          walk_req[walk].address = segment_base(walk, 0) | (16'(index_q) << segment_shift(walk, 0));
        end
        2'd1: begin
          walk_req[walk].table_id = segment_table(walk, 1);
          walk_req[walk].address = segment_base(walk, 1) | (16'(index_q) << segment_shift(walk, 1));
        end
        default: begin
          walk_req[walk].table_id = segment_table(walk, 2);
          walk_req[walk].address = segment_base(walk, 2) | (16'(index_q) << segment_shift(walk, 2));
        end
      endcase
    end

    assign walk_busy[walk] = active_q || request_q;
  end

  // ==========================================================================
  // Owner ports
  // ==========================================================================

  // Every tile takes the same request and the walk moves on when the last
  // one has answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_done_q <= '0;
    end else if (tiles_done) begin
      tile_done_q <= '0;
    end else begin
      tile_done_q <= tile_done_q | tile_done_now;
    end
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile_port
    assign tile_done_now[tile] = walk_req[WalkTiles].valid && !tile_done_q[tile] &&
                                 tile_scrub_rsp[tile].done;

    always_comb begin
      scrub_tile_req[tile]         = walk_req[WalkTiles];
      scrub_tile_req[tile].valid   = walk_req[WalkTiles].valid && !tile_done_q[tile];
      scrub_tile_req[tile].address = walk_req[WalkTiles].address | (16'(tile) << TileIdShift);
    end
  end

  assign tiles_done = walk_req[WalkTiles].valid && ((tile_done_q | tile_done_now) == '1);

  always_comb begin
    walk_rsp                 = '0;
    walk_rsp[WalkTiles].done = tiles_done;
    walk_rsp[WalkAction]     = action_scrub_rsp;
    walk_rsp[WalkCounters]   = counter_scrub_rsp;
    walk_rsp[WalkQueues]     = queue_scrub_rsp;
    walk_rsp[WalkEngine]     = engine_scrub_rsp;
  end

  assign scrub_action_req = walk_req[WalkAction];
  assign scrub_counter_req = walk_req[WalkCounters];
  assign scrub_queue_req = walk_req[WalkQueues];
  assign scrub_engine_req = walk_req[WalkEngine];

  // Chunk-table L reads and vector reads need a slot without a header. The
  // ingress grants one only when no header waits, or by the guard.
  assign scrub_ingress_slot_req = walk_req[WalkTiles].valid &&
      (walk_req[WalkTiles].table_id == TBL_CHUNK_L || walk_req[WalkTiles].table_id == TBL_VECTOR);

  // ==========================================================================
  // Register block
  // ==========================================================================

  // The counts of up to 16 sources are summed over two cycles, a partial
  // sum per group of four and then the groups, because one adder chain over
  // every source misses the clock at 12 tiles. The pass end is delayed with
  // them, so a pass still ends after its last counts.
  localparam int unsigned Sources   = NumTiles + Walks - WalkAction;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups    = (Sources + GroupSize - 1) / GroupSize;

  logic [Sources-1:0][ScrubCountW-1:0] source_corrected;
  logic [Sources-1:0][ScrubCountW-1:0] source_uncorrectable;
  logic [ Groups-1:0][ScrubCountW-1:0] group_corrected_q;
  logic [ Groups-1:0][ScrubCountW-1:0] group_uncorrectable_q;
  logic                                pass_end_q;

  // Counts per source
  always_comb begin
    source_corrected     = '0;
    source_uncorrectable = '0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (tile_done_now[tile]) begin
        source_corrected[tile]     = ScrubCountW'(tile_scrub_rsp[tile].corrected);
        source_uncorrectable[tile] = ScrubCountW'(tile_scrub_rsp[tile].uncorrectable);
      end
    end
    for (int walk = WalkAction; walk < Walks; walk++) begin
      if (walk_req[walk].valid && walk_rsp[walk].done) begin
        source_corrected[NumTiles+walk-WalkAction]     = ScrubCountW'(walk_rsp[walk].corrected);
        source_uncorrectable[NumTiles+walk-WalkAction] =
            ScrubCountW'(walk_rsp[walk].uncorrectable);
      end
    end
  end

  // Partial sums
  for (genvar group = 0; group < Groups; group++) begin : g_count_group
    logic [ScrubCountW-1:0] corrected_part;
    logic [ScrubCountW-1:0] uncorrectable_part;

    always_comb begin
      corrected_part     = '0;
      uncorrectable_part = '0;
      for (int member = 0; member < GroupSize; member++) begin
        if (group * GroupSize + member < Sources) begin
          corrected_part     = corrected_part + source_corrected[group*GroupSize+member];
          uncorrectable_part = uncorrectable_part + source_uncorrectable[group*GroupSize+member];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_corrected_q[group]     <= '0;
        group_uncorrectable_q[group] <= '0;
      end else begin
        group_corrected_q[group]     <= corrected_part;
        group_uncorrectable_q[group] <= uncorrectable_part;
      end
    end
  end

  // Totals
  logic [ScrubCountW-1:0] corrected_sum;
  logic [ScrubCountW-1:0] uncorrectable_sum;

  always_comb begin
    corrected_sum     = '0;
    uncorrectable_sum = '0;
    for (int group = 0; group < Groups; group++) begin
      corrected_sum     = corrected_sum + group_corrected_q[group];
      uncorrectable_sum = uncorrectable_sum + group_uncorrectable_q[group];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_end_q               <= 1'b0;
      scrub_regs_pass_done     <= 1'b0;
      scrub_regs_corrected     <= '0;
      scrub_regs_uncorrectable <= '0;
    end else begin
      pass_end_q               <= pass_end;
      scrub_regs_pass_done     <= pass_end_q;
      scrub_regs_corrected     <= corrected_sum;
      scrub_regs_uncorrectable <= uncorrectable_sum;
    end
  end

  // The grant needs no answer, the tiles find the empty slot themselves
  logic unused_scrubber;
  assign unused_scrubber = ingress_scrub_slot_grant;

endmodule

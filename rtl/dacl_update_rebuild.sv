// ============================================================================
// dacl_update_rebuild.sv : rebuild of uncorrectable lane metadata words
// ============================================================================

module dacl_update_rebuild
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         engine_rebuild_ready,
    input  logic                                         queue_rebuild_cmd_valid,
    output logic                                         rebuild_cmd_hold,

    // Engine writes that change the rebuilt tile
    input  chunk_req_t [NumTiles-1:0][TileChunks-1:0]    seq_rebuild_chunk_req,
    input  vec_req_t   [NumTiles-1:0][TileChunks-1:0]    seq_rebuild_vec_req,
    input  logic       [NumTiles-1:0]                    profile_rebuild_wr_en,
    input  logic                                         lane_rebuild_resync,

    // Lanes holding an uncorrectable word
    input  logic [GangTiles-1:0][TileChunks-1:0]         lane_rebuild_req,
    input  logic [GangTiles-1:0][TileChunks-1:0][1:0]    lane_rebuild_tile,
    input  logic [GangTiles-1:0][TileChunks-1:0][VecIdW-2:0] lane_rebuild_pair,
    output logic [GangTiles-1:0][TileChunks-1:0]         rebuild_lane_write,
    output logic [GangTiles-1:0][TileChunks-1:0]         rebuild_lane_drop,
    output logic [TileChunks-1:0][1:0][1:0][RefCountW-1:0] rebuild_lane_count,
    output logic [TileChunks-1:0][1:0][SigW-1:0]         rebuild_lane_sig,

    // Tile ports of the rebuilt tile
    output logic [NumTiles-1:0]                          rebuild_tile_select,
    output chunk_req_t [NumTiles-1:0][TileChunks-1:0]    rebuild_tile_chunk_req,
    input  chunk_rsp_t [NumTiles-1:0][TileChunks-1:0]    tile_rebuild_chunk_rsp,
    output vec_req_t   [NumTiles-1:0][TileChunks-1:0]    rebuild_tile_vec_req,
    input  logic       [NumTiles-1:0]                    tile_rebuild_vec_take,
    input  vec_rsp_t   [NumTiles-1:0][TileChunks-1:0]    tile_rebuild_vec_rsp,
    output logic                                         rebuild_ingress_slot_req
);

  localparam int unsigned Positions = GangTiles;
  localparam int unsigned PositionW = $clog2(Positions);
  localparam int unsigned ReadW = SlotW + 1;

  localparam logic [TableAddrW-1:0] LastWord = TableAddrW'(TableWords - 1);
  localparam logic [ReadW-1:0]      LastRead = ReadW'(2 * Slots - 1);

  localparam int unsigned HoldCycles  = 1024;
  localparam int unsigned FlightW     = 4;
  localparam int unsigned PendingW    = $clog2(HoldCycles + 1);
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW     = $clog2(SettleCycles + 1);

  // Same slot constants as the command sequence
  localparam logic [Slots-1:0][SigW-1:0] SlotSigs = dacl_update_pkg::build_slot_sigs();

  // ==========================================================================
  // Target choice
  // ==========================================================================

  // The first requesting lane names the tile and the ID pair. Every lane of
  // that tile with the same pair is rebuilt with it.
  logic [PositionW-1:0] first_position;
  logic [1:0]                   first_tile;
  logic [VecIdW-2:0]            first_pair;
  logic [TileChunks-1:0]        first_members;
  logic [NumTiles-1:0]          first_target;

  always_comb begin
    logic found;
    found          = 1'b0;
    first_position = '0;
    first_tile     = '0;
    first_pair     = '0;
    for (int position = 0; position < Positions; position++) begin
      for (int chunk = 0; chunk < TileChunks; chunk++) begin
        if (!found && lane_rebuild_req[position][chunk]) begin
          found          = 1'b1;
          first_position = PositionW'(position);
          first_tile     = lane_rebuild_tile[position][chunk];
          first_pair     = lane_rebuild_pair[position][chunk];
        end
      end
    end
    first_members = '0;
    for (int chunk = 0; chunk < TileChunks; chunk++) begin
      first_members[chunk] = lane_rebuild_req[first_position][chunk] &&
                             lane_rebuild_tile[first_position][chunk] == first_tile &&
                             lane_rebuild_pair[first_position][chunk] == first_pair;
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      first_target[tile] = 32'(tile) % Positions == 32'(first_position) &&
                           32'(tile) / Positions == 32'(first_tile);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  typedef enum logic [2:0] {
    REB_IDLE,
    REB_WALK,
    REB_WALK_WAIT,
    REB_VECTORS,
    REB_VECTORS_WAIT,
    REB_WRITE
  } rebuild_state_e;

  rebuild_state_e               state_q;
  logic [PositionW-1:0] position_q;
  logic [1:0]                   tile_q;
  logic [VecIdW-2:0]            pair_q;
  logic [TileChunks-1:0]        members_q;
  logic [NumTiles-1:0]          target_q;
  logic [NumTiles-1:0]          select_q;
  logic [SettleW-1:0]           settle_q;
  logic                         restart_q;
  logic                         tile_changed;
  logic [TableAddrW-1:0]        walk_addr_q;
  logic [TableAddrW:0]          walk_left_q;
  logic [ReadW-1:0]             issue_q;
  logic [ReadW-1:0]             answer_q;
  logic [ReadW-1:0]             last_q;
  logic [1:0]                   needed;
  logic                         failed_q;
  logic                         run;
  logic                         active;
  logic                         running;
  logic                         issuing;
  logic                         drained;
  logic                         walk_issue;
  logic                         vec_issue;
  logic                         vec_taken;
  logic                         vec_held_q;
  logic [FlightW-1:0]           flight_q;
  logic [FlightW-1:0]           flight_next;
  logic                         hold_queue;
  logic                         walk_rsp;
  logic                         vec_rsp;
  logic                         vec_take;
  logic [TileChunks-1:0]        walk_error;
  logic [TileChunks-1:0]        vec_error;
  chunk_rsp_t [TileChunks-1:0]  chunk_rsp;
  vec_rsp_t   [TileChunks-1:0]  tile_vec_rsp;

  // A rebuild runs while no command runs and none waits, or while it holds
  // the queue. Once it stops running it issues nothing new, but it keeps the
  // ports of its tile until a vector request already offered has been taken
  // and every read has been answered. The command waits for that.
  assign run     = engine_rebuild_ready && (!queue_rebuild_cmd_valid || hold_queue);
  assign active  = state_q inside {REB_WALK, REB_WALK_WAIT, REB_VECTORS, REB_VECTORS_WAIT};
  assign running = active && select_q != '0;
  assign issuing = running && run && !restart_q;
  assign drained = !vec_held_q && flight_next == '0;

  // Writes by the engine to the rebuilt tile
  always_comb begin
    tile_changed = lane_rebuild_resync;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (target_q[tile]) begin
        tile_changed = tile_changed || profile_rebuild_wr_en[tile];
        for (int chunk = 0; chunk < TileChunks; chunk++) begin
          tile_changed = tile_changed || seq_rebuild_chunk_req[tile][chunk].wr_en ||
                         seq_rebuild_vec_req[tile][chunk].op == VEC_WRITE;
        end
      end
    end
  end

  // Responses of the selected tile
  always_comb begin
    chunk_rsp    = '0;
    tile_vec_rsp = '0;
    vec_take     = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (select_q[tile]) begin
        chunk_rsp    = tile_rebuild_chunk_rsp[tile];
        tile_vec_rsp = tile_rebuild_vec_rsp[tile];
        vec_take     = tile_rebuild_vec_take[tile];
      end
    end
  end

  logic [TileChunks-1:0] walk_valid;
  logic [TileChunks-1:0] vec_valid;

  assign walk_rsp = running && |(members_q & walk_valid);
  assign vec_rsp  = running && |(members_q & vec_valid);

  for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_error
    assign walk_valid[chunk] = chunk_rsp[chunk].rd_valid;
    assign vec_valid[chunk]  = tile_vec_rsp[chunk].valid;
    assign walk_error[chunk] = running && members_q[chunk] && chunk_rsp[chunk].rd_valid &&
                               chunk_rsp[chunk].rd_uncorrectable != '0;
    assign vec_error[chunk]  = running && members_q[chunk] && tile_vec_rsp[chunk].valid &&
                               tile_vec_rsp[chunk].uncorrectable;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= REB_IDLE;
      position_q  <= '0;
      tile_q      <= '0;
      pair_q      <= '0;
      members_q   <= '0;
      target_q    <= '0;
      select_q    <= '0;
      settle_q    <= '0;
      restart_q   <= 1'b0;
      walk_addr_q <= '0;
      walk_left_q <= '0;
      issue_q     <= '0;
      answer_q    <= '0;
      last_q      <= '0;
      failed_q    <= 1'b0;
      flight_q    <= '0;
      vec_held_q  <= 1'b0;
    end else begin
      if (walk_error != '0 || vec_error != '0) begin
        failed_q <= 1'b1;
      end

      if (running && !issuing) begin

        // Drain, then restart or pause
        if (vec_taken) begin
          issue_q <= issue_q + 1'b1;
          if (issue_q == last_q) begin
            state_q <= REB_VECTORS_WAIT;
          end
        end
        if (drained && restart_q) begin
          state_q   <= REB_IDLE;
          members_q <= '0;
          target_q  <= '0;
          select_q  <= '0;
        end else if (drained) begin
          select_q <= '0;
          settle_q <= SettleW'(SettleCycles);
        end

      end else if (active && select_q == '0) begin

        // Answers to reads of the command arrive up to three cycles after it
        // ends, so the ports are taken only after they have passed. A
        // rebuild that starts from idle waits the same way.
        if (restart_q) begin
          state_q   <= REB_IDLE;
          members_q <= '0;
          target_q  <= '0;
        end else if (!run) begin
          settle_q <= SettleW'(SettleCycles);
        end else if (settle_q != '0) begin
          settle_q <= settle_q - 1'b1;
        end else begin
          select_q <= target_q;
        end

      end else begin
        unique case (state_q)
          REB_IDLE: begin
            failed_q <= 1'b0;
            if (run && lane_rebuild_req != '0) begin
              position_q  <= first_position;
              tile_q      <= first_tile;
              pair_q      <= first_pair;
              members_q   <= first_members;
              walk_addr_q <= '0;
              walk_left_q <= (TableAddrW + 1)'(TableWords);
              issue_q     <= '0;
              answer_q    <= '0;
              target_q    <= first_target;
              settle_q    <= SettleW'(SettleCycles);
              state_q     <= REB_WALK;
            end
          end

          // One E word of every member chunk per cycle, the rest after a pause
          REB_WALK: begin
            walk_addr_q <= walk_addr_q + 1'b1;
            if (walk_addr_q == LastWord) begin
              state_q <= REB_WALK_WAIT;
            end
          end

          // An ID that no entry of a member chunk references needs no
          // signature, and ID 0 is never written
          REB_WALK_WAIT: begin
            if (walk_left_q == '0) begin
              issue_q  <= needed[0] ? '0 : ReadW'(Slots);
              answer_q <= needed[0] ? '0 : ReadW'(Slots);
              last_q   <= needed[1] ? LastRead : ReadW'(Slots - 1);
              state_q  <= (needed != '0) ? REB_VECTORS : REB_WRITE;
            end
          end

          // Each read returns one slot bit of the vector, both IDs in turn
          REB_VECTORS: begin
            if (vec_taken) begin
              issue_q <= issue_q + 1'b1;
              if (issue_q == last_q) begin
                state_q <= REB_VECTORS_WAIT;
              end
            end
          end

          REB_VECTORS_WAIT: begin
            if ((vec_rsp && answer_q == last_q) || flight_q == '0) begin
              state_q <= REB_WRITE;
            end
          end

          REB_WRITE: begin
            members_q <= '0;
            target_q  <= '0;
            select_q  <= '0;
            state_q   <= REB_IDLE;
          end

          default: begin
            state_q <= REB_IDLE;
          end
        endcase
      end

      if (walk_rsp) begin
        walk_left_q <= walk_left_q - 1'b1;
      end
      if (vec_rsp) begin
        answer_q <= answer_q + 1'b1;
      end

      flight_q   <= flight_next;
      vec_held_q <= vec_issue && !vec_take;

      // A write to the tile or a resync while the rebuild is under way
      // changes what it has counted or read
      if (state_q == REB_IDLE) begin
        restart_q <= 1'b0;
      end else if (tile_changed) begin
        restart_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Queue hold
  // ==========================================================================

  logic [PendingW-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (state_q == REB_WRITE || (state_q == REB_IDLE && lane_rebuild_req == '0)) begin
      pending_q <= '0;
    end else if (pending_q != PendingW'(HoldCycles)) begin
      pending_q <= pending_q + 1'b1;
    end
  end

  // A command is also held off while the rebuild still has the tile ports
  assign hold_queue       = pending_q == PendingW'(HoldCycles);
  assign rebuild_cmd_hold = hold_queue || select_q != '0;

  // ==========================================================================
  // Counts and signatures
  // ==========================================================================

  logic [TileChunks-1:0][1:0][1:0][RefCountW-1:0] count_q;
  logic [TileChunks-1:0][1:0][SigW-1:0]           sig_q;

  for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_rebuild_chunk
    for (genvar half = 0; half < 2; half++) begin : g_half
      localparam logic [VecIdW-1:0] Half = VecIdW'(half);

      logic [VecIdW-1:0] id;

      assign id = {pair_q, Half[0]};

      for (genvar bank = 0; bank < 2; bank++) begin : g_bank
        logic [1:0] hits;

        assign hits[0] = chunk_rsp[chunk].rd_data[0][bank] == id;
        assign hits[1] = chunk_rsp[chunk].rd_data[1][bank] == id;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q[chunk][half][bank] <= '0;
          end else if (state_q == REB_IDLE) begin
            count_q[chunk][half][bank] <= '0;
          end else if (walk_rsp) begin
            count_q[chunk][half][bank] <= count_q[chunk][half][bank] +
                                          RefCountW'(hits[0]) + RefCountW'(hits[1]);
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sig_q[chunk][half] <= '0;
        end else if (state_q == REB_IDLE) begin
          sig_q[chunk][half] <= '0;
        end else if (vec_rsp && answer_q[SlotW] == 1'(half) &&
                     tile_vec_rsp[chunk].changed) begin
          sig_q[chunk][half] <= sig_q[chunk][half] ^ SlotSigs[answer_q[SlotW-1:0]];
        end
      end
    end
  end

  always_comb begin
    needed = '0;
    for (int chunk = 0; chunk < TileChunks; chunk++) begin
      for (int half = 0; half < 2; half++) begin
        if (members_q[chunk] && count_q[chunk][half] != '0 && (half == 1 || pair_q != '0)) begin
          needed[half] = 1'b1;
        end
      end
    end
  end

  assign rebuild_lane_count = count_q;
  assign rebuild_lane_sig   = sig_q;

  // ==========================================================================
  // Requests and results
  // ==========================================================================

  // Reads issued and not yet answered
  always_comb begin
    flight_next = flight_q;
    if ((walk_issue || vec_taken) && !(walk_rsp || vec_rsp)) begin
      flight_next = flight_q + 1'b1;
    end else if (!(walk_issue || vec_taken) && (walk_rsp || vec_rsp)) begin
      flight_next = flight_q - 1'b1;
    end
  end

  // A vector request once offered stays until the tile takes it
  assign walk_issue = issuing && state_q == REB_WALK;
  assign vec_issue  = running && state_q == REB_VECTORS && (issuing || vec_held_q);
  assign vec_taken  = vec_issue && vec_take;

  // A read with the bit value 0 reports the stored bit as changed. It loads
  // the tile's candidate, which the next command reloads before any use.
  always_comb begin
    rebuild_tile_chunk_req = '0;
    rebuild_tile_vec_req   = '0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int chunk = 0; chunk < TileChunks; chunk++) begin
        rebuild_tile_chunk_req[tile][chunk].rd_en   = walk_issue && select_q[tile] &&
                                                      members_q[chunk];
        rebuild_tile_chunk_req[tile][chunk].rd_addr = walk_addr_q;
        if (vec_issue && select_q[tile] && members_q[chunk]) begin
          rebuild_tile_vec_req[tile][chunk] = '{op: VEC_READ_SET,
                                                id: {pair_q, issue_q[SlotW]},
                                                bit_value: 1'b0,
                                                slot: issue_q[SlotW-1:0]};
        end
      end
    end
  end

  assign rebuild_tile_select      = select_q;
  assign rebuild_ingress_slot_req = vec_issue;

  for (genvar position = 0; position < Positions; position++) begin : g_result_position
    for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_result_chunk
      assign rebuild_lane_write[position][chunk] = state_q == REB_WRITE && !failed_q &&
          position_q == PositionW'(position) && members_q[chunk];
      assign rebuild_lane_drop[position][chunk]  = state_q == REB_WRITE && failed_q &&
          position_q == PositionW'(position) && members_q[chunk];
    end
  end

  logic unused_rsp;
  assign unused_rsp = ^{chunk_rsp[0].repair_busy, tile_q};

endmodule

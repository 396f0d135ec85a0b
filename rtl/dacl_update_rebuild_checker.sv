// ============================================================================
// dacl_update_rebuild_checker.sv : lane metadata rebuild port assertions
// ============================================================================

module dacl_update_rebuild_checker
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles = 12,
    parameter int unsigned FlightW  = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [NumTiles-1:0]                       select_q,
    input logic                                      issuing,
    input logic                                      vec_held_q,
    input logic [FlightW-1:0]                        flight_q,
    input logic                                      vec_issue,
    input logic                                      vec_take,
    input logic                                      walk_issue,
    input vec_req_t [NumTiles-1:0][TileChunks-1:0]   vec_req,

    // Command side of the tile ports
    input chunk_req_t [NumTiles-1:0][TileChunks-1:0] seq_chunk_req,
    input vec_req_t   [NumTiles-1:0][TileChunks-1:0] seq_vec_req,
    input logic       [NumTiles-1:0]                 tile_vec_take,
    input vec_rsp_t   [NumTiles-1:0][TileChunks-1:0] tile_vec_rsp
);

  localparam int unsigned CommandFlightW = 4;

  logic check_en_q;

  initial begin
    check_en_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_en_q <= 1'b0;
    end else begin
      check_en_q <= 1'b1;
    end
  end

  // Ports given up only with every read answered
  property p_release_drained;
    @(posedge clk) disable iff (!check_en_q)
      select_q != '0 ##1 select_q == '0 |-> flight_q == '0 && !vec_held_q;
  endproperty
  a_release_drained :
  assert property (p_release_drained);

  // Ports kept only to issue or drain
  property p_hold_needed;
    @(posedge clk) disable iff (!check_en_q)
      select_q != '0 && !issuing && flight_q == '0 && !vec_held_q |=> select_q == '0;
  endproperty
  a_hold_needed :
  assert property (p_hold_needed);

  // Vector request held until taken
  property p_vec_req_held;
    @(posedge clk) disable iff (!check_en_q)
      vec_issue && !vec_take |=> vec_issue && $stable(vec_req) && $stable(select_q);
  endproperty
  a_vec_req_held :
  assert property (p_vec_req_held);

  // Requests only on owned ports
  property p_issue_selected;
    @(posedge clk) disable iff (!check_en_q) walk_issue || vec_issue |-> select_q != '0;
  endproperty
  a_issue_selected :
  assert property (p_issue_selected);

  // ==========================================================================
  // Command reads around the handover
  // ==========================================================================

  // A chunk read is answered in the next cycle and vector operations in
  // order, so a command answer can only reach the rebuild while one is
  // counted here
  logic [NumTiles-1:0][TileChunks-1:0]                     command_read_q;
  logic [NumTiles-1:0][TileChunks-1:0][CommandFlightW-1:0] command_vec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_read_q <= '0;
      command_vec_q  <= '0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        for (int chunk = 0; chunk < TileChunks; chunk++) begin
          logic issued;
          logic answered;
          issued = !select_q[tile] && tile_vec_take[tile] &&
                   seq_vec_req[tile][chunk].op != VEC_NOP;
          answered = tile_vec_rsp[tile][chunk].valid && command_vec_q[tile][chunk] != '0;
          command_read_q[tile][chunk] <= !select_q[tile] && seq_chunk_req[tile][chunk].rd_en;
          command_vec_q[tile][chunk] <= command_vec_q[tile][chunk] +
                                        CommandFlightW'(issued) - CommandFlightW'(answered);
        end
      end
    end
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
    for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_chunk

      // No answer to a command read while the rebuild has the ports
      property p_no_command_answer;
        @(posedge clk) disable iff (!check_en_q)
          select_q[tile] |-> !command_read_q[tile][chunk] && command_vec_q[tile][chunk] == '0;
      endproperty
      a_no_command_answer :
      assert property (p_no_command_answer);

      // No command request is lost on the ports the rebuild has
      property p_command_idle_while_owned;
        @(posedge clk) disable iff (!check_en_q)
          select_q[tile] |-> !seq_chunk_req[tile][chunk].rd_en &&
                             !seq_chunk_req[tile][chunk].wr_en &&
                             seq_vec_req[tile][chunk].op == VEC_NOP;
      endproperty
      a_command_idle_while_owned :
      assert property (p_command_idle_while_owned);

      property p_command_flight_no_wrap;
        @(posedge clk) disable iff (!check_en_q) command_vec_q[tile][chunk] != '1;
      endproperty
      a_command_flight_no_wrap :
      assert property (p_command_flight_no_wrap);
    end
  end

  property p_flight_no_wrap;
    @(posedge clk) disable iff (!check_en_q) flight_q != '1;
  endproperty
  a_flight_no_wrap :
  assert property (p_flight_no_wrap);

endmodule

bind dacl_update_rebuild dacl_update_rebuild_checker #(
    .NumTiles (NumTiles),
    .FlightW  (FlightW)
) u_update_rebuild_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .select_q   (select_q),
    .issuing    (issuing),
    .vec_held_q (vec_held_q),
    .flight_q   (flight_q),
    .vec_issue  (vec_issue),
    .vec_take   (vec_take),
    .walk_issue    (walk_issue),
    .vec_req       (rebuild_tile_vec_req),
    .seq_chunk_req (seq_rebuild_chunk_req),
    .seq_vec_req   (seq_rebuild_vec_req),
    .tile_vec_take (tile_rebuild_vec_take),
    .tile_vec_rsp  (tile_rebuild_vec_rsp)
);

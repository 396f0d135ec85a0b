// ============================================================================
// dacl_scrubber_checker.sv : scrub request and pass assertions
// ============================================================================

module dacl_scrubber_checker
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           init_busy,
    input logic                           scrub_regs_pass_done,
    input scrub_req_t      [NumTiles-1:0] scrub_tile_req,
    input tile_scrub_rsp_t [NumTiles-1:0] tile_scrub_rsp,
    input scrub_req_t                     scrub_action_req,
    input scrub_rsp_t                     action_scrub_rsp,
    input scrub_req_t                     scrub_counter_req,
    input scrub_rsp_t                     counter_scrub_rsp,
    input scrub_req_t                     scrub_queue_req,
    input scrub_rsp_t                     queue_scrub_rsp,
    input scrub_req_t                     scrub_engine_req,
    input scrub_rsp_t                     engine_scrub_rsp,
    input logic                           scrub_ingress_slot_req
);

  localparam int unsigned Owners = 4;

  logic                    checks_on;
  scrub_req_t [Owners-1:0] owner_req;
  scrub_rsp_t [Owners-1:0] owner_rsp;
  logic                    tile_slot_table;

  // The initial value covers a clock edge seen at time zero, when random
  // initial state can hold this flop set before any reset
  initial begin
    checks_on = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  assign owner_req = {scrub_engine_req, scrub_queue_req, scrub_counter_req, scrub_action_req};
  assign owner_rsp = {engine_scrub_rsp, queue_scrub_rsp, counter_scrub_rsp, action_scrub_rsp};

  // ==========================================================================
  // Requests
  // ==========================================================================

  for (genvar owner = 0; owner < Owners; owner++) begin : g_owner
    assert_held :
    assert property (@(posedge clk) disable iff (!checks_on)
      owner_req[owner].valid && !owner_rsp[owner].done |=>
        owner_req[owner].valid && $stable(
        owner_req[owner].table_id
    ) && $stable(
        owner_req[owner].address
    ));

    assert_idle_in_init :
    assert property (@(posedge clk) disable iff (!checks_on) init_busy |-> !owner_req[owner].valid);
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
    assert_tile_held :
    assert property (@(posedge clk) disable iff (!checks_on)
      scrub_tile_req[tile].valid && !tile_scrub_rsp[tile].done |=>
        scrub_tile_req[tile].valid && $stable(
        scrub_tile_req[tile].address
    ));

    assert_tile_address :
    assert property (@(posedge clk) disable iff (!checks_on)
      scrub_tile_req[tile].valid |-> scrub_tile_req[tile].address[15:12] == 4'(tile));
  end

  // ==========================================================================
  // Slots and passes
  // ==========================================================================

  always_comb begin
    tile_slot_table = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      tile_slot_table |= scrub_tile_req[tile].valid &&
                         (scrub_tile_req[tile].table_id == TBL_CHUNK_L ||
                          scrub_tile_req[tile].table_id == TBL_VECTOR);
    end
  end

  assert_slot_for_tiles :
  assert property (@(posedge clk) disable iff (!checks_on)
    scrub_ingress_slot_req == tile_slot_table);

  assert_pass_pulse :
  assert property (@(posedge clk) disable iff (!checks_on)
    scrub_regs_pass_done |=> !scrub_regs_pass_done);

endmodule

bind dacl_scrubber dacl_scrubber_checker #(
    .NumTiles(NumTiles)
) u_scrubber_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_busy             (init_busy),
    .scrub_regs_pass_done  (scrub_regs_pass_done),
    .scrub_tile_req        (scrub_tile_req),
    .tile_scrub_rsp        (tile_scrub_rsp),
    .scrub_action_req      (scrub_action_req),
    .action_scrub_rsp      (action_scrub_rsp),
    .scrub_counter_req     (scrub_counter_req),
    .counter_scrub_rsp     (counter_scrub_rsp),
    .scrub_queue_req       (scrub_queue_req),
    .queue_scrub_rsp       (queue_scrub_rsp),
    .scrub_engine_req      (scrub_engine_req),
    .engine_scrub_rsp      (engine_scrub_rsp),
    .scrub_ingress_slot_req(scrub_ingress_slot_req)
);

// ============================================================================
// dacl_tile_checker.sv : tile port, scrub and initialization assertions
// ============================================================================

module dacl_tile_checker
  import dacl_pkg::*;
#(
    parameter int unsigned VectorChunks = TileChunks
) (
    input logic                           clk,
    input logic                           rst_n,
    input chunk_req_t [ VectorChunks-1:0] engine_tile_chunk_req,
    input logic                           tile_top_init_done,
    input logic                           tile_regs_inject_done,
    input logic                           report_correctable,
    input logic                           report_uncorrectable,
    input logic       [TileErrCountW-1:0] report_corrected_count,
    input logic       [TileErrCountW-1:0] report_uncorrectable_count,
    input scrub_req_t                     scrub_tile_req,
    input logic                           scrub_done
);

  logic checks_on;

  // Properties are gated by a flop so that rst_n stays a pure asynchronous
  // reset. The first cycle after reset goes unchecked.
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

  // ==========================================================================
  // Engine side
  // ==========================================================================

  for (genvar c = 0; c < VectorChunks; c++) begin : g_chunk
    assume_chunk_idle_during_init :
    assume property (@(posedge clk) disable iff (!checks_on)
      !tile_top_init_done |-> !engine_tile_chunk_req[c].wr_en && !engine_tile_chunk_req[c].rd_en);
  end

  // ==========================================================================
  // Tile side
  // ==========================================================================

  assert_init_done_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    tile_top_init_done |=> tile_top_init_done);

  assert_inject_done_pulse :
  assert property (@(posedge clk) disable iff (!checks_on)
    tile_regs_inject_done |=> !tile_regs_inject_done);

  assert_report_counted :
  assert property (@(posedge clk) disable iff (!checks_on)
    (report_correctable == (report_corrected_count != '0)) &&
    (report_uncorrectable == (report_uncorrectable_count != '0)));

  // ==========================================================================
  // Scrub port
  // ==========================================================================

  assume_scrub_req_held :
  assume property (@(posedge clk) disable iff (!checks_on)
    scrub_tile_req.valid && !scrub_done |=> scrub_tile_req.valid && $stable(
      scrub_tile_req
  ));

  assert_scrub_done_pulse :
  assert property (@(posedge clk) disable iff (!checks_on) scrub_done |=> !scrub_done);

  assert_scrub_done_requested :
  assert property (@(posedge clk) disable iff (!checks_on) scrub_done |-> $past(
      scrub_tile_req.valid
  ));

endmodule

bind dacl_tile dacl_tile_checker #(
    .VectorChunks(VectorChunks)
) u_tile_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .engine_tile_chunk_req     (engine_tile_chunk_req),
    .tile_top_init_done        (tile_top_init_done),
    .tile_regs_inject_done     (tile_regs_inject_done),
    .report_correctable        (tile_regs_err.correctable),
    .report_uncorrectable      (tile_regs_err.uncorrectable),
    .report_corrected_count    (tile_regs_err.corrected_count),
    .report_uncorrectable_count(tile_regs_err.uncorrectable_count),
    .scrub_tile_req            (scrub_tile_req),
    .scrub_done                (tile_scrub_rsp.done)
);

// ============================================================================
// dacl_chunk_table_checker.sv : chunk table repair assertions
// ============================================================================

module dacl_chunk_table_checker
  import dacl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic engine_write,
    input logic epoch_unit_resync_busy,
    input logic repair_write,
    input logic repair_stale,
    input logic repair_resync,
    input logic held_valid,
    input logic scrub_valid,
    input logic scrub_done
);

  logic checks_on;

  // Same reset gate as the tile checker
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

  assert_write_not_in_resync :
  assert property (@(posedge clk) disable iff (!checks_on)
    repair_write |-> !epoch_unit_resync_busy);

  assert_write_port_free :
  assert property (@(posedge clk) disable iff (!checks_on) repair_write |-> !engine_write);

  assert_write_not_stale :
  assert property (@(posedge clk) disable iff (!checks_on)
    repair_write |-> !repair_stale && !repair_resync);

  assert_held_only_in_resync :
  assert property (@(posedge clk) disable iff (!checks_on) held_valid |-> $past(
      epoch_unit_resync_busy
  ));

  assert_scrub_done_requested :
  assert property (@(posedge clk) disable iff (!checks_on) scrub_done |-> $past(scrub_valid));

endmodule

bind dacl_chunk_table dacl_chunk_table_checker u_chunk_table_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .engine_write          (engine_chunk_req.wr_en),
    .epoch_unit_resync_busy(epoch_unit_resync_busy),
    .repair_write          (repair_write),
    .repair_stale          (repair_stale_q),
    .repair_resync         (repair_resync_q),
    .held_valid            (held_valid_q),
    .scrub_valid           (scrub_valid),
    .scrub_done            (scrub_done)
);

// ============================================================================
// dacl_update_lane_meta_checker.sv : lane metadata port assertions
// ============================================================================

module dacl_update_lane_meta_checker (
    input logic clk,
    input logic rst_n,
    input logic meta_idle,
    input logic meta_resync,
    input logic meta_wr_en,
    input logic scrub_rd_en,
    input logic fix_write,
    input logic rebuild_write,
    input logic scrub_start,
    input logic scrub_active,
    input logic scrub_done
);

  logic checks_on;

  // Properties are gated by a flop so that rst_n stays a pure asynchronous
  // reset. The initial value covers a clock edge seen at time zero.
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
  // Port sharing
  // ==========================================================================

  assert_scrub_read_idle :
  assert property (@(posedge clk) disable iff (!checks_on) scrub_rd_en |-> meta_idle);

  assert_fix_alone :
  assert property (@(posedge clk) disable iff (!checks_on)
    fix_write |-> !meta_wr_en && !rebuild_write && !meta_resync);

  assert_rebuild_alone :
  assert property (@(posedge clk) disable iff (!checks_on)
    rebuild_write |-> !meta_wr_en && !meta_resync);

  // ==========================================================================
  // Scrub steps
  // ==========================================================================

  assume_scrub_start_free :
  assume property (@(posedge clk) disable iff (!checks_on) scrub_start |-> !scrub_active);

  assert_scrub_done_pulse :
  assert property (@(posedge clk) disable iff (!checks_on) scrub_done |=> !scrub_done);

endmodule

bind dacl_update_lane_meta dacl_update_lane_meta_checker u_meta_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .meta_idle     (meta_state_q == META_IDLE),
    .meta_resync   (meta_state_q == META_RESYNC),
    .meta_wr_en    (meta_wr_en),
    .scrub_rd_en   (scrub_rd_en),
    .fix_write     (fix_write),
    .rebuild_write (rebuild_write),
    .scrub_start   (lane_meta_scrub_start),
    .scrub_active  (scrub_active_q),
    .scrub_done    (meta_lane_scrub_done)
);

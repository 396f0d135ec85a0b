// ============================================================================
// dacl_prio_slice_checker.sv : tree lending and winner check assertions
// ============================================================================

module dacl_prio_slice_checker
  import dacl_pkg::*;
#(
    parameter int unsigned SliceSlots = Slots
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pipe_en,
    input logic [SliceSlots-1:0] match_p11,
    input logic                  rebuild_req,
    input logic                  rebuild_taken,
    input logic                  borrow_p16,
    input logic                  slot_req,
    input logic                  slot_grant,
    input logic                  winner_valid_p16,
    input logic                  winner_valid_p17,
    input logic                  bad_p17
);

  logic checks_on;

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
  // Tree lending
  // ==========================================================================

  assert_taken_on_empty_vector :
  assert property (@(posedge clk) disable iff (!checks_on)
    rebuild_taken |-> pipe_en && rebuild_req && (match_p11 == '0));

  assert_request_while_waiting :
  assert property (@(posedge clk) disable iff (!checks_on) slot_req |-> rebuild_req);

  assert_borrowed_winner_hidden :
  assert property (@(posedge clk) disable iff (!checks_on) borrow_p16 |-> !winner_valid_p16);

  // ==========================================================================
  // Winner check
  // ==========================================================================

  assert_bad_only_for_winner :
  assert property (@(posedge clk) disable iff (!checks_on) bad_p17 |-> winner_valid_p17);

  // A grant while the request is up ends the request
  assert_request_ends_on_grant :
  assert property (@(posedge clk) disable iff (!checks_on) slot_req && slot_grant |=> !slot_req);

endmodule

bind dacl_prio_slice dacl_prio_slice_checker #(
    .SliceSlots(SliceSlots)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .pipe_en         (pipe_en),
    .match_p11       (match_p11),
    .rebuild_req     (rebuild_req),
    .rebuild_taken   (rebuild_taken),
    .borrow_p16      (borrow_p16),
    .slot_req        (slice_ingress_slot_req),
    .slot_grant      (ingress_slice_slot_grant),
    .winner_valid_p16(slice_merge_valid_p16),
    .winner_valid_p17(winner_valid_p17),
    .bad_p17         (slice_merge_bad_p17)
);

// ============================================================================
// dacl_port_bounds_checker.sv : boundary list assertions
// ============================================================================

module dacl_port_bounds_checker
  import dacl_pkg::*;
#(
    parameter int unsigned ListBoundaries = Boundaries
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic [1:0][             1:0][ListBoundaries-1:0][PortW-1:0] bound_value_q,
    input logic [1:0][             1:0][ListBoundaries-1:0][      5:0] bound_check_q,
    input logic [1:0][             1:0][  BoundaryIdxW-1:0]            bound_count_q,
    input logic [1:0][             1:0][               4:0]            count_check_q,
    input logic [1:0][             1:0][  ListBoundaries:0]            record_poisoned_q,
    input logic [1:0][ListBoundaries:0]                                record_written,
    input logic                                                      epoch_unit_resync_busy,
    input logic                                                      write_back
);

  // Properties start one cycle after reset, where $past is defined. Gating
  // on this flop instead of disable iff keeps rst_n an asynchronous net. The
  // initial value covers a clock edge seen at time zero before any reset.
  logic past_valid_q;

  initial begin
    past_valid_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Table invariants
  // ==========================================================================

  // Sort order holds on lists whose every record carries its own check bits.
  // An injected data flip breaks it until the repair or the poison mark.
  logic [1:0][1:0][ListBoundaries:0] record_clean;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar f = 0; f < 2; f++) begin : g_field
      logic [ListBoundaries-1:0][5:0] expect_check;
      logic [               4:0]      expect_count_check;
      logic                           list_clean;

      for (genvar i = 0; i < ListBoundaries; i++) begin : g_enc
        dacl_secded_enc #(
            .DataW(PortW)
        ) u_enc (
            .data (bound_value_q[b][f][i]),
            .check(expect_check[i])
        );
      end

      dacl_secded_enc #(
          .DataW(BoundaryIdxW)
      ) u_count_enc (
          .data (bound_count_q[b][f]),
          .check(expect_count_check)
      );

      assign list_clean = expect_check == bound_check_q[b][f] &&
                          expect_count_check == count_check_q[b][f] &&
                          record_poisoned_q[b][f] == '0;

      for (genvar i = 0; i < ListBoundaries; i++) begin : g_clean
        assign record_clean[b][f][i] = expect_check[i] == bound_check_q[b][f][i] &&
                                       !record_poisoned_q[b][f][i];
      end
      assign record_clean[b][f][ListBoundaries] = expect_count_check == count_check_q[b][f] &&
                                                  !record_poisoned_q[b][f][ListBoundaries];

      // Boundary 0 never enters a list, since interval 0 always starts at 0
      assert_no_zero :
      assert property (@(posedge clk)
        past_valid_q && list_clean && bound_count_q[b][f] != '0 |-> bound_value_q[b][f][0] != '0);

      for (genvar i = 0; i + 1 < ListBoundaries; i++) begin : g_pair
        assert_sorted :
        assert property (@(posedge clk)
          past_valid_q && list_clean && BoundaryIdxW'(i + 1) < bound_count_q[b][f] |->
            bound_value_q[b][f][i] < bound_value_q[b][f][i+1]);
      end
    end
  end

  // Records unwritten since the resync hold one value in both banks, which
  // lets the repair restore either bank from the other
  for (genvar f = 0; f < 2; f++) begin : g_unwritten
    for (genvar i = 0; i < ListBoundaries; i++) begin : g_record
      assert_unwritten_equal :
      assert property (@(posedge clk)
        past_valid_q && !record_written[f][i] && record_clean[0][f][i] && record_clean[1][f][i] |->
          bound_value_q[0][f][i] == bound_value_q[1][f][i]);
    end
    assert_unwritten_count_equal :
    assert property (@(posedge clk)
      past_valid_q && !record_written[f][ListBoundaries] && record_clean[0][f][ListBoundaries] &&
        record_clean[1][f][ListBoundaries] |-> bound_count_q[0][f] == bound_count_q[1][f]);
  end

  // ==========================================================================
  // Repair port
  // ==========================================================================

  assert_repair_not_in_resync :
  assert property (@(posedge clk) past_valid_q && write_back |-> !epoch_unit_resync_busy);

endmodule

bind dacl_port_bounds dacl_port_bounds_checker #(
    .ListBoundaries(ListBoundaries)
) u_port_bounds_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .bound_value_q         (bound_value_q),
    .bound_check_q         (bound_check_q),
    .bound_count_q         (bound_count_q),
    .count_check_q         (count_check_q),
    .record_poisoned_q     (record_poisoned_q),
    .record_written        (record_written),
    .epoch_unit_resync_busy(epoch_unit_resync_busy),
    .write_back            (write_back)
);

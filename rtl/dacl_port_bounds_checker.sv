// ============================================================================
// dacl_port_bounds_checker.sv : boundary list assertions
// ============================================================================

module dacl_port_bounds_checker
  import dacl_pkg::*;
#(
    parameter int unsigned ListBoundaries = Boundaries
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic [1:0][1:0][ListBoundaries-1:0][PortW-1:0] bound_value_q,
    input logic [1:0][1:0][ListBoundaries-1:0][5:0]       bound_check_q,
    input logic [1:0][1:0][BoundaryIdxW-1:0]              bound_count_q,
    input logic [1:0][1:0][4:0]                           count_check_q,
    input logic [1:0][1:0][ListBoundaries:0]              record_poisoned_q,
    input logic [1:0][ListBoundaries:0]                   record_written,
    input logic                                           epoch_unit_resync_busy,
    input logic                                           write_back,
    input logic                                           port_bank,
    input logic                                           port_field,
    input logic                                           range_bounds_suspect_valid,
    input logic [ListBoundaries:0]                        range_bounds_suspect,
    input logic                                           bounds_range_suspect_busy,
    input logic                                           check_valid_q,
    input logic                                           check_bank_q,
    input logic                                           check_field_q,
    input logic [BoundaryIdxW-1:0]                        check_entry_q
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

  // ==========================================================================
  // Suspect records
  // ==========================================================================

  // Decode bound of the records that an engine offer hands to the repair
  // port. The bound holds even if the repair never takes them, because the
  // sweep reaches them. Every cycle outside a resync issues a repair or a
  // sweep read, and the repair hold allows one repair in four cycles, so 4k
  // such cycles carry at least 3k - 1 sweep reads with one resync among
  // them. The sweep reads every record of the four lists in SweepReads
  // reads, so k = ceil((SweepReads + 1) / 3) is enough. The last read is
  // decoded two cycles after its issue, at a count of 4k + 1, since the
  // count is zero in the cycle after the hand-off. Resync cycles are not
  // counted because neither the repair nor the sweep issues in them.
  localparam int unsigned Records = ListBoundaries + 1;
  localparam int unsigned SweepReads = 4 * Records;
  localparam int unsigned SuspectLimit = 4 * ((SweepReads + 3) / 3) + 1;

  logic [ListBoundaries:0] suspect_pending_q;
  logic                    suspect_bank_q;
  logic                    suspect_field_q;
  logic [ListBoundaries:0] suspect_decoded;
  logic [ListBoundaries:0] handed_decoded;
  logic [            15:0] suspect_cycles_q;

  // Decodes of the pending list, and of the list on the port at a hand-off
  always_comb begin
    for (int unsigned r = 0; r < Records; r++) begin
      suspect_decoded[r] = check_valid_q && check_bank_q == suspect_bank_q &&
                           check_field_q == suspect_field_q &&
                           check_entry_q == BoundaryIdxW'(r);
      handed_decoded[r]  = check_valid_q && check_bank_q == port_bank &&
                           check_field_q == port_field && check_entry_q == BoundaryIdxW'(r);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      suspect_pending_q <= '0;
      suspect_bank_q    <= 1'b0;
      suspect_field_q   <= 1'b0;
      suspect_cycles_q  <= '0;
    end else if (range_bounds_suspect_valid) begin
      suspect_pending_q <= range_bounds_suspect & ~handed_decoded;
      suspect_bank_q    <= port_bank;
      suspect_field_q   <= port_field;
      suspect_cycles_q  <= '0;
    end else begin
      suspect_pending_q <= suspect_pending_q & ~suspect_decoded;
      if ((suspect_pending_q != '0 || bounds_range_suspect_busy) && !epoch_unit_resync_busy &&
          suspect_cycles_q != '1) begin
        suspect_cycles_q <= suspect_cycles_q + 16'd1;
      end
    end
  end

  // Every suspect handed over reaches the decode stage within the bound
  assert_suspect_decoded :
  assert property (@(posedge clk)
    past_valid_q && suspect_pending_q != '0 |-> 32'(suspect_cycles_q) <= SuspectLimit);

  // The unit lets the engine offer again within the same bound
  assert_suspect_released :
  assert property (@(posedge clk)
    past_valid_q && bounds_range_suspect_busy |-> 32'(suspect_cycles_q) <= SuspectLimit);

endmodule

bind dacl_port_bounds dacl_port_bounds_checker #(
    .ListBoundaries(ListBoundaries)
) u_port_bounds_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .bound_value_q             (bound_value_q),
    .bound_check_q             (bound_check_q),
    .bound_count_q             (bound_count_q),
    .count_check_q             (count_check_q),
    .record_poisoned_q         (record_poisoned_q),
    .record_written            (record_written),
    .epoch_unit_resync_busy    (epoch_unit_resync_busy),
    .write_back                (write_back),
    .port_bank                 (port_bank),
    .port_field                (port_field),
    .range_bounds_suspect_valid(range_bounds_engine_valid && |range_bounds_suspect),
    .range_bounds_suspect      (range_bounds_suspect),
    .bounds_range_suspect_busy (bounds_range_suspect_busy),
    .check_valid_q             (check_valid_q),
    .check_bank_q              (check_addr_q.bank),
    .check_field_q             (check_addr_q.field),
    .check_entry_q             (check_addr_q.entry)
);

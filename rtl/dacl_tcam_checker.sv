// ============================================================================
// dacl_tcam_checker.sv : TCAM engine port and winner assertions
// ============================================================================

module dacl_tcam_checker
  import dacl_pkg::*;
#(
    parameter int unsigned TcamEntries = 64
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        pipe_en,
    input winner_t                                     tcam_resolve_winner_p16,
    input logic                                        content_wr,
    input logic                                        bank_wr,
    input logic            [   TcamIdxW-1:0]           wr_entry,
    input tcam_bank_bits_t [TcamEntries-1:0][1:0]      bank_bits_q,
    input logic            [TcamEntries-1:0][1:0][3:0] bank_check_q,
    input logic            [TcamEntries-1:0][1:0]      bits_poisoned_q,
    input logic            [TcamEntries-1:0]           bits_written,
    input logic                                        engine_tcam_rd_en,
    input logic            [   TcamIdxW-1:0]           engine_tcam_rd_entry,
    input logic                                        rsp_valid,
    input logic                                        read_wait_q,
    input logic                                        epoch_unit_resync,
    input logic                                        epoch_unit_resync_busy,
    input logic                                        op_write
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
  // Engine port
  // ==========================================================================

  // A read that does not wait is answered in the next cycle
  assert_rsp_timing :
  assert property (@(posedge clk)
    past_valid_q && $past(engine_tcam_rd_en) |-> rsp_valid != read_wait_q);

  assert_rsp_for_read :
  assert property (@(posedge clk)
    past_valid_q && rsp_valid |-> $past(engine_tcam_rd_en || read_wait_q));

  assert_read_not_while_waiting :
  assert property (@(posedge clk) past_valid_q && engine_tcam_rd_en |-> !read_wait_q);

  // Wait of a read in cycles, counted from the end of any resync
  localparam int unsigned ReadWaitMax = 8;

  logic [3:0] read_wait_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_count_q <= '0;
    end else if (!read_wait_q || epoch_unit_resync || epoch_unit_resync_busy) begin
      read_wait_count_q <= '0;
    end else if (read_wait_count_q != '1) begin
      read_wait_count_q <= read_wait_count_q + 4'd1;
    end
  end

  assert_read_wait_bound :
  assert property (@(posedge clk)
    past_valid_q && read_wait_q |-> 32'(read_wait_count_q) < ReadWaitMax);

  assert_entry_range :
  assert property (@(posedge clk)
    past_valid_q && (content_wr || bank_wr) |-> 32'(wr_entry) < TcamEntries);

  assert_read_range :
  assert property (@(posedge clk)
    past_valid_q && engine_tcam_rd_en |-> 32'(engine_tcam_rd_entry) < TcamEntries);

  // Content moves only under an entry that no bank can match
  assert_content_idle :
  assert property (@(posedge clk)
    past_valid_q && content_wr && 32'(wr_entry) < TcamEntries |->
      !bank_bits_q[wr_entry][0].valid && !bank_bits_q[wr_entry][1].valid);

  assert_write_not_in_resync :
  assert property (@(posedge clk) past_valid_q |-> !(epoch_unit_resync && (content_wr || bank_wr)));

  // Bank bits unwritten since the resync are the same in both banks
  for (genvar e = 0; e < TcamEntries; e++) begin : g_unwritten
    logic [1:0][3:0] expect_check;
    logic [1:0]      bits_clean;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      dacl_secded_enc #(
          .DataW($bits(tcam_bank_bits_t))
      ) u_enc (
          .data (bank_bits_q[e][b]),
          .check(expect_check[b])
      );

      assign bits_clean[b] = expect_check[b] == bank_check_q[e][b] && !bits_poisoned_q[e][b];
    end

    assert_unwritten_equal :
    assert property (@(posedge clk)
      past_valid_q && !bits_written[e] && bits_clean == 2'b11 |->
        bank_bits_q[e][0] == bank_bits_q[e][1]);
  end

  // ==========================================================================
  // Repair port
  // ==========================================================================

  assert_repair_not_in_resync :
  assert property (@(posedge clk)
    past_valid_q && op_write |-> !epoch_unit_resync_busy && !epoch_unit_resync);

  assert_repair_not_with_engine :
  assert property (@(posedge clk) past_valid_q && op_write |-> !content_wr && !bank_wr);

  // ==========================================================================
  // Winner
  // ==========================================================================

  assert_winner_rule :
  assert property (@(posedge clk)
    past_valid_q && tcam_resolve_winner_p16.hit |->
      tcam_resolve_winner_p16.rule_id >= RuleIdW'(TcamRuleBase) &&
      tcam_resolve_winner_p16.rule_id < RuleIdW'(TcamRuleBase + TcamEntries));

  assert_hold_on_stall :
  assert property (@(posedge clk) past_valid_q && !pipe_en |=> !past_valid_q || $stable(
      tcam_resolve_winner_p16
  ));

endmodule

bind dacl_tcam dacl_tcam_checker #(
    .TcamEntries(TcamEntries)
) u_tcam_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pipe_en                (pipe_en),
    .tcam_resolve_winner_p16(tcam_resolve_winner_p16),
    .content_wr             (engine_tcam_wr.content_wr),
    .bank_wr                (engine_tcam_wr.bank_wr),
    .wr_entry               (engine_tcam_wr.entry),
    .bank_bits_q            (bank_bits_q),
    .bank_check_q           (bank_check_q),
    .bits_poisoned_q        (bits_poisoned_q),
    .bits_written           (bits_written),
    .engine_tcam_rd_en      (engine_tcam_rd_en),
    .engine_tcam_rd_entry   (engine_tcam_rd_entry),
    .rsp_valid              (tcam_engine_rsp.valid),
    .read_wait_q            (read_wait_q),
    .epoch_unit_resync      (epoch_unit_resync),
    .epoch_unit_resync_busy (epoch_unit_resync_busy),
    .op_write               (op_write)
);

// ============================================================================
// dacl_regs_errors_checker.sv : error count and injection assertions
// ============================================================================

module dacl_regs_errors_checker
  import dacl_pkg::*;
#(
    parameter int unsigned ErrSources = 19
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  regs_errors_counts_clear,
    input logic                  regs_errors_inject_write,
    input logic [ErrSources-1:0] unit_regs_inject_done,
    input logic                  inject_armed,
    input logic [          15:0] corr_count_q,
    input logic [          15:0] uncorr_count_q
);

  logic check_en_q;

  // Same start rule as the register block checker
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

  // ==========================================================================
  // Injection
  // ==========================================================================

  a_disarm_on_done :
  assert property (@(posedge clk) disable iff (!check_en_q)
    |unit_regs_inject_done && !regs_errors_inject_write |=> !inject_armed);

  a_armed_only_by_write :
  assert property (@(posedge clk) disable iff (!check_en_q)
    !inject_armed ##1 inject_armed |-> $past(
      regs_errors_inject_write
  ));

  // ==========================================================================
  // Counts
  // ==========================================================================

  a_counts_never_drop :
  assert property (@(posedge clk) disable iff (!check_en_q)
    !regs_errors_counts_clear |=> corr_count_q >= $past(
      corr_count_q
  ) && uncorr_count_q >= $past(
      uncorr_count_q
  ));

endmodule

bind dacl_regs_errors dacl_regs_errors_checker #(
    .ErrSources(ErrSources)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_errors_counts_clear(regs_errors_counts_clear),
    .regs_errors_inject_write(regs_errors_inject_write),
    .unit_regs_inject_done   (unit_regs_inject_done),
    .inject_armed            (inject_q.armed),
    .corr_count_q            (corr_count_q),
    .uncorr_count_q          (uncorr_count_q)
);

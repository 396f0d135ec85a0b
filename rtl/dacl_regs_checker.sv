// ============================================================================
// dacl_regs_checker.sv : register block bus and interrupt assertions
// ============================================================================

module dacl_regs_checker
  import dacl_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_axil_awready,
    input logic                 s_axil_wready,
    input logic                 s_axil_arready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [          1:0] s_axil_bresp,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic [AxilDataW-1:0] s_axil_rdata,
    input logic [          1:0] s_axil_rresp,
    input logic                 irq,
    input logic                 regs_queue_push,
    input logic                 queue_regs_cmd_full,
    input logic                 regs_queue_cpl_pop,
    input logic                 queue_regs_cpl_valid,
    input logic                 write_fire,
    input logic                 write_cmd_push,
    input logic                 read_held_q,
    input logic [AxilAddrW-3:0] read_addr_q,
    input logic [IrqCauses-1:0] irq_status_q,
    input logic [IrqCauses-1:0] irq_mask_q
);

  logic check_en_q;

  // Checks start one cycle after reset, because Verilator rejects rst_n in
  // both an asynchronous reset and a disable clause
  // The initial value covers a clock edge seen at time zero, when random
  // initial state can hold this flop set before any reset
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
  // Bus
  // ==========================================================================

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!check_en_q)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!check_en_q)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_one_write_outstanding :
  assert property (@(posedge clk) disable iff (!check_en_q) write_fire |-> !s_axil_bvalid);

  a_write_ready_idle :
  assert property (@(posedge clk) disable iff (!check_en_q)
    s_axil_awready || s_axil_wready |-> !s_axil_bvalid);

  a_read_ready_idle :
  assert property (@(posedge clk) disable iff (!check_en_q) s_axil_arready |-> !s_axil_rvalid);

  a_read_okay :
  assert property (@(posedge clk) disable iff (!check_en_q)
    s_axil_rvalid |-> s_axil_rresp == 2'b00);

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!check_en_q)
    s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});

  a_version_constant :
  assert property (@(posedge clk) disable iff (!check_en_q)
    read_held_q && read_addr_q == RegVersion[AxilAddrW-1:2] |=>
      s_axil_rdata == {VersionMajor, VersionMinor});

  // ==========================================================================
  // Queues
  // ==========================================================================

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!check_en_q)
    regs_queue_push |-> !queue_regs_cmd_full && !irq_status_q[IrqCmdOverflow]);

  a_push_from_write :
  assert property (@(posedge clk) disable iff (!check_en_q) regs_queue_push |-> write_cmd_push);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!check_en_q)
    regs_queue_cpl_pop |-> queue_regs_cpl_valid);

  a_refused_push_overflows :
  assert property (@(posedge clk) disable iff (!check_en_q)
    write_cmd_push && !regs_queue_push |=> irq_status_q[IrqCmdOverflow]);

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  a_irq_from_causes :
  assert property (@(posedge clk) disable iff (!check_en_q) ##1 irq == $past(
      |(irq_status_q & irq_mask_q)
  ));

  a_completion_level :
  assert property (@(posedge clk) disable iff (!check_en_q)
    ##1 irq_status_q[IrqCompletion] == $past(
      queue_regs_cpl_valid
  ));

endmodule

bind dacl_regs dacl_regs_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wready       (s_axil_wready),
    .s_axil_arready      (s_axil_arready),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .irq                 (irq),
    .regs_queue_push     (regs_queue_push),
    .queue_regs_cmd_full (queue_regs_cmd_full),
    .regs_queue_cpl_pop  (regs_queue_cpl_pop),
    .queue_regs_cpl_valid(queue_regs_cpl_valid),
    .write_fire          (write_fire),
    .write_cmd_push      (write_cmd_push),
    .read_held_q         (read_held_q),
    .read_addr_q         (read_addr_q),
    .irq_status_q        (irq_status_q),
    .irq_mask_q          (irq_mask_q)
);

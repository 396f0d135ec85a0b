// ============================================================================
// dacl_gate_reset_tb.sv : reset from X check of the synthesized netlist
// ============================================================================

`timescale 1ns / 1ps

module dacl_gate_reset_tb
  import dacl_pkg::*;
;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 4000;
  localparam int InitLimit   = 3302;
  localparam int ReadLimit   = 64;

  localparam logic [AxilAddrW-1:0] StatusAddr = 12'h010;
  localparam int                   InitBusy   = 0;

  // ==========================================================================
  // Ports
  // ==========================================================================

  logic                 clk;
  logic                 rst_n;
  logic                 s_axis_hdr_tvalid;
  logic                 s_axis_hdr_tready;
  logic [HdrW-1:0]      s_axis_hdr_tdata;
  logic [HdrBytes-1:0]  s_axis_hdr_tkeep;
  logic                 s_axis_hdr_tlast;
  logic [HdrUserW-1:0]  s_axis_hdr_tuser;
  logic                 m_axis_res_tvalid;
  logic                 m_axis_res_tready;
  logic [ResultW-1:0]   m_axis_res_tdata;
  logic                 s_axil_awvalid;
  logic                 s_axil_awready;
  logic [AxilAddrW-1:0] s_axil_awaddr;
  logic [2:0]           s_axil_awprot;
  logic                 s_axil_wvalid;
  logic                 s_axil_wready;
  logic [AxilDataW-1:0] s_axil_wdata;
  logic [3:0]           s_axil_wstrb;
  logic                 s_axil_bvalid;
  logic                 s_axil_bready;
  logic [1:0]           s_axil_bresp;
  logic                 s_axil_arvalid;
  logic                 s_axil_arready;
  logic [AxilAddrW-1:0] s_axil_araddr;
  logic [2:0]           s_axil_arprot;
  logic                 s_axil_rvalid;
  logic                 s_axil_rready;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [1:0]           s_axil_rresp;
  logic                 irq;

  dacl_top u_top (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_hdr_tvalid (s_axis_hdr_tvalid),
    .s_axis_hdr_tready (s_axis_hdr_tready),
    .s_axis_hdr_tdata  (s_axis_hdr_tdata),
    .s_axis_hdr_tkeep  (s_axis_hdr_tkeep),
    .s_axis_hdr_tlast  (s_axis_hdr_tlast),
    .s_axis_hdr_tuser  (s_axis_hdr_tuser),
    .m_axis_res_tvalid (m_axis_res_tvalid),
    .m_axis_res_tready (m_axis_res_tready),
    .m_axis_res_tdata  (m_axis_res_tdata),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awprot     (s_axil_awprot),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arprot     (s_axil_arprot),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .irq               (irq)
  );

  // ==========================================================================
  // Clock and idle inputs
  // ==========================================================================

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    rst_n             = 1'b0;
    s_axis_hdr_tvalid = 1'b0;
    s_axis_hdr_tdata  = '0;
    s_axis_hdr_tkeep  = '0;
    s_axis_hdr_tlast  = 1'b0;
    s_axis_hdr_tuser  = '0;
    m_axis_res_tready = 1'b1;
    s_axil_awvalid    = 1'b0;
    s_axil_awaddr     = '0;
    s_axil_awprot     = '0;
    s_axil_wvalid     = 1'b0;
    s_axil_wdata      = '0;
    s_axil_wstrb      = '0;
    s_axil_bready     = 1'b1;
    s_axil_arvalid    = 1'b0;
    s_axil_araddr     = '0;
    s_axil_arprot     = '0;
    s_axil_rready     = 1'b1;
  end

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  wire [7:0] control = {
    s_axis_hdr_tready,
    m_axis_res_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  int failures = 0;

  task automatic check_known(input string phase, input int cycle);
    if (^control === 1'bx) begin
      failures++;
      if (failures <= 20) begin
        $display("FAIL %s cycle %0d: tready %b res_tvalid %b awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
                 phase, cycle, s_axis_hdr_tready, m_axis_res_tvalid, s_axil_awready,
                 s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq);
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int ready_cycle = -1;
  int read_cycle;
  logic [AxilDataW-1:0] status;

  initial begin
    // Reset with the clock running, outputs checked from the second edge
    @(posedge clk);
    for (int cycle = 1; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check_known("reset", cycle);
    end
    @(posedge clk);
    #1 rst_n = 1'b1;

    // Every cycle of the window, sampled just before the next edge
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_known("window", cycle);
      if (ready_cycle < 0 && s_axis_hdr_tready === 1'b1) begin
        ready_cycle = cycle;
      end
    end

    if (ready_cycle < 0) begin
      $display("FAIL s_axis_hdr_tready not high within %0d cycles of the reset release",
               CheckCycles);
      failures++;
    end else if (ready_cycle > InitLimit) begin
      $display("FAIL s_axis_hdr_tready high %0d cycles after the reset release, limit %0d",
               ready_cycle, InitLimit);
      failures++;
    end

    // STATUS read after the block is ready, checked every cycle
    @(negedge clk);
    s_axil_araddr  = StatusAddr;
    s_axil_arvalid = 1'b1;
    read_cycle     = 0;
    #1;
    while (s_axil_arready !== 1'b1 && read_cycle < ReadLimit) begin
      @(negedge clk);
      check_known("read", read_cycle);
      read_cycle++;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1 && read_cycle < ReadLimit) begin
      check_known("read", read_cycle);
      @(negedge clk);
      read_cycle++;
    end
    status = s_axil_rdata;
    check_known("read", read_cycle);
    @(negedge clk);
    check_known("after read", read_cycle + 1);

    if (read_cycle >= ReadLimit) begin
      $display("FAIL no STATUS read response within %0d cycles", ReadLimit);
      failures++;
    end else if (status[InitBusy] !== 1'b0) begin
      $display("FAIL STATUS %h after initialization, INIT_BUSY not clear", status);
      failures++;
    end

    if (failures != 0) begin
      $fatal(1, "gate reset check: %0d failures", failures);
    end
    $display("PASS gate reset check: %0d reset cycles, %0d cycles checked, ready after %0d, STATUS %h",
             ResetCycles, CheckCycles, ready_cycle, status);
    $finish;
  end

endmodule

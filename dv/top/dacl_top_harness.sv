// ============================================================================
// dacl_top_harness.sv : header and result FIFOs around dacl_top
// ============================================================================

module dacl_top_harness
  import dacl_pkg::*;
#(
  parameter int unsigned NumTiles    = 12,
  parameter int unsigned TcamEntries = 64,
  parameter int unsigned HdrDepthW   = 12,
  parameter int unsigned LogDepthW   = 13,
  parameter int unsigned GapW        = 16
) (
  input  logic                 clk,
  input  logic                 rst_n,

  // Host registers, passed through
  input  logic                 s_axil_awvalid,
  output logic                 s_axil_awready,
  input  logic [AxilAddrW-1:0] s_axil_awaddr,
  input  logic [2:0]           s_axil_awprot,
  input  logic                 s_axil_wvalid,
  output logic                 s_axil_wready,
  input  logic [AxilDataW-1:0] s_axil_wdata,
  input  logic [3:0]           s_axil_wstrb,
  output logic                 s_axil_bvalid,
  input  logic                 s_axil_bready,
  output logic [1:0]           s_axil_bresp,
  input  logic                 s_axil_arvalid,
  output logic                 s_axil_arready,
  input  logic [AxilAddrW-1:0] s_axil_araddr,
  input  logic [2:0]           s_axil_arprot,
  output logic                 s_axil_rvalid,
  input  logic                 s_axil_rready,
  output logic [AxilDataW-1:0] s_axil_rdata,
  output logic [1:0]           s_axil_rresp,

  output logic                 irq
);

  localparam int unsigned HdrDepth = 1 << HdrDepthW;
  localparam int unsigned LogDepth = 1 << LogDepthW;
  localparam int unsigned EntryW   = GapW + HdrUserW + HdrBytes + HdrW;

  // ==========================================================================
  // Testbench controls
  // ==========================================================================

  // Written by the testbench through VPI. They start idle, so a test that
  // drives only the host port sees an empty header FIFO and a result tready
  // that never stalls.
  logic [31:0] hdr_push_count /*verilator public_flat_rw*/;
  logic [31:0] hdr_accept_target /*verilator public_flat_rw*/;
  logic [31:0] res_count_target /*verilator public_flat_rw*/;
  logic [16:0] stall_threshold /*verilator public_flat_rw*/;
  logic [31:0] stall_seed /*verilator public_flat_rw*/;
  logic        hdr_accept_reached /*verilator public_flat_rw*/;
  logic        res_count_reached /*verilator public_flat_rw*/;

  initial begin
    hdr_push_count    = '0;
    hdr_accept_target = '0;
    res_count_target  = '0;
    stall_threshold   = '0;
    stall_seed        = '0;
  end

  // ==========================================================================
  // Streams of dacl_top
  // ==========================================================================

  logic                s_axis_hdr_tvalid /*verilator public_flat_rw*/;
  logic                s_axis_hdr_tready /*verilator public_flat_rw*/;
  logic [HdrW-1:0]     s_axis_hdr_tdata /*verilator public_flat_rw*/;
  logic [HdrBytes-1:0] s_axis_hdr_tkeep /*verilator public_flat_rw*/;
  logic                s_axis_hdr_tlast /*verilator public_flat_rw*/;
  logic [HdrUserW-1:0] s_axis_hdr_tuser /*verilator public_flat_rw*/;
  logic                m_axis_res_tvalid /*verilator public_flat_rw*/;
  logic                m_axis_res_tready /*verilator public_flat_rw*/;
  logic [ResultW-1:0]  m_axis_res_tdata /*verilator public_flat_rw*/;

  dacl_top #(
    .NumTiles    (NumTiles),
    .TcamEntries (TcamEntries)
  ) u_top (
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
  // Cycle counter
  // ==========================================================================

  // Counts every clock edge, reset or not, so that record cycles stay on
  // one time base across a mid-test reset.
  logic [31:0] cycle_count /*verilator public_flat_rw*/;

  initial cycle_count = '0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 32'd1;
  end

  // ==========================================================================
  // Header FIFO
  // ==========================================================================

  // The testbench writes entries {gap, tuser, tkeep, tdata} into hdr_entry_mem
  // and then raises hdr_push_count past them. An entry waits its gap in
  // cycles after it reaches the head before it is offered.
  logic [EntryW-1:0] hdr_entry_mem [HdrDepth] /*verilator public_flat_rw*/;
  logic [31:0]       hdr_accept_count /*verilator public_flat_rw*/;
  logic              hdr_gap_armed;
  logic [GapW-1:0]   hdr_gap_count;
  logic [EntryW-1:0] hdr_head;
  logic              hdr_pending;
  logic [GapW-1:0]   hdr_wait_left;
  logic              hdr_handshake;

  initial begin
    hdr_accept_count = '0;
    hdr_gap_armed    = 1'b0;
    hdr_gap_count    = '0;
  end

  assign hdr_head      = hdr_entry_mem[hdr_accept_count[HdrDepthW-1:0]];
  assign hdr_pending   = hdr_push_count != hdr_accept_count;
  assign hdr_wait_left = hdr_gap_armed ? hdr_gap_count : hdr_head[EntryW-1 -: GapW];

  assign s_axis_hdr_tvalid = hdr_pending && hdr_wait_left == '0;
  assign s_axis_hdr_tdata  = hdr_head[HdrW-1:0];
  assign s_axis_hdr_tkeep  = hdr_head[HdrW +: HdrBytes];
  assign s_axis_hdr_tuser  = hdr_head[HdrW + HdrBytes +: HdrUserW];
  assign s_axis_hdr_tlast  = 1'b1;
  assign hdr_handshake     = s_axis_hdr_tvalid && s_axis_hdr_tready && rst_n;

  always @(posedge clk) begin
    if (hdr_handshake) begin
      hdr_accept_count <= hdr_accept_count + 32'd1;
      hdr_gap_armed    <= 1'b0;
    end else if (hdr_pending && hdr_wait_left != '0) begin
      hdr_gap_count <= hdr_wait_left - GapW'(1);
      hdr_gap_armed <= 1'b1;
    end
  end

  // Cycle of every accepted header, by sequence number
  logic [31:0] hdr_cycle_mem [LogDepth] /*verilator public_flat_rw*/;

  always @(posedge clk) begin
    if (hdr_handshake) begin
      hdr_cycle_mem[hdr_accept_count[LogDepthW-1:0]] <= cycle_count;
    end
  end

  assign hdr_accept_reached = hdr_accept_count >= hdr_accept_target;

  // ==========================================================================
  // Result backpressure
  // ==========================================================================

  // tready is low in a cycle when the low 16 bits of an xorshift32 draw fall
  // below stall_threshold, so a threshold of 0 never stalls and 65536 always
  // does. The generator loads stall_seed on its first edge.
  logic [31:0] stall_lfsr;
  logic [31:0] stall_lfsr_next;
  logic [31:0] stall_cycle_count /*verilator public_flat_rw*/;
  logic        res_ready;
  logic        stall_draw;

  initial begin
    stall_lfsr        = '0;
    stall_cycle_count = '0;
    res_ready         = 1'b1;
  end

  always_comb begin
    stall_lfsr_next = stall_lfsr;
    stall_lfsr_next = stall_lfsr_next ^ (stall_lfsr_next << 13);
    stall_lfsr_next = stall_lfsr_next ^ (stall_lfsr_next >> 17);
    stall_lfsr_next = stall_lfsr_next ^ (stall_lfsr_next << 5);
  end

  assign stall_draw = {1'b0, stall_lfsr_next[15:0]} < stall_threshold;

  always @(posedge clk) begin
    if (stall_lfsr == '0) begin
      stall_lfsr <= stall_seed | 32'd1;
    end else begin
      stall_lfsr        <= stall_lfsr_next;
      res_ready         <= !stall_draw;
      stall_cycle_count <= stall_cycle_count + 32'(stall_draw);
    end
  end

  assign m_axis_res_tready = res_ready;

  // ==========================================================================
  // Result log
  // ==========================================================================

  logic [32+ResultW-1:0] res_log_mem [LogDepth] /*verilator public_flat_rw*/;
  logic [31:0]           res_count /*verilator public_flat_rw*/;
  logic                  res_handshake;

  initial res_count = '0;

  assign res_handshake = m_axis_res_tvalid && m_axis_res_tready && rst_n;

  always @(posedge clk) begin
    if (res_handshake) begin
      res_log_mem[res_count[LogDepthW-1:0]] <= {cycle_count, m_axis_res_tdata};
      res_count                             <= res_count + 32'd1;
    end
  end

  assign res_count_reached = res_count >= res_count_target;

endmodule

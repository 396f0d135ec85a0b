// ============================================================================
// dacl_elab_sizes.sv : 1, 3 and 12-tile tops for one elaboration
// ============================================================================

module dacl_elab_sizes
  import dacl_pkg::*;
#(
  parameter int unsigned Builds = 3
) (
  input  logic                 clk               [Builds],
  input  logic                 rst_n             [Builds],

  input  logic                 s_axis_hdr_tvalid [Builds],
  output logic                 s_axis_hdr_tready [Builds],
  input  logic [HdrW-1:0]      s_axis_hdr_tdata  [Builds],
  input  logic [HdrBytes-1:0]  s_axis_hdr_tkeep  [Builds],
  input  logic                 s_axis_hdr_tlast  [Builds],
  input  logic [HdrUserW-1:0]  s_axis_hdr_tuser  [Builds],

  output logic                 m_axis_res_tvalid [Builds],
  input  logic                 m_axis_res_tready [Builds],
  output logic [ResultW-1:0]   m_axis_res_tdata  [Builds],

  input  logic                 s_axil_awvalid    [Builds],
  output logic                 s_axil_awready    [Builds],
  input  logic [AxilAddrW-1:0] s_axil_awaddr     [Builds],
  input  logic [2:0]           s_axil_awprot     [Builds],
  input  logic                 s_axil_wvalid     [Builds],
  output logic                 s_axil_wready     [Builds],
  input  logic [AxilDataW-1:0] s_axil_wdata      [Builds],
  input  logic [3:0]           s_axil_wstrb      [Builds],
  output logic                 s_axil_bvalid     [Builds],
  input  logic                 s_axil_bready     [Builds],
  output logic [1:0]           s_axil_bresp      [Builds],
  input  logic                 s_axil_arvalid    [Builds],
  output logic                 s_axil_arready    [Builds],
  input  logic [AxilAddrW-1:0] s_axil_araddr     [Builds],
  input  logic [2:0]           s_axil_arprot     [Builds],
  output logic                 s_axil_rvalid     [Builds],
  input  logic                 s_axil_rready     [Builds],
  output logic [AxilDataW-1:0] s_axil_rdata      [Builds],
  output logic [1:0]           s_axil_rresp      [Builds],

  output logic                 irq               [Builds]
);

  localparam int unsigned BuildTiles [Builds] = '{1, 3, 12};

  for (genvar build = 0; build < Builds; build++) begin : g_build
    dacl_top #(
      .NumTiles (BuildTiles[build])
    ) u_top (
      .clk               (clk[build]),
      .rst_n             (rst_n[build]),
      .s_axis_hdr_tvalid (s_axis_hdr_tvalid[build]),
      .s_axis_hdr_tready (s_axis_hdr_tready[build]),
      .s_axis_hdr_tdata  (s_axis_hdr_tdata[build]),
      .s_axis_hdr_tkeep  (s_axis_hdr_tkeep[build]),
      .s_axis_hdr_tlast  (s_axis_hdr_tlast[build]),
      .s_axis_hdr_tuser  (s_axis_hdr_tuser[build]),
      .m_axis_res_tvalid (m_axis_res_tvalid[build]),
      .m_axis_res_tready (m_axis_res_tready[build]),
      .m_axis_res_tdata  (m_axis_res_tdata[build]),
      .s_axil_awvalid    (s_axil_awvalid[build]),
      .s_axil_awready    (s_axil_awready[build]),
      .s_axil_awaddr     (s_axil_awaddr[build]),
      .s_axil_awprot     (s_axil_awprot[build]),
      .s_axil_wvalid     (s_axil_wvalid[build]),
      .s_axil_wready     (s_axil_wready[build]),
      .s_axil_wdata      (s_axil_wdata[build]),
      .s_axil_wstrb      (s_axil_wstrb[build]),
      .s_axil_bvalid     (s_axil_bvalid[build]),
      .s_axil_bready     (s_axil_bready[build]),
      .s_axil_bresp      (s_axil_bresp[build]),
      .s_axil_arvalid    (s_axil_arvalid[build]),
      .s_axil_arready    (s_axil_arready[build]),
      .s_axil_araddr     (s_axil_araddr[build]),
      .s_axil_arprot     (s_axil_arprot[build]),
      .s_axil_rvalid     (s_axil_rvalid[build]),
      .s_axil_rready     (s_axil_rready[build]),
      .s_axil_rdata      (s_axil_rdata[build]),
      .s_axil_rresp      (s_axil_rresp[build]),
      .irq               (irq[build])
    );
  end

endmodule

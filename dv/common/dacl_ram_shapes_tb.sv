// ============================================================================
// dacl_ram_shapes_tb.sv : RAM wrappers in every tested shape
// ============================================================================

// The testbench drives the inputs of one shape and the clock, which every
// shape shares. The macro mapping is chosen for the whole build by
// dacl_macro_define.sv, so the shapes with and without macros are two builds.
module dacl_ram_shapes_tb;

  logic clk;

  // sp 39x300
  logic         sp_39x300_en;
  logic         sp_39x300_we;
  logic [  8:0] sp_39x300_addr;
  logic [ 38:0] sp_39x300_wdata;
  logic [ 38:0] sp_39x300_rdata;

  dacl_ram_sp #(
      .Width(39),
      .Depth(300)
  ) u_sp_39x300 (
      .clk  (clk),
      .en   (sp_39x300_en),
      .we   (sp_39x300_we),
      .addr (sp_39x300_addr),
      .wdata(sp_39x300_wdata),
      .rdata(sp_39x300_rdata)
  );

  // 1r1w 44x128
  logic         dual_44x128_wr_en;
  logic [  6:0] dual_44x128_wr_addr;
  logic [ 43:0] dual_44x128_wr_data;
  logic [ 43:0] dual_44x128_wr_mask;
  logic         dual_44x128_rd_en;
  logic [  6:0] dual_44x128_rd_addr;
  logic [ 43:0] dual_44x128_rd_data;

  dacl_ram_1r1w #(
      .Width(44),
      .Depth(128)
  ) u_1r1w_44x128 (
      .clk    (clk),
      .wr_en  (dual_44x128_wr_en),
      .wr_addr(dual_44x128_wr_addr),
      .wr_data(dual_44x128_wr_data),
      .wr_mask(dual_44x128_wr_mask),
      .rd_en  (dual_44x128_rd_en),
      .rd_addr(dual_44x128_rd_addr),
      .rd_data(dual_44x128_rd_data)
  );

`ifdef DACL_ASAP7_MACROS

  // sp 266x64
  logic         sp_266x64_en;
  logic         sp_266x64_we;
  logic [  5:0] sp_266x64_addr;
  logic [265:0] sp_266x64_wdata;
  logic [265:0] sp_266x64_rdata;

  dacl_ram_sp #(
      .Width(266),
      .Depth(64)
  ) u_sp_266x64 (
      .clk  (clk),
      .en   (sp_266x64_en),
      .we   (sp_266x64_we),
      .addr (sp_266x64_addr),
      .wdata(sp_266x64_wdata),
      .rdata(sp_266x64_rdata)
  );

  // sp 70x200
  logic         sp_70x200_en;
  logic         sp_70x200_we;
  logic [  7:0] sp_70x200_addr;
  logic [ 69:0] sp_70x200_wdata;
  logic [ 69:0] sp_70x200_rdata;

  dacl_ram_sp #(
      .Width(70),
      .Depth(200)
  ) u_sp_70x200 (
      .clk  (clk),
      .en   (sp_70x200_en),
      .we   (sp_70x200_we),
      .addr (sp_70x200_addr),
      .wdata(sp_70x200_wdata),
      .rdata(sp_70x200_rdata)
  );

  // 1r1w 88x200
  logic         dual_88x200_wr_en;
  logic [  7:0] dual_88x200_wr_addr;
  logic [ 87:0] dual_88x200_wr_data;
  logic [ 87:0] dual_88x200_wr_mask;
  logic         dual_88x200_rd_en;
  logic [  7:0] dual_88x200_rd_addr;
  logic [ 87:0] dual_88x200_rd_data;

  dacl_ram_1r1w #(
      .Width(88),
      .Depth(200)
  ) u_1r1w_88x200 (
      .clk    (clk),
      .wr_en  (dual_88x200_wr_en),
      .wr_addr(dual_88x200_wr_addr),
      .wr_data(dual_88x200_wr_data),
      .wr_mask(dual_88x200_wr_mask),
      .rd_en  (dual_88x200_rd_en),
      .rd_addr(dual_88x200_rd_addr),
      .rd_data(dual_88x200_rd_data)
  );
`else

  // sp 16x32
  logic         sp_16x32_en;
  logic         sp_16x32_we;
  logic [  4:0] sp_16x32_addr;
  logic [ 15:0] sp_16x32_wdata;
  logic [ 15:0] sp_16x32_rdata;

  dacl_ram_sp #(
      .Width(16),
      .Depth(32)
  ) u_sp_16x32 (
      .clk  (clk),
      .en   (sp_16x32_en),
      .we   (sp_16x32_we),
      .addr (sp_16x32_addr),
      .wdata(sp_16x32_wdata),
      .rdata(sp_16x32_rdata)
  );

  // 1r1w 12x16
  logic         dual_12x16_wr_en;
  logic [  3:0] dual_12x16_wr_addr;
  logic [ 11:0] dual_12x16_wr_data;
  logic [ 11:0] dual_12x16_wr_mask;
  logic         dual_12x16_rd_en;
  logic [  3:0] dual_12x16_rd_addr;
  logic [ 11:0] dual_12x16_rd_data;

  dacl_ram_1r1w #(
      .Width(12),
      .Depth(16)
  ) u_1r1w_12x16 (
      .clk    (clk),
      .wr_en  (dual_12x16_wr_en),
      .wr_addr(dual_12x16_wr_addr),
      .wr_data(dual_12x16_wr_data),
      .wr_mask(dual_12x16_wr_mask),
      .rd_en  (dual_12x16_rd_en),
      .rd_addr(dual_12x16_rd_addr),
      .rd_data(dual_12x16_rd_data)
  );

`endif

endmodule

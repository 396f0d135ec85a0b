// ============================================================================
// dacl_ram_1r1w_free.sv : one-read one-write RAM with unconstrained read data
// ============================================================================

// Stands in for dacl_ram_1r1w in proofs that never depend on stored data. The
// read data is free in every cycle, which covers every real RAM behaviour.
module dacl_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic [        Width-1:0] wr_mask,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data
);

  (* anyseq *) logic [Width-1:0] free_rd_data;

  assign rd_data = free_rd_data;

  logic unused_inputs;
  assign unused_inputs = ^{clk, wr_en, wr_addr, wr_data, wr_mask, rd_en, rd_addr};

endmodule

// ============================================================================
// dacl_ram_sp_free.sv : one-port RAM with unconstrained read data
// ============================================================================

// Stands in for dacl_ram_sp in proofs that never depend on stored data. The
// read data is free in every cycle, which covers every real RAM behaviour.
module dacl_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  (* anyseq *) logic [Width-1:0] free_rdata;

  assign rdata = free_rdata;

  logic unused_inputs;
  assign unused_inputs = ^{clk, en, we, addr, wdata};

endmodule

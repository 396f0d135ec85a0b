// ============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 fakeregfile_64x64 macro
// ============================================================================

// A read of the address being written in the same cycle returns the old
// word, because both ports sample on the same edge (wclk and rclk are tied
// together by the wrapper). wmask_in is a per-bit write enable. rdata_out is
// unknown after a cycle with ren_in low.
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

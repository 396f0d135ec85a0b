// ============================================================================
// dacl_reset_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module dacl_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  logic [1:0] release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[0], 1'b1};
    end
  end

  assign rst_n_sync = release_q[1];

endmodule

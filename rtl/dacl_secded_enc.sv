// ============================================================================
// dacl_secded_enc.sv : extended Hamming SECDED check-bit encoder
// ============================================================================

module dacl_secded_enc #(
    parameter int unsigned DataW = 64
) (
    input  logic [                          DataW-1:0] data,
    output logic [dacl_pkg::secded_check_w(DataW)-1:0] check
);

  localparam int unsigned CheckW = dacl_pkg::secded_check_w(DataW);
  localparam int unsigned ParityW = CheckW - 1;

  typedef logic [ParityW-1:0][DataW-1:0] cover_t;

  // Data bit j sits at the j-th codeword position that is not a power of two
  function automatic cover_t build_cover();
    cover_t      parity_cover;
    int unsigned position;
    parity_cover = '0;
    position     = 1;
    for (int unsigned j = 0; j < DataW; j++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      for (int unsigned i = 0; i < ParityW; i++) begin
        parity_cover[i][j] = ((position >> i) & 1) != 0;
      end
    end
    return parity_cover;
  endfunction

  localparam cover_t Cover = build_cover();

  logic [ParityW-1:0] parity;

  always_comb begin
    for (int unsigned i = 0; i < ParityW; i++) begin
      parity[i] = ^(data & Cover[i]);
    end
  end

  // Overall parity over data and Hamming bits
  assign check = {(^data) ^ (^parity), parity};

endmodule

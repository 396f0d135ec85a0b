// ============================================================================
// dacl_secded_dec.sv : extended Hamming SECDED checker and corrector
// ============================================================================

module dacl_secded_dec #(
    parameter int unsigned DataW = 64
) (
    input  logic [                          DataW-1:0] data,
    input  logic [dacl_pkg::secded_check_w(DataW)-1:0] check,
    output logic [                          DataW-1:0] data_corrected,
    output logic                                       single_error,
    output logic                                       double_error
);

  localparam int unsigned CheckW = dacl_pkg::secded_check_w(DataW);
  localparam int unsigned ParityW = CheckW - 1;
  localparam int unsigned CodeW = DataW + ParityW;

  typedef logic [DataW-1:0][ParityW-1:0] position_t;
  typedef logic [ParityW-1:0][DataW-1:0] cover_t;

  // ==========================================================================
  // Code layout
  // ==========================================================================

  function automatic position_t build_position();
    position_t   table_position;
    int unsigned position;
    position = 1;
    for (int unsigned j = 0; j < DataW; j++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      table_position[j] = ParityW'(position);
    end
    return table_position;
  endfunction

  function automatic cover_t build_cover(input position_t table_position);
    cover_t parity_cover;
    for (int unsigned i = 0; i < ParityW; i++) begin
      for (int unsigned j = 0; j < DataW; j++) begin
        parity_cover[i][j] = table_position[j][i];
      end
    end
    return parity_cover;
  endfunction

  localparam position_t Position = build_position();
  localparam cover_t Cover = build_cover(Position);

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  logic [ParityW-1:0] syndrome;
  logic               parity_odd;
  logic               syndrome_in_range;

  always_comb begin
    for (int unsigned i = 0; i < ParityW; i++) begin
      syndrome[i] = check[i] ^ (^(data & Cover[i]));
    end
  end

  assign parity_odd = (^data) ^ (^check);
  assign syndrome_in_range = 32'(syndrome) <= CodeW;

  // ==========================================================================
  // Correction
  // ==========================================================================

  // An odd parity with a syndrome past the last codeword position can only
  // come from three or more flips, so it is reported as uncorrectable.
  assign single_error = parity_odd && syndrome_in_range;
  assign double_error = (!parity_odd && (syndrome != '0)) || (parity_odd && !syndrome_in_range);

  always_comb begin
    for (int unsigned j = 0; j < DataW; j++) begin
      data_corrected[j] = data[j] ^ (parity_odd && (syndrome == Position[j]));
    end
  end

endmodule

// ============================================================================
// dacl_secded_tb.sv : SECDED encoder and decoder test harness
// ============================================================================

module dacl_secded_tb #(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = dacl_pkg::secded_check_w(DataW)
) (
    input  logic [       DataW-1:0] data,
    input  logic [DataW+CheckW-1:0] flip,
    output logic [      CheckW-1:0] check,
    output logic [       DataW-1:0] data_corrected,
    output logic                    single_error,
    output logic                    double_error
);

  logic [ DataW-1:0] stored_data;
  logic [CheckW-1:0] stored_check;

  dacl_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data (data),
      .check(check)
  );

  // Flip bits [DataW-1:0] hit data, the rest hit check bits
  assign stored_data  = data ^ flip[DataW-1:0];
  assign stored_check = check ^ flip[DataW+:CheckW];

  dacl_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .data          (stored_data),
      .check         (stored_check),
      .data_corrected(data_corrected),
      .single_error  (single_error),
      .double_error  (double_error)
  );

endmodule

// ============================================================================
// dacl_secded_widths_tb.sv : SECDED harnesses at every tested width
// ============================================================================

module dacl_secded_widths_tb;

  // Inputs of each width, written by the testbench
  logic [  5:0] data_6;
  logic [ 10:0] flip_6;
  logic [ 16:0] data_17;
  logic [ 22:0] flip_17;
  logic [ 38:0] data_39;
  logic [ 45:0] flip_39;
  logic [ 63:0] data_64;
  logic [ 71:0] flip_64;
  logic [265:0] data_266;
  logic [275:0] flip_266;

  dacl_secded_tb #(.DataW(6))   u_6   (.data(data_6),   .flip(flip_6),   .check(), .data_corrected(), .single_error(), .double_error());
  dacl_secded_tb #(.DataW(17))  u_17  (.data(data_17),  .flip(flip_17),  .check(), .data_corrected(), .single_error(), .double_error());
  dacl_secded_tb #(.DataW(39))  u_39  (.data(data_39),  .flip(flip_39),  .check(), .data_corrected(), .single_error(), .double_error());
  dacl_secded_tb #(.DataW(64))  u_64  (.data(data_64),  .flip(flip_64),  .check(), .data_corrected(), .single_error(), .double_error());
  dacl_secded_tb #(.DataW(266)) u_266 (.data(data_266), .flip(flip_266), .check(), .data_corrected(), .single_error(), .double_error());

endmodule

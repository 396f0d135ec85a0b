// ============================================================================
// dacl_counters_harness.sv : counter unit with a RAM preload port
// ============================================================================

module dacl_counters_harness
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles    = 12,
    parameter int unsigned TcamEntries = 64
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         pipe_en,
    input  winner_t      resolve_counter_winner_p19,
    input  pipe_tag_t    resolve_counter_tag_p19,
    input  logic         action_error_p19,
    input  counter_req_t engine_counter_req,
    output logic         counter_engine_req_take,
    output counter_rsp_t counter_engine_rsp,
    output logic         counter_top_init_done,
    input  err_inject_t  regs_unit_inject,
    output logic         counter_regs_inject_done,
    output err_report_t  counter_regs_err,
    input  scrub_req_t   scrub_counter_req,
    output scrub_rsp_t   counter_scrub_rsp,

    // Preload of one column with valid check bits, for saturation tests only
    input logic                  preload_en,
    input logic [   RuleIdW-1:0] preload_addr,
    input logic                  preload_column,
    input logic [ PktCountW-1:0] preload_packets,
    input logic [ByteCountW-1:0] preload_bytes
);

  localparam int unsigned ColumnW = 1 + ByteCountW + PktCountW;
  localparam int unsigned ColumnCheckW = secded_check_w(ColumnW);
  localparam int unsigned ColumnWordW = ColumnCheckW + ColumnW;

  // Error result flag of the slot at p19, brought to p21 as the action unit
  // delivers it
  logic action_error_p20;
  logic action_counter_error_p21;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_error_p20         <= 1'b0;
      action_counter_error_p21 <= 1'b0;
    end else if (pipe_en) begin
      action_error_p20         <= action_error_p19;
      action_counter_error_p21 <= action_error_p20;
    end
  end

  dacl_counters #(
      .NumTiles   (NumTiles),
      .TcamEntries(TcamEntries)
  ) u_counters (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pipe_en                   (pipe_en),
      .resolve_counter_winner_p19(resolve_counter_winner_p19),
      .resolve_counter_tag_p19   (resolve_counter_tag_p19),
      .action_counter_error_p21  (action_counter_error_p21),
      .engine_counter_req        (engine_counter_req),
      .counter_engine_req_take   (counter_engine_req_take),
      .counter_engine_rsp        (counter_engine_rsp),
      .counter_top_init_done     (counter_top_init_done),
      .regs_unit_inject          (regs_unit_inject),
      .counter_regs_inject_done  (counter_regs_inject_done),
      .counter_regs_err          (counter_regs_err),
      .scrub_counter_req         (scrub_counter_req),
      .counter_scrub_rsp         (counter_scrub_rsp)
  );

  logic [     ColumnW-1:0] preload_data;
  logic [ColumnCheckW-1:0] preload_check;

  assign preload_data = {1'b0, preload_bytes, preload_packets};

  dacl_secded_enc #(
      .DataW(ColumnW)
  ) u_preload_enc (
      .data (preload_data),
      .check(preload_check)
  );

  always @(posedge clk) begin
    if (preload_en) begin
      u_counters.u_ram.g_flops.mem[preload_addr][preload_column*ColumnWordW+:ColumnWordW] = {
        preload_check, preload_data
      };
    end
  end

endmodule

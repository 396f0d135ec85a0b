// ============================================================================
// dacl_action_format_harness.sv : closes the pipe_en loop for unit tests
// ============================================================================

module dacl_action_format_harness
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles    = 12,
    parameter int unsigned TcamEntries = 64
) (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      pipe_en,
    input  winner_t                   resolve_action_winner_p19,
    input  pipe_tag_t                 resolve_action_tag_p19,
    output logic                      m_axis_res_tvalid,
    input  logic                      m_axis_res_tready,
    output logic        [ResultW-1:0] m_axis_res_tdata,
    output logic                      action_epoch_retire,
    output logic                      action_epoch_retire_bank,
    input  action_wr_t                engine_action_wr,
    output logic                      action_engine_wr_take,
    input  logic                      engine_action_default_wr,
    input  action_t                   engine_action_default,
    input  logic                      epoch_unit_resync,
    input  logic                      epoch_unit_shadow_bank,
    output logic                      action_top_init_done,
    output logic                      action_regs_lookup_error,
    output logic                      action_counter_error_p21,
    input  err_inject_t               regs_unit_inject,
    output logic                      action_regs_inject_done,
    output err_report_t               action_regs_err,
    input  scrub_req_t                scrub_action_req,
    output scrub_rsp_t                action_scrub_rsp
);

  dacl_action_format #(
      .NumTiles   (NumTiles),
      .TcamEntries(TcamEntries)
  ) u_action_format (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_en                  (pipe_en),
      .resolve_action_winner_p19(resolve_action_winner_p19),
      .resolve_action_tag_p19   (resolve_action_tag_p19),
      .m_axis_res_tvalid        (m_axis_res_tvalid),
      .m_axis_res_tready        (m_axis_res_tready),
      .m_axis_res_tdata         (m_axis_res_tdata),
      .action_unit_pipe_en      (pipe_en),
      .action_epoch_retire      (action_epoch_retire),
      .action_epoch_retire_bank (action_epoch_retire_bank),
      .engine_action_wr         (engine_action_wr),
      .action_engine_wr_take    (action_engine_wr_take),
      .engine_action_default_wr (engine_action_default_wr),
      .engine_action_default    (engine_action_default),
      .epoch_unit_resync        (epoch_unit_resync),
      .epoch_unit_shadow_bank   (epoch_unit_shadow_bank),
      .action_top_init_done     (action_top_init_done),
      .action_regs_lookup_error (action_regs_lookup_error),
      .action_counter_error_p21 (action_counter_error_p21),
      .regs_unit_inject         (regs_unit_inject),
      .action_regs_inject_done  (action_regs_inject_done),
      .action_regs_err          (action_regs_err),
      .scrub_action_req         (scrub_action_req),
      .action_scrub_rsp         (action_scrub_rsp)
  );

endmodule

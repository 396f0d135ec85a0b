// ============================================================================
// dacl_formal_sva_tb.sv : random traffic for the concurrent property twins
// ============================================================================

module dacl_formal_sva_tb
  import dacl_pkg::*;
#(
    parameter int unsigned Cycles = 100000
);

  localparam int unsigned MarkBit = EpochW - 1;
  localparam int unsigned FlightMax = 40;
  localparam int unsigned ResyncMax = 24;
  localparam int unsigned PhaseCycles = 500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ==========================================================================
  // Action unit
  // ==========================================================================

  logic                      pipe_en;
  winner_t                   winner_p19;
  pipe_tag_t                 tag_p19;
  logic                      m_axis_res_tvalid;
  logic                      m_axis_res_tready;
  logic        [ResultW-1:0] m_axis_res_tdata;
  logic                      action_epoch_retire;
  logic                      action_epoch_retire_bank;
  action_wr_t                engine_action_wr;
  logic                      action_engine_wr_take;
  logic                      engine_action_default_wr;
  action_t                   engine_action_default;
  logic                      action_top_init_done;
  logic                      action_regs_lookup_error;
  err_inject_t               regs_unit_inject;
  logic                      action_regs_inject_done;
  err_report_t               action_regs_err;

  dacl_action_format #(
      .NumTiles   (1),
      .TcamEntries(1)
  ) u_action_format (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_en                  (pipe_en),
      .resolve_action_winner_p19(winner_p19),
      .resolve_action_tag_p19   (tag_p19),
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
      .epoch_unit_resync        (1'b0),
      .epoch_unit_shadow_bank   (1'b1),
      .action_top_init_done     (action_top_init_done),
      .action_regs_lookup_error (action_regs_lookup_error),
      .regs_unit_inject         (regs_unit_inject),
      .action_regs_inject_done  (action_regs_inject_done),
      .action_regs_err          (action_regs_err),
      .scrub_action_req         ('0),
      .action_scrub_rsp         ()
  );

  // ==========================================================================
  // Epoch controller
  // ==========================================================================

  logic              commit_req;
  logic              commit_done;
  logic [EpochW-1:0] commit_epoch;
  logic [  SeqW-1:0] commit_seq;
  logic [EpochW-1:0] active_epoch;
  logic              flip;
  logic              flip_done;
  logic              accept;
  logic              accept_bank;
  logic              retire;
  logic              retire_bank;
  logic              resync_start;
  logic              resync_done;
  logic              unit_resync;
  logic              shadow_bank;
  logic              busy;

  dacl_epoch_ctrl u_epoch_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_epoch_commit_req  (commit_req),
      .epoch_engine_commit_done (commit_done),
      .epoch_engine_commit_epoch(commit_epoch),
      .epoch_engine_commit_seq  (commit_seq),
      .epoch_ingress_active     (active_epoch),
      .epoch_ingress_flip       (flip),
      .ingress_epoch_flip_done  (flip_done),
      .ingress_epoch_flip_seq   (SeqW'(17)),
      .ingress_epoch_accept     (accept),
      .ingress_epoch_accept_bank(accept_bank),
      .action_epoch_retire      (retire),
      .action_epoch_retire_bank (retire_bank),
      .epoch_engine_resync_start(resync_start),
      .engine_epoch_resync_done (resync_done),
      .resolve_epoch_resync_busy(1'b0),
      .epoch_unit_resync        (unit_resync),
      .epoch_unit_resync_busy   (),
      .epoch_unit_shadow_bank   (shadow_bank),
      .epoch_regs_busy          (busy)
  );

  // ==========================================================================
  // Stimulus state
  // ==========================================================================

  int unsigned cycle;
  int unsigned ready_percent;
  int unsigned accept_percent;
  int unsigned retire_percent;
  bit          token_pending;
  bit          flight         [$];
  bit          resync_pending;
  int unsigned resync_wait;
  int unsigned tokens_out;
  int unsigned deep_tokens;
  int unsigned commits;
  int unsigned waited_drains;
  int unsigned stalls;

  result_t     result_out;

  assign result_out = result_t'(m_axis_res_tdata);

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Observations at the rising edge see the values of the ending cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axis_res_tvalid && m_axis_res_tready && result_out.epoch[MarkBit]) begin
        token_pending = 1'b0;
        tokens_out++;
        if (u_action_format.u_order_sva.held_q >= 4'd4) begin
          deep_tokens++;
        end
      end
      if (!pipe_en) begin
        stalls++;
      end
      if (accept) begin
        flight.push_back(accept_bank);
      end
      if (retire) begin
        void'(flight.pop_front());
      end
      if (resync_start) begin
        resync_pending = 1'b1;
        resync_wait    = 1 + $urandom % ResyncMax;
        if (u_epoch_ctrl.u_drain_sva.busy_age_q > 4) begin
          waited_drains++;
        end
      end
      if (commit_done) begin
        commits++;
      end
      flip_done <= flip;
    end else begin
      flip_done <= 1'b0;
    end
  end

  // Inputs change at the falling edge
  always @(negedge clk) begin
    cycle++;
    if (cycle % PhaseCycles == 0) begin
      ready_percent  = 10 + $urandom % 91;
      accept_percent = $urandom % 100;
      retire_percent = 5 + $urandom % 96;
    end

    // Action unit inputs
    winner_p19             = winner_t'({$urandom, $urandom});
    tag_p19                = pipe_tag_t'({$urandom, $urandom});
    tag_p19.hdr_valid      = chance(80);
    tag_p19.epoch[MarkBit] = 1'b0;
    if (tag_p19.hdr_valid && pipe_en && !token_pending && chance(20)) begin
      tag_p19.epoch[MarkBit] = 1'b1;
      token_pending          = 1'b1;
    end
    engine_action_wr         = action_wr_t'({$urandom, $urandom});
    engine_action_wr.valid   = chance(10);
    engine_action_default_wr = chance(2);
    engine_action_default    = action_t'($urandom);
    regs_unit_inject         = '0;
    m_axis_res_tready        = chance(ready_percent);

    // Epoch controller inputs
    accept                   = chance(accept_percent) && flight.size() < FlightMax;
    accept_bank              = active_epoch[0];
    retire                   = chance(retire_percent) && flight.size() != 0;
    retire_bank              = flight.size() != 0 ? flight[0] : 1'b0;
    resync_done              = 1'b0;
    if (resync_pending) begin
      resync_wait--;
      if (resync_wait == 0) begin
        resync_done    = 1'b1;
        resync_pending = 1'b0;
      end
    end
    if (!commit_req && chance(3)) begin
      commit_req = 1'b1;
    end else if (commit_req && commit_done) begin
      commit_req = 1'b0;
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    ready_percent  = 70;
    accept_percent = 50;
    retire_percent = 50;
    commit_req     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("tokens %0d deep %0d commits %0d waited_drains %0d stalls %0d", tokens_out,
             deep_tokens, commits, waited_drains, stalls);
    if (tokens_out < 100 || deep_tokens == 0 || commits < 20 || waited_drains == 0 ||
        stalls == 0) begin
      $fatal(1, "twin run too thin to exercise the properties");
    end
    $display("TWINS PASS");
    $finish;
  end

endmodule

// ============================================================================
// dacl_ingress_checker.sv : ingress stream and slot assertions
// ============================================================================

module dacl_ingress_checker
  import dacl_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                pipe_en,
    input logic                init_busy,
    input logic                s_axis_hdr_tvalid,
    input logic                s_axis_hdr_tready,
    input logic [    HdrW-1:0] s_axis_hdr_tdata,
    input logic [HdrBytes-1:0] s_axis_hdr_tkeep,
    input logic [HdrUserW-1:0] s_axis_hdr_tuser,
    input logic                tag_p0_hdr_valid,
    input logic                tag_p0_maint_valid,
    input logic                engine_ingress_slot_req,
    input logic                ingress_engine_slot_grant,
    input logic                scrub_ingress_slot_req,
    input logic                ingress_scrub_slot_grant,
    input logic [        15:0] regs_ingress_scrub_guard,
    input logic                ingress_epoch_accept,
    input logic [    SeqW-1:0] ingress_regs_hdr_seq
);

  logic       checks_on;
  logic [2:0] grant_recent;

  // Properties are gated by a flop so that rst_n stays a pure asynchronous
  // reset. The first cycle after reset goes unchecked.
  // The initial value covers a clock edge seen at time zero, when random
  // initial state can hold this flop set before any reset
  initial begin
    checks_on = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // Slot grants of the last three enabled cycles, kept apart from the design

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_recent <= '0;
    end else if (pipe_en) begin
      grant_recent <= {grant_recent[1:0], ingress_engine_slot_grant || ingress_scrub_slot_grant};
    end
  end

  // ==========================================================================
  // Header stream
  // ==========================================================================

  // The source must hold a beat until it is taken
  assume_tvalid_held :
  assume property (@(posedge clk) disable iff (!checks_on)
    s_axis_hdr_tvalid && !s_axis_hdr_tready |=> s_axis_hdr_tvalid);

  assume_beat_held :
  assume property (@(posedge clk) disable iff (!checks_on)
    s_axis_hdr_tvalid && !s_axis_hdr_tready |=>
      $stable(
      s_axis_hdr_tdata
  ) && $stable(
      s_axis_hdr_tkeep
  ) && $stable(
      s_axis_hdr_tuser
  ));

  assert_ready_init :
  assert property (@(posedge clk) disable iff (!checks_on) init_busy |-> !s_axis_hdr_tready);

  assert_ready_stall :
  assert property (@(posedge clk) disable iff (!checks_on) !pipe_en |-> !s_axis_hdr_tready);

  assert_ready_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_engine_slot_grant |-> !s_axis_hdr_tready);

  // ==========================================================================
  // Slot grants
  // ==========================================================================

  assert_grant_requested :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_engine_slot_grant |->
      engine_ingress_slot_req && pipe_en && !init_busy);

  assert_grant_spacing :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_engine_slot_grant && s_axis_hdr_tvalid |-> grant_recent == '0);

  assert_scrub_grant_requested :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_scrub_slot_grant |->
      scrub_ingress_slot_req && !engine_ingress_slot_req && pipe_en && !init_busy);

  assert_scrub_grant_spacing :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_scrub_slot_grant && s_axis_hdr_tvalid |-> grant_recent == '0);

  assert_scrub_guard_off :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_scrub_slot_grant && regs_ingress_scrub_guard == '0 |-> !s_axis_hdr_tvalid);

  assert_ready_scrub_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_scrub_slot_grant |-> !s_axis_hdr_tready);

  assert_p0_exclusive :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(tag_p0_hdr_valid && tag_p0_maint_valid));

  // ==========================================================================
  // Sequence number
  // ==========================================================================

  assert_accept_handshake :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_epoch_accept == (s_axis_hdr_tvalid && s_axis_hdr_tready));

  assert_seq_step :
  assert property (@(posedge clk) disable iff (!checks_on) ingress_regs_hdr_seq == $past(
      ingress_regs_hdr_seq
  ) + SeqW'($past(
      ingress_epoch_accept
  )));

endmodule

bind dacl_ingress dacl_ingress_checker u_ingress_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .pipe_en                  (pipe_en),
    .init_busy                (init_busy),
    .s_axis_hdr_tvalid        (s_axis_hdr_tvalid),
    .s_axis_hdr_tready        (s_axis_hdr_tready),
    .s_axis_hdr_tdata         (s_axis_hdr_tdata),
    .s_axis_hdr_tkeep         (s_axis_hdr_tkeep),
    .s_axis_hdr_tuser         (s_axis_hdr_tuser),
    .tag_p0_hdr_valid         (ingress_extract_tag_p0.hdr_valid),
    .tag_p0_maint_valid       (ingress_extract_tag_p0.maint_valid),
    .engine_ingress_slot_req  (engine_ingress_slot_req),
    .ingress_engine_slot_grant(ingress_engine_slot_grant),
    .scrub_ingress_slot_req   (scrub_ingress_slot_req),
    .ingress_scrub_slot_grant (ingress_scrub_slot_grant),
    .regs_ingress_scrub_guard (regs_ingress_scrub_guard),
    .ingress_epoch_accept     (ingress_epoch_accept),
    .ingress_regs_hdr_seq     (ingress_regs_hdr_seq)
);

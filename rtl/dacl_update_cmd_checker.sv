// ============================================================================
// dacl_update_cmd_checker.sv : command unit hand-off assertions
// ============================================================================

module dacl_update_cmd_checker
  import dacl_pkg::*;
  import dacl_update_pkg::*;
  import dacl_update_lane_pkg::RereadRounds;
(
    input logic         clk,
    input logic         rst_n,
    input logic         vector_start,
    input logic         vector_done,
    input logic         tcam_start,
    input logic         tcam_done,
    input logic         bound_start,
    input logic         bound_done,
    input logic         profile_start,
    input logic         profile_done,
    input lane_strobe_t cmd_strobe,
    input lane_strobe_t vector_strobe,
    input lane_strobe_t bound_strobe,
    input lane_strobe_t profile_strobe,
    input logic [3:0]   seq_start_valid,
    input record_wr_t   cmd_record_wr,
    input record_wr_t   vector_record_wr,
    input record_wr_t   profile_record_wr,
    input bound_req_t   cmd_range_req,
    input bound_req_t   bound_range_req,
    input logic         cpl_push,
    input cpl_head_t    cpl_head,
    input logic         engine_busy,
    input logic         lane_read,
    input logic         seq_rsp,
    input logic         lanes_reread
);

  // ==========================================================================
  // Check enable
  // ==========================================================================

  // Checks start one cycle after reset. The initial value covers a clock edge
  // seen at time zero, when random initial state can hold this flop set
  logic check_en_q;

  initial begin
    check_en_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_en_q <= 1'b0;
    end else begin
      check_en_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Running unit
  // ==========================================================================

  // One bit per command unit, set from its start to its done
  logic [3:0] running_q;
  logic [3:0] start;
  logic [3:0] done;

  assign start = {profile_start, bound_start, tcam_start, vector_start};
  assign done  = {profile_done, bound_done, tcam_done, vector_done};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else begin
      running_q <= (running_q | start) & ~done;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  property p_one_start;
    @(posedge clk) disable iff (!check_en_q) $onehot0(start);
  endproperty
  a_one_start :
  assert property (p_one_start);

  // A unit starts only while no unit runs, and is done only while it runs
  property p_start_when_idle;
    @(posedge clk) disable iff (!check_en_q) start != '0 |-> running_q == '0;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_done_when_running;
    @(posedge clk) disable iff (!check_en_q) (done & ~running_q) == '0;
  endproperty
  a_done_when_running :
  assert property (p_done_when_running);

  // The merges in the engine are ORs, so at most one source may drive each
  property p_one_strobe_source;
    @(posedge clk) disable iff (!check_en_q)
      $onehot0({cmd_strobe != '0, vector_strobe != '0, bound_strobe != '0,
                profile_strobe != '0});
  endproperty
  a_one_strobe_source :
  assert property (p_one_strobe_source);

  property p_one_seq_start;
    @(posedge clk) disable iff (!check_en_q)
      $onehot0(seq_start_valid);
  endproperty
  a_one_seq_start :
  assert property (p_one_seq_start);

  property p_one_record_writer;
    @(posedge clk) disable iff (!check_en_q)
      $onehot0({cmd_record_wr.wr_en, vector_record_wr.wr_en, profile_record_wr.wr_en});
  endproperty
  a_one_record_writer :
  assert property (p_one_record_writer);

  // A source that is not writing drives zero, so the OR keeps the other
  property p_idle_sources_zero;
    @(posedge clk) disable iff (!check_en_q)
      (!cmd_record_wr.wr_en -> cmd_record_wr == '0) &&
      (!vector_record_wr.wr_en -> vector_record_wr == '0) &&
      (!profile_record_wr.wr_en -> profile_record_wr == '0) &&
      (!cmd_range_req.valid -> cmd_range_req == '0) &&
      (!bound_range_req.valid -> bound_range_req == '0);
  endproperty
  a_idle_sources_zero :
  assert property (p_idle_sources_zero);

  property p_one_range_request;
    @(posedge clk) disable iff (!check_en_q) !(cmd_range_req.valid && bound_range_req.valid);
  endproperty
  a_one_range_request :
  assert property (p_one_range_request);

  // Only a commit that flipped the epoch waits for the resync. Every other
  // completion, a refused commit included, is pushed with the engine idle
  property p_idle_after_cpl;
    @(posedge clk) disable iff (!check_en_q)
      cpl_push && !(cpl_head.opcode == OP_COMMIT && cpl_head.status == ST_DONE) |->
        !engine_busy;
  endproperty
  a_idle_after_cpl :
  assert property (p_idle_after_cpl);

  // ==========================================================================
  // Re-reads of kept walk words
  // ==========================================================================

  // Rounds of the running insert or purge
  logic [2:0] rounds_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rounds_q <= '0;
    end else if (vector_start) begin
      rounds_q <= '0;
    end else if (vector_strobe.reread && rounds_q != '1) begin
      rounds_q <= rounds_q + 3'd1;
    end
  end

  // A command never walks again and makes at most two rounds
  property p_rounds_bounded;
    @(posedge clk) disable iff (!check_en_q)
      vector_strobe.reread |-> 32'(rounds_q) < RereadRounds && !vector_strobe.load;
  endproperty
  a_rounds_bounded :
  assert property (p_rounds_bounded);

  property p_one_walk;
    @(posedge clk) disable iff (!check_en_q)
      vector_strobe.load |-> rounds_q == '0;
  endproperty
  a_one_walk :
  assert property (p_one_walk);

  // A lane reads a kept word only while no pass reads, so the answer of the
  // next cycle is its own
  property p_lane_read_alone;
    @(posedge clk) disable iff (!check_en_q) lane_read |=> !seq_rsp;
  endproperty
  a_lane_read_alone :
  assert property (p_lane_read_alone);

  // Every kept word is final before the vector phase
  property p_none_kept_at_vector;
    @(posedge clk) disable iff (!check_en_q) vector_strobe.vec_start |-> !lanes_reread;
  endproperty
  a_none_kept_at_vector :
  assert property (p_none_kept_at_vector);

  logic unused_bits;
  assign unused_bits = ^{cpl_head.valid, cpl_head.reserved_hi, cpl_head.rule_id,
                         cpl_head.reserved_mid, cpl_head.reserved_lo};

endmodule

bind dacl_update_engine dacl_update_cmd_checker u_update_cmd_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .vector_start      (vector_start),
    .vector_done       (vector_done),
    .tcam_start        (tcam_start),
    .tcam_done         (tcam_done),
    .bound_start       (bound_start),
    .bound_done        (bound_done),
    .profile_start     (profile_start),
    .profile_done      (profile_done),
    .cmd_strobe        (cmd_strobe),
    .vector_strobe     (vector_strobe),
    .bound_strobe      (bound_strobe),
    .profile_strobe    (profile_strobe),
    .seq_start_valid   ({cmd_seq_start.valid, vector_seq_start.valid, bound_seq_start.valid,
                         profile_seq_start.valid}),
    .cmd_record_wr     (cmd_record_wr),
    .vector_record_wr  (vector_record_wr),
    .profile_record_wr (profile_record_wr),
    .cmd_range_req     (cmd_range_req),
    .bound_range_req   (bound_range_req),
    .cpl_push          (engine_queue_cpl_push),
    .cpl_head          (engine_queue_cpl.word[dacl_pkg::CplWordHead]),
    .engine_busy       (engine_regs_busy),
    .lane_read         (lane_rd_en != '0),
    .seq_rsp           (seq_rsp_q),
    .lanes_reread      (lanes_reread)
);

// ============================================================================
// dacl_update_refusal_checker.sv : refused commands leave tables unchanged
// ============================================================================

module dacl_update_refusal_checker
  import dacl_pkg::*;
  import dacl_update_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         bound_start,
    input opcode_e                      opcode,
    input logic                         bound_done,
    input status_e                      bound_status,
    input logic                         req_valid,
    input bound_op_e                    req_op,
    input logic      [       PortW-1:0] req_value_hi,
    input logic                         rsp_valid,
    input logic                         rsp_present,
    input logic                         rsp_full,
    input logic                         rsp_uncorrectable,
    input logic      [BoundaryIdxW-1:0] rsp_position,
    input logic                         seq_start_valid,
    input seq_kind_e                    seq_start_kind,
    input logic                         strobe_load,
    input logic                         strobe_adjust,
    input logic                         strobe_writeback,
    input logic                         vector_start,
    input logic                         vector_delete,
    input logic                         vector_done,
    input status_e                      vector_status,
    input logic                         vector_action_valid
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
  // Boundary command tracking
  // ==========================================================================

  logic                    running_q;
  logic                    add_q;
  logic                    restore_q;
  logic                    probe_wait_q;
  logic                    probed_q;
  logic [BoundaryIdxW-1:0] probe_position_q;
  logic                    edit_asked_q;
  logic                    edit_wait_q;
  logic                    edit_applied_q;
  logic                    wrote_q;
  logic                    probe_req;
  logic                    probe_answer;
  logic                    edit_req;
  logic                    edit_answer;
  logic                    answer_applied;
  logic                    table_write;

  assign probe_req    = req_valid && req_op == BOUND_PROBE;
  assign probe_answer = probe_wait_q && rsp_valid;
  assign edit_req     = req_valid && (req_op == BOUND_INSERT || req_op == BOUND_REMOVE);
  assign edit_answer  = edit_wait_q && rsp_valid;

  // An insert applies on a list that neither holds the value nor is full, a
  // removal on one that holds it, and neither on a marked list
  assign answer_applied = edit_answer && !rsp_uncorrectable &&
                          (add_q ? !rsp_present && !rsp_full : rsp_present);

  // Shift and zero passes of the port tables and every count strobe
  assign table_write = (seq_start_valid && (seq_start_kind == SEQ_SHIFT_UP ||
                                            seq_start_kind == SEQ_SHIFT_DOWN ||
                                            seq_start_kind == SEQ_ZERO)) ||
                       strobe_load || strobe_adjust || strobe_writeback;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      add_q          <= 1'b0;
      restore_q      <= 1'b0;
      edit_asked_q   <= 1'b0;
      edit_wait_q    <= 1'b0;
      edit_applied_q <= 1'b0;
      wrote_q        <= 1'b0;
    end else if (bound_start) begin
      running_q      <= 1'b1;
      add_q          <= opcode == OP_ADD_BOUNDARY;
      restore_q      <= opcode == OP_RESTORE_BOUNDARY;
      edit_asked_q   <= 1'b0;
      edit_wait_q    <= 1'b0;
      edit_applied_q <= 1'b0;
      wrote_q        <= 1'b0;
    end else if (bound_done) begin
      running_q      <= 1'b0;
      edit_wait_q    <= 1'b0;
      edit_applied_q <= 1'b0;
    end else begin
      if (edit_req) begin
        edit_asked_q <= 1'b1;
        edit_wait_q  <= 1'b1;
      end else if (edit_answer) begin
        edit_wait_q    <= 1'b0;
        edit_applied_q <= answer_applied;
      end
      if (table_write) begin
        wrote_q <= 1'b1;
      end
    end
  end

  // Position of the probe, at which the port-chunk tables are shifted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_wait_q     <= 1'b0;
      probed_q         <= 1'b0;
      probe_position_q <= '0;
    end else if (bound_start) begin
      probe_wait_q     <= 1'b0;
      probed_q         <= 1'b0;
      probe_position_q <= '0;
    end else if (probe_req) begin
      probe_wait_q <= 1'b1;
    end else if (probe_answer) begin
      probe_wait_q     <= 1'b0;
      probed_q         <= 1'b1;
      probe_position_q <= rsp_position;
    end
  end

  // ==========================================================================
  // Boundary properties
  // ==========================================================================

  // The unit writes the port tables and counts only inside its own command
  property p_write_in_command;
    @(posedge clk) disable iff (!check_en_q) table_write |-> running_q;
  endproperty
  a_write_in_command :
  assert property (p_write_in_command);

  // An add or remove asks for one list edit
  property p_one_list_edit;
    @(posedge clk) disable iff (!check_en_q) edit_req |-> running_q && !edit_asked_q;
  endproperty
  a_one_list_edit :
  assert property (p_one_list_edit);

  // The list edit of an add or remove carries the position of its probe
  property p_edit_probe_position;
    @(posedge clk) disable iff (!check_en_q)
      edit_req |-> probed_q && req_value_hi == PortW'(probe_position_q);
  endproperty
  a_edit_probe_position :
  assert property (p_edit_probe_position);

  // No shift, zero or count strobe comes before the answer that applied the
  // list edit, so a refused edit leaves the tables as they were
  property p_edit_before_write;
    @(posedge clk) disable iff (!check_en_q) table_write |-> edit_applied_q;
  endproperty
  a_edit_before_write :
  assert property (p_edit_before_write);

  // A refused command has written no port table or count since its start
  property p_refusal_writes_nothing;
    @(posedge clk) disable iff (!check_en_q)
      bound_done && bound_status != ST_DONE |-> !wrote_q && !table_write;
  endproperty
  a_refusal_writes_nothing :
  assert property (p_refusal_writes_nothing);

  // An add or remove done has applied its list edit
  property p_done_after_edit;
    @(posedge clk) disable iff (!check_en_q)
      bound_done && bound_status == ST_DONE && !restore_q |-> edit_applied_q || answer_applied;
  endproperty
  a_done_after_edit :
  assert property (p_done_after_edit);

  // A restore writes one record and moves no table entry or count
  property p_restore_writes_record_only;
    @(posedge clk) disable iff (!check_en_q)
      running_q && restore_q |-> !table_write && !edit_req;
  endproperty
  a_restore_writes_record_only :
  assert property (p_restore_writes_record_only);

  // ==========================================================================
  // Insert after its budget
  // ==========================================================================

  // The action write and counter clear of an insert go out when its budget
  // holds, and the fill that follows may reuse given-up IDs, so from then on
  // the insert must complete DONE
  logic insert_q;
  logic action_sent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_q      <= 1'b0;
      action_sent_q <= 1'b0;
    end else if (vector_start) begin
      insert_q      <= !vector_delete;
      action_sent_q <= 1'b0;
    end else if (vector_action_valid) begin
      action_sent_q <= 1'b1;
    end
  end

  property p_insert_done_after_budget;
    @(posedge clk) disable iff (!check_en_q)
      vector_done && insert_q && (action_sent_q || vector_action_valid) |->
        vector_status == ST_DONE;
  endproperty
  a_insert_done_after_budget :
  assert property (p_insert_done_after_budget);

endmodule

bind dacl_update_engine dacl_update_refusal_checker u_update_refusal_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bound_start         (bound_start),
    .opcode              (head.opcode),
    .bound_done          (bound_done),
    .bound_status        (bound_status),
    .req_valid           (bound_range_req.valid),
    .req_op              (bound_range_req.op),
    .req_value_hi        (bound_range_req.value_hi),
    .rsp_valid           (range_engine_rsp.valid),
    .rsp_present         (range_engine_rsp.present),
    .rsp_full            (range_engine_rsp.full),
    .rsp_uncorrectable   (range_engine_rsp.uncorrectable),
    .rsp_position        (range_engine_rsp.position),
    .seq_start_valid     (bound_seq_start.valid),
    .seq_start_kind      (bound_seq_start.kind),
    .strobe_load         (bound_strobe.load),
    .strobe_adjust       (bound_strobe.adjust),
    .strobe_writeback    (bound_strobe.writeback),
    .vector_start        (vector_start),
    .vector_delete       (delete_cmd),
    .vector_done         (vector_done),
    .vector_status       (vector_status),
    .vector_action_valid (vector_action.valid)
);

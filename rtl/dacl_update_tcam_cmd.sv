// ============================================================================
// dacl_update_tcam_cmd.sv : insert, delete and modify of TCAM rules
// ============================================================================

module dacl_update_tcam_cmd
  import dacl_pkg::*;
  import dacl_update_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,

    // Command unit
    input  logic            cmd_tcam_start,
    input  cmd_image_t      cmd_tcam_image,
    input  tcam_bank_bits_t cmd_tcam_active,
    input  tcam_bank_bits_t cmd_tcam_shadow,
    input  logic            cmd_tcam_active_error,
    input  logic            cmd_tcam_shadow_error,
    input  logic            cmd_tcam_action_pending,
    input  logic            cmd_tcam_counter_pending,
    output logic            tcam_cmd_done,
    output status_e         tcam_cmd_status,
    output action_wr_t      tcam_cmd_action,
    output counter_req_t    tcam_cmd_counter,

    // TCAM
    output tcam_wr_t        engine_tcam_wr
);

  // ==========================================================================
  // Command fields
  // ==========================================================================

  typedef enum logic [1:0] {
    T_IDLE,
    T_WRITE,
    T_FINISH
  } state_e;

  state_e              state_q;
  tcam_bank_bits_t     bank_bits_q;
  cmd_head_t           head;
  rule_key_t           key;
  logic [RuleIdW-1:0]  rule_id;
  logic [TcamIdxW-1:0] tcam_entry;
  logic [PrioW-1:0]    prio;
  action_t             action;
  tcam_content_t       content;
  logic                entry_error;
  logic                insert_ready;
  logic                delete_ready;

  assign head       = cmd_head_t'(cmd_tcam_image.word[CmdWordHead]);
  assign key        = cmd_rule_key(cmd_tcam_image);
  assign rule_id    = head.rule_id;
  assign tcam_entry = TcamIdxW'(32'(rule_id) - TcamRuleBase);
  assign prio       = cmd_tcam_image.word[CmdWordArg][PrioW-1:0];
  assign action     = action_t'(cmd_tcam_image.word[CmdWordAction]);

  assign content = '{l3: head.ipv6 ? L3_IPV6 : L3_IPV4,
                     prio: prio,
                     value: {key.meta_value, key.proto_value, key.dst_port_lo, key.src_port_lo,
                             head.ipv6 ? key.dst_value : {96'd0, key.dst_value[31:0]},
                             head.ipv6 ? key.src_value : {96'd0, key.src_value[31:0]}},
                     mask: {key.meta_mask, key.proto_mask, key.dst_port_hi, key.src_port_hi,
                            head.ipv6 ? key.dst_mask : {96'd0, key.dst_mask[31:0]},
                            head.ipv6 ? key.src_mask : {96'd0, key.src_mask[31:0]}}};

  // Insert and modify read both banks, a delete the shadow bank only
  assign entry_error  = cmd_tcam_active_error || cmd_tcam_shadow_error;
  assign insert_ready = !cmd_tcam_shadow.valid && !cmd_tcam_active.valid;
  assign delete_ready = cmd_tcam_shadow.valid || cmd_tcam_shadow_error;

  // ==========================================================================
  // Completion and requests
  // ==========================================================================

  always_comb begin
    tcam_cmd_done   = 1'b0;
    tcam_cmd_status = ST_DONE;
    if (state_q == T_WRITE) begin
      if (head.opcode == OP_DELETE) begin
        tcam_cmd_done   = 1'b1;
        tcam_cmd_status = delete_ready ? ST_DONE : ST_SLOT_EMPTY;
      end else if (entry_error) begin
        tcam_cmd_done   = 1'b1;
        tcam_cmd_status = ST_UNCORRECTABLE;
      end else if (head.opcode == OP_INSERT) begin
        tcam_cmd_done   = !insert_ready;
        tcam_cmd_status = cmd_tcam_shadow.valid ? ST_SLOT_OCCUPIED : ST_TCAM_ENTRY_BUSY;
      end else begin
        tcam_cmd_done   = !cmd_tcam_shadow.valid;
        tcam_cmd_status = ST_SLOT_EMPTY;
      end
    end else if (state_q == T_FINISH) begin
      tcam_cmd_done = !cmd_tcam_action_pending && !cmd_tcam_counter_pending;
    end
  end

  assign tcam_cmd_action  = '{valid: state_q == T_WRITE && !tcam_cmd_done, rule_id: rule_id,
                              column: !cmd_tcam_active.action_col, action: action};
  assign tcam_cmd_counter = '{valid: state_q == T_WRITE && !tcam_cmd_done &&
                                     head.opcode == OP_INSERT,
                              read_clear: 1'b0, rule_id: rule_id,
                              column: !cmd_tcam_active.counter_gen};

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= T_IDLE;
      bank_bits_q    <= '0;
      engine_tcam_wr <= '0;
    end else begin
      engine_tcam_wr <= '0;

      unique case (state_q)
        T_IDLE: begin
          if (cmd_tcam_start) begin
            state_q <= T_WRITE;
          end
        end

        T_WRITE: begin
          if (!entry_error && head.opcode == OP_INSERT && insert_ready) begin
            engine_tcam_wr <= '{content_wr: 1'b1, bank_wr: 1'b0, entry: tcam_entry,
                                content: content, bank_bits: '0};
            bank_bits_q    <= '{valid: 1'b1, action_col: !cmd_tcam_active.action_col,
                                counter_gen: !cmd_tcam_active.counter_gen};
          end else if (head.opcode == OP_DELETE && delete_ready) begin
            // Poisoned bits are written invalid with zero columns, and good
            // ones keep their columns
            engine_tcam_wr <= '{content_wr: 1'b0, bank_wr: 1'b1, entry: tcam_entry,
                                content: '0,
                                bank_bits: '{valid: 1'b0,
                                             action_col: cmd_tcam_shadow.action_col &&
                                                         !cmd_tcam_shadow_error,
                                             counter_gen: cmd_tcam_shadow.counter_gen &&
                                                          !cmd_tcam_shadow_error}};
          end else if (head.opcode != OP_DELETE) begin
            bank_bits_q <= '{valid: 1'b1, action_col: !cmd_tcam_active.action_col,
                             counter_gen: cmd_tcam_shadow.counter_gen};
          end
          state_q <= tcam_cmd_done ? T_IDLE : T_FINISH;
        end

        // Bank bits go in once the action and counter columns are written
        T_FINISH: begin
          if (tcam_cmd_done) begin
            engine_tcam_wr <= '{content_wr: 1'b0, bank_wr: 1'b1, entry: tcam_entry,
                                content: '0, bank_bits: bank_bits_q};
            state_q        <= T_IDLE;
          end
        end

        default: begin
          state_q <= T_IDLE;
        end
      endcase
    end
  end

  logic unused_bits;
  assign unused_bits = ^{head.reserved_hi, head.reserved_lo, head.field_dst};

endmodule

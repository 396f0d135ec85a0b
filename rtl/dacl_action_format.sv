// ============================================================================
// dacl_action_format.sv : action RAM, result record and output queue
// ============================================================================

module dacl_action_format
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles    = 12,
    parameter int unsigned TcamEntries = 64
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    input winner_t   resolve_action_winner_p19,
    input pipe_tag_t resolve_action_tag_p19,

    output logic               m_axis_res_tvalid,
    input  logic               m_axis_res_tready,
    output logic [ResultW-1:0] m_axis_res_tdata,

    output logic action_unit_pipe_en,
    output logic action_epoch_retire,
    output logic action_epoch_retire_bank,

    input  action_wr_t engine_action_wr,
    output logic       action_engine_wr_take,
    input  logic       engine_action_default_wr,
    input  action_t    engine_action_default,
    input  logic       epoch_unit_resync,
    input  logic       epoch_unit_shadow_bank,

    output logic action_top_init_done,
    output logic action_regs_lookup_error,
    output logic action_counter_error_p21,

    input  err_inject_t regs_unit_inject,
    output logic        action_regs_inject_done,
    output err_report_t action_regs_err,

    input  scrub_req_t scrub_action_req,
    output scrub_rsp_t action_scrub_rsp
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Columns = 2;
  localparam int unsigned ActionWords = NumTiles * Slots + TcamEntries;
  localparam int unsigned ActionAddrW = $clog2(ActionWords);
  localparam int unsigned ActionCheckW = secded_check_w(ActionW);
  localparam int unsigned ActionWordW = ActionW + ActionCheckW;
  localparam int unsigned QueueSlots = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueSlots);
  localparam int unsigned QueueCountW = QueuePtrW + 1;

  typedef struct packed {
    logic [ActionCheckW-1:0] check;
    action_t                 action;
  } action_word_t;

  typedef enum logic [1:0] {
    SCRUB_IDLE  = 2'd0,
    SCRUB_CHECK = 2'd1,
    SCRUB_WRITE = 2'd2
  } scrub_state_e;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  logic                   init_active_q;
  logic [ActionAddrW-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q        <= 1'b1;
      init_addr_q          <= '0;
      action_top_init_done <= 1'b0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + ActionAddrW'(1);
      if (init_addr_q == ActionAddrW'(ActionWords - 1)) begin
        init_active_q        <= 1'b0;
        action_top_init_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Action RAM access (p19 to p20)
  // ==========================================================================

  action_word_t [     Columns-1:0] ram_rdata;
  action_word_t [       Banks-1:0] default_q;
  logic                            read_p20;
  logic                            lookup_read_p19;
  logic                            write_take;
  logic                            inject_armed;
  logic                            inject_ram;
  logic                            inject_default;
  logic         [ActionCheckW-1:0] write_check;
  action_word_t                    write_word;
  logic         [ ActionAddrW-1:0] lookup_addr_p19;
  logic         [ ActionAddrW-1:0] write_addr;
  action_t                         inject_data_flip;
  logic         [ActionCheckW-1:0] inject_check_flip;

  assign lookup_read_p19 = pipe_en && resolve_action_tag_p19.hdr_valid &&
                           resolve_action_winner_p19.hit && !resolve_action_winner_p19.error;
  assign write_take      = pipe_en && !init_active_q && resolve_action_tag_p19.maint_valid &&
                           engine_action_wr.valid;
  assign action_engine_wr_take = write_take;

  assign lookup_addr_p19 = ActionAddrW'(rule_address(resolve_action_winner_p19.rule_id, NumTiles));
  assign write_addr = ActionAddrW'(rule_address(engine_action_wr.rule_id, NumTiles));

  // An injection for the action table goes to the first engine write, RAM
  // word or default, whichever comes first. One for the default table waits
  // for a default write or a resync.
  assign inject_armed = regs_unit_inject.armed && regs_unit_inject.table_id == TBL_ACTION;
  assign inject_ram = inject_armed && write_take;
  assign inject_default =
      (engine_action_default_wr &&
       ((inject_armed && !write_take) ||
        (regs_unit_inject.armed && regs_unit_inject.table_id == TBL_DEFAULT))) ||
      (epoch_unit_resync && regs_unit_inject.armed && regs_unit_inject.table_id == TBL_DEFAULT);
  assign action_regs_inject_done = inject_ram || inject_default;

  dacl_secded_enc #(
      .DataW(ActionW)
  ) u_write_enc (
      .data (engine_action_wr.action),
      .check(write_check)
  );

  // The flip goes to the check bits, or with data set to action bits 7:0
  assign inject_data_flip = regs_unit_inject.data ? ActionW'(regs_unit_inject.flip_mask) : '0;
  assign inject_check_flip = regs_unit_inject.data ? '0 : ActionCheckW'(regs_unit_inject.flip_mask);

  assign write_word.action = engine_action_wr.action ^ (inject_ram ? inject_data_flip : '0);
  assign write_word.check = write_check ^ (inject_ram ? inject_check_flip : '0);

  // ==========================================================================
  // Scrub port, action RAM
  // ==========================================================================

  // A scrub read takes a cycle in which the lookup leaves the RAM free and
  // no read waits in p20 behind a stall, because the wrapper holds the last
  // read word for p20. The correction goes back in a later free cycle,
  // unless the engine has written the word since the read.
  scrub_state_e                    scrub_state_q;
  logic                            scrub_column_q;
  logic         [ ActionAddrW-1:0] scrub_addr_q;
  logic                            scrub_stale_q;
  action_t                         scrub_fixed_q;
  logic         [ActionCheckW-1:0] scrub_recheck;
  logic                            scrub_single_q;
  logic                            scrub_double_q;
  logic                            scrub_ram_req;
  logic                            scrub_default_req;
  logic                            scrub_column;
  logic         [ ActionAddrW-1:0] scrub_addr;
  logic                            scrub_read;
  logic                            scrub_write;
  logic                            scrub_written;
  logic                            scrub_ram_done;
  logic                            scrub_default_done;
  logic         [     Columns-1:0] column_busy;
  action_word_t                    scrub_word;
  action_t                         scrub_fixed;
  logic                            scrub_single;
  logic                            scrub_double;
  logic                            scrub_check_report;

  assign scrub_ram_req = scrub_action_req.valid && scrub_action_req.table_id == TBL_ACTION;
  assign scrub_default_req = scrub_action_req.valid && scrub_action_req.table_id == TBL_DEFAULT;
  assign scrub_column = scrub_action_req.address[RuleIdW];
  assign scrub_addr = ActionAddrW'(scrub_action_req.address[RuleIdW-1:0]);

  for (genvar c = 0; c < Columns; c++) begin : g_column_busy
    assign column_busy[c] = init_active_q || lookup_read_p19 ||
                            (write_take && engine_action_wr.column == 1'(c));
  end

  // The request is still up in the cycle of the registered done
  assign scrub_read = scrub_state_q == SCRUB_IDLE && scrub_ram_req && !action_scrub_rsp.done &&
                      !column_busy[scrub_column] && !(read_p20 && !pipe_en);
  assign scrub_written = write_take && engine_action_wr.column == scrub_column_q &&
                         write_addr == scrub_addr_q;
  assign scrub_write = scrub_state_q == SCRUB_WRITE && scrub_single_q && !scrub_double_q &&
                       !scrub_stale_q && !scrub_written && !column_busy[scrub_column_q];
  assign scrub_ram_done = scrub_state_q == SCRUB_WRITE &&
                          (scrub_write || !scrub_single_q || scrub_double_q || scrub_stale_q ||
                           scrub_written);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state_q  <= SCRUB_IDLE;
      scrub_column_q <= 1'b0;
      scrub_addr_q   <= '0;
      scrub_stale_q  <= 1'b0;
    end else begin
      case (scrub_state_q)
        SCRUB_IDLE: begin
          if (scrub_read) begin
            scrub_state_q  <= SCRUB_CHECK;
            scrub_column_q <= scrub_column;
            scrub_addr_q   <= scrub_addr;
            scrub_stale_q  <= 1'b0;
          end
        end
        SCRUB_CHECK: begin
          scrub_state_q <= SCRUB_WRITE;
          scrub_stale_q <= scrub_written;
        end
        default: begin
          scrub_stale_q <= scrub_stale_q || scrub_written;
          if (scrub_ram_done) begin
            scrub_state_q <= SCRUB_IDLE;
          end
        end
      endcase
    end
  end

  assign scrub_word = ram_rdata[scrub_column_q];

  dacl_secded_dec #(
      .DataW(ActionW)
  ) u_scrub_dec (
      .data          (scrub_word.action),
      .check         (scrub_word.check),
      .data_corrected(scrub_fixed),
      .single_error  (scrub_single),
      .double_error  (scrub_double)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_fixed_q  <= '0;
      scrub_single_q <= 1'b0;
      scrub_double_q <= 1'b0;
    end else if (scrub_state_q == SCRUB_CHECK) begin
      scrub_fixed_q  <= scrub_fixed;
      scrub_single_q <= scrub_single;
      scrub_double_q <= scrub_double;
    end
  end

  dacl_secded_enc #(
      .DataW(ActionW)
  ) u_scrub_enc (
      .data (scrub_fixed_q),
      .check(scrub_recheck)
  );

  assign scrub_check_report = scrub_state_q == SCRUB_WRITE && scrub_ram_done;

  for (genvar c = 0; c < Columns; c++) begin : g_column
    logic                           ram_en;
    logic                           ram_we;
    logic         [ActionAddrW-1:0] ram_addr;
    action_word_t                   ram_wdata;
    logic                           column_write;
    logic                           column_scrub_read;
    logic                           column_scrub_write;

    assign column_write = write_take && engine_action_wr.column == 1'(c);
    assign column_scrub_read = scrub_read && scrub_column == 1'(c);
    assign column_scrub_write = scrub_write && scrub_column_q == 1'(c);
    assign ram_en = init_active_q || lookup_read_p19 || column_write || column_scrub_read ||
                    column_scrub_write;
    assign ram_we = init_active_q || column_write || column_scrub_write;

    always_comb begin
      ram_addr  = lookup_addr_p19;
      ram_wdata = write_word;
      if (init_active_q) begin
        ram_addr  = init_addr_q;
        ram_wdata = '0;
      end else if (column_write) begin
        ram_addr = write_addr;
      end else if (column_scrub_write) begin
        ram_addr  = scrub_addr_q;
        ram_wdata = '{check: scrub_recheck, action: scrub_fixed_q};
      end else if (column_scrub_read) begin
        ram_addr = scrub_addr;
      end
    end

    dacl_ram_sp #(
        .Width(ActionWordW),
        .Depth(ActionWords)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata[c])
    );
  end

  // ==========================================================================
  // Read correct (p20 to p21)
  // ==========================================================================

  winner_t      winner_p20;
  pipe_tag_t    tag_p20;
  action_word_t read_word_p20;
  action_t      read_action_p20;
  logic         read_single_p20;
  logic         read_double_p20;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p20    <= '0;
      read_p20   <= 1'b0;
      winner_p20 <= '0;
    end else if (pipe_en) begin
      tag_p20    <= resolve_action_tag_p19;
      read_p20   <= lookup_read_p19;
      winner_p20 <= resolve_action_winner_p19;
    end
  end

  assign read_word_p20 = ram_rdata[winner_p20.action_col];

  dacl_secded_dec #(
      .DataW(ActionW)
  ) u_read_dec (
      .data          (read_word_p20.action),
      .check         (read_word_p20.check),
      .data_corrected(read_action_p20),
      .single_error  (read_single_p20),
      .double_error  (read_double_p20)
  );

  // The default action of the header's bank, decoded in full
  action_t [Banks-1:0] default_fixed;
  logic    [Banks-1:0] default_single;
  logic    [Banks-1:0] default_double;
  action_t             default_fixed_p20;
  logic                default_double_p20;
  action_t             default_action_p21;
  logic                default_double_p21;

  assign default_fixed_p20  = default_fixed[tag_p20.epoch[0]];
  assign default_double_p20 = default_double[tag_p20.epoch[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_action_p21 <= '0;
      default_double_p21 <= 1'b0;
    end else if (pipe_en) begin
      default_action_p21 <= default_fixed_p20;
      default_double_p21 <= default_double_p20;
    end
  end

  pipe_tag_t               tag_p21;
  logic                    hit_p21;
  logic      [RuleIdW-1:0] rule_id_p21;
  action_t                 action_p21;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p21                  <= '0;
      hit_p21                  <= 1'b0;
      action_counter_error_p21 <= 1'b0;
      rule_id_p21              <= '0;
      action_p21               <= '0;
    end else if (pipe_en) begin
      tag_p21                  <= tag_p20;
      hit_p21                  <= winner_p20.hit && !winner_p20.error;
      action_counter_error_p21 <= winner_p20.error || (read_p20 && read_double_p20);
      rule_id_p21              <= winner_p20.rule_id;
      action_p21               <= read_action_p20;
    end
  end

  // ==========================================================================
  // Default action
  // ==========================================================================

  logic                               shadow_bank;
  logic                               active_bank;
  logic         [   ActionCheckW-1:0] default_check;
  logic         [          Banks-1:0] default_written;
  logic         [          Banks-1:0] default_repair;
  logic         [          Banks-1:0] default_restore;
  logic                               default_edited_q;
  logic                               default_unedited_q;
  logic                               default_edited;
  logic                               resync_keeps_shadow;
  logic         [          Banks-1:0] default_seen_q;
  logic         [          Banks-1:0] default_new;
  logic         [          Banks-1:0] default_new_single;
  logic         [          Banks-1:0] default_new_double;
  logic         [ErrReportCountW-1:0] default_corrected_count;
  logic         [ErrReportCountW-1:0] default_uncorrectable_count;
  logic                               scrub_default_bank;
  logic                               scrub_default_take;
  action_word_t                       resync_word;

  assign shadow_bank = epoch_unit_shadow_bank;
  assign active_bank = !epoch_unit_shadow_bank;

  dacl_secded_enc #(
      .DataW(ActionW)
  ) u_default_enc (
      .data (engine_action_default),
      .check(default_check)
  );

  // Decode both banks
  action_word_t [Banks-1:0] default_recoded;

  for (genvar b = 0; b < Banks; b++) begin : g_default_bank
    dacl_secded_dec #(
        .DataW(ActionW)
    ) u_default_dec (
        .data          (default_q[b].action),
        .check         (default_q[b].check),
        .data_corrected(default_fixed[b]),
        .single_error  (default_single[b]),
        .double_error  (default_double[b])
    );

    dacl_secded_enc #(
        .DataW(ActionW)
    ) u_default_fix_enc (
        .data (default_fixed[b]),
        .check(default_recoded[b].check)
    );

    assign default_recoded[b].action = default_fixed[b];
    assign default_written[b] = (engine_action_default_wr || epoch_unit_resync) &&
                                shadow_bank == 1'(b);
  end

  // A scrub step reads, checks and corrects its bank in one cycle. An engine
  // write or resync of that bank in the same cycle wins over the correction.
  assign scrub_default_bank = scrub_action_req.address[RuleIdW];
  assign scrub_default_take = scrub_default_req && scrub_state_q == SCRUB_IDLE &&
                              !action_scrub_rsp.done;
  assign scrub_default_done = scrub_default_take;

  // An uncorrectable word not edited since the resync is restored from the
  // other bank by the scrub step, because both banks held the same value
  for (genvar b = 0; b < Banks; b++) begin : g_default_repair
    assign default_repair[b] = scrub_default_take && scrub_default_bank == 1'(b) &&
                               default_single[b] && !default_written[b];
    assign default_restore[b] = scrub_default_take && scrub_default_bank == 1'(b) &&
                                default_double[b] && !default_double[Banks-1-b] &&
                                !default_edited && !default_written[b];
  end

  // Edited flag. It is held twice, the second copy inverted, and the word
  // counts as edited when either copy says so. An upset that clears one copy
  // is then masked, and the inverted copy keeps synthesis from merging the
  // two flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_edited_q   <= 1'b0;
      default_unedited_q <= 1'b1;
    end else if (epoch_unit_resync) begin
      default_edited_q   <= 1'b0;
      default_unedited_q <= 1'b1;
    end else if (engine_action_default_wr) begin
      default_edited_q   <= 1'b1;
      default_unedited_q <= 1'b0;
    end
  end

  assign default_edited = default_edited_q || !default_unedited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_scrub_rsp <= '0;
    end else begin
      action_scrub_rsp.done <= scrub_ram_done || scrub_default_done;
      action_scrub_rsp.corrected <= ErrReportCountW'(
          scrub_ram_done ? scrub_single_q && !scrub_double_q :
                           default_single[scrub_default_bank]);
      action_scrub_rsp.uncorrectable <= ErrReportCountW'(
          scrub_ram_done ? scrub_double_q : default_double[scrub_default_bank]);
    end
  end

  // A resync copies a single-bit word corrected. An uncorrectable word is
  // copied as it is only when it was edited since the previous resync, and
  // otherwise the shadow word is written back unchanged. The word is
  // always written so that an armed injection can reach an unedited word.
  assign resync_keeps_shadow = default_double[active_bank] && !default_edited;

  always_comb begin
    if (resync_keeps_shadow) begin
      resync_word = default_q[shadow_bank];
    end else if (default_double[active_bank]) begin
      resync_word = default_q[active_bank];
    end else begin
      resync_word = default_recoded[active_bank];
    end
    resync_word.action = resync_word.action ^ (inject_default ? inject_data_flip : '0);
    resync_word.check  = resync_word.check ^ (inject_default ? inject_check_flip : '0);
  end

  for (genvar b = 0; b < Banks; b++) begin : g_default_store
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        default_q[b] <= '0;
      end else if (epoch_unit_resync && shadow_bank == 1'(b)) begin
        default_q[b] <= resync_word;
      end else if (engine_action_default_wr && shadow_bank == 1'(b)) begin
        default_q[b].action <= engine_action_default ^ (inject_default ? inject_data_flip : '0);
        default_q[b].check  <= default_check ^ (inject_default ? inject_check_flip : '0);
      end else if (default_restore[b]) begin
        default_q[b] <= default_recoded[Banks-1-b];
      end else if (default_repair[b]) begin
        default_q[b] <= default_recoded[b];
      end
    end
  end

  // Report once per error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_seen_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (epoch_unit_resync && shadow_bank == 1'(b) && !resync_keeps_shadow) begin
          default_seen_q[b] <= default_double[active_bank];
        end else if (engine_action_default_wr && shadow_bank == 1'(b)) begin
          default_seen_q[b] <= 1'b0;
        end else begin
          default_seen_q[b] <= default_single[b] || default_double[b];
        end
      end
    end
  end

  assign default_new                 = (default_single | default_double) & ~default_seen_q;
  assign default_new_single          = default_new & default_single;
  assign default_new_double          = default_new & default_double;
  assign default_corrected_count     = ErrReportCountW'($countones(default_new_single));
  assign default_uncorrectable_count = ErrReportCountW'($countones(default_new_double));

  // ==========================================================================
  // Error reports
  // ==========================================================================

  logic ram_single;
  logic ram_double;
  logic ram_report;

  assign ram_single = pipe_en && read_p20 && read_single_p20;
  assign ram_double = pipe_en && read_p20 && read_double_p20;
  assign ram_report = ram_single || ram_double;

  // Lookup, scrub and default errors of one cycle are all counted. The log
  // names the lookup word first, then the scrubbed word, then the default.
  logic scrub_found_single;
  logic scrub_found_double;
  logic default_log_bank;

  assign scrub_found_single = scrub_check_report && scrub_single_q && !scrub_double_q;
  assign scrub_found_double = scrub_check_report && scrub_double_q;
  assign default_log_bank   = !default_new[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_regs_err <= '0;
    end else begin
      action_regs_err.correctable <= ram_single || scrub_found_single || |default_new_single;
      action_regs_err.uncorrectable <= ram_double || scrub_found_double || |default_new_double;
      action_regs_err.corrected_count <= ErrReportCountW'(ram_single) +
          ErrReportCountW'(scrub_found_single) +
          default_corrected_count;
      action_regs_err.uncorrectable_count <= ErrReportCountW'(ram_double) +
          ErrReportCountW'(scrub_found_double) +
          default_uncorrectable_count;
      if (ram_report) begin
        action_regs_err.table_id <= TBL_ACTION;
        action_regs_err.address <= 16'({
          winner_p20.action_col, rule_address(winner_p20.rule_id, NumTiles)
        });
      end else if (scrub_found_single || scrub_found_double) begin
        action_regs_err.table_id <= TBL_ACTION;
        action_regs_err.address  <= 16'({scrub_column_q, RuleIdW'(scrub_addr_q)});
      end else begin
        action_regs_err.table_id <= TBL_DEFAULT;
        action_regs_err.address  <= 16'({default_log_bank, RuleIdW'(DefaultRuleId)});
      end
    end
  end

  // ==========================================================================
  // Result record (p22, held in the output queue)
  // ==========================================================================

  result_t result_p21;
  logic    push;

  assign push     = pipe_en && tag_p21.hdr_valid;

  always_comb begin
    result_p21       = '0;
    result_p21.epoch = tag_p21.epoch;
    if (hit_p21 && !action_counter_error_p21) begin
      result_p21.hit     = 1'b1;
      result_p21.rule_id = rule_id_p21;
      result_p21.action  = action_p21;
    end else begin
      result_p21.error   = action_counter_error_p21 || default_double_p21;
      result_p21.rule_id = RuleIdW'(DefaultRuleId);
      result_p21.action  = default_action_p21;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_regs_lookup_error <= 1'b0;
    end else begin
      action_regs_lookup_error <= push && result_p21.error;
    end
  end

  // ==========================================================================
  // Output queue and pipeline enable
  // ==========================================================================

  result_t [ QueueSlots-1:0] queue_q;
  logic    [  QueuePtrW-1:0] queue_head_q;
  logic    [  QueuePtrW-1:0] queue_tail_q;
  logic    [QueueCountW-1:0] queue_count_q;
  logic    [QueueCountW-1:0] queue_count_next;
  logic                      pop;

  assign m_axis_res_tvalid        = queue_count_q != '0;
  assign m_axis_res_tdata         = queue_q[queue_head_q];
  assign pop                      = m_axis_res_tvalid && m_axis_res_tready;
  assign queue_count_next         = queue_count_q + QueueCountW'(push) - QueueCountW'(pop);

  assign action_epoch_retire      = pop;
  assign action_epoch_retire_bank = queue_q[queue_head_q].epoch[0];

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[queue_tail_q] <= result_p21;
    end
  end

  // pipe_en is a flop, so it is computed from the count after this cycle's
  // push and pop. It stays high only while that count leaves a free entry
  // for the push it allows in the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q        <= '0;
      queue_tail_q        <= '0;
      queue_count_q       <= '0;
      action_unit_pipe_en <= 1'b0;
    end else begin
      if (push) begin
        queue_tail_q <= queue_tail_q + QueuePtrW'(1);
      end
      if (pop) begin
        queue_head_q <= queue_head_q + QueuePtrW'(1);
      end
      queue_count_q       <= queue_count_next;
      action_unit_pipe_en <= queue_count_next < QueueCountW'(QueueSlots);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{regs_unit_inject.tile, winner_p20.prio, winner_p20.counter_gen,
                           tag_p21.maint_valid, tag_p21.l3, tag_p21.frame_len, tag_p21.error,
                           scrub_action_req.address[15:RuleIdW+1]};

endmodule

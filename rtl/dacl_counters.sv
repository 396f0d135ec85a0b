// ============================================================================
// dacl_counters.sv : per-rule saturating packet and byte counters
// ============================================================================

module dacl_counters
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles    = 12,
    parameter int unsigned TcamEntries = 64
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    input winner_t   resolve_counter_winner_p19,
    input pipe_tag_t resolve_counter_tag_p19,
    input logic      action_counter_error_p21,

    input  counter_req_t engine_counter_req,
    output logic         counter_engine_req_take,
    output counter_rsp_t counter_engine_rsp,

    output logic counter_top_init_done,

    input  err_inject_t regs_unit_inject,
    output logic        counter_regs_inject_done,
    output err_report_t counter_regs_err,

    input  scrub_req_t scrub_counter_req,
    output scrub_rsp_t counter_scrub_rsp
);

  localparam int unsigned Columns = 2;
  localparam int unsigned CounterWords = NumTiles * Slots + TcamEntries + 1;
  localparam int unsigned CounterAddrW = $clog2(CounterWords);
  localparam int unsigned DefaultAddr = CounterWords - 1;

  // A column marked poisoned keeps its mark through later hits until a
  // read-and-clear or a clear rewrites it
  typedef struct packed {
    logic                  poisoned;
    logic [ByteCountW-1:0] bytes;
    logic [PktCountW-1:0]  packets;
  } column_t;

  localparam int unsigned ColumnW = $bits(column_t);
  localparam int unsigned ColumnCheckW = secded_check_w(ColumnW);

  typedef struct packed {
    logic [ColumnCheckW-1:0] check;
    column_t                 data;
  } column_word_t;

  localparam int unsigned ColumnWordW = $bits(column_word_t);
  localparam int unsigned WordW = Columns * ColumnWordW;

  // The write mask of the RAM macros is driven from flops, one per group of
  // mask bits, to spread the fanout
  localparam int unsigned MaskGroupW = 8;
  localparam int unsigned MaskGroups = (ColumnWordW + MaskGroupW - 1) / MaskGroupW;

  typedef enum logic [1:0] {
    SCRUB_IDLE  = 2'd0,
    SCRUB_CHECK = 2'd1,
    SCRUB_WRITE = 2'd2
  } scrub_state_e;

  typedef enum logic [1:0] {
    CNT_NONE       = 2'd0,
    CNT_HIT        = 2'd1,
    CNT_READ_CLEAR = 2'd2,
    CNT_CLEAR      = 2'd3
  } counter_op_e;

  function automatic logic [CounterAddrW-1:0] counter_address(input logic [RuleIdW-1:0] rule_id);
    if (rule_id == RuleIdW'(DefaultRuleId)) begin
      return CounterAddrW'(DefaultAddr);
    end
    return CounterAddrW'(rule_address(rule_id, NumTiles));
  endfunction

  // ==========================================================================
  // Initialization
  // ==========================================================================

  logic                    init_active_q;
  logic [CounterAddrW-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q         <= 1'b1;
      init_addr_q           <= '0;
      counter_top_init_done <= 1'b0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + CounterAddrW'(1);
      if (init_addr_q == CounterAddrW'(CounterWords - 1)) begin
        init_active_q         <= 1'b0;
        counter_top_init_done <= 1'b1;
      end
    end
  end

  // Nets used ahead of their stage
  scrub_state_e                    scrub_state_q;
  logic         [CounterAddrW-1:0] scrub_addr_q;
  logic                            scrub_stale_q;
  column_t      [     Columns-1:0] scrub_data_q;
  logic         [     Columns-1:0] scrub_single_q;
  logic         [     Columns-1:0] scrub_double_q;
  logic         [     Columns-1:0] scrub_mark_q;
  logic                            scrub_write_q;
  logic                            scrub_req;
  logic                            scrub_read;
  logic                            scrub_written;
  logic                            scrub_needs_write;
  logic                            scrub_write_go;
  logic                            scrub_done;
  logic         [     Columns-1:0] scrub_mark;
  logic         [     Columns-1:0] scrub_fix;
  logic         [     Columns-1:0] p23_mask_next;
  logic         [CounterAddrW-1:0] scrub_addr;
  counter_op_e                     op_p22;
  column_t      [     Columns-1:0] read_fixed_p22;
  logic         [     Columns-1:0] read_single_p22;
  logic         [     Columns-1:0] read_double_p22;
  logic         [     Columns-1:0] write_mask_p22;
  logic         [     Columns-1:0] write_mask_p23;
  logic         [CounterAddrW-1:0] write_addr_p23;
  logic                            write_en;

  // ==========================================================================
  // Hit address (p20)
  // ==========================================================================

  logic                            hit_p20;
  logic                            maint_p20;
  logic         [CounterAddrW-1:0] addr_p20;
  logic                            column_p20;
  logic         [   FrameLenW-1:0] frame_len_p20;
  logic                            rule_hit_p19;

  assign rule_hit_p19 = resolve_counter_winner_p19.hit && !resolve_counter_winner_p19.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_p20       <= 1'b0;
      maint_p20     <= 1'b0;
      addr_p20      <= '0;
      column_p20    <= 1'b0;
      frame_len_p20 <= '0;
    end else if (pipe_en) begin
      hit_p20 <= resolve_counter_tag_p19.hdr_valid;
      maint_p20 <= resolve_counter_tag_p19.maint_valid;
      addr_p20 <= rule_hit_p19 ? counter_address(
          resolve_counter_winner_p19.rule_id
      ) : CounterAddrW'(DefaultAddr);
      column_p20 <= rule_hit_p19 && resolve_counter_winner_p19.counter_gen;
      frame_len_p20 <= resolve_counter_tag_p19.frame_len;
    end
  end

  // ==========================================================================
  // Slot binding (p20 to p21)
  // ==========================================================================

  logic                           take;
  counter_op_e                    op_p20;
  counter_op_e                    op_p21;
  logic        [CounterAddrW-1:0] addr_p21;
  logic                           column_p21;
  logic        [   FrameLenW-1:0] frame_len_p21;

  assign take = pipe_en && !init_active_q && maint_p20 && engine_counter_req.valid;
  assign counter_engine_req_take = take;

  always_comb begin
    op_p20 = CNT_NONE;
    if (hit_p20) begin
      op_p20 = CNT_HIT;
    end else if (take) begin
      op_p20 = engine_counter_req.read_clear ? CNT_READ_CLEAR : CNT_CLEAR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_p21        <= CNT_NONE;
      addr_p21      <= '0;
      column_p21    <= 1'b0;
      frame_len_p21 <= '0;
    end else if (pipe_en) begin
      op_p21        <= op_p20;
      addr_p21      <= take ? counter_address(engine_counter_req.rule_id) : addr_p20;
      column_p21    <= take ? engine_counter_req.column : column_p20;
      frame_len_p21 <= frame_len_p20;
    end
  end

  // ==========================================================================
  // RAM read (p21 to p22)
  // ==========================================================================

  // The action word of a header is checked at p20, after its counter address
  // is chosen. A hit that this check turns into an error result reads and
  // counts the default in generation 0 instead of its rule.
  logic                    redirect_p21;
  logic                    read_en;
  logic [CounterAddrW-1:0] read_addr;
  logic                    read_column;

  assign redirect_p21 = op_p21 == CNT_HIT && action_counter_error_p21;
  assign read_en      = pipe_en && op_p21 != CNT_NONE;
  assign read_addr    = redirect_p21 ? CounterAddrW'(DefaultAddr) : addr_p21;
  assign read_column  = column_p21 && !redirect_p21;

  // Forwarding: the two slots ahead write after this slot's read was issued,
  // the second in the same cycle as the read, which returns old data. Their
  // address matches are found here, a stage before the add.
  logic    [CounterAddrW-1:0] addr_p22;
  logic                       column_p22;
  logic    [   FrameLenW-1:0] frame_len_p22;
  logic    [     Columns-1:0] forward_write_p22;
  logic    [     Columns-1:0] forward_last_p22;

  column_t [     Columns-1:0] write_data_p22;
  column_t [     Columns-1:0] write_data_p23;
  column_t [     Columns-1:0] last_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_p22            <= CNT_NONE;
      addr_p22          <= '0;
      column_p22        <= 1'b0;
      frame_len_p22     <= '0;
      forward_write_p22 <= '0;
      forward_last_p22  <= '0;
    end else if (pipe_en) begin
      op_p22        <= op_p21;
      addr_p22      <= read_addr;
      column_p22    <= read_column;
      frame_len_p22 <= frame_len_p21;
      for (int unsigned c = 0; c < Columns; c++) begin
        forward_write_p22[c] <= write_mask_p22[c] && addr_p22 == read_addr;
        forward_last_p22[c]  <= write_mask_p23[c] && write_addr_p23 == read_addr;
      end
    end
  end

  // ==========================================================================
  // Scrub port
  // ==========================================================================

  // A scrub read takes the read port when no slot reads and no read waits
  // in p22 behind a stall. The write-back is planned a cycle ahead, for a
  // cycle in which p23 writes nothing, so that the write mask comes from
  // flops. It is dropped if the word was written since the read.

  assign scrub_req = scrub_counter_req.valid && scrub_counter_req.table_id == TBL_COUNTER;
  assign scrub_addr = CounterAddrW'(scrub_counter_req.address);
  assign scrub_read = scrub_req && scrub_state_q == SCRUB_IDLE && !counter_scrub_rsp.done &&
                      !init_active_q && !read_en && !(op_p22 != CNT_NONE && !pipe_en);

  // A column is rewritten if it was corrected, or marked if it is newly
  // uncorrectable. A column already marked keeps its mark.
  assign scrub_fix = scrub_single_q & ~scrub_double_q;
  assign scrub_mark = scrub_double_q & ~scrub_mark_q;
  assign scrub_needs_write = |(scrub_fix | scrub_mark);
  assign scrub_written = write_en && write_addr_p23 == scrub_addr_q;
  assign p23_mask_next = pipe_en ? write_mask_p22 : write_mask_p23;
  assign scrub_write_go = scrub_state_q == SCRUB_WRITE && scrub_needs_write && !scrub_stale_q &&
                          !scrub_written && p23_mask_next == '0;
  assign scrub_done = scrub_state_q == SCRUB_WRITE &&
                      (scrub_write_go || !scrub_needs_write || scrub_stale_q || scrub_written);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state_q <= SCRUB_IDLE;
      scrub_addr_q  <= '0;
      scrub_stale_q <= 1'b0;
    end else begin
      case (scrub_state_q)
        SCRUB_IDLE: begin
          if (scrub_read) begin
            scrub_state_q <= SCRUB_CHECK;
            scrub_addr_q  <= scrub_addr;
            scrub_stale_q <= write_en && write_addr_p23 == scrub_addr;
          end
        end
        SCRUB_CHECK: begin
          scrub_state_q <= SCRUB_WRITE;
          scrub_stale_q <= scrub_stale_q || scrub_written;
        end
        default: begin
          scrub_stale_q <= scrub_stale_q || scrub_written;
          if (scrub_done) begin
            scrub_state_q <= SCRUB_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_write_q <= 1'b0;
    end else begin
      scrub_write_q <= scrub_write_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_scrub_rsp <= '0;
    end else begin
      counter_scrub_rsp.done          <= scrub_done;
      counter_scrub_rsp.corrected     <= ErrReportCountW'($countones(scrub_fix));
      counter_scrub_rsp.uncorrectable <= ErrReportCountW'($countones(scrub_mark));
    end
  end

  // ==========================================================================
  // Read correct (p22)
  // ==========================================================================

  column_word_t [Columns-1:0] ram_rd_data;

  for (genvar c = 0; c < Columns; c++) begin : g_read_dec
    dacl_secded_dec #(
        .DataW(ColumnW)
    ) u_read_dec (
        .data          (ram_rd_data[c].data),
        .check         (ram_rd_data[c].check),
        .data_corrected(read_fixed_p22[c]),
        .single_error  (read_single_p22[c]),
        .double_error  (read_double_p22[c])
    );
  end

  // The scrubbed word is decoded by the same decoders, in the cycle after
  // its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_data_q   <= '0;
      scrub_single_q <= '0;
      scrub_double_q <= '0;
      scrub_mark_q   <= '0;
    end else if (scrub_state_q == SCRUB_CHECK) begin
      for (int unsigned c = 0; c < Columns; c++) begin
        scrub_data_q[c]          <= read_fixed_p22[c];
        scrub_data_q[c].poisoned <= read_fixed_p22[c].poisoned || read_double_p22[c];
        scrub_single_q[c]        <= read_single_p22[c];
        scrub_double_q[c]        <= read_double_p22[c];
        scrub_mark_q[c]          <= read_fixed_p22[c].poisoned;
      end
    end
  end

  // ==========================================================================
  // Update (p22 to p23)
  // ==========================================================================

  column_t [Columns-1:0] base_p22;
  logic    [Columns-1:0] poisoned_p22;
  logic    [Columns-1:0] fresh_double_p22;
  logic    [Columns-1:0] fresh_single_p22;

  always_comb begin
    for (int unsigned c = 0; c < Columns; c++) begin
      fresh_single_p22[c] = 1'b0;
      fresh_double_p22[c] = 1'b0;
      if (forward_write_p22[c]) begin
        base_p22[c] = write_data_p23[c];
      end else if (forward_last_p22[c]) begin
        base_p22[c] = last_data_q[c];
      end else begin
        base_p22[c]         = read_fixed_p22[c];
        fresh_single_p22[c] = read_single_p22[c];
        fresh_double_p22[c] = read_double_p22[c] && !read_fixed_p22[c].poisoned;
      end
      poisoned_p22[c] = base_p22[c].poisoned || fresh_double_p22[c];
    end
  end

  logic    [ PktCountW:0] packets_sum;
  logic    [ByteCountW:0] bytes_sum;
  column_t                hit_column;

  assign packets_sum = {1'b0, base_p22[column_p22].packets} + (PktCountW + 1)'(1);
  assign bytes_sum   = {1'b0, base_p22[column_p22].bytes} + (ByteCountW + 1)'(frame_len_p22);

  always_comb begin
    hit_column = base_p22[column_p22];
    if (poisoned_p22[column_p22]) begin
      hit_column.poisoned = 1'b1;
    end else begin
      hit_column.packets = packets_sum[PktCountW] ? '1 : packets_sum[PktCountW-1:0];
      hit_column.bytes   = bytes_sum[ByteCountW] ? '1 : bytes_sum[ByteCountW-1:0];
    end
  end

  always_comb begin
    write_mask_p22 = '0;
    write_data_p22 = '0;
    case (op_p22)
      CNT_HIT: begin
        write_mask_p22[column_p22] = 1'b1;
        write_data_p22[column_p22] = hit_column;
      end
      CNT_READ_CLEAR: begin
        write_mask_p22 = '1;
      end
      CNT_CLEAR: begin
        write_mask_p22[column_p22] = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // The write stage and the word written last shift together, so the
  // forwarding matches above stay aligned through stalls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_mask_p23 <= '0;
      write_addr_p23 <= '0;
    end else if (pipe_en) begin
      write_mask_p23 <= write_mask_p22;
      write_addr_p23 <= addr_p22;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      write_data_p23 <= write_data_p22;
      last_data_q    <= write_data_p23;
    end
  end

  // ==========================================================================
  // RAM write (p23 to p24), error injection
  // ==========================================================================

  logic                                         update_p22;
  logic                                         inject_hit;
  logic         [Columns-1:0]                   inject_column;
  column_t      [Columns-1:0]                   write_data;
  column_word_t [Columns-1:0]                   write_word;
  column_word_t [Columns-1:0]                   ram_wr_data;
  column_word_t [Columns-1:0]                   ram_wr_mask;
  logic         [Columns-1:0][ColumnCheckW-1:0] write_check;
  logic         [Columns-1:0][  MaskGroups-1:0] mask_group_q;
  logic                                         mask_hold;

  assign update_p22 = pipe_en && op_p22 != CNT_NONE;
  assign write_en = pipe_en && write_mask_p23 != '0;
  assign inject_hit = write_en && !init_active_q && regs_unit_inject.armed &&
                      regs_unit_inject.table_id == TBL_COUNTER;
  assign counter_regs_inject_done = inject_hit;

  // The flip goes to the lowest written column
  assign inject_column[0] = inject_hit && write_mask_p23[0];
  assign inject_column[1] = inject_hit && write_mask_p23[1] && !write_mask_p23[0];

  // Mask flops: all ones through initialization, then the mask of the next
  // cycle's slot write or scrub write
  assign mask_hold = init_active_q && init_addr_q != CounterAddrW'(CounterWords - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_group_q <= '1;
    end else if (!mask_hold) begin
      for (int unsigned c = 0; c < Columns; c++) begin
        mask_group_q[c] <= (p23_mask_next[c] || (scrub_write_go && (scrub_fix[c] || scrub_mark[c])))
                           ? '1 : '0;
      end
    end
  end

  for (genvar c = 0; c < Columns; c++) begin : g_write_enc
    // With data set the flip goes to packet bits 7:0
    assign write_data[c] = scrub_write_q ? scrub_data_q[c] :
        write_data_p23[c] ^ ((inject_column[c] && regs_unit_inject.data) ?
                             ColumnW'(regs_unit_inject.flip_mask) : '0);

    dacl_secded_enc #(
        .DataW(ColumnW)
    ) u_write_enc (
        .data (scrub_write_q ? scrub_data_q[c] : write_data_p23[c]),
        .check(write_check[c])
    );

    assign write_word[c].data = write_data[c];
    assign write_word[c].check = write_check[c] ^
        ((inject_column[c] && !regs_unit_inject.data) ?
         ColumnCheckW'(regs_unit_inject.flip_mask) : '0);
    assign ram_wr_data[c] = init_active_q ? '0 : write_word[c];

    for (genvar bit_index = 0; bit_index < ColumnWordW; bit_index++) begin : g_mask
      assign ram_wr_mask[c][bit_index] = mask_group_q[c][bit_index/MaskGroupW];
    end
  end

  dacl_ram_1r1w #(
      .Width(WordW),
      .Depth(CounterWords)
  ) u_ram (
      .clk    (clk),
      .wr_en  (init_active_q || write_en || scrub_write_q),
      .wr_addr(init_active_q ? init_addr_q : scrub_write_q ? scrub_addr_q : write_addr_p23),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask),
      .rd_en  (read_en || scrub_read),
      .rd_addr(scrub_read ? scrub_addr : read_addr),
      .rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Engine response and error reports
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_engine_rsp <= '0;
    end else begin
      counter_engine_rsp.valid <= update_p22 && op_p22 != CNT_HIT;
      for (int unsigned c = 0; c < Columns; c++) begin
        counter_engine_rsp.packets[c] <= base_p22[c].packets;
        counter_engine_rsp.bytes[c]   <= base_p22[c].bytes;
      end
      counter_engine_rsp.uncorrectable <= |poisoned_p22;
    end
  end

  logic [Columns-1:0] report_columns;

  always_comb begin
    report_columns = '0;
    case (op_p22)
      CNT_HIT:        report_columns[column_p22] = 1'b1;
      CNT_READ_CLEAR: report_columns = '1;
      default: begin
      end
    endcase
  end

  // Slot and scrub errors of one cycle are both counted, the log names the
  // slot's word first
  logic               slot_single;
  logic               slot_double;
  logic [Columns-1:0] scrub_found_single;
  logic [Columns-1:0] scrub_found_double;

  assign slot_single = update_p22 && |(fresh_single_p22 & report_columns);
  assign slot_double = update_p22 && |(fresh_double_p22 & report_columns);
  assign scrub_found_single = scrub_done ? scrub_fix : '0;
  assign scrub_found_double = scrub_done ? scrub_mark : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_regs_err <= '0;
    end else begin
      counter_regs_err.correctable <= slot_single || |scrub_found_single;
      counter_regs_err.uncorrectable <= slot_double || |scrub_found_double;
      counter_regs_err.corrected_count <= (update_p22 ? ErrReportCountW'($countones(
          fresh_single_p22 & report_columns
      )) : '0) + ErrReportCountW'($countones(
          scrub_found_single
      ));
      counter_regs_err.uncorrectable_count <= (update_p22 ? ErrReportCountW'($countones(
          fresh_double_p22 & report_columns
      )) : '0) + ErrReportCountW'($countones(
          scrub_found_double
      ));
      counter_regs_err.table_id <= TBL_COUNTER;
      counter_regs_err.address <= (slot_single || slot_double) ? 16'(addr_p22) : 16'(scrub_addr_q);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{regs_unit_inject.tile, scrub_counter_req.address[15:CounterAddrW],
                           resolve_counter_winner_p19.prio,
                           resolve_counter_winner_p19.action_col, resolve_counter_tag_p19.epoch,
                           resolve_counter_tag_p19.l3, resolve_counter_tag_p19.error};

endmodule

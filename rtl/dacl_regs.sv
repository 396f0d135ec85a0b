// ============================================================================
// dacl_regs.sv : AXI4-Lite register block and command staging
// ============================================================================

module dacl_regs
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles    = 12,
    parameter int unsigned TcamEntries = 64,
    parameter int unsigned ErrSources  = NumTiles + 7,
    parameter int unsigned ScrubCountW = 10
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    output logic irq,

    // Command and completion queues
    output logic                         regs_queue_push,
    output cmd_image_t                   regs_queue_cmd,
    input  logic                         queue_regs_cmd_full,
    input  logic       [QueueLevelW-1:0] queue_regs_cmd_level,
    output logic                         regs_queue_cpl_pop,
    input  logic                         queue_regs_cpl_valid,
    input  cpl_image_t                   queue_regs_cpl,
    input  logic       [QueueLevelW-1:0] queue_regs_cpl_level,

    // Status
    input logic              init_busy,
    input logic              engine_regs_busy,
    input logic              epoch_regs_busy,
    input logic [EpochW-1:0] epoch_regs_active,
    input logic [  SeqW-1:0] ingress_regs_hdr_seq,
    input logic              extract_regs_trunc,
    input logic              extract_regs_nonip,

    // Errors and injection
    input  logic                                       action_regs_lookup_error,
    input  tile_err_report_t [           NumTiles-1:0] tile_regs_err,
    input  err_report_t      [ErrSources-NumTiles-1:0] unit_regs_err,
    output err_inject_t                                regs_unit_inject,
    input  logic             [         ErrSources-1:0] unit_regs_inject_done,

    // Scrubber
    output logic                   regs_scrub_enable,
    output logic [           15:0] regs_scrub_interval,
    output logic [           15:0] regs_ingress_scrub_guard,
    input  logic                   scrub_regs_pass_done,
    input  logic [ScrubCountW-1:0] scrub_regs_corrected,
    input  logic [ScrubCountW-1:0] scrub_regs_uncorrectable
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  localparam int unsigned WordAddrW = AxilAddrW - 2;
  localparam int unsigned StagingIdxW = $clog2(CmdWords);
  localparam int unsigned CplIdxW = $clog2(CplWords);
  localparam int unsigned StatCountW = 32;
  localparam int unsigned ScrubIntervalW = 16;

  typedef logic [WordAddrW-1:0] word_addr_t;

  localparam word_addr_t WordId = word_addr_t'(RegId >> 2);
  localparam word_addr_t WordConfig = word_addr_t'(RegConfig >> 2);
  localparam word_addr_t WordVersion = word_addr_t'(RegVersion >> 2);
  localparam word_addr_t WordStatus = word_addr_t'(RegStatus >> 2);
  localparam word_addr_t WordEpoch = word_addr_t'(RegEpoch >> 2);
  localparam word_addr_t WordQueueLevel = word_addr_t'(RegQueueLevel >> 2);
  localparam word_addr_t WordHdrSeq = word_addr_t'(RegHdrSeq >> 2);
  localparam word_addr_t WordIrqStatus = word_addr_t'(RegIrqStatus >> 2);
  localparam word_addr_t WordIrqMask = word_addr_t'(RegIrqMask >> 2);
  localparam word_addr_t WordIrqClear = word_addr_t'(RegIrqClear >> 2);
  localparam word_addr_t WordErrCorrLog = word_addr_t'(RegErrCorrLog >> 2);
  localparam word_addr_t WordErrUncorrLog = word_addr_t'(RegErrUncorrLog >> 2);
  localparam word_addr_t WordErrCounts = word_addr_t'(RegErrCounts >> 2);
  localparam word_addr_t WordErrInject = word_addr_t'(RegErrInject >> 2);
  localparam word_addr_t WordStatTrunc = word_addr_t'(RegStatTrunc >> 2);
  localparam word_addr_t WordStatNonIp = word_addr_t'(RegStatNonIp >> 2);
  localparam word_addr_t WordScrubControl = word_addr_t'(RegScrubControl >> 2);
  localparam word_addr_t WordScrubGuard = word_addr_t'(RegScrubGuard >> 2);
  localparam word_addr_t WordScrubPasses = word_addr_t'(RegScrubPasses >> 2);
  localparam word_addr_t WordScrubErrors = word_addr_t'(RegScrubErrors >> 2);
  localparam word_addr_t WordCmdPush = word_addr_t'(RegCmdPush >> 2);
  localparam word_addr_t WordCplPop = word_addr_t'(RegCplPop >> 2);
  localparam word_addr_t WordStaging = word_addr_t'(RegStaging >> 2);
  localparam word_addr_t WordCompletion = word_addr_t'(RegCompletion >> 2);

  // Sticky causes that IRQ_CLEAR may clear
  localparam logic [IrqCauses-1:0] IrqSticky =
      IrqCauses'((1 << IrqUncorrectable) | (1 << IrqCorrectable) |
                 (1 << IrqCmdOverflow) | (1 << IrqInitDone));

  // ==========================================================================
  // Nets
  // ==========================================================================

  logic                                  bus_active_q;

  // Write channel
  logic                                  write_addr_held_q;
  logic                                  write_data_held_q;
  word_addr_t                            write_addr_q;
  logic       [     AxilDataW-1:0]       write_data_q;
  logic       [               3:0]       write_strb_q;
  logic                                  write_fire;
  logic       [     AxilDataW-1:0]       write_bit_mask;
  logic       [               1:0]       write_resp;
  logic                                  bvalid_q;
  logic       [               1:0]       bresp_q;

  // Read channel
  logic                                  read_held_q;
  word_addr_t                            read_addr_q;
  logic       [     AxilDataW-1:0]       read_data;
  logic                                  rvalid_q;
  logic       [     AxilDataW-1:0]       rdata_q;

  // Write decode
  logic                                  write_staging;
  logic                                  write_irq_mask;
  logic                                  write_irq_clear;
  logic                                  write_err_counts;
  logic                                  write_err_inject;
  logic                                  write_stat_trunc;
  logic                                  write_stat_nonip;
  logic                                  write_scrub_control;
  logic                                  write_scrub_guard;
  logic                                  write_scrub_errors;
  logic                                  write_cmd_push;
  logic                                  write_cpl_pop;
  logic                                  push_accept;
  logic                                  push_refuse;

  // Registers
  logic       [      CmdWords-1:0][31:0] staging_q;
  logic       [     IrqCauses-1:0]       irq_status_q;
  logic       [     IrqCauses-1:0]       irq_mask_q;
  logic       [     IrqCauses-1:0]       irq_set;
  logic       [     IrqCauses-1:0]       irq_clear;
  logic                                  irq_q;
  logic                                  init_busy_q;
  logic       [    StatCountW-1:0]       trunc_count_q;
  logic       [    StatCountW-1:0]       nonip_count_q;
  logic                                  scrub_enable_q;
  logic       [ScrubIntervalW-1:0]       scrub_interval_q;
  logic       [ScrubIntervalW-1:0]       scrub_guard_q;

  // Error block
  logic       [     AxilDataW-1:0]       corr_log;
  logic       [     AxilDataW-1:0]       uncorr_log;
  logic       [     AxilDataW-1:0]       err_counts;
  logic       [     AxilDataW-1:0]       inject_word;
  logic       [     AxilDataW-1:0]       scrub_passes;
  logic       [     AxilDataW-1:0]       scrub_errors;
  logic                                  err_uncorrectable;
  logic                                  err_correctable;

  // Header statistics
  logic                                  trunc_q;
  logic                                  nonip_q;

  logic                                  unused_regs;

  assign unused_regs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // ==========================================================================
  // Bus enable
  // ==========================================================================

  // Every ready is gated by this flop, so none is high during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_active_q <= 1'b0;
    end else begin
      bus_active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Write channel
  // ==========================================================================

  assign s_axil_awready = bus_active_q && !write_addr_held_q && !bvalid_q;
  assign s_axil_wready  = bus_active_q && !write_data_held_q && !bvalid_q;
  assign write_fire     = write_addr_held_q && write_data_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_held_q <= 1'b0;
      write_data_held_q <= 1'b0;
    end else begin
      if (write_fire) begin
        write_addr_held_q <= 1'b0;
        write_data_held_q <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) begin
          write_addr_held_q <= 1'b1;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          write_data_held_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (s_axil_awvalid && s_axil_awready) begin
      write_addr_q <= s_axil_awaddr[AxilAddrW-1:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_data_q <= '0;
      write_strb_q <= '0;
    end else if (s_axil_wvalid && s_axil_wready) begin
      write_data_q <= s_axil_wdata;
      write_strb_q <= s_axil_wstrb;
    end
  end

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      write_bit_mask[8*i+:8] = {8{write_strb_q[i]}};
    end
  end

  assign write_resp = push_refuse || (write_cpl_pop && !queue_regs_cpl_valid) ?
                      RespSlvErr : RespOkay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
    end else begin
      if (write_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_resp;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;

  // ==========================================================================
  // Write decode
  // ==========================================================================

  assign write_staging = write_fire &&
      (write_addr_q[WordAddrW-1:StagingIdxW] == WordStaging[WordAddrW-1:StagingIdxW]);
  assign write_irq_mask = write_fire && (write_addr_q == WordIrqMask);
  assign write_irq_clear = write_fire && (write_addr_q == WordIrqClear);
  assign write_err_counts = write_fire && (write_addr_q == WordErrCounts);
  assign write_err_inject = write_fire && (write_addr_q == WordErrInject);
  assign write_stat_trunc = write_fire && (write_addr_q == WordStatTrunc);
  assign write_stat_nonip = write_fire && (write_addr_q == WordStatNonIp);
  assign write_scrub_control = write_fire && (write_addr_q == WordScrubControl);
  assign write_scrub_guard = write_fire && (write_addr_q == WordScrubGuard);
  assign write_scrub_errors = write_fire && (write_addr_q == WordScrubErrors);
  assign write_cmd_push = write_fire && (write_addr_q == WordCmdPush);
  assign write_cpl_pop = write_fire && (write_addr_q == WordCplPop);

  // A push is refused while the overflow cause is set, so a batch that lost
  // a command can never reach its commit
  assign push_accept = write_cmd_push && !queue_regs_cmd_full && !irq_status_q[IrqCmdOverflow];
  assign push_refuse = write_cmd_push && !push_accept;

  assign regs_queue_push = push_accept;
  assign regs_queue_cmd = cmd_image_t'(staging_q);
  assign regs_queue_cpl_pop = write_cpl_pop && queue_regs_cpl_valid;

  // ==========================================================================
  // Staging window
  // ==========================================================================

  for (genvar word = 0; word < CmdWords; word++) begin : g_staging
    logic word_write;

    assign word_write = write_staging && (write_addr_q[StagingIdxW-1:0] == StagingIdxW'(word));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staging_q[word] <= '0;
      end else if (word_write) begin
        staging_q[word] <= (staging_q[word] & ~write_bit_mask) | (write_data_q & write_bit_mask);
      end
    end
  end

  // ==========================================================================
  // Error logs, counts and injection
  // ==========================================================================

  dacl_regs_errors #(
      .TileSources(NumTiles),
      .ErrSources (ErrSources),
      .ScrubCountW(ScrubCountW)
  ) u_errors (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_errors_counts_clear (write_err_counts),
      .regs_errors_scrub_clear  (write_scrub_errors),
      .regs_errors_inject_write (write_err_inject),
      .regs_errors_write_data   (write_data_q),
      .action_regs_lookup_error (action_regs_lookup_error),
      .tile_regs_err            (tile_regs_err),
      .unit_regs_err            (unit_regs_err),
      .regs_unit_inject         (regs_unit_inject),
      .unit_regs_inject_done    (unit_regs_inject_done),
      .scrub_regs_pass_done     (scrub_regs_pass_done),
      .scrub_regs_corrected     (scrub_regs_corrected),
      .scrub_regs_uncorrectable (scrub_regs_uncorrectable),
      .errors_regs_corr_log     (corr_log),
      .errors_regs_uncorr_log   (uncorr_log),
      .errors_regs_counts       (err_counts),
      .errors_regs_inject       (inject_word),
      .errors_regs_scrub_passes (scrub_passes),
      .errors_regs_scrub_errors (scrub_errors),
      .errors_regs_uncorrectable(err_uncorrectable),
      .errors_regs_correctable  (err_correctable)
  );

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= '0;
    end else if (write_scrub_control) begin
      scrub_enable_q   <= write_data_q[0];
      scrub_interval_q <= write_data_q[31:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_guard_q <= '0;
    end else if (write_scrub_guard) begin
      scrub_guard_q <= write_data_q[ScrubIntervalW-1:0];
    end
  end

  assign regs_scrub_enable        = scrub_enable_q;
  assign regs_scrub_interval      = scrub_interval_q;
  assign regs_ingress_scrub_guard = scrub_guard_q;

  // ==========================================================================
  // Header statistics
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_q <= 1'b0;
      nonip_q <= 1'b0;
    end else begin
      trunc_q <= extract_regs_trunc;
      nonip_q <= extract_regs_nonip;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_count_q <= '0;
    end else if (write_stat_trunc || trunc_q) begin
      if (write_stat_trunc) begin
        trunc_count_q <= StatCountW'(trunc_q);
      end else if (trunc_count_q != '1) begin
        trunc_count_q <= trunc_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonip_count_q <= '0;
    end else if (write_stat_nonip || nonip_q) begin
      if (write_stat_nonip) begin
        nonip_count_q <= StatCountW'(nonip_q);
      end else if (nonip_count_q != '1) begin
        nonip_count_q <= nonip_count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
    end else begin
      init_busy_q <= init_busy;
    end
  end

  always_comb begin
    irq_set                   = '0;
    irq_set[IrqUncorrectable] = err_uncorrectable;
    irq_set[IrqCorrectable]   = err_correctable;
    irq_set[IrqCmdOverflow]   = push_refuse;
    irq_set[IrqInitDone]      = init_busy_q && !init_busy;
  end

  assign irq_clear = write_irq_clear ? write_data_q[IrqCauses-1:0] & IrqSticky : '0;

  // A cause raised in the cycle of its clear stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q                <= (irq_status_q & ~irq_clear) | irq_set;
      irq_status_q[IrqCompletion] <= queue_regs_cpl_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask_q <= '0;
    end else if (write_irq_mask && write_strb_q[0]) begin
      irq_mask_q <= write_data_q[IrqCauses-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_mask_q);
    end
  end

  assign irq = irq_q;

  // ==========================================================================
  // Read channel
  // ==========================================================================

  assign s_axil_arready = bus_active_q && !read_held_q && !rvalid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_held_q <= 1'b0;
    end else begin
      read_held_q <= s_axil_arvalid && s_axil_arready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      read_addr_q <= s_axil_araddr[AxilAddrW-1:2];
    end
  end

  // Registers are read in the cycle after the address is taken. A write
  // applied in that cycle shows up in later reads only.
  always_comb begin
    read_data = '0;
    if (read_addr_q[WordAddrW-1:StagingIdxW] == WordStaging[WordAddrW-1:StagingIdxW]) begin
      read_data = staging_q[read_addr_q[StagingIdxW-1:0]];
    end else if (read_addr_q[WordAddrW-1:CplIdxW] == WordCompletion[WordAddrW-1:CplIdxW]) begin
      if (queue_regs_cpl_valid) begin
        read_data = queue_regs_cpl.word[read_addr_q[CplIdxW-1:0]];
      end
    end else begin
      case (read_addr_q)
        WordId: read_data = BlockId;
        WordConfig: read_data = {8'd0, 8'(LookupLatency), 8'(TcamEntries), 8'(NumTiles)};
        WordVersion: read_data = {VersionMajor, VersionMinor};
        WordStatus:
        read_data = {
          28'd0, irq_status_q[IrqCmdOverflow], epoch_regs_busy, engine_regs_busy, init_busy
        };
        WordEpoch: read_data = 32'(epoch_regs_active);
        WordQueueLevel: read_data = {9'd0, queue_regs_cpl_level, 9'd0, queue_regs_cmd_level};
        WordHdrSeq: read_data = ingress_regs_hdr_seq;
        WordIrqStatus: read_data = 32'(irq_status_q);
        WordIrqMask: read_data = 32'(irq_mask_q);
        WordErrCorrLog: read_data = corr_log;
        WordErrUncorrLog: read_data = uncorr_log;
        WordErrCounts: read_data = err_counts;
        WordErrInject: read_data = inject_word;
        WordStatTrunc: read_data = trunc_count_q;
        WordStatNonIp: read_data = nonip_count_q;
        WordScrubControl: read_data = {scrub_interval_q, 15'd0, scrub_enable_q};
        WordScrubGuard: read_data = 32'(scrub_guard_q);
        WordScrubPasses: read_data = scrub_passes;
        WordScrubErrors: read_data = scrub_errors;
        default: read_data = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
    end else begin
      if (read_held_q) begin
        rvalid_q <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (read_held_q) begin
      rdata_q <= read_data;
    end
  end

  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata  = rdata_q;
  assign s_axil_rresp  = RespOkay;

endmodule

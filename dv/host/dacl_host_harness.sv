// ============================================================================
// dacl_host_harness.sv : register block and queues under test
// ============================================================================

module dacl_host_harness
  import dacl_pkg::*;
#(
    parameter int unsigned NumTiles      = 12,
    parameter int unsigned TcamEntries   = 64,
    parameter int unsigned ScrubCountW   = 12,
    parameter int unsigned CmdQueueWords = CmdWords
) (
    input logic clk,
    input logic rst_n,

    // Host registers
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
    output logic                 irq,

    // Engine side
    output logic       queue_engine_cmd_valid,
    output cmd_image_t queue_engine_cmd,
    output logic       queue_engine_cmd_uncorrectable,
    input  logic       engine_queue_cmd_pop,
    input  logic       engine_queue_cpl_push,
    input  cpl_image_t engine_queue_cpl,
    output logic       queue_engine_cpl_full,

    // Status and error sources
    input  logic                         init_busy,
    input  logic                         engine_regs_busy,
    input  logic                         epoch_regs_busy,
    input  logic        [    EpochW-1:0] epoch_regs_active,
    input  logic        [      SeqW-1:0] ingress_regs_hdr_seq,
    input  logic                         extract_regs_trunc,
    input  logic                         extract_regs_nonip,
    input  logic                         action_regs_lookup_error,
    input  tile_err_report_t [NumTiles+7-1:0] other_regs_err,
    input  logic        [NumTiles+7-1:0] other_regs_inject_done,
    output err_inject_t                  regs_unit_inject,

    // Scrubber
    output logic                         regs_scrub_enable,
    output logic        [          15:0] regs_scrub_interval,
    output logic        [          15:0] regs_ingress_scrub_guard,
    input  logic                         scrub_regs_pass_done,
    input  logic        [ScrubCountW-1:0] scrub_regs_corrected,
    input  logic        [ScrubCountW-1:0] scrub_regs_uncorrectable,

    // Observation
    output logic                   rst_n_sync,
    output logic                   regs_queue_push,
    output logic                   queue_regs_inject_done,
    output logic [QueueLevelW-1:0] queue_regs_cmd_level,
    output logic [QueueLevelW-1:0] queue_regs_cpl_level,

    // Queue scrub port
    input  scrub_req_t scrub_queue_req,
    output scrub_rsp_t queue_scrub_rsp
);

  localparam int unsigned ErrSrcQueue = NumTiles + 6;
  localparam int unsigned ErrSources = NumTiles + 7;

  cmd_image_t                   regs_queue_cmd;
  logic                         queue_regs_cmd_full;
  logic                         regs_queue_cpl_pop;
  logic                         queue_regs_cpl_valid;
  cpl_image_t                   queue_regs_cpl;
  tile_err_report_t [  NumTiles-1:0] tile_regs_err;
  err_report_t      [ErrSources-1:0] unit_regs_err;
  logic             [ErrSources-1:0] unit_regs_inject_done;
  err_report_t                       queue_regs_err;

  // Every source is driven in the tile layout. The other units take its
  // corrected table and address and the low bits of its counts.
  always_comb begin
    for (int i = 0; i < ErrSources; i++) begin
      unit_regs_err[i] = '{
          corrected_count: other_regs_err[i].corrected_count[ErrReportCountW-1:0],
          uncorrectable_count: other_regs_err[i].uncorrectable_count[ErrReportCountW-1:0],
          correctable: other_regs_err[i].correctable,
          uncorrectable: other_regs_err[i].uncorrectable,
          table_id: other_regs_err[i].corrected_table_id,
          address: other_regs_err[i].corrected_address
      };
    end
    tile_regs_err                      = other_regs_err[NumTiles-1:0];
    unit_regs_err[ErrSrcQueue]         = queue_regs_err;
    unit_regs_inject_done              = other_regs_inject_done;
    unit_regs_inject_done[ErrSrcQueue] = queue_regs_inject_done;
  end

  dacl_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  dacl_regs #(
      .NumTiles   (NumTiles),
      .TcamEntries(TcamEntries),
      .ErrSources (ErrSources),
      .ScrubCountW(ScrubCountW)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (s_axil_awprot),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (s_axil_arprot),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .irq                     (irq),
      .regs_queue_push         (regs_queue_push),
      .regs_queue_cmd          (regs_queue_cmd),
      .queue_regs_cmd_full     (queue_regs_cmd_full),
      .queue_regs_cmd_level    (queue_regs_cmd_level),
      .regs_queue_cpl_pop      (regs_queue_cpl_pop),
      .queue_regs_cpl_valid    (queue_regs_cpl_valid),
      .queue_regs_cpl          (queue_regs_cpl),
      .queue_regs_cpl_level    (queue_regs_cpl_level),
      .init_busy               (init_busy),
      .engine_regs_busy        (engine_regs_busy),
      .epoch_regs_busy         (epoch_regs_busy),
      .epoch_regs_active       (epoch_regs_active),
      .ingress_regs_hdr_seq    (ingress_regs_hdr_seq),
      .extract_regs_trunc      (extract_regs_trunc),
      .extract_regs_nonip      (extract_regs_nonip),
      .action_regs_lookup_error(action_regs_lookup_error),
      .tile_regs_err           (tile_regs_err),
      .unit_regs_err           (unit_regs_err[ErrSources-1:NumTiles]),
      .regs_unit_inject        (regs_unit_inject),
      .unit_regs_inject_done   (unit_regs_inject_done),
      .regs_scrub_enable       (regs_scrub_enable),
      .regs_scrub_interval     (regs_scrub_interval),
      .regs_ingress_scrub_guard(regs_ingress_scrub_guard),
      .scrub_regs_pass_done    (scrub_regs_pass_done),
      .scrub_regs_corrected    (scrub_regs_corrected),
      .scrub_regs_uncorrectable(scrub_regs_uncorrectable)
  );

  dacl_cmd_queue #(
      .CmdQueueWords(CmdQueueWords)
  ) u_cmd_queue (
      .clk                           (clk),
      .rst_n                         (rst_n_sync),
      .regs_queue_push               (regs_queue_push),
      .regs_queue_cmd                (regs_queue_cmd),
      .queue_regs_cmd_full           (queue_regs_cmd_full),
      .queue_regs_cmd_level          (queue_regs_cmd_level),
      .queue_engine_cmd_valid        (queue_engine_cmd_valid),
      .queue_engine_cmd              (queue_engine_cmd),
      .queue_engine_cmd_uncorrectable(queue_engine_cmd_uncorrectable),
      .engine_queue_cmd_pop          (engine_queue_cmd_pop),
      .engine_queue_cpl_push         (engine_queue_cpl_push),
      .engine_queue_cpl              (engine_queue_cpl),
      .queue_engine_cpl_full         (queue_engine_cpl_full),
      .regs_queue_cpl_pop            (regs_queue_cpl_pop),
      .queue_regs_cpl_valid          (queue_regs_cpl_valid),
      .queue_regs_cpl                (queue_regs_cpl),
      .queue_regs_cpl_level          (queue_regs_cpl_level),
      .regs_unit_inject              (regs_unit_inject),
      .queue_regs_inject_done        (queue_regs_inject_done),
      .queue_regs_err                (queue_regs_err),
      .scrub_queue_req               (scrub_queue_req),
      .queue_scrub_rsp               (queue_scrub_rsp)
  );

endmodule

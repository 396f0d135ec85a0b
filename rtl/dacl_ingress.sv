// ============================================================================
// dacl_ingress.sv : header accept, slot grant, epoch tag
// ============================================================================

module dacl_ingress
  import dacl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_en,
    input logic init_busy,

    // Header stream
    input  logic                s_axis_hdr_tvalid,
    output logic                s_axis_hdr_tready,
    input  logic [    HdrW-1:0] s_axis_hdr_tdata,
    input  logic [HdrBytes-1:0] s_axis_hdr_tkeep,
    input  logic                s_axis_hdr_tlast,
    input  logic [HdrUserW-1:0] s_axis_hdr_tuser,

    // Key extractor
    output hdr_beat_t ingress_extract_beat_p0,
    output pipe_tag_t ingress_extract_tag_p0,

    // Update engine and scrubber
    input  logic        engine_ingress_slot_req,
    output logic        ingress_engine_slot_grant,
    input  logic        scrub_ingress_slot_req,
    output logic        ingress_scrub_slot_grant,
    input  logic [15:0] regs_ingress_scrub_guard,

    // Epoch controller
    input  logic [EpochW-1:0] epoch_ingress_active,
    input  logic              epoch_ingress_flip,
    output logic              ingress_epoch_flip_done,
    output logic [  SeqW-1:0] ingress_epoch_flip_seq,
    output logic              ingress_epoch_accept,
    output logic              ingress_epoch_accept_bank,

    // Register block
    output logic [SeqW-1:0] ingress_regs_hdr_seq
);

  // A waiting header meets at most one slot in this many p0 entries
  localparam int unsigned SlotSpacing = 4;
  localparam int unsigned HistoryW = SlotSpacing - 1;
  localparam int unsigned GuardW = 16;

  // ==========================================================================
  // Nets
  // ==========================================================================

  logic                     out_of_reset;
  logic                     pipe_open;
  logic                     slot_spaced;
  logic                     slot_insert;
  logic                     scrub_insert;
  logic                     any_insert;
  logic                     guard_due;
  logic      [  GuardW-1:0] guard_count_q;
  logic                     hdr_accept;
  logic      [HistoryW-1:0] slot_history;
  logic      [    SeqW-1:0] hdr_seq;
  logic                     flip_done;
  hdr_user_t                hdr_user;
  hdr_beat_t                beat_p0;
  pipe_tag_t                tag_p0;
  pipe_tag_t                tag_next;

  // Every beat is one header, so TLAST is ignored
  logic                     unused_ingress;

  assign hdr_user       = hdr_user_t'(s_axis_hdr_tuser);
  assign unused_ingress = ^{s_axis_hdr_tlast, hdr_user.reserved};

  // ==========================================================================
  // Accept and slot insertion
  // ==========================================================================

  // Ready comes from a flop rather than from rst_n, so it is low throughout
  // reset and in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign pipe_open = out_of_reset && pipe_en && !init_busy;

  // A waiting header yields to a slot only when none of the last three p0
  // entries was a slot. With no header waiting, slots go back to back.
  assign slot_spaced = !s_axis_hdr_tvalid || (slot_history == '0);
  assign slot_insert = pipe_open && engine_ingress_slot_req && slot_spaced;


  // The scrubber gets a slot only when the engine does not ask. While a
  // header waits it needs the guard, and the spacing rule counts its slots
  // with the engine's.
  assign guard_due    = (regs_ingress_scrub_guard != '0) &&
                        (guard_count_q >= regs_ingress_scrub_guard);
  assign scrub_insert = pipe_open && scrub_ingress_slot_req && !engine_ingress_slot_req &&
                        (!s_axis_hdr_tvalid || (guard_due && slot_history == '0));
  assign any_insert = slot_insert || scrub_insert;

  assign s_axis_hdr_tready = pipe_open && !any_insert;
  assign hdr_accept = s_axis_hdr_tvalid && s_axis_hdr_tready;
  assign ingress_engine_slot_grant = slot_insert;
  assign ingress_scrub_slot_grant = scrub_insert;

  // Slot history, counted in p0 entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_history <= '0;
    end else if (pipe_en) begin
      slot_history <= {slot_history[HistoryW-2:0], any_insert};
    end
  end

  // p0 entries since the last scrubber slot, that slot included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_count_q <= '0;
    end else if (scrub_insert) begin
      guard_count_q <= GuardW'(1);
    end else if (pipe_en && guard_count_q != '1) begin
      guard_count_q <= guard_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // p0 register
  // ==========================================================================

  always_comb begin
    tag_next             = '0;
    tag_next.hdr_valid   = hdr_accept;
    tag_next.maint_valid = slot_insert;
    tag_next.epoch       = epoch_ingress_active;
    tag_next.l3          = L3_NONE;
    tag_next.frame_len   = hdr_accept ? hdr_user.frame_len : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p0 <= '0;
    end else if (pipe_en) begin
      tag_p0 <= tag_next;
    end
  end

  // Beat data is loaded only with a header
  always_ff @(posedge clk) begin
    if (hdr_accept) begin
      beat_p0.data      <= s_axis_hdr_tdata;
      beat_p0.keep      <= s_axis_hdr_tkeep;
      beat_p0.in_port   <= hdr_user.in_port;
      beat_p0.frame_len <= hdr_user.frame_len;
    end
  end

  assign ingress_extract_beat_p0 = beat_p0;
  assign ingress_extract_tag_p0  = tag_p0;

  // ==========================================================================
  // Sequence number and epoch handshake
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_seq <= '0;
    end else if (hdr_accept) begin
      hdr_seq <= hdr_seq + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_done <= 1'b0;
    end else begin
      flip_done <= epoch_ingress_flip;
    end
  end

  // The counter already includes a header accepted in the flip cycle, so it
  // names the first header of the new epoch one cycle later
  assign ingress_epoch_flip_done   = flip_done;
  assign ingress_epoch_flip_seq    = hdr_seq;
  assign ingress_epoch_accept      = hdr_accept;
  assign ingress_epoch_accept_bank = epoch_ingress_active[0];
  assign ingress_regs_hdr_seq      = hdr_seq;

endmodule

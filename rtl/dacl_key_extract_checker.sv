// ============================================================================
// dacl_key_extract_checker.sv : key extractor output assertions
// ============================================================================

module dacl_key_extract_checker
  import dacl_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        pipe_en,
    input pipe_tag_t   ingress_extract_tag_p0,
    input hdr_fields_t extract_range_fields_p4,
    input pipe_tag_t   extract_range_tag_p4,
    input logic        extract_regs_trunc,
    input logic        extract_regs_nonip
);

  localparam int unsigned Depth = StageFields - StageIngress;

  logic                    checks_on;
  pipe_tag_t   [Depth-1:0] tag_shadow;
  pipe_tag_t               tag_expected;
  hdr_fields_t             fields;
  pipe_tag_t               tag;
  logic                    header_p4;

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

  // Tag delay line, independent of the design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_shadow <= '0;
    end else if (pipe_en) begin
      tag_shadow <= {tag_shadow[Depth-2:0], ingress_extract_tag_p0};
    end
  end

  assign fields    = extract_range_fields_p4;
  assign tag       = extract_range_tag_p4;
  assign header_p4 = tag.hdr_valid;

  always_comb begin
    tag_expected    = tag_shadow[Depth-1];
    tag_expected.l3 = tag.l3;
  end

  // ==========================================================================
  // Tag
  // ==========================================================================

  assert_tag_delay :
  assert property (@(posedge clk) disable iff (!checks_on) tag == tag_expected);

  assert_tag_l3 :
  assert property (@(posedge clk) disable iff (!checks_on) header_p4 |-> tag.l3 == fields.l3);

  assert_slot_no_l3 :
  assert property (@(posedge clk) disable iff (!checks_on) !header_p4 |-> tag.l3 == L3_NONE);

  // ==========================================================================
  // Statistics
  // ==========================================================================

  assert_trunc_header :
  assert property (@(posedge clk) disable iff (!checks_on)
    extract_regs_trunc |-> pipe_en && header_p4 && fields.l3 != L3_NONE);

  assert_nonip_header :
  assert property (@(posedge clk) disable iff (!checks_on)
    extract_regs_nonip |-> pipe_en && header_p4);

  assert_nonip_exact :
  assert property (@(posedge clk) disable iff (!checks_on)
    pipe_en && header_p4 |-> extract_regs_nonip == (fields.l3 == L3_NONE));

  assert_fragment_no_trunc :
  assert property (@(posedge clk) disable iff (!checks_on)
    extract_regs_trunc |-> !fields.meta.fragment);

  // ==========================================================================
  // Fields
  // ==========================================================================

  assert_nonip_zero :
  assert property (@(posedge clk) disable iff (!checks_on)
    header_p4 && fields.l3 == L3_NONE |-> fields == '0);

  assert_l3_encoding :
  assert property (@(posedge clk) disable iff (!checks_on)
    header_p4 |-> fields.l3 inside {L3_NONE, L3_IPV4, L3_IPV6});

  assert_ipv4_upper_zero :
  assert property (@(posedge clk) disable iff (!checks_on)
    header_p4 && fields.l3 == L3_IPV4 |->
      fields.src_addr[AddrW-1:32] == '0 && fields.dst_addr[AddrW-1:32] == '0);

  assert_fragment_no_l4 :
  assert property (@(posedge clk) disable iff (!checks_on)
    header_p4 && fields.meta.fragment |->
      fields.src_port == '0 && fields.dst_port == '0 &&
      {fields.meta.syn, fields.meta.ack, fields.meta.fin, fields.meta.rst} == '0);

  assert_trunc_no_l4 :
  assert property (@(posedge clk) disable iff (!checks_on)
    extract_regs_trunc |->
      fields.src_port == '0 && fields.dst_port == '0 &&
      {fields.meta.syn, fields.meta.ack, fields.meta.fin, fields.meta.rst} == '0);

endmodule

bind dacl_key_extract dacl_key_extract_checker u_key_extract_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pipe_en                (pipe_en),
    .ingress_extract_tag_p0 (ingress_extract_tag_p0),
    .extract_range_fields_p4(extract_range_fields_p4),
    .extract_range_tag_p4   (extract_range_tag_p4),
    .extract_regs_trunc     (extract_regs_trunc),
    .extract_regs_nonip     (extract_regs_nonip)
);

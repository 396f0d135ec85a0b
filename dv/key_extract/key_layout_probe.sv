// ============================================================================
// key_layout_probe.sv : package key helpers and struct fields for the testbench
// ============================================================================

module key_layout_probe
  import dacl_pkg::*;
(
    // Fields and keys
    input  hdr_fields_t                 fields,
    input  logic        [IntervalW-1:0] src_interval,
    input  logic        [IntervalW-1:0] dst_interval,
    output lookup_key_t                 lookup_key,
    output logic        [ TcamKeyW-1:0] tcam_key,
    output logic        [          5:0] meta_dscp,
    output logic                        meta_syn,
    output logic                        meta_ack,
    output logic                        meta_fin,
    output logic                        meta_rst,
    output logic                        meta_fragment,
    output logic        [  InPortW-1:0] meta_in_port,

    // Header beat
    input  hdr_beat_t                 beat,
    input  logic      [          6:0] byte_index,
    output logic      [          7:0] beat_byte,
    output logic      [ HdrBytes-1:0] beat_keep,
    output logic      [  InPortW-1:0] beat_in_port,
    output logic      [FrameLenW-1:0] beat_frame_len,

    // Slot tag
    input  pipe_tag_t                 tag,
    output logic                      tag_hdr_valid,
    output logic                      tag_maint_valid,
    output logic      [   EpochW-1:0] tag_epoch,
    output logic      [          1:0] tag_l3,
    output logic      [FrameLenW-1:0] tag_frame_len,

    // Packed widths
    output logic [15:0] fields_width,
    output logic [15:0] beat_width,
    output logic [15:0] tag_width,
    output logic [15:0] lookup_key_width
);

  assign lookup_key       = make_lookup_key(fields, src_interval, dst_interval);
  assign tcam_key         = make_tcam_key(fields);
  assign meta_dscp        = fields.meta.dscp;
  assign meta_syn         = fields.meta.syn;
  assign meta_ack         = fields.meta.ack;
  assign meta_fin         = fields.meta.fin;
  assign meta_rst         = fields.meta.rst;
  assign meta_fragment    = fields.meta.fragment;
  assign meta_in_port     = fields.meta.in_port;

  assign beat_byte        = beat.data[8*byte_index+:8];
  assign beat_keep        = beat.keep;
  assign beat_in_port     = beat.in_port;
  assign beat_frame_len   = beat.frame_len;

  assign tag_hdr_valid    = tag.hdr_valid;
  assign tag_maint_valid  = tag.maint_valid;
  assign tag_epoch        = tag.epoch;
  assign tag_l3           = tag.l3;
  assign tag_frame_len    = tag.frame_len;

  assign fields_width     = 16'($bits(hdr_fields_t));
  assign beat_width       = 16'($bits(hdr_beat_t));
  assign tag_width        = 16'($bits(pipe_tag_t));
  assign lookup_key_width = 16'($bits(lookup_key_t));

endmodule

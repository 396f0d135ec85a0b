// ============================================================================
// dacl_key_extract.sv : header parser into lookup fields
// ============================================================================

module dacl_key_extract
  import dacl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_en,

    // Ingress
    input hdr_beat_t ingress_extract_beat_p0,
    input pipe_tag_t ingress_extract_tag_p0,

    // Port range encoder and TCAM
    output hdr_fields_t extract_range_fields_p4,
    output pipe_tag_t   extract_range_tag_p4,

    // Statistics
    output logic extract_regs_trunc,
    output logic extract_regs_nonip
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [15:0] EtherIpv6 = 16'h86DD;
  localparam logic [15:0] TpidCtag = 16'h8100;
  localparam logic [15:0] TpidStag = 16'h88A8;

  localparam logic [ProtoW-1:0] ProtoIcmp = 8'd1;
  localparam logic [ProtoW-1:0] ProtoTcp = 8'd6;
  localparam logic [ProtoW-1:0] ProtoUdp = 8'd17;
  localparam logic [ProtoW-1:0] ProtoIcmpv6 = 8'd58;
  localparam logic [ProtoW-1:0] ExtHopByHop = 8'd0;
  localparam logic [ProtoW-1:0] ExtRouting = 8'd43;
  localparam logic [ProtoW-1:0] ExtFragment = 8'd44;
  localparam logic [ProtoW-1:0] ExtDestOpts = 8'd60;

  localparam int unsigned EtherBytes = 14;
  localparam int unsigned VlanBytes = 4;
  localparam int unsigned Ipv4Bytes = 20;
  localparam int unsigned Ipv6Bytes = 40;
  localparam int unsigned ExtUnit = 8;
  localparam int unsigned TcpBytes = 14;
  localparam int unsigned UdpBytes = 4;
  localparam int unsigned IcmpBytes = 2;

  // Bytes after the shortest Ethernet header, indexed from the L3 start
  localparam int unsigned WindowBytes = HdrBytes - EtherBytes;

  // Keep is counted in groups, summed one stage later
  localparam int unsigned KeepGroups = 8;
  localparam int unsigned GroupBits = HdrBytes / KeepGroups;
  localparam int unsigned GroupCountW = $clog2(GroupBits + 1);

  // Signed byte counts relative to the L3 start
  localparam int unsigned RoomW = 10;

  // An extension header that fits the window ends at most 74 bytes past the
  // fixed IPv6 header, so at most nine 8-byte units are ever skipped
  localparam int unsigned MaxExtUnits = (WindowBytes - Ipv6Bytes) / ExtUnit;
  localparam int unsigned UnitW = 4;
  localparam int unsigned ExtLenW = 9;

  // Candidate transport offsets: IHL 5 to 15, or 0 to 9 skipped units
  localparam int unsigned MinIhl = 5;
  localparam int unsigned V4Offsets = 11;
  localparam int unsigned V6Offsets = MaxExtUnits + 1;

  typedef logic [7:0] hdr_byte_t;
  typedef hdr_byte_t [WindowBytes-1:0] window_t;
  typedef logic signed [RoomW-1:0] room_t;

  // Transport bytes 0-3 and 13
  typedef struct packed {
    hdr_byte_t   tcp_flags;
    logic [15:0] second_word;
    logic [15:0] first_word;
  } l4_bytes_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic hdr_byte_t beat_byte(input hdr_byte_t [HdrBytes-1:0] bytes,
                                          input int unsigned index);
    if (index < HdrBytes) begin
      return bytes[index];
    end
    return '0;
  endfunction

  function automatic hdr_byte_t window_byte(input window_t window, input int unsigned index);
    if (index < WindowBytes) begin
      return window[index];
    end
    return '0;
  endfunction

  function automatic l4_bytes_t l4_at(input window_t window, input int unsigned offset);
    l4_bytes_t l4;
    l4.first_word  = {window_byte(window, offset), window_byte(window, offset + 1)};
    l4.second_word = {window_byte(window, offset + 2), window_byte(window, offset + 3)};
    l4.tcp_flags   = window_byte(window, offset + 13);
    return l4;
  endfunction

  function automatic logic is_tpid(input logic [15:0] ethertype);
    return (ethertype == TpidCtag) || (ethertype == TpidStag);
  endfunction

  function automatic logic is_ext(input logic [ProtoW-1:0] next_header);
    return (next_header == ExtHopByHop) || (next_header == ExtRouting) ||
           (next_header == ExtFragment) || (next_header == ExtDestOpts);
  endfunction

  // Adder tree over one keep group
  function automatic logic [GroupCountW-1:0] group_count(input logic [GroupBits-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int i = 0; i < 8; i++) begin
      pairs[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int i = 0; i < 4; i++) begin
      quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
    end
    return {1'b0, octets[0]} + {1'b0, octets[1]};
  endfunction

  // ==========================================================================
  // p1 : Ethernet and VLAN
  // ==========================================================================

  hdr_byte_t [  HdrBytes-1:0]                  beat_bytes;
  logic      [          15:0]                  ether_outer;
  logic      [          15:0]                  ether_inner;
  logic      [          15:0]                  ether_last;
  logic      [           1:0]                  vlan_tags;
  logic      [          15:0]                  ethertype;
  window_t                                     window_next;

  window_t                                     window_p1;
  logic      [           1:0]                  vlan_tags_p1;
  logic                                        ether_ipv4_p1;
  logic                                        ether_ipv6_p1;
  logic      [KeepGroups-1:0][GroupCountW-1:0] keep_count_p1;
  logic      [   InPortW-1:0]                  in_port_p1;
  pipe_tag_t                                   tag_p1;

  // The frame length travels in the tag
  logic                                        unused_frame_len;

  assign unused_frame_len = ^ingress_extract_beat_p0.frame_len;
  assign beat_bytes = ingress_extract_beat_p0.data;
  assign ether_outer = {beat_bytes[12], beat_bytes[13]};
  assign ether_inner = {beat_bytes[16], beat_bytes[17]};
  assign ether_last = {beat_bytes[20], beat_bytes[21]};

  // A third TPID leaves an ethertype that is neither IPv4 nor IPv6
  always_comb begin
    vlan_tags = 2'd0;
    ethertype = ether_outer;
    if (is_tpid(ether_outer) && is_tpid(ether_inner)) begin
      vlan_tags = 2'd2;
      ethertype = ether_last;
    end else if (is_tpid(ether_outer)) begin
      vlan_tags = 2'd1;
      ethertype = ether_inner;
    end
  end

  // Align the bytes after the Ethernet header to the L3 start
  always_comb begin
    for (int j = 0; j < WindowBytes; j++) begin
      unique case (vlan_tags)
        2'd1:    window_next[j] = beat_byte(beat_bytes, EtherBytes + VlanBytes + j);
        2'd2:    window_next[j] = beat_byte(beat_bytes, EtherBytes + 2 * VlanBytes + j);
        default: window_next[j] = beat_byte(beat_bytes, EtherBytes + j);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      window_p1     <= window_next;
      vlan_tags_p1  <= vlan_tags;
      ether_ipv4_p1 <= (ethertype == EtherIpv4);
      ether_ipv6_p1 <= (ethertype == EtherIpv6);
      in_port_p1    <= ingress_extract_beat_p0.in_port;
      for (int g = 0; g < KeepGroups; g++) begin
        keep_count_p1[g] <= group_count(ingress_extract_beat_p0.keep[g*GroupBits+:GroupBits]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p1 <= '0;
    end else if (pipe_en) begin
      tag_p1 <= ingress_extract_tag_p0;
    end
  end

  // ==========================================================================
  // p2 : L3 fixed header and first extension header
  // ==========================================================================

  logic      [            3:0][  GroupCountW:0] keep_sum_quad;
  logic      [            1:0][GroupCountW+1:0] keep_sum_half;
  logic      [GroupCountW+2:0]                  valid_bytes;
  logic      [            4:0]                  l3_start;
  room_t                                        room_l3;
  room_t                                        room_ext;
  logic      [      UnitW-1:0]                  ext_space;
  logic                                         ext1_fragment_hdr;
  logic      [            3:0]                  ext2_index;
  logic      [    ExtLenW-1:0]                  ext1_units;
  hdr_byte_t                                    ext2_next;
  hdr_byte_t                                    ext2_len;
  logic                                         ext2_later;
  logic      [      AddrW-1:0]                  v6_src_addr;
  logic      [      AddrW-1:0]                  v6_dst_addr;
  l4_bytes_t                                    l4_v4;
  l4_bytes_t [  V6Offsets-1:0]                  l4_v6;

  room_t                                        room_l3_p2;
  logic      [      UnitW-1:0]                  ext_space_p2;
  logic                                         ether_ipv4_p2;
  logic                                         ether_ipv6_p2;
  logic      [            3:0]                  version_p2;
  logic      [            3:0]                  ihl_p2;
  logic                                         v4_later_p2;
  logic      [     ProtoW-1:0]                  protocol_p2;
  logic      [            5:0]                  dscp_p2;
  logic      [      AddrW-1:0]                  src_addr_p2;
  logic      [      AddrW-1:0]                  dst_addr_p2;
  logic      [    ExtLenW-1:0]                  ext1_units_p2;
  logic                                         ext1_later_p2;
  hdr_byte_t                                    ext1_next_p2;
  hdr_byte_t                                    ext2_next_p2;
  hdr_byte_t                                    ext2_len_p2;
  logic                                         ext2_later_p2;
  l4_bytes_t                                    l4_v4_p2;
  l4_bytes_t [  V6Offsets-1:0]                  l4_v6_p2;
  logic      [    InPortW-1:0]                  in_port_p2;
  pipe_tag_t                                    tag_p2;

  // Valid bytes past the L3 start
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      keep_sum_quad[i] = {1'b0, keep_count_p1[2*i]} + {1'b0, keep_count_p1[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      keep_sum_half[i] = {1'b0, keep_sum_quad[2*i]} + {1'b0, keep_sum_quad[2*i+1]};
    end
    valid_bytes = {1'b0, keep_sum_half[0]} + {1'b0, keep_sum_half[1]};
    l3_start    = 5'(EtherBytes) + {vlan_tags_p1, 2'b00};
    room_l3     = room_t'({1'b0, valid_bytes}) - room_t'({1'b0, l3_start});
    room_ext    = room_t'({1'b0, valid_bytes}) - room_t'({1'b0, l3_start}) - room_t'(Ipv6Bytes);
  end

  // Whole 8-byte units left after the fixed IPv6 header, worked out here
  // because the extension walk in p3 has no depth to spare
  assign ext_space = room_ext[RoomW-1] ? '0 : UnitW'(room_ext >>> 3);

  // Second extension header candidates sit 8 to 72 bytes after the first.
  // A longer first header cannot fit, so its index is clamped.
  assign ext1_fragment_hdr = (window_p1[6] == ExtFragment);
  assign ext1_units = ext1_fragment_hdr ? ExtLenW'(1) : {1'b0, window_p1[41]} + 1'b1;

  always_comb begin
    if (ext1_fragment_hdr) begin
      ext2_index = 4'd0;
    end else if (window_p1[41] > 8'(MaxExtUnits - 1)) begin
      ext2_index = 4'(MaxExtUnits - 1);
    end else begin
      ext2_index = window_p1[41][3:0];
    end
  end

  always_comb begin
    ext2_next  = '0;
    ext2_len   = '0;
    ext2_later = 1'b0;
    for (int i = 0; i < MaxExtUnits; i++) begin
      ext2_next |= window_byte(window_p1, Ipv6Bytes + ExtUnit * (i + 1)) & {8{ext2_index == 4'(i)}};
      ext2_len |= window_byte(
          window_p1, Ipv6Bytes + ExtUnit * (i + 1) + 1
      ) & {8{ext2_index == 4'(i)}};
      ext2_later |= (ext2_index == 4'(i)) && |{window_byte(
          window_p1, Ipv6Bytes + ExtUnit * (i + 1) + 2
      ), window_byte(
          window_p1, Ipv6Bytes + ExtUnit * (i + 1) + 3
      ) & 8'hF8};
    end
  end

  // IPv6 addresses, first byte most significant
  always_comb begin
    for (int i = 0; i < AddrW / 8; i++) begin
      v6_src_addr[AddrW-1-8*i-:8] = window_p1[8+i];
      v6_dst_addr[AddrW-1-8*i-:8] = window_p1[24+i];
    end
  end

  // Transport candidates, IPv4 by IHL and IPv6 by skipped units. The
  // selects are one-hot and written as AND-OR to keep the muxes flat.
  always_comb begin
    l4_v4 = '0;
    for (int i = 0; i < V4Offsets; i++) begin
      l4_v4 |= l4_at(window_p1, 4 * (MinIhl + i)) &
          {$bits(l4_bytes_t) {window_p1[0][3:0] == 4'(MinIhl + i)}};
    end
    for (int k = 0; k < V6Offsets; k++) begin
      l4_v6[k] = l4_at(window_p1, Ipv6Bytes + ExtUnit * k);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      room_l3_p2    <= room_l3;
      ext_space_p2  <= ext_space;
      ether_ipv4_p2 <= ether_ipv4_p1;
      ether_ipv6_p2 <= ether_ipv6_p1;
      version_p2    <= window_p1[0][7:4];
      ihl_p2        <= window_p1[0][3:0];
      v4_later_p2   <= |{window_p1[6][4:0], window_p1[7]};
      ext1_units_p2 <= ext1_units;
      ext1_next_p2  <= window_p1[40];
      ext1_later_p2 <= |{window_p1[42], window_p1[43][7:3]};
      ext2_next_p2  <= ext2_next;
      ext2_len_p2   <= ext2_len;
      ext2_later_p2 <= ext2_later;
      l4_v4_p2      <= l4_v4;
      l4_v6_p2      <= l4_v6;
      in_port_p2    <= in_port_p1;
      if (ether_ipv4_p1) begin
        protocol_p2 <= window_p1[9];
        dscp_p2     <= window_p1[1][7:2];
        src_addr_p2 <= {96'b0, window_p1[12], window_p1[13], window_p1[14], window_p1[15]};
        dst_addr_p2 <= {96'b0, window_p1[16], window_p1[17], window_p1[18], window_p1[19]};
      end else begin
        protocol_p2 <= window_p1[6];
        dscp_p2     <= {window_p1[0][3:0], window_p1[1][7:6]};
        src_addr_p2 <= v6_src_addr;
        dst_addr_p2 <= v6_dst_addr;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p2 <= '0;
    end else if (pipe_en) begin
      tag_p2 <= tag_p1;
    end
  end

  // ==========================================================================
  // p3 : IP check and extension header walk
  // ==========================================================================

  logic                      is_ipv4;
  logic                      is_ipv6;
  logic      [    UnitW-1:0] ext_left;
  logic                      ext1_present;
  logic                      ext1_fits;
  logic                      ext1_nonfirst;
  logic                      ext2_present;
  logic                      ext2_fragment_hdr;
  logic                      ext2_fits;
  logic                      ext2_nonfirst;
  logic      [    UnitW-1:0] ext2_units;
  logic                      ext3_present;
  logic      [   ProtoW-1:0] v6_protocol;
  logic                      v6_fragment;
  logic                      v6_trunc;
  logic      [    UnitW-1:0] v6_units;
  l3_type_e                  l3_type;

  l3_type_e                  l3_p3;
  room_t                     room_l3_p3;
  logic      [   ProtoW-1:0] protocol_p3;
  logic                      fragment_p3;
  logic                      ext_trunc_p3;
  logic      [    UnitW-1:0] l4_index_p3;
  logic      [          5:0] dscp_p3;
  logic      [    AddrW-1:0] src_addr_p3;
  logic      [    AddrW-1:0] dst_addr_p3;
  l4_bytes_t                 l4_v4_p3;
  l4_bytes_t [V6Offsets-1:0] l4_v6_p3;
  logic      [  InPortW-1:0] in_port_p3;
  pipe_tag_t                 tag_p3;

  assign is_ipv4 = ether_ipv4_p2 && (version_p2 == 4'd4) && (ihl_p2 >= 4'(MinIhl)) &&
                   (room_l3_p2 >= room_t'(Ipv4Bytes));
  assign is_ipv6 = ether_ipv6_p2 && (version_p2 == 4'd6) && (room_l3_p2 >= room_t'(Ipv6Bytes));


  assign ext1_present = is_ext(protocol_p2);
  assign ext1_fits = ext1_units_p2 <= ExtLenW'(ext_space_p2);
  assign ext1_nonfirst = (protocol_p2 == ExtFragment) && ext1_later_p2;
  assign ext_left = ext_space_p2 - ext1_units_p2[UnitW-1:0];

  // The chain ends at the fragment header of a non-first fragment, because
  // the bytes after it are fragment data. Its next header is the protocol.
  assign ext2_present = is_ext(ext1_next_p2) && !ext1_nonfirst;

  // ext2 fits when its units do not exceed what ext1 left over
  assign ext2_fragment_hdr = (ext1_next_p2 == ExtFragment);
  assign ext2_fits         = ext1_fits &&
                             (ext2_fragment_hdr ? (ext_left != '0) : (ext2_len_p2 < 8'(ext_left)));
  assign ext2_nonfirst = ext2_fragment_hdr && ext2_later_p2;
  assign ext2_units = ext2_fragment_hdr ? UnitW'(1) : UnitW'(ext2_len_p2) + 1'b1;
  assign ext3_present = is_ext(ext2_next_p2) && !ext2_nonfirst;

  always_comb begin
    v6_protocol = protocol_p2;
    v6_fragment = 1'b0;
    v6_trunc    = 1'b0;
    v6_units    = '0;
    if (ext1_present && !ext1_fits) begin
      v6_trunc = 1'b1;
    end else if (ext1_present) begin
      v6_protocol = ext1_next_p2;
      v6_fragment = ext1_nonfirst;
      v6_units    = ext1_units_p2[UnitW-1:0];
      if (ext2_present && !ext2_fits) begin
        v6_trunc = 1'b1;
      end else if (ext2_present) begin
        v6_protocol = ext2_next_p2;
        v6_fragment = ext2_nonfirst;
        v6_units    = ext1_units_p2[UnitW-1:0] + ext2_units;
        v6_trunc    = ext3_present;
      end
    end
  end

  // Slots without a header leave as non-IP with zero fields
  always_comb begin
    l3_type = L3_NONE;
    if (tag_p2.hdr_valid && is_ipv4) begin
      l3_type = L3_IPV4;
    end else if (tag_p2.hdr_valid && is_ipv6) begin
      l3_type = L3_IPV6;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      room_l3_p3  <= room_l3_p2;
      dscp_p3     <= dscp_p2;
      src_addr_p3 <= src_addr_p2;
      dst_addr_p3 <= dst_addr_p2;
      l4_v4_p3    <= l4_v4_p2;
      l4_v6_p3    <= l4_v6_p2;
      in_port_p3  <= in_port_p2;
      if (ether_ipv4_p2) begin
        protocol_p3  <= protocol_p2;
        fragment_p3  <= v4_later_p2;
        ext_trunc_p3 <= 1'b0;
        l4_index_p3  <= ihl_p2;
      end else begin
        protocol_p3  <= v6_protocol;
        fragment_p3  <= v6_fragment;
        ext_trunc_p3 <= v6_trunc;
        l4_index_p3  <= v6_units;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p3 <= '0;
      l3_p3  <= L3_NONE;
    end else if (pipe_en) begin
      tag_p3 <= tag_p2;
      l3_p3  <= l3_type;
    end
  end

  // ==========================================================================
  // p4 : transport fields and assembly
  // ==========================================================================

  logic        [6:0] l4_offset;
  room_t             room_l4;
  l4_bytes_t         l4_v6_chosen;
  l4_bytes_t         l4;
  logic              l4_tcp;
  logic              l4_udp;
  logic              l4_icmp;
  logic              l4_known;
  room_t             l4_need;
  logic              l4_fits;
  logic              l4_used;
  logic              header_trunc;
  hdr_fields_t       fields;
  pipe_tag_t         tag_next;

  hdr_fields_t       fields_p4;
  pipe_tag_t         tag_p4;
  logic              trunc_p4;
  logic              nonip_p4;

  always_comb begin
    l4_v6_chosen = '0;
    for (int k = 0; k < V6Offsets; k++) begin
      l4_v6_chosen |= l4_v6_p3[k] & {$bits(l4_bytes_t) {l4_index_p3 == UnitW'(k)}};
    end
  end

  assign l4_offset = (l3_p3 == L3_IPV4) ? {1'b0, l4_index_p3, 2'b00} :
                                          7'(Ipv6Bytes) + {l4_index_p3, 3'b000};
  assign l4 = (l3_p3 == L3_IPV4) ? l4_v4_p3 : l4_v6_chosen;

  assign room_l4 = room_l3_p3 - room_t'(l4_offset);
  assign l4_tcp = (protocol_p3 == ProtoTcp);
  assign l4_udp = (protocol_p3 == ProtoUdp);
  assign l4_icmp  = ((l3_p3 == L3_IPV4) && (protocol_p3 == ProtoIcmp)) ||
                    ((l3_p3 == L3_IPV6) && (protocol_p3 == ProtoIcmpv6));
  assign l4_known = (l4_tcp || l4_udp || l4_icmp) && !fragment_p3 && !ext_trunc_p3;
  assign l4_need = l4_tcp ? room_t'(TcpBytes) : l4_udp ? room_t'(UdpBytes) : room_t'(IcmpBytes);
  assign l4_fits = room_l4 >= l4_need;
  assign l4_used = l4_known && l4_fits;

  assign header_trunc = (l3_p3 != L3_NONE) && (ext_trunc_p3 || (l4_known && !l4_fits));

  always_comb begin
    fields = '0;
    if (l3_p3 != L3_NONE) begin
      fields.l3            = l3_p3;
      fields.src_addr      = src_addr_p3;
      fields.dst_addr      = dst_addr_p3;
      fields.protocol      = protocol_p3;
      fields.meta.dscp     = dscp_p3;
      fields.meta.fragment = fragment_p3;
      fields.meta.in_port  = in_port_p3;
      if (l4_used && l4_icmp) begin
        fields.src_port = {8'b0, l4.first_word[15:8]};
        fields.dst_port = {8'b0, l4.first_word[7:0]};
      end else if (l4_used) begin
        fields.src_port = l4.first_word;
        fields.dst_port = l4.second_word;
      end
      if (l4_used && l4_tcp) begin
        fields.meta.fin = l4.tcp_flags[0];
        fields.meta.syn = l4.tcp_flags[1];
        fields.meta.rst = l4.tcp_flags[2];
        fields.meta.ack = l4.tcp_flags[4];
      end
    end
  end

  always_comb begin
    tag_next    = tag_p3;
    tag_next.l3 = l3_p3;
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      fields_p4 <= fields;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p4   <= '0;
      trunc_p4 <= 1'b0;
      nonip_p4 <= 1'b0;
    end else if (pipe_en) begin
      tag_p4   <= tag_next;
      trunc_p4 <= tag_p3.hdr_valid && header_trunc;
      nonip_p4 <= tag_p3.hdr_valid && (l3_p3 == L3_NONE);
    end
  end

  assign extract_range_fields_p4 = fields_p4;
  assign extract_range_tag_p4    = tag_p4;
  assign extract_regs_trunc      = pipe_en && trunc_p4;
  assign extract_regs_nonip      = pipe_en && nonip_p4;

endmodule

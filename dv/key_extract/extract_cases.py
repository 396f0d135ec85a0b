# ============================================================================
# extract_cases.py : directed header cases for the key extractor
# ============================================================================

from scapy.layers.inet import UDP
from scapy.layers.inet6 import IPv6, IPv6ExtHdrFragment
from scapy.packet import Raw

from env.headers import (
    ETH_IPV6,
    EXT_DEST_OPTIONS,
    EXT_FRAGMENT,
    EXT_HOP_BY_HOP,
    EXT_ROUTING,
    PROTO_UDP,
    TCP_ACK,
    TCP_FIN,
    TCP_PSH,
    TCP_RST,
    TCP_SYN,
    TPID_CTAG,
    TPID_STAG,
    arp,
    ethernet,
    ext_header,
    ext_header_claiming,
    from_packet,
    ipv4,
    ipv6,
    other_ethertype,
    raw_frame,
)

ETH_LEN = 14
IPV4_LEN = 20
IPV6_LEN = 40
V4_L4 = ETH_LEN + IPV4_LEN
V6_L4 = ETH_LEN + IPV6_LEN

EXT_KINDS = ("hbh", "routing", "fragment", "dest")
EXT_LENGTHS = {"hbh": 16, "routing": 40, "fragment": 8, "dest": 24}

CTAG = (TPID_CTAG, 100)
STAG = (TPID_STAG, 200)

CASES = {}


def case(name):
    def register(builder):
        CASES[name] = builder
        return builder
    return register


def _ext(kind, **args):
    return ext_header(kind, length=EXT_LENGTHS[kind], **args)


# ============================================================================
# Ethernet and VLAN tags
# ============================================================================

VLAN_STACKS = {
    "none": [],
    "ctag": [CTAG],
    "stag": [STAG],
    "ctag_ctag": [CTAG, CTAG],
    "stag_ctag": [STAG, CTAG],
    "ctag_stag": [CTAG, STAG],
    "stag_stag": [STAG, STAG],
}

for _stack_name, _stack in VLAN_STACKS.items():
    def _vlan_case(stack=_stack, stack_name=_stack_name):
        return [
            ipv4(stack, l4="tcp", sport=1111, dport=22, in_port=1, name=f"{stack_name}_v4"),
            ipv6(stack, l4="udp", sport=2222, dport=53, in_port=2, name=f"{stack_name}_v6"),
        ]
    CASES[f"vlan_{_stack_name}"] = _vlan_case


@case("vlan_three_tags")
def _vlan_three_tags():
    return [
        ipv4([CTAG, CTAG, CTAG], l4="tcp", name="three_ctag_v4"),
        ipv6([STAG, CTAG, STAG], l4="udp", name="mixed_three_v6"),
        ipv4([STAG, STAG, CTAG], l4="udp", name="stag_stag_ctag_v4"),
    ]


@case("vlan_non_ip_inner")
def _vlan_non_ip_inner():
    return [arp([CTAG], name="ctag_arp"), arp([STAG, CTAG], name="two_tag_arp")]


@case("vlan_tag_cut")
def _vlan_tag_cut():
    # Tag present but the IPv4 header after it is one byte short
    return [ipv4([STAG, CTAG], n=ETH_LEN + 8 + IPV4_LEN - 1, name="two_tag_l3_short"),
            ipv4([CTAG], n=ETH_LEN + 2, name="ctag_cut_in_tag")]


# ============================================================================
# IPv4
# ============================================================================

for _ihl in range(5, 16):
    def _ihl_case(ihl=_ihl):
        return [
            ipv4(ihl=ihl, l4="tcp", sport=40000 + ihl, dport=443, tcp_flags=TCP_ACK,
                 dscp=ihl, in_port=ihl, name=f"ihl{ihl}_tcp"),
            ipv4([CTAG, STAG], ihl=ihl, l4="udp", sport=123, dport=ihl, name=f"ihl{ihl}_udp"),
        ]
    CASES[f"ipv4_ihl_{_ihl}"] = _ihl_case


@case("ipv4_dscp_ecn")
def _ipv4_dscp_ecn():
    return [ipv4(dscp=63, ecn=3, in_port=31, name="dscp63_ecn3"),
            ipv4(dscp=0, ecn=3, in_port=0, name="dscp0_ecn3"),
            ipv4(dscp=46, ecn=0, in_port=17, name="dscp46")]


@case("ipv4_addresses")
def _ipv4_addresses():
    return [ipv4(src="0.83.4.0", dst="255.255.255.255", name="edge_addresses"),
            ipv4(src="192.168.1.254", dst="10.0.0.1", name="private_addresses")]


# ============================================================================
# IPv6 and its extension headers
# ============================================================================

@case("ipv6_no_ext")
def _ipv6_no_ext():
    return [ipv6(l4="tcp", sport=5000, dport=80, tcp_flags=TCP_SYN, dscp=34, ecn=1,
                 in_port=7, name="v6_tcp"),
            ipv6(src="ffff:ffff:ffff:ffff:ffff:ffff:ffff:ffff", dst="::", l4="udp",
                 name="v6_edge_addresses")]


for _kind in EXT_KINDS:
    def _one_ext_case(kind=_kind):
        return [ipv6(ext=[_ext(kind)], l4="tcp", sport=6000, dport=25, tcp_flags=TCP_FIN,
                     name=f"{kind}_tcp"),
                ipv6([CTAG], ext=[_ext(kind)], l4="udp", sport=7000, dport=4789,
                     name=f"ctag_{kind}_udp")]
    CASES[f"ipv6_ext1_{_kind}"] = _one_ext_case

for _first in EXT_KINDS:
    for _second in EXT_KINDS:
        def _two_ext_case(first=_first, second=_second):
            return [ipv6(ext=[_ext(first), _ext(second)], l4="tcp", sport=8000, dport=8080,
                         tcp_flags=TCP_SYN | TCP_ACK, name=f"{first}_{second}_tcp")]
        CASES[f"ipv6_ext2_{_first}_{_second}"] = _two_ext_case

for _third in EXT_KINDS:
    def _three_ext_case(third=_third):
        # Parsing stops at the third header, which sets the protocol
        return [ipv6(ext=[_ext("hbh"), _ext("dest"), _ext(third)], l4="tcp",
                     name=f"hbh_dest_{third}"),
                ipv6(ext=[_ext("routing"), _ext("fragment"), _ext(third)], l4="udp",
                     name=f"routing_fragment_{third}")]
    CASES[f"ipv6_ext3_{_third}"] = _three_ext_case


@case("ipv6_ext_lengths")
def _ipv6_ext_lengths():
    return [ipv6(ext=[ext_header("hbh", 8), ext_header("dest", 48)], l4="udp",
                 name="hbh8_dest48"),
            ipv6(ext=[ext_header("routing", 8), ext_header("hbh", 8)], l4="tcp",
                 name="routing8_hbh8"),
            ipv6(ext=[ext_header("routing", 56)], l4="icmpv6", icmp_type=1, icmp_code=4,
                 name="routing56_icmpv6")]


@case("ipv6_ext_length_field_extremes")
def _ipv6_ext_length_field_extremes():
    # Claimed lengths whose end offset wraps an 8-bit or 9-bit sum
    return [ipv6(ext=[ext_header_claiming("hbh", 255)], l4="udp", name="hbh_len255"),
            ipv6(ext=[ext_header_claiming("dest", 25)], l4="udp", name="dest_len25"),
            ipv6(ext=[ext_header_claiming("routing", 31)], l4="udp", name="routing_len31"),
            ipv6(ext=[ext_header_claiming("hbh", 63)], l4="udp", name="hbh_len63"),
            ipv6([STAG, CTAG], ext=[ext_header_claiming("dest", 57)], l4="tcp",
                 name="tagged_dest_len57"),
            ipv6(ext=[_ext("fragment"), ext_header_claiming("routing", 24)], l4="tcp",
                 name="second_routing_len24"),
            ipv6(ext=[ext_header_claiming("hbh", 8)], l4="udp", payload=bytes(range(200)),
                 name="hbh_len8_udp_past_window"),
            ipv6(ext=[ext_header_claiming("dest", 5)], l4="udp", payload=bytes(range(200)),
                 name="dest_len5_fits")]


# ============================================================================
# Fragments
# ============================================================================

@case("ipv4_first_fragment")
def _ipv4_first_fragment():
    return [ipv4(l4="tcp", sport=1000, dport=2000, tcp_flags=TCP_SYN, frag_offset=0,
                 more_fragments=True, name="v4_first_tcp"),
            ipv4(ihl=7, l4="udp", sport=3000, dport=4000, frag_offset=0,
                 more_fragments=True, name="v4_first_udp")]


@case("ipv4_non_first_fragment")
def _ipv4_non_first_fragment():
    return [ipv4(l4="tcp", sport=1000, dport=2000, tcp_flags=0xFF, frag_offset=185,
                 more_fragments=True, name="v4_middle_tcp"),
            ipv4(l4="udp", frag_offset=8191, name="v4_last_udp"),
            ipv4(l4="icmp", icmp_type=8, frag_offset=1, name="v4_icmp_offset1"),
            ipv4(l4="tcp", frag_offset=100, n=V4_L4, name="v4_transport_absent")]


@case("ipv6_first_fragment")
def _ipv6_first_fragment():
    return [ipv6(ext=[_ext("fragment", frag_offset=0, more_fragments=True)], l4="tcp",
                 sport=1000, dport=2000, tcp_flags=TCP_RST, name="v6_first_tcp"),
            ipv6(ext=[_ext("hbh"), _ext("fragment", more_fragments=True)], l4="udp",
                 sport=3000, dport=4000, name="v6_hbh_first_udp")]


@case("ipv6_non_first_fragment")
def _ipv6_non_first_fragment():
    return [ipv6(ext=[_ext("fragment", frag_offset=185, more_fragments=True)], l4="tcp",
                 sport=1000, dport=2000, tcp_flags=0xFF, name="v6_middle_tcp"),
            ipv6(ext=[_ext("dest"), _ext("fragment", frag_offset=8191)], l4="udp",
                 name="v6_dest_last_udp"),
            ipv6(ext=[_ext("fragment", frag_offset=1)], l4="icmpv6", name="v6_icmpv6_offset1"),
            ipv6(ext=[_ext("fragment", frag_offset=9)], l4="tcp", n=V6_L4 + 8,
                 name="v6_transport_absent")]


@case("ipv6_non_first_fragment_then_third_ext")
def _ipv6_non_first_fragment_then_third_ext():
    # The destination options header built after the fragment is fragment data
    return [ipv6(ext=[_ext("hbh"), _ext("fragment", frag_offset=50), _ext("dest")],
                 l4="tcp", name="hbh_nonfirst_dest")]


# ============================================================================
# Non-first fragments followed by header-like data
# ============================================================================

EXT_NUMBERS = {"hbh": EXT_HOP_BY_HOP, "routing": EXT_ROUTING, "dest": EXT_DEST_OPTIONS}


def _options_naming(next_header):
    options = ext_header("dest", 8)
    options.nh = next_header
    return bytes(options)


# Fragment data whose first bytes read as an extension header
DATA_DEST_UDP = _options_naming(PROTO_UDP) + bytes(UDP(sport=4660, dport=22136)) + bytes(64)
DATA_DEST_DEST = _options_naming(EXT_DEST_OPTIONS) * 2 + bytes(64)
DATA_LENGTH_255 = bytes([PROTO_UDP, 255]) + bytes(78)


def _nonfirst(vlans=(), before=(), next_header=EXT_DEST_OPTIONS, data=DATA_DEST_UDP,
              offset=185, n=None, name=""):
    """Non-first fragment after the extension headers named in before."""
    numbers = [EXT_NUMBERS[kind] for kind in before] + [EXT_FRAGMENT]
    packet = ethernet(vlans, ETH_IPV6) / IPv6(src="2001:db8::44", dst="2001:db8:83:4::2c",
                                              nh=numbers[0])
    for index, kind in enumerate(before):
        layer = _ext(kind).copy()
        layer.nh = numbers[index + 1]
        packet = packet / layer
    fragment = IPv6ExtHdrFragment(nh=next_header, offset=offset, m=1, id=0x1234)
    packet = packet / fragment / Raw(data)
    return from_packet(packet, n, in_port=3, name=name)


@case("ipv6_nonfirst_first_ext_data")
def _ipv6_nonfirst_first_ext_data():
    return [_nonfirst(name="dest_udp_data"),
            _nonfirst([CTAG], name="ctag_dest_udp_data"),
            _nonfirst([STAG, CTAG], name="two_tag_dest_udp_data"),
            _nonfirst(next_header=EXT_HOP_BY_HOP, offset=1, name="hbh_udp_data"),
            _nonfirst(next_header=EXT_ROUTING, offset=8191, name="routing_udp_data")]


@case("ipv6_nonfirst_second_ext_data")
def _ipv6_nonfirst_second_ext_data():
    return [_nonfirst(before=["hbh"], name="hbh_then_dest_udp_data"),
            _nonfirst(before=["dest"], next_header=EXT_ROUTING, name="dest_then_routing_data"),
            _nonfirst([CTAG], before=["hbh"], name="ctag_hbh_then_dest_data"),
            _nonfirst([STAG, CTAG], before=["routing"], name="two_tag_routing_then_dest_data")]


@case("ipv6_nonfirst_no_trunc_after")
def _ipv6_nonfirst_no_trunc_after():
    # Data that would read as a third or oversized header, or no data at all
    return [_nonfirst(data=DATA_DEST_DEST, name="first_then_two_dest"),
            _nonfirst(data=DATA_LENGTH_255, name="first_then_len255"),
            _nonfirst(n=V6_L4 + 8, name="first_data_absent"),
            _nonfirst([CTAG], n=V6_L4 + 4 + 8 + 1, name="ctag_first_data_one_byte"),
            _nonfirst(before=["hbh"], data=DATA_DEST_DEST, name="second_then_dest"),
            _nonfirst(before=["dest"], n=V6_L4 + 24 + 8, name="second_data_absent"),
            _nonfirst([STAG, CTAG], before=["hbh"], data=DATA_LENGTH_255,
                      name="two_tag_second_then_len255")]


# ============================================================================
# Transport
# ============================================================================

TCP_FLAG_SETS = {
    "fin": TCP_FIN,
    "syn": TCP_SYN,
    "rst": TCP_RST,
    "ack": TCP_ACK,
    "psh_only": TCP_PSH,
    "none": 0,
    "all_byte13": 0xFF,
    "ns_bit": 0x100,
    "syn_ack": TCP_SYN | TCP_ACK,
    "fin_ack_ece_cwr": TCP_FIN | TCP_ACK | 0xC0,
}

for _flag_name, _flags in TCP_FLAG_SETS.items():
    def _tcp_flag_case(flags=_flags, flag_name=_flag_name):
        return [ipv4(l4="tcp", sport=0xABCD, dport=0x0102, tcp_flags=flags,
                     name=f"v4_tcp_{flag_name}"),
                ipv6([STAG], l4="tcp", sport=0xFFFF, dport=0, tcp_flags=flags,
                     name=f"v6_tcp_{flag_name}")]
    CASES[f"tcp_flags_{_flag_name}"] = _tcp_flag_case


@case("udp")
def _udp():
    return [ipv4(l4="udp", sport=68, dport=67, name="v4_udp"),
            ipv6(l4="udp", sport=546, dport=547, name="v6_udp"),
            ipv4(ihl=15, l4="udp", sport=0xFFFF, dport=0xFFFF, name="v4_ihl15_udp")]


@case("icmp")
def _icmp():
    return [ipv4(l4="icmp", icmp_type=8, icmp_code=0, name="echo_request"),
            ipv4(l4="icmp", icmp_type=3, icmp_code=13, name="unreachable"),
            ipv4(l4="icmp", icmp_type=255, icmp_code=255, name="type255")]


@case("icmpv6")
def _icmpv6():
    return [ipv6(l4="icmpv6", icmp_type=128, icmp_code=0, name="echo_request"),
            ipv6(l4="icmpv6", icmp_type=135, icmp_code=0, name="neighbour_solicit"),
            ipv6(ext=[_ext("hbh")], l4="icmpv6", icmp_type=143, icmp_code=7,
                 name="mld_report_hbh")]


@case("icmp_wrong_family")
def _icmp_wrong_family():
    # ICMP numbers that belong to the other family count as other protocols
    return [ipv4(l4="icmpv6", icmp_type=128, name="proto58_in_v4"),
            ipv6(l4="icmp", icmp_type=8, name="proto1_in_v6")]


@case("other_protocol")
def _other_protocol():
    return [ipv4(l4="other", protocol=47, name="v4_gre"),
            ipv4(l4="other", protocol=255, name="v4_proto255"),
            ipv4(l4="other", protocol=0, name="v4_proto0"),
            ipv6(l4="other", protocol=50, name="v6_esp"),
            ipv6(l4="other", protocol=59, name="v6_no_next"),
            ipv6(ext=[_ext("routing")], l4="other", protocol=132, name="v6_routing_sctp")]


# ============================================================================
# Valid byte limits
# ============================================================================

@case("transport_beyond_valid")
def _transport_beyond_valid():
    return [
        ipv4(l4="tcp", sport=1, dport=2, tcp_flags=TCP_SYN, n=V4_L4 + 13, name="v4_tcp_13"),
        ipv4(l4="tcp", sport=1, dport=2, tcp_flags=TCP_SYN, n=V4_L4 + 14, name="v4_tcp_14"),
        ipv4(l4="udp", sport=1, dport=2, n=V4_L4 + 3, name="v4_udp_3"),
        ipv4(l4="udp", sport=1, dport=2, n=V4_L4 + 4, name="v4_udp_4"),
        ipv4(l4="icmp", icmp_type=5, icmp_code=1, n=V4_L4 + 1, name="v4_icmp_1"),
        ipv4(l4="icmp", icmp_type=5, icmp_code=1, n=V4_L4 + 2, name="v4_icmp_2"),
        ipv4(l4="tcp", n=V4_L4, name="v4_tcp_0"),
        ipv4(ihl=15, l4="tcp", n=ETH_LEN + 60 + 13, name="v4_ihl15_tcp_13"),
        ipv4(ihl=15, l4="udp", n=ETH_LEN + 40, name="v4_ihl15_options_cut"),
        ipv6(l4="tcp", n=V6_L4 + 13, name="v6_tcp_13"),
        ipv6(l4="udp", n=V6_L4 + 3, name="v6_udp_3"),
        ipv6(l4="icmpv6", n=V6_L4 + 1, name="v6_icmpv6_1"),
        ipv6(l4="icmpv6", icmp_type=2, n=V6_L4 + 2, name="v6_icmpv6_2"),
        ipv4(l4="other", protocol=47, n=V4_L4, name="v4_gre_no_bytes"),
        # Two tags, IPv6 and 64 bytes of options leave TCP past the window
        ipv6([STAG, CTAG], ext=[ext_header("hbh", 40), ext_header("dest", 24)],
             l4="tcp", payload=bytes(100), name="v6_tcp_past_window"),
    ]


@case("ext_beyond_valid")
def _ext_beyond_valid():
    hbh_start = V6_L4
    return [
        ipv6(ext=[_ext("hbh")], l4="udp", n=hbh_start + 15, name="hbh_15_of_16"),
        ipv6(ext=[_ext("hbh")], l4="udp", n=hbh_start + 16, name="hbh_16_of_16"),
        ipv6(ext=[_ext("hbh")], l4="udp", n=hbh_start + 1, name="hbh_len_absent"),
        ipv6(ext=[_ext("hbh")], l4="udp", n=hbh_start, name="hbh_absent"),
        ipv6(ext=[_ext("fragment")], l4="udp", n=hbh_start + 7, name="fragment_7_of_8"),
        ipv6(ext=[_ext("routing")], l4="udp", n=hbh_start + 39, name="routing_39_of_40"),
        ipv6(ext=[_ext("dest"), _ext("routing")], l4="udp", n=hbh_start + 24 + 39,
             name="second_routing_cut"),
        ipv6(ext=[_ext("hbh"), _ext("dest")], l4="udp", n=hbh_start + 16 + 23,
             name="second_dest_cut"),
        ipv6([STAG, CTAG], ext=[ext_header("hbh", 80)], l4="udp", payload=bytes(64),
             name="hbh_past_window"),
        ipv6(ext=[_ext("fragment", frag_offset=7)], l4="tcp", n=hbh_start + 7,
             name="nonfirst_fragment_cut"),
    ]


# ============================================================================
# Non-IP and malformed headers
# ============================================================================

@case("non_ip")
def _non_ip():
    return [arp(name="arp"),
            other_ethertype(0x88CC, name="lldp"),
            other_ethertype(0x8847, name="mpls"),
            other_ethertype(0x0000, name="ethertype_zero"),
            other_ethertype(0x0801, name="ethertype_0801"),
            other_ethertype(0x86DC, name="ethertype_86dc"),
            raw_frame(bytes(range(128)), name="counting_bytes"),
            ipv4(n=0, name="no_valid_bytes"),
            ipv4(n=13, name="ethertype_cut")]


@case("bad_version")
def _bad_version():
    return [ipv4(version=6, name="v4_ethertype_version6"),
            ipv4(version=0, name="v4_ethertype_version0"),
            ipv4(version=15, name="v4_ethertype_version15"),
            ipv6(version=4, name="v6_ethertype_version4"),
            ipv6(version=0, name="v6_ethertype_version0"),
            ipv6(version=7, name="v6_ethertype_version7")]


for _short_ihl in range(5):
    def _short_ihl_case(ihl=_short_ihl):
        return [ipv4(ihl=ihl, l4="tcp", name=f"ihl{ihl}")]
    CASES[f"ipv4_ihl_below_5_{_short_ihl}"] = _short_ihl_case


@case("l3_beyond_valid")
def _l3_beyond_valid():
    return [
        ipv4(l4="udp", n=ETH_LEN + IPV4_LEN - 1, name="v4_19_of_20"),
        ipv4(l4="other", protocol=47, n=ETH_LEN + IPV4_LEN, name="v4_20_of_20"),
        ipv4(l4="udp", n=ETH_LEN + 1, name="v4_1_byte"),
        ipv6(l4="udp", n=ETH_LEN + IPV6_LEN - 1, name="v6_39_of_40"),
        ipv6(l4="other", protocol=59, n=ETH_LEN + IPV6_LEN, name="v6_40_of_40"),
        ipv6([STAG, CTAG], l4="udp", n=ETH_LEN + 8 + IPV6_LEN - 1, name="v6_tagged_39"),
    ]


CASE_NAMES = sorted(CASES)


def build(name):
    return CASES[name]()

# ============================================================================
# headers.py : header slice builders and reference key dissector
# ============================================================================

import ipaddress
import logging
from dataclasses import dataclass, field

from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption_NOP, IPOption_Router_Alert
from scapy.layers.inet6 import (
    ICMPv6Unknown,
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
    PadN,
)
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

# ============================================================================
# Constants
# ============================================================================

HDR_BYTES        = 128
ADDR_W           = 128
PORT_W           = 16
PROTO_W          = 8
META_W           = 16
IN_PORT_W        = 5
FRAME_LEN_W      = 16
EPOCH_W          = 8
INTERVAL_W       = 7
TCAM_KEY_W       = 312
FIELDS_W         = 2 + 2 * ADDR_W + 2 * PORT_W + PROTO_W + META_W
BEAT_W           = 8 * HDR_BYTES + HDR_BYTES + IN_PORT_W + FRAME_LEN_W
TAG_W            = 1 + 1 + 1 + EPOCH_W + 2 + FRAME_LEN_W

CHUNKS_V4        = 13
CHUNKS_V6        = 37
GANG_CHUNKS      = 39

L3_NONE          = 0
L3_IPV4          = 1
L3_IPV6          = 2

ETH_IPV4         = 0x0800
ETH_IPV6         = 0x86DD
ETH_ARP          = 0x0806
TPID_CTAG        = 0x8100
TPID_STAG        = 0x88A8
VLAN_TPIDS       = (TPID_CTAG, TPID_STAG)
MAX_VLAN_TAGS    = 2

PROTO_ICMP       = 1
PROTO_TCP        = 6
PROTO_UDP        = 17
PROTO_ICMPV6     = 58

EXT_HOP_BY_HOP   = 0
EXT_ROUTING      = 43
EXT_FRAGMENT     = 44
EXT_DEST_OPTIONS = 60
EXT_HEADERS      = (EXT_HOP_BY_HOP, EXT_ROUTING, EXT_FRAGMENT, EXT_DEST_OPTIONS)
MAX_EXT_SKIPPED  = 2

TCP_FIN          = 0x01
TCP_SYN          = 0x02
TCP_RST          = 0x04
TCP_PSH          = 0x08
TCP_ACK          = 0x10

# ICMPv6 placed over IPv4 as an other-protocol case makes scapy warn about
# the missing checksum underlayer on every build.
logging.getLogger("scapy.runtime").setLevel(logging.ERROR)


def _mask(width):
    return (1 << width) - 1


# ============================================================================
# Header slice
# ============================================================================

@dataclass
class HeaderSlice:
    data: bytes
    n: int
    in_port: int = 0
    frame_len: int = 64
    name: str = ""
    built_len: int = 0

    def __post_init__(self):
        self.data = bytes(self.data[:HDR_BYTES]).ljust(HDR_BYTES, b"\0")
        assert 0 <= self.n <= HDR_BYTES
        assert 0 <= self.in_port < (1 << IN_PORT_W)
        assert 0 <= self.frame_len < (1 << FRAME_LEN_W)

    def with_garbage(self, rng):
        """Copy with random bytes past the n valid bytes."""
        tail = bytes(rng.getrandbits(8) for _ in range(HDR_BYTES - self.n))
        return HeaderSlice(self.data[:self.n] + tail, self.n, self.in_port,
                           self.frame_len, self.name, self.built_len)

    @property
    def tdata(self):
        return int.from_bytes(self.data, "little")

    @property
    def tkeep(self):
        return _mask(self.n)

    @property
    def tuser(self):
        return tuser(self.in_port, self.frame_len)

    def beat_bits(self):
        """Packed hdr_beat_t: {data, keep, in_port, frame_len}."""
        return beat_bits(self.data, self.n, self.in_port, self.frame_len)


def tuser(in_port, frame_len):
    """hdr_user_t: {3'b0, in_port, frame_len}."""
    return ((in_port & _mask(IN_PORT_W)) << FRAME_LEN_W) | (frame_len & _mask(FRAME_LEN_W))


def axis_beat(data, n, in_port, frame_len):
    """TDATA, TKEEP and TUSER of one header beat."""
    data = bytes(data[:HDR_BYTES]).ljust(HDR_BYTES, b"\0")
    return int.from_bytes(data, "little"), _mask(n), tuser(in_port, frame_len)


def beat_bits(data, n, in_port, frame_len):
    tdata, tkeep, _ = axis_beat(data, n, in_port, frame_len)
    value = tdata
    value = (value << HDR_BYTES) | tkeep
    value = (value << IN_PORT_W) | (in_port & _mask(IN_PORT_W))
    value = (value << FRAME_LEN_W) | (frame_len & _mask(FRAME_LEN_W))
    assert value >> BEAT_W == 0
    return value


def tag_bits(hdr_valid, maint_valid, epoch, l3, frame_len):
    """Packed pipe_tag_t: {hdr_valid, maint_valid, epoch, l3, frame_len}."""
    value = hdr_valid & 1
    value = (value << 1) | (maint_valid & 1)
    value = (value << EPOCH_W) | (epoch & _mask(EPOCH_W))
    value = (value << 2) | (l3 & 3)
    value = (value << FRAME_LEN_W) | (frame_len & _mask(FRAME_LEN_W))
    return value


def tag_unpack(value):
    return {
        "frame_len": value & _mask(FRAME_LEN_W),
        "l3": (value >> FRAME_LEN_W) & 3,
        "epoch": (value >> (FRAME_LEN_W + 2)) & _mask(EPOCH_W),
        "maint_valid": (value >> (FRAME_LEN_W + 2 + EPOCH_W)) & 1,
        "hdr_valid": (value >> (FRAME_LEN_W + 3 + EPOCH_W)) & 1,
    }


# ============================================================================
# Expected fields
# ============================================================================

@dataclass
class HdrFields:
    l3: int = L3_NONE
    src_addr: int = 0
    dst_addr: int = 0
    src_port: int = 0
    dst_port: int = 0
    protocol: int = 0
    dscp: int = 0
    syn: int = 0
    ack: int = 0
    fin: int = 0
    rst: int = 0
    fragment: int = 0
    in_port: int = 0
    truncated: bool = field(default=False, compare=False)
    non_ip: bool = field(default=False, compare=False)

    @property
    def meta(self):
        """meta_t: {dscp, syn, ack, fin, rst, fragment, in_port}."""
        value = self.dscp & 0x3F
        for bit in (self.syn, self.ack, self.fin, self.rst, self.fragment):
            value = (value << 1) | (bit & 1)
        return (value << IN_PORT_W) | (self.in_port & _mask(IN_PORT_W))

    def pack(self):
        """Packed hdr_fields_t."""
        value = self.l3 & 3
        value = (value << ADDR_W) | self.src_addr
        value = (value << ADDR_W) | self.dst_addr
        value = (value << PORT_W) | self.src_port
        value = (value << PORT_W) | self.dst_port
        value = (value << PROTO_W) | self.protocol
        value = (value << META_W) | self.meta
        assert value >> FIELDS_W == 0
        return value

    @classmethod
    def unpack(cls, value):
        meta = value & _mask(META_W)
        value >>= META_W
        protocol = value & _mask(PROTO_W)
        value >>= PROTO_W
        dst_port = value & _mask(PORT_W)
        value >>= PORT_W
        src_port = value & _mask(PORT_W)
        value >>= PORT_W
        dst_addr = value & _mask(ADDR_W)
        value >>= ADDR_W
        src_addr = value & _mask(ADDR_W)
        value >>= ADDR_W
        return cls(
            l3=value & 3, src_addr=src_addr, dst_addr=dst_addr,
            src_port=src_port, dst_port=dst_port, protocol=protocol,
            dscp=meta >> 10, syn=(meta >> 9) & 1, ack=(meta >> 8) & 1,
            fin=(meta >> 7) & 1, rst=(meta >> 6) & 1, fragment=(meta >> 5) & 1,
            in_port=meta & _mask(IN_PORT_W))

    def tcam_key(self):
        """312-bit TCAM key: {meta, protocol, dst_port, src_port, dst_addr, src_addr}."""
        value = self.meta
        value = (value << PROTO_W) | self.protocol
        value = (value << PORT_W) | self.dst_port
        value = (value << PORT_W) | self.src_port
        value = (value << ADDR_W) | self.dst_addr
        value = (value << ADDR_W) | self.src_addr
        assert value >> TCAM_KEY_W == 0
        return value

    def v4_chunks(self, src_interval, dst_interval):
        chunks = [(self.src_addr >> (24 - 8 * i)) & 0xFF for i in range(4)]
        chunks += [(self.dst_addr >> (24 - 8 * i)) & 0xFF for i in range(4)]
        chunks += [src_interval & _mask(INTERVAL_W), dst_interval & _mask(INTERVAL_W)]
        chunks += [self.protocol, self.meta >> 8, self.meta & 0xFF]
        assert len(chunks) == CHUNKS_V4
        return chunks

    def v6_chunks(self, src_interval, dst_interval):
        chunks = [(self.src_addr >> (120 - 8 * i)) & 0xFF for i in range(16)]
        chunks += [(self.dst_addr >> (120 - 8 * i)) & 0xFF for i in range(16)]
        chunks += [src_interval & _mask(INTERVAL_W), dst_interval & _mask(INTERVAL_W)]
        chunks += [self.protocol, self.meta >> 8, self.meta & 0xFF]
        assert len(chunks) == CHUNKS_V6
        return chunks

    def chunks(self, src_interval, dst_interval):
        """Chunk list of the header's own family (empty for non-IP)."""
        if self.l3 == L3_IPV4:
            return self.v4_chunks(src_interval, dst_interval)
        if self.l3 == L3_IPV6:
            return self.v6_chunks(src_interval, dst_interval)
        return []

    def lookup_key(self, src_interval, dst_interval):
        """Packed lookup_key_t as built by make_lookup_key: {l3, v6_chunk, v4_chunk}."""
        v6 = self.v6_chunks(src_interval, dst_interval)
        v6 += [0] * (GANG_CHUNKS - len(v6))
        v4 = self.v4_chunks(src_interval, dst_interval)
        value = self.l3 & 3
        for chunk in reversed(v6):
            value = (value << 8) | chunk
        for chunk in reversed(v4):
            value = (value << 8) | chunk
        return value

    def describe(self):
        names = {L3_NONE: "none", L3_IPV4: "ipv4", L3_IPV6: "ipv6"}
        width = 8 if self.l3 == L3_IPV4 else 32
        return (f"l3={names.get(self.l3, self.l3)} src={self.src_addr:0{width}x} "
                f"dst={self.dst_addr:0{width}x} sport={self.src_port} dport={self.dst_port} "
                f"proto={self.protocol} dscp={self.dscp} syn={self.syn} ack={self.ack} "
                f"fin={self.fin} rst={self.rst} frag={self.fragment} in_port={self.in_port}")


# ============================================================================
# Reference dissector
# ============================================================================

def _layer(cls, valid, offset, length):
    """Dissect one fixed-size layer whose bytes are known to be valid."""
    raw = valid[offset:offset + length]
    assert len(raw) == length
    return cls(raw)


def dissect(data, n, in_port):
    """Expected hdr_fields_t and statistics of one header slice."""
    valid = bytes(data[:n])
    non_ip = HdrFields(non_ip=True)

    # Ethernet and VLAN tags
    if n < 14:
        return non_ip
    # Read the type words directly because scapy turns a type below 0x0600
    # into an 802.3 length field.
    ethertype = int.from_bytes(valid[12:14], "big")
    offset = 14
    tags = 0
    while ethertype in VLAN_TPIDS:
        if tags == MAX_VLAN_TAGS or offset + 4 > n:
            return non_ip
        ethertype = int.from_bytes(valid[offset + 2:offset + 4], "big")
        offset += 4
        tags += 1

    if ethertype == ETH_IPV4:
        return _dissect_ipv4(valid, n, offset, in_port)
    if ethertype == ETH_IPV6:
        return _dissect_ipv6(valid, n, offset, in_port)
    return non_ip


def _dissect_ipv4(valid, n, offset, in_port):
    if offset + 20 > n:
        return HdrFields(non_ip=True)
    ip = _layer(IP, valid, offset, 20)
    if ip.version != 4 or ip.ihl < 5:
        return HdrFields(non_ip=True)

    fields = HdrFields(
        l3=L3_IPV4,
        src_addr=int(ipaddress.IPv4Address(ip.src)),
        dst_addr=int(ipaddress.IPv4Address(ip.dst)),
        protocol=ip.proto,
        dscp=ip.tos >> 2,
        in_port=in_port)

    if ip.frag != 0:
        fields.fragment = 1
        return fields
    _dissect_transport(fields, valid, n, offset + 4 * ip.ihl, icmp_protocol=PROTO_ICMP)
    return fields


def _dissect_ipv6(valid, n, offset, in_port):
    if offset + 40 > n:
        return HdrFields(non_ip=True)
    ip6 = _layer(IPv6, valid, offset, 40)
    if ip6.version != 6:
        return HdrFields(non_ip=True)

    fields = HdrFields(
        l3=L3_IPV6,
        src_addr=int(ipaddress.IPv6Address(ip6.src)),
        dst_addr=int(ipaddress.IPv6Address(ip6.dst)),
        dscp=ip6.tc >> 2,
        in_port=in_port)

    # Extension header chain
    next_header = ip6.nh
    offset += 40
    skipped = 0
    while next_header in EXT_HEADERS:
        if skipped == MAX_EXT_SKIPPED or offset + 8 > n:
            fields.protocol = next_header
            fields.truncated = True
            return fields
        if next_header == EXT_FRAGMENT:
            ext = _layer(IPv6ExtHdrFragment, valid, offset, 8)
            length = 8

            # Fragment data follows the header of a non-first fragment, so
            # the chain ends here and its next header is the protocol
            # (RFC 8200, section 4.5)
            if ext.offset != 0:
                fields.fragment = 1
                fields.protocol = ext.nh
                return fields
        else:
            length = (valid[offset + 1] + 1) * 8
            if offset + length > n:
                fields.protocol = next_header
                fields.truncated = True
                return fields
            ext_class = {EXT_HOP_BY_HOP: IPv6ExtHdrHopByHop,
                         EXT_ROUTING: IPv6ExtHdrRouting,
                         EXT_DEST_OPTIONS: IPv6ExtHdrDestOpt}[next_header]
            ext = _layer(ext_class, valid, offset, length)
            assert (ext.len + 1) * 8 == length
        next_header = ext.nh
        offset += length
        skipped += 1

    fields.protocol = next_header
    _dissect_transport(fields, valid, n, offset, icmp_protocol=PROTO_ICMPV6)
    return fields


def _dissect_transport(fields, valid, n, offset, icmp_protocol):
    if fields.protocol == PROTO_TCP:
        needed = 14
    elif fields.protocol == PROTO_UDP:
        needed = 4
    elif fields.protocol == icmp_protocol:
        needed = 2
    else:
        return
    if offset + needed > n:
        fields.truncated = True
        return

    raw = valid[offset:offset + needed]
    if fields.protocol == PROTO_TCP:
        tcp = TCP(raw + bytes(20 - needed))
        fields.src_port, fields.dst_port = tcp.sport, tcp.dport
        flags = int(tcp.flags) & 0xFF
        fields.fin = int(bool(flags & TCP_FIN))
        fields.syn = int(bool(flags & TCP_SYN))
        fields.rst = int(bool(flags & TCP_RST))
        fields.ack = int(bool(flags & TCP_ACK))
    elif fields.protocol == PROTO_UDP:
        udp = UDP(raw + bytes(8 - needed))
        fields.src_port, fields.dst_port = udp.sport, udp.dport
    elif icmp_protocol == PROTO_ICMP:
        icmp = ICMP(raw + bytes(64))
        fields.src_port, fields.dst_port = icmp.type, icmp.code
    else:
        icmp6 = ICMPv6Unknown(raw + bytes(64))
        fields.src_port, fields.dst_port = icmp6.type, icmp6.code


# ============================================================================
# Builders
# ============================================================================

def from_packet(packet, n=None, in_port=0, frame_len=None, name=""):
    """Header slice of any scapy packet, by default with every captured byte valid."""
    frame = bytes(packet)
    if frame_len is None:
        frame_len = max(len(frame), 60)
    if n is None:
        n = min(len(frame), HDR_BYTES)
    return HeaderSlice(frame[:HDR_BYTES], n, in_port, frame_len, name, len(frame))


def ethernet(vlans=(), ethertype=None, src_mac="02:00:00:00:00:01",
             dst_mac="02:00:00:00:00:02"):
    """Ethernet with VLAN tags given as (tpid, vid) pairs, outermost first."""
    tpids = [tpid for tpid, _ in vlans]
    first = tpids[0] if tpids else ethertype
    packet = Ether(src=src_mac, dst=dst_mac) if first is None else \
        Ether(src=src_mac, dst=dst_mac, type=first)
    for index, (tpid, vid) in enumerate(vlans):
        inner = tpids[index + 1] if index + 1 < len(tpids) else ethertype
        layer = Dot1AD if tpid == TPID_STAG else Dot1Q
        packet = packet / (layer(vlan=vid) if inner is None else layer(vlan=vid, type=inner))
    return packet


def transport(kind, sport=1024, dport=80, tcp_flags=TCP_SYN, icmp_type=8,
              icmp_code=0, payload=b""):
    """L4 layer by name: tcp, udp, icmp, icmpv6, or raw for any other protocol."""
    if kind == "tcp":
        layer = TCP(sport=sport, dport=dport, flags=tcp_flags)
    elif kind == "udp":
        layer = UDP(sport=sport, dport=dport)
    elif kind == "icmp":
        layer = ICMP(type=icmp_type, code=icmp_code)
    elif kind == "icmpv6":
        layer = ICMPv6Unknown(type=icmp_type, code=icmp_code)
    else:
        layer = Raw(b"\x5a" * 8)
    return layer / Raw(payload) if payload else layer


L4_PROTOCOLS = {"tcp": PROTO_TCP, "udp": PROTO_UDP, "icmp": PROTO_ICMP,
                "icmpv6": PROTO_ICMPV6}


def ipv4_options(ihl):
    """Option bytes for an IHL of 5..15: a router alert then NOP padding."""
    words = ihl - 5
    if words <= 0:
        return []
    return [IPOption_Router_Alert()] + [IPOption_NOP()] * (4 * (words - 1))


def ipv4(vlans=(), ihl=5, l4="tcp", protocol=None, src="10.1.2.3", dst="0.83.4.1",
         dscp=0, ecn=0, frag_offset=0, more_fragments=False, version=4,
         n=None, in_port=0, frame_len=None, payload=b"", name="", **l4_args):
    proto = protocol if protocol is not None else L4_PROTOCOLS.get(l4, 253)
    ip = IP(src=src, dst=dst, tos=(dscp << 2) | ecn, proto=proto, frag=frag_offset,
            flags="MF" if more_fragments else 0, options=ipv4_options(max(ihl, 5)))
    ip.ihl = ihl
    ip.version = version
    packet = ethernet(vlans, ETH_IPV4) / ip / transport(l4, payload=payload, **l4_args)
    return from_packet(packet, n, in_port, frame_len, name)


def ext_header(kind, length=8, frag_offset=0, more_fragments=False, ident=0x1234):
    """IPv6 extension header by name: hbh, routing, fragment, dest. length in bytes."""
    assert length % 8 == 0 and 8 <= length <= 256
    if kind == "fragment":
        return IPv6ExtHdrFragment(offset=frag_offset, m=int(more_fragments), id=ident)
    if kind == "routing":
        assert length % 16 == 8
        addresses = [f"2001:db8::{i + 1:x}" for i in range((length - 8) // 16)]
        return IPv6ExtHdrRouting(addresses=addresses)
    options = [PadN(optdata=b"\0" * (length - 4))]
    layer = IPv6ExtHdrHopByHop if kind == "hbh" else IPv6ExtHdrDestOpt
    built = layer(options=options)
    assert len(bytes(built)) == length, (kind, length, len(bytes(built)))
    return built


def ext_header_claiming(kind, length_field):
    """Eight-byte extension header whose length field claims (length_field + 1) * 8."""
    if kind == "routing":
        return IPv6ExtHdrRouting(len=length_field)
    layer = IPv6ExtHdrHopByHop if kind == "hbh" else IPv6ExtHdrDestOpt
    return layer(len=length_field, autopad=0, options=[PadN(optdata=b"\0" * 4)])


def ipv6(vlans=(), ext=(), l4="tcp", protocol=None, src="2001:db8::1",
         dst="2001:db8:83:4::1", dscp=0, ecn=0, version=6, n=None, in_port=0,
         frame_len=None, payload=b"", name="", **l4_args):
    """IPv6 with extension headers given as scapy layers (see ext_header)."""
    proto = protocol if protocol is not None else L4_PROTOCOLS.get(l4, 253)
    numbers = [_ext_number(layer) for layer in ext] + [proto]
    packet = IPv6(src=src, dst=dst, tc=(dscp << 2) | ecn, version=version, nh=numbers[0])
    for index, layer in enumerate(ext):
        chained = layer.copy()
        chained.nh = numbers[index + 1]
        packet = packet / chained
    packet = packet / transport(l4, payload=payload, **l4_args)
    return from_packet(ethernet(vlans, ETH_IPV6) / packet, n, in_port, frame_len, name)


def _ext_number(layer):
    if isinstance(layer, IPv6ExtHdrFragment):
        return EXT_FRAGMENT
    if isinstance(layer, IPv6ExtHdrRouting):
        return EXT_ROUTING
    if isinstance(layer, IPv6ExtHdrHopByHop):
        return EXT_HOP_BY_HOP
    return EXT_DEST_OPTIONS


def arp(vlans=(), n=None, in_port=0, frame_len=None, name="arp"):
    packet = ethernet(vlans, ETH_ARP) / ARP(psrc="10.0.0.1", pdst="10.0.0.2")
    return from_packet(packet, n, in_port, frame_len, name)


def other_ethertype(ethertype, vlans=(), n=None, in_port=0, frame_len=None, name=""):
    packet = ethernet(vlans, ethertype) / Raw(bytes(range(64)))
    return from_packet(packet, n, in_port, frame_len, name or f"ethertype_{ethertype:04x}")


def raw_frame(frame, n=None, in_port=0, frame_len=None, name="raw"):
    return from_packet(Raw(bytes(frame)), n, in_port, frame_len, name)


# ============================================================================
# Random headers
# ============================================================================

RANDOM_WEIGHTS = {
    "ipv4": 30,
    "ipv6": 30,
    "ipv4_fragment": 6,
    "ipv6_fragment": 6,
    "non_ip": 6,
    "bad_version": 3,
    "short_ihl": 3,
    "vlan_overflow": 2,
    "noise": 2,
}

L4_WEIGHTS = {"tcp": 40, "udp": 30, "icmp": 8, "icmpv6": 8, "other": 6}


def _pick(rng, weights):
    names = list(weights)
    return rng.choices(names, weights=[weights[name] for name in names])[0]


def _random_vlans(rng, count=None):
    if count is None:
        count = rng.choice((0, 0, 0, 1, 1, 2))
    return [(rng.choice(VLAN_TPIDS), rng.randrange(4096)) for _ in range(count)]


def _random_ipv4_addr(rng):
    return ".".join(str(rng.randrange(256)) for _ in range(4))


def _random_ipv6_addr(rng):
    value = rng.getrandbits(128)
    return ":".join(f"{(value >> (112 - 16 * i)) & 0xFFFF:x}" for i in range(8))


def _random_l4(rng):
    kind = _pick(rng, L4_WEIGHTS)
    args = {
        "sport": rng.randrange(65536),
        "dport": rng.randrange(65536),
        "tcp_flags": rng.randrange(256),
        "icmp_type": rng.randrange(256),
        "icmp_code": rng.randrange(256),
    }
    protocol = None
    if kind == "other":
        protocol = rng.choice([0, 2, 4, 41, 47, 50, 51, 89, 132, 253, 255,
                               rng.randrange(256)])
    return kind, protocol, args


def _random_ext(rng, allow_nonfirst):
    kind = rng.choice(("hbh", "routing", "fragment", "dest"))
    if kind != "fragment" and rng.random() < 0.1:
        return ext_header_claiming(kind, rng.randrange(256))
    if kind == "fragment":
        offset = rng.randrange(1, 8192) if allow_nonfirst and rng.random() < 0.5 else 0
        return ext_header(kind, frag_offset=offset, more_fragments=rng.random() < 0.5)
    if kind == "routing":
        return ext_header(kind, length=8 + 16 * rng.choice((0, 0, 1, 2, 4)))
    return ext_header(kind, length=8 * rng.choice((1, 1, 2, 3, 6)))


def _random_n(rng, full):
    """Valid byte count: mostly the whole slice, sometimes cut anywhere."""
    roll = rng.random()
    if roll < 0.6:
        return full
    if roll < 0.65:
        return 0
    if roll < 0.8:
        return max(0, full - rng.randint(1, 24))
    return rng.randint(0, full)


def random_header(rng, weights=None):
    """One random header slice drawn with the given kind weights."""
    kind = _pick(rng, weights or RANDOM_WEIGHTS)
    in_port = rng.randrange(32)
    dscp = rng.randrange(64)
    ecn = rng.randrange(4)
    payload = bytes(rng.getrandbits(8) for _ in range(rng.choice((0, 16, 64, 200))))
    name = f"random_{kind}"

    if kind in ("ipv4", "ipv4_fragment", "short_ihl", "bad_version") and \
            (kind != "bad_version" or rng.random() < 0.5):
        l4, protocol, args = _random_l4(rng)
        ihl = rng.choice((5, 5, 5, 6, 8, 10, 15, rng.randint(5, 15)))
        version = 4
        frag_offset = 0
        if kind == "ipv4_fragment":
            frag_offset = rng.choice((0, rng.randrange(1, 8192)))
        if kind == "short_ihl":
            ihl = rng.randrange(5)
        if kind == "bad_version":
            version = rng.choice([v for v in range(16) if v != 4])
        built = ipv4(_random_vlans(rng), ihl=ihl, l4=l4, protocol=protocol,
                     src=_random_ipv4_addr(rng), dst=_random_ipv4_addr(rng),
                     dscp=dscp, ecn=ecn, frag_offset=frag_offset,
                     more_fragments=rng.random() < 0.5, version=version,
                     in_port=in_port, payload=payload, name=name, **args)
    elif kind in ("ipv6", "ipv6_fragment", "bad_version"):
        l4, protocol, args = _random_l4(rng)
        count = rng.choice((0, 0, 1, 1, 2, 2, 3))
        ext = [_random_ext(rng, kind == "ipv6_fragment") for _ in range(count)]
        if kind == "ipv6_fragment" and not any(isinstance(e, IPv6ExtHdrFragment) for e in ext):
            position = rng.randint(0, len(ext))
            ext.insert(position, ext_header("fragment", frag_offset=rng.choice(
                (0, rng.randrange(1, 8192)))))
        version = 6 if kind != "bad_version" else rng.choice(
            [v for v in range(16) if v != 6])
        built = ipv6(_random_vlans(rng), ext=ext, l4=l4, protocol=protocol,
                     src=_random_ipv6_addr(rng), dst=_random_ipv6_addr(rng),
                     dscp=dscp, ecn=ecn, version=version, in_port=in_port,
                     payload=payload, name=name, **args)
    elif kind == "non_ip":
        ethertype = rng.choice((ETH_ARP, 0x88CC, 0x8847, 0x8906, 0x0842,
                                rng.randrange(65536)))
        if ethertype in (ETH_IPV4, ETH_IPV6) + VLAN_TPIDS:
            ethertype = ETH_ARP
        vlans = _random_vlans(rng)
        if ethertype == ETH_ARP:
            built = arp(vlans, in_port=in_port, name=name)
        else:
            built = other_ethertype(ethertype, vlans, in_port=in_port, name=name)
    elif kind == "vlan_overflow":
        inner = rng.choice((ETH_IPV4, ETH_IPV6))
        vlans = _random_vlans(rng, 3)
        packet = ethernet(vlans, inner) / (IP() if inner == ETH_IPV4 else IPv6()) / UDP()
        built = from_packet(packet, None, in_port, None, name)
    else:
        frame = bytes(rng.getrandbits(8) for _ in range(HDR_BYTES))
        if rng.random() < 0.5:
            frame = frame[:12] + rng.choice((b"\x08\x00", b"\x86\xdd")) + frame[14:]
        built = raw_frame(frame, in_port=in_port, name=name)

    n = _random_n(rng, built.n)
    frame_len = rng.choice((built.frame_len, max(built.frame_len, rng.randrange(60, 9217))))
    return HeaderSlice(built.data, n, in_port, frame_len, name, built.built_len)

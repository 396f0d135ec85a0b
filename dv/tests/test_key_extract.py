# ============================================================================
# test_key_extract.py : key extractor unit testbench entry points
# ============================================================================

import ipaddress
import random
import sys
import zlib
from pathlib import Path

import pytest
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import (
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
)
from scapy.layers.l2 import Ether

import sim
from env import headers

TEST_DIR = Path(__file__).resolve().parent.parent / "key_extract"
TOPLEVEL = "dacl_key_extract"
BUILD_NAME = "packets/key_extract"

# Directed cases on which the design disagrees with the extraction rules.
# They run apart, marked as expected failures, so the rest stays gating.
KNOWN_ISSUES = {}

EXT_BY_NUMBER = dict(zip(headers.EXT_HEADERS, (IPv6ExtHdrHopByHop, IPv6ExtHdrRouting,
                                               IPv6ExtHdrFragment, IPv6ExtHdrDestOpt)))
EXT_CLASSES = tuple(EXT_BY_NUMBER.values())
SELF_CHECK_FRAMES = 2000
SELF_CHECK_WEIGHTS = {"ipv4": 4, "ipv6": 4, "ipv4_fragment": 1, "ipv6_fragment": 1,
                      "non_ip": 1, "bad_version": 1, "short_ihl": 1, "vlan_overflow": 1}
NONFIRST_DATA_CASES = ("ipv6_nonfirst_first_ext_data", "ipv6_nonfirst_second_ext_data",
                       "ipv6_nonfirst_no_trunc_after")


def _sources():
    units = sorted(sim.RTL.glob("dacl_key_extract*.sv"))
    return [sim.RTL / "dacl_pkg.sv"] + units


# ============================================================================
# Simulations
# ============================================================================

def test_key_layout():
    sim.run("key_layout_probe", "key_layout_tests", TEST_DIR,
            sources=[sim.RTL / "dacl_pkg.sv", TEST_DIR / "key_layout_probe.sv"],
            build_name="packets/key_layout")


def test_key_extract():
    sim.run(TOPLEVEL, "key_extract_tests", TEST_DIR, sources=_sources(),
            build_name=BUILD_NAME,
            extra_env={"KEY_EXTRACT_EXCLUDE": ",".join(sorted(KNOWN_ISSUES))})


if KNOWN_ISSUES:
    @pytest.mark.parametrize("case", [
        pytest.param(case, marks=pytest.mark.xfail(reason=reason, strict=False))
        for case, reason in sorted(KNOWN_ISSUES.items())])
    def test_key_extract_known_issue(case):
        sim.run(TOPLEVEL, "key_extract_tests", TEST_DIR, sources=_sources(),
                build_name=BUILD_NAME, extra_env={"KEY_EXTRACT_ONLY": case})


# ============================================================================
# Reference model self-check
# ============================================================================

def _scapy_view(header):
    """Expected fields from scapy's own layer chaining of a whole frame."""
    packet = Ether(header.data[:header.n])
    tags = 0
    layer = packet.payload
    while layer.name in ("802.1Q", "802_1AD"):
        tags += 1
        layer = layer.payload
    if tags > 2 or not isinstance(layer, (IP, IPv6)):
        return headers.HdrFields(non_ip=True)
    if isinstance(layer, IP):
        if layer.version != 4 or layer.ihl < 5:
            return headers.HdrFields(non_ip=True)
        fields = headers.HdrFields(
            l3=headers.L3_IPV4, src_addr=int(ipaddress.IPv4Address(layer.src)),
            dst_addr=int(ipaddress.IPv4Address(layer.dst)),
            protocol=layer.proto, dscp=layer.tos >> 2, in_port=header.in_port,
            fragment=int(layer.frag != 0))
        transport = layer.payload
        icmp_protocol = headers.PROTO_ICMP
    else:
        if layer.version != 6:
            return headers.HdrFields(non_ip=True)
        fields = headers.HdrFields(
            l3=headers.L3_IPV6, src_addr=int(ipaddress.IPv6Address(layer.src)),
            dst_addr=int(ipaddress.IPv6Address(layer.dst)), dscp=layer.tc >> 2,
            in_port=header.in_port)
        next_header = layer.nh
        transport = layer.payload
        skipped = 0
        while isinstance(transport, EXT_CLASSES):
            claimed = 8 if isinstance(transport, IPv6ExtHdrFragment) else (transport.len + 1) * 8
            if skipped == 2 or claimed > len(transport.original):
                fields.protocol = next_header
                fields.truncated = True
                return fields
            next_header = transport.nh

            # What follows a non-first fragment header is fragment data, which
            # scapy leaves undissected
            if isinstance(transport, IPv6ExtHdrFragment) and transport.offset != 0:
                fields.fragment = 1
                break
            transport = transport.payload
            skipped += 1
        fields.protocol = next_header
        icmp_protocol = headers.PROTO_ICMPV6
    if fields.fragment:
        return fields
    if fields.protocol == headers.PROTO_TCP:
        tcp = transport if isinstance(transport, TCP) else TCP(bytes(transport))
        flags = int(tcp.flags) & 0xFF
        fields.src_port, fields.dst_port = tcp.sport, tcp.dport
        fields.fin, fields.syn = flags & 1, (flags >> 1) & 1
        fields.rst, fields.ack = (flags >> 2) & 1, (flags >> 4) & 1
    elif fields.protocol == headers.PROTO_UDP:
        udp = transport if isinstance(transport, UDP) else UDP(bytes(transport))
        fields.src_port, fields.dst_port = udp.sport, udp.dport
    elif fields.protocol == icmp_protocol:
        raw = bytes(transport)
        fields.src_port, fields.dst_port = raw[0], raw[1]
    return fields


def test_dissector_matches_scapy_chaining():
    """Whole untruncated frames: the rule walk agrees with scapy's layers."""
    rng = random.Random(zlib.crc32(b"dissector_self_check"))
    compared = 0
    while compared < SELF_CHECK_FRAMES:
        header = headers.random_header(rng, weights=SELF_CHECK_WEIGHTS)
        if header.built_len > headers.HDR_BYTES or header.n != header.built_len:
            continue
        expected = headers.dissect(header.data, header.n, header.in_port)
        assert expected == _scapy_view(header), header.data[:header.n].hex()
        compared += 1


def test_dissector_stops_at_nonfirst_fragment():
    """Header-like data after a non-first fragment header: the rule walk and
    scapy's layers agree, on the truncation flag as well."""
    sys.path.insert(0, str(TEST_DIR))
    import extract_cases

    for case in NONFIRST_DATA_CASES:
        for header in extract_cases.build(case):
            expected = headers.dissect(header.data, header.n, header.in_port)
            scapy = _scapy_view(header)
            assert (expected, expected.truncated) == (scapy, scapy.truncated), \
                f"{case}/{header.name}: {expected.describe()} trunc {expected.truncated}, " \
                f"scapy {scapy.describe()} trunc {scapy.truncated}"

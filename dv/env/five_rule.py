# ============================================================================
# five_rule.py : five-rule classifier rules and worked headers
# ============================================================================

from dataclasses import dataclass

from env.commands import DEFAULT_RULE, Rule, ipv4_address, prefix
from env.headers import HeaderSlice, ipv4

# The rules are Table 1 of "An Impulse-C Hardware Accelerator for Packet
# Classification Based on Fine/Coarse Grain Optimization", section 2. Rule n
# is placed in tile 0 slot n with priority n, so rule order decides.

FIVE_RULE_BOUNDARIES = (20, 21, 22, 31)

FIVE_RULE_TABLE = (
    # src prefix       dst prefix       dst ports   protocol
    ("0.0.0.0/0",      "0.0.0.0/0",     (21, 21),   (0, 0xFF)),
    ("0.83.1.0/24",    "0.0.4.6/32",    (20, 30),   (17, 0xFF)),
    ("0.83.4.0/22",    "0.0.0.0/0",     (21, 21),   (0, 0x00)),
    ("0.0.9.0/24",     "0.0.0.0/0",     (0, 65535), (0, 0xFF)),
    ("0.83.0.77/32",   "0.0.4.6/32",    (0, 65535), (17, 0xFF)),
)


def _prefix(text):
    address, length = text.split("/")
    return prefix(ipv4_address(address), int(length))


def five_rules():
    """(rule ID, rule) pairs of the five-rule classifier."""
    rules = []
    for number, (src, dst, dst_ports, protocol) in enumerate(FIVE_RULE_TABLE, start=1):
        rules.append((number, Rule(priority=number, action=0x100 * number + (number & 1),
                                   src_addr=_prefix(src), dst_addr=_prefix(dst),
                                   dst_port=dst_ports, protocol=protocol)))
    return rules


@dataclass(frozen=True)
class FiveRuleCase:
    name: str
    header: HeaderSlice
    winner: int


def _udp(name, src, dst, dport, winner, sport=5000):
    return FiveRuleCase(name, ipv4(src=src, dst=dst, l4="udp", sport=sport, dport=dport,
                                   frame_len=64 + winner % 64, name=name), winner)


# Winners worked out by hand from the table
FIVE_RULE_CASES = (
    _udp("r3_low_end", "0.83.4.0", "9.9.9.9", 21, 3),
    _udp("r3_high_end", "0.83.7.255", "9.9.9.9", 21, 3),
    _udp("r3_inside", "0.83.5.17", "0.0.4.6", 21, 3),
    _udp("r3_just_above", "0.83.8.0", "9.9.9.9", 21, DEFAULT_RULE),
    _udp("r3_just_below", "0.83.3.255", "9.9.9.9", 21, DEFAULT_RULE),
    _udp("r3_wrong_port", "0.83.6.1", "9.9.9.9", 22, DEFAULT_RULE),
    FiveRuleCase("r3_any_protocol", ipv4(src="0.83.6.1", dst="9.9.9.9", l4="tcp",
                                         dport=21, name="r3_any_protocol"), 3),
    _udp("r2_port_20", "0.83.1.9", "0.0.4.6", 20, 2),
    _udp("r2_port_21", "0.83.1.9", "0.0.4.6", 21, 2),
    _udp("r2_port_30", "0.83.1.255", "0.0.4.6", 30, 2),
    _udp("r2_port_19", "0.83.1.9", "0.0.4.6", 19, DEFAULT_RULE),
    _udp("r2_port_31", "0.83.1.0", "0.0.4.6", 31, DEFAULT_RULE),
    _udp("r2_wrong_dst", "0.83.1.9", "0.0.4.7", 25, DEFAULT_RULE),
    _udp("r5_host_pair", "0.83.0.77", "0.0.4.6", 80, 5),
    _udp("r5_port_25", "0.83.0.77", "0.0.4.6", 25, 5),
    FiveRuleCase("r5_tcp", ipv4(src="0.83.0.77", dst="0.0.4.6", l4="tcp", dport=80,
                                name="r5_tcp"), DEFAULT_RULE),
    FiveRuleCase("r4_protocol_0", ipv4(src="0.0.9.200", dst="1.1.1.1", l4="other",
                                       protocol=0, name="r4_protocol_0"), 4),
    FiveRuleCase("r4_protocol_6", ipv4(src="0.0.9.200", dst="1.1.1.1", l4="tcp",
                                       dport=21, name="r4_protocol_6"), DEFAULT_RULE),
    FiveRuleCase("r1_needs_protocol_0", ipv4(src="7.7.7.7", dst="1.1.1.1", l4="other",
                                             protocol=0, name="r1_needs_protocol_0"),
                 DEFAULT_RULE),
)

# ============================================================================
# records.py : packed record layouts of the edge-unit ports
# ============================================================================

import random

from cocotb.triggers import FallingEdge, Timer

from common.secded_model import decode as secded_decode  # noqa: F401
from common.secded_model import encode as secded_check  # noqa: F401

# ============================================================================
# Record packing
# ============================================================================


class Record:
    """Packed struct with fields listed from the most significant end."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            assert 0 <= value < (1 << width), f"{name}={value} exceeds {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        word = int(word)
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


L3_NONE, L3_IPV4, L3_IPV6 = 0, 1, 2
PORT_MAX = 0xFFFF
BOUNDARIES = 127
TCAM_RULE_BASE = 3072
DEFAULT_RULE_ID = 4095
SLOTS = 256

TBL_TCAM, TBL_BOUNDARY, TBL_ACTION, TBL_COUNTER = 5, 6, 7, 8
BOUND_TRANSLATE, BOUND_PROBE, BOUND_INSERT, BOUND_REMOVE, BOUND_RESTORE = 0, 1, 2, 3, 4
FIELD_SRC, FIELD_DST = 0, 1

HDR_FIELDS = Record(("l3", 2), ("src_addr", 128), ("dst_addr", 128), ("src_port", 16),
                    ("dst_port", 16), ("protocol", 8), ("meta", 16))
PIPE_TAG = Record(("error", 1), ("hdr_valid", 1), ("maint_valid", 1), ("epoch", 8), ("l3", 2),
                  ("frame_len", 16))
BOUND_REQ = Record(("valid", 1), ("op", 3), ("field", 2), ("value", 16), ("value_hi", 16))
BOUND_RSP = Record(("valid", 1), ("on_boundaries", 1), ("lo_index", 7), ("hi_index", 7),
                   ("present", 1), ("full", 1), ("position", 7), ("uncorrectable", 1))
ERR_INJECT = Record(("data", 1), ("armed", 1), ("table_id", 4), ("tile", 4), ("flip_mask", 8))
ERR_REPORT = Record(("corrected_count", 6), ("uncorrectable_count", 6),
                    ("correctable", 1), ("uncorrectable", 1), ("table_id", 4), ("address", 16))
TCAM_CONTENT = Record(("l3", 2), ("prio", 14), ("value", 312), ("mask", 312))
TCAM_BANK_BITS = Record(("valid", 1), ("action_col", 1), ("counter_gen", 1))
TCAM_WR = Record(("content_wr", 1), ("bank_wr", 1), ("entry", 6), ("content", 640),
                 ("bank_bits", 3))
TCAM_RSP = Record(("valid", 1), ("bank1", 3), ("bank0", 3), ("uncorrectable", 2))
WINNER = Record(("hit", 1), ("error", 1), ("rule_id", 12), ("prio", 14), ("action_col", 1),
                ("counter_gen", 1))
RESULT = Record(("reserved", 8), ("epoch", 8), ("reserved_flags", 2), ("error", 1), ("hit", 1),
                ("rule_id", 12), ("action", 32))
ACTION_WR = Record(("valid", 1), ("rule_id", 12), ("column", 1), ("action", 32))
COUNTER_REQ = Record(("valid", 1), ("read_clear", 1), ("rule_id", 12), ("column", 1))
COUNTER_RSP = Record(("valid", 1), ("packets1", 32), ("packets0", 32), ("bytes1", 48),
                     ("bytes0", 48), ("uncorrectable", 1))

# ============================================================================
# Reference helpers written from the package rules
# ============================================================================


def byte_of(value, width, index):
    """Byte index counted from the most significant end of a width-bit value."""
    return (value >> (width - 8 - 8 * index)) & 0xFF


def lookup_key(fields, src_interval, dst_interval):
    """lookup_key_t as a packed integer: l3, then v6 chunks 38..0, then v4 chunks 12..0."""
    v4 = [0] * 13
    v6 = [0] * 39
    for i in range(4):
        v4[i] = byte_of(fields["src_addr"] & 0xFFFFFFFF, 32, i)
        v4[4 + i] = byte_of(fields["dst_addr"] & 0xFFFFFFFF, 32, i)
    v4[8], v4[9], v4[10] = src_interval, dst_interval, fields["protocol"]
    v4[11], v4[12] = fields["meta"] >> 8, fields["meta"] & 0xFF
    for i in range(16):
        v6[i] = byte_of(fields["src_addr"], 128, i)
        v6[16 + i] = byte_of(fields["dst_addr"], 128, i)
    v6[32], v6[33], v6[34] = src_interval, dst_interval, fields["protocol"]
    v6[35], v6[36] = fields["meta"] >> 8, fields["meta"] & 0xFF
    word = fields["l3"]
    for chunk in reversed(v6):
        word = (word << 8) | chunk
    for chunk in reversed(v4):
        word = (word << 8) | chunk
    return word


def tcam_key(fields):
    """{meta, protocol, dst_port, src_port, dst_addr, src_addr}"""
    return ((fields["meta"] << 296) | (fields["protocol"] << 288) | (fields["dst_port"] << 272)
            | (fields["src_port"] << 256) | (fields["dst_addr"] << 128) | fields["src_addr"])


def rule_address(rule_id, num_tiles):
    if rule_id >= TCAM_RULE_BASE:
        return num_tiles * SLOTS + (rule_id - TCAM_RULE_BASE)
    return rule_id


def random_fields(rng, l3=None):
    family = l3 if l3 is not None else rng.choice([L3_IPV4, L3_IPV6])
    addr_w = 32 if family == L3_IPV4 else 128
    return {
        "l3": family,
        "src_addr": rng.getrandbits(addr_w),
        "dst_addr": rng.getrandbits(addr_w),
        "src_port": rng.getrandbits(16),
        "dst_port": rng.getrandbits(16),
        "protocol": rng.getrandbits(8),
        "meta": rng.getrandbits(16),
    }

# ============================================================================
# Clock and reset
# ============================================================================


async def reset(dut, cycles=4):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await Timer(1, unit="ns")


def seeded(name):
    """Fixed seed per test name so that every run repeats."""
    return random.Random(f"edge-{name}")

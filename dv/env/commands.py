# ============================================================================
# commands.py : command images, completions and result records
# ============================================================================

from dataclasses import dataclass, field
from enum import IntEnum

# ============================================================================
# Constants
# ============================================================================

CMD_WORDS = 32
CPL_WORDS = 8
SLOTS = 256
GANG_TILES = 3
TCAM_RULE_BASE = 3072
DEFAULT_RULE = 4095
PRIORITY_BITS = 14
BOUNDARIES = 127
COUNT_POSITION = 127
PORT_MAX = 0xFFFF
LOOKUP_LATENCY = 23
LATENCY_LIMIT = 28
BLOCK_ID = 0x4441434C
VERSION_MAJOR = 1
VERSION_MINOR = 0
VERSION_VALUE = VERSION_MAJOR << 16 | VERSION_MINOR

PROFILE_DISABLED = 0
PROFILE_IPV4 = 1
PROFILE_IPV6 = 2

FIELD_SRC = 0
FIELD_DST = 1


class Op(IntEnum):
    INSERT = 1
    DELETE = 2
    MODIFY_ACTION = 3
    ADD_BOUNDARY = 4
    REMOVE_BOUNDARY = 5
    ASSIGN_PROFILE = 6
    COMMIT = 7
    READ_COUNTERS = 8
    RESTORE_BOUNDARY = 9


class Status(IntEnum):
    DONE = 0
    DONE_STALE = 1
    SLOT_OCCUPIED = 2
    SLOT_EMPTY = 3
    NO_VECTOR_SPACE = 4
    RANGE_NOT_ON_BOUNDARIES = 5
    BOUNDARY_LIST_FULL = 6
    BOUNDARY_PRESENT = 7
    BOUNDARY_ABSENT = 8
    BOUNDARY_IN_USE = 9
    PROFILE_MISMATCH = 10
    GANG_NOT_ALIGNED = 11
    TCAM_ENTRY_BUSY = 12
    UNCORRECTABLE = 13
    MALFORMED = 14
    OUT_OF_ORDER = 15


def status_name(code):
    try:
        return Status(code).name
    except ValueError:
        return f"status_{code}"


# ============================================================================
# Registers
# ============================================================================

class Reg(IntEnum):
    ID = 0x000
    CONFIG = 0x004
    VERSION = 0x008
    STATUS = 0x010
    EPOCH = 0x014
    QUEUE_LEVEL = 0x018
    HDR_SEQ = 0x01C
    IRQ_STATUS = 0x020
    IRQ_MASK = 0x024
    IRQ_CLEAR = 0x028
    ERR_CORR_LOG = 0x030
    ERR_UNCORR_LOG = 0x034
    ERR_COUNTS = 0x038
    ERR_INJECT = 0x040
    STAT_TRUNC = 0x050
    STAT_NONIP = 0x054
    CMD_PUSH = 0x080
    CPL_POP = 0x084
    STAGING = 0x100
    COMPLETION = 0x180


STATUS_INIT_BUSY = 1 << 0
STATUS_ENGINE_BUSY = 1 << 1
STATUS_EPOCH_BUSY = 1 << 2
STATUS_OVERFLOW = 1 << 3

IRQ_UNCORRECTABLE = 1 << 0
IRQ_CORRECTABLE = 1 << 1
IRQ_CMD_OVERFLOW = 1 << 2
IRQ_COMPLETION = 1 << 3
IRQ_INIT_DONE = 1 << 4


# ============================================================================
# Rules
# ============================================================================

def prefix(address, length, width=32):
    """(value, mask) of an address prefix such as 0.83.4.0/22."""
    mask = ((1 << length) - 1) << (width - length) if length else 0
    return address & mask, mask


def ipv4_address(text):
    return int.from_bytes(bytes(int(part) for part in text.split(".")), "big")


@dataclass(frozen=True)
class Rule:
    """Rule image of an insert. Ports are (lo, hi) for a tile rule and
    (value, mask) for a TCAM rule. The other fields are (value, mask)."""
    priority: int
    action: int
    ipv6: bool = False
    src_addr: tuple = (0, 0)
    dst_addr: tuple = (0, 0)
    src_port: tuple = (0, PORT_MAX)
    dst_port: tuple = (0, PORT_MAX)
    protocol: tuple = (0, 0)
    meta: tuple = (0, 0)

    @property
    def addr_width(self):
        return 128 if self.ipv6 else 32


def tcam_rule(priority, action, ipv6=False, src_addr=(0, 0), dst_addr=(0, 0),
              src_port=(0, 0), dst_port=(0, 0), protocol=(0, 0), meta=(0, 0)):
    """Rule with ternary ports, the defaults matching every port."""
    return Rule(priority, action, ipv6, src_addr, dst_addr, src_port, dst_port,
                protocol, meta)


# ============================================================================
# Command images
# ============================================================================

def head_word(opcode, rule_id=0, ipv6=False, field_dst=False):
    return (int(opcode) & 0xF) | (int(bool(ipv6)) << 4) | (int(bool(field_dst)) << 5) | \
        ((rule_id & 0xFFF) << 16)


def _address_words(value, width):
    words = [(value >> (32 * i)) & 0xFFFFFFFF for i in range(4)]
    if width == 32:
        words[1:] = [0, 0, 0]
    return words


def insert_image(rule_id, rule, priority_word=None):
    words = [0] * CMD_WORDS
    words[0] = head_word(Op.INSERT, rule_id, rule.ipv6)
    words[1] = rule.priority if priority_word is None else priority_word
    words[2] = rule.action & 0xFFFFFFFF
    words[3] = (rule.src_port[0] & 0xFFFF) | ((rule.src_port[1] & 0xFFFF) << 16)
    words[4] = (rule.dst_port[0] & 0xFFFF) | ((rule.dst_port[1] & 0xFFFF) << 16)
    words[5] = (rule.protocol[0] & 0xFF) | ((rule.protocol[1] & 0xFF) << 8) | \
        ((rule.meta[0] & 0xFFFF) << 16)
    words[6] = rule.meta[1] & 0xFFFF
    words[8:12] = _address_words(rule.src_addr[0], rule.addr_width)
    words[12:16] = _address_words(rule.src_addr[1], rule.addr_width)
    words[16:20] = _address_words(rule.dst_addr[0], rule.addr_width)
    words[20:24] = _address_words(rule.dst_addr[1], rule.addr_width)
    return words


def simple_image(opcode, rule_id=0, word1=None, word2=None, field_dst=False, ipv6=False):
    words = [0] * CMD_WORDS
    words[0] = head_word(opcode, rule_id, ipv6, field_dst)
    if word1 is not None:
        words[1] = word1 & 0xFFFFFFFF
    if word2 is not None:
        words[2] = word2 & 0xFFFFFFFF
    return words


def delete_image(rule_id):
    return simple_image(Op.DELETE, rule_id)


def modify_image(rule_id, action):
    return simple_image(Op.MODIFY_ACTION, rule_id, word2=action)


def add_boundary_image(value, field_dst):
    return simple_image(Op.ADD_BOUNDARY, word1=value, field_dst=field_dst)


def remove_boundary_image(value, field_dst):
    return simple_image(Op.REMOVE_BOUNDARY, word1=value, field_dst=field_dst)


def restore_boundary_image(value, position, field_dst):
    """Position 127 names the count of the list, and value is then the count."""
    return simple_image(Op.RESTORE_BOUNDARY, word1=(value & 0xFFFF) | ((position & 0x7F) << 16),
                        field_dst=field_dst)


def profile_image(tile, profile, whole_gang=False):
    return simple_image(Op.ASSIGN_PROFILE, SLOTS * tile,
                        word1=(profile & 3) | (int(bool(whole_gang)) << 2))


def commit_image():
    return simple_image(Op.COMMIT)


def counters_image(rule_id):
    return simple_image(Op.READ_COUNTERS, rule_id)


def image_opcode(words):
    return words[0] & 0xF


def image_rule_id(words):
    return (words[0] >> 16) & 0xFFF


def describe_image(words):
    opcode = image_opcode(words)
    try:
        name = Op(opcode).name
    except ValueError:
        name = f"op_{opcode}"
    text = f"{name} rule={image_rule_id(words)}"
    if opcode in (Op.ADD_BOUNDARY, Op.REMOVE_BOUNDARY):
        text += f" {'dst' if words[0] >> 5 & 1 else 'src'}={words[1] & 0xFFFF}"
    elif opcode == Op.ASSIGN_PROFILE:
        text += f" profile={words[1] & 3} gang={words[1] >> 2 & 1}"
    elif opcode == Op.MODIFY_ACTION:
        text += f" action={words[2]:#x}"
    elif opcode == Op.INSERT:
        text += f" ipv6={words[0] >> 4 & 1} prio={words[1]} action={words[2]:#x}"
    return text


# ============================================================================
# Completions and results
# ============================================================================

@dataclass
class Completion:
    status: int
    opcode: int
    rule_id: int
    valid: int
    seq: int
    epoch: int
    gen_active: int
    gen_shadow: int
    packets: tuple = (0, 0)
    bytes: tuple = (0, 0)
    words: list = field(default_factory=list)

    @classmethod
    def decode(cls, words):
        head = words[0]
        info = words[2]
        bytes0 = words[4] | ((words[5] & 0xFFFF) << 32)
        bytes1 = words[7] | (((words[5] >> 16) & 0xFFFF) << 32)
        return cls(status=head & 0x1F, opcode=(head >> 8) & 0xF,
                   rule_id=(head >> 16) & 0xFFF, valid=(head >> 31) & 1,
                   seq=words[1], epoch=info & 0xFF, gen_active=(info >> 8) & 1,
                   gen_shadow=(info >> 9) & 1, packets=(words[3], words[6]),
                   bytes=(bytes0, bytes1), words=list(words))

    def describe(self):
        return (f"{status_name(self.status)} op={self.opcode} rule={self.rule_id} "
                f"seq={self.seq} epoch={self.epoch}")


@dataclass(frozen=True)
class Result:
    hit: int
    rule_id: int
    action: int
    epoch: int
    error: int = 0
    reserved: int = 0

    @classmethod
    def decode(cls, value):
        return cls(hit=(value >> 44) & 1, rule_id=(value >> 32) & 0xFFF,
                   action=value & 0xFFFFFFFF, epoch=(value >> 48) & 0xFF,
                   error=(value >> 45) & 1,
                   reserved=((value >> 46) & 3) | (((value >> 56) & 0xFF) << 2))

    def describe(self):
        return (f"hit={self.hit} rule={self.rule_id} action={self.action:#010x} "
                f"epoch={self.epoch} error={self.error}")

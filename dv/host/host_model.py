# ============================================================================
# host_model.py : register block and queue model for the host tests
# ============================================================================

import os
from dataclasses import dataclass, field

# Register offsets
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
SCRUB_CONTROL = 0x060
SCRUB_GUARD = 0x064
SCRUB_PASSES = 0x068
SCRUB_ERRORS = 0x06C
CMD_PUSH = 0x080
CPL_POP = 0x084
STAGING = 0x100
COMPLETION = 0x180

STAGING_WORDS = 32
COMPLETION_WORDS = 8
BLOCK_ID = 0x4441434C
VERSION_VALUE = 0x00010000
LOOKUP_LATENCY = 23
QUEUE_DEPTH = 64

# Command words a queue of a layout run stores. The words above them read
# back as zero.
CMD_QUEUE_WORDS = int(os.environ.get("DACL_CMD_QUEUE_WORDS", str(STAGING_WORDS)))

# Interrupt causes
IRQ_UNCORRECTABLE = 0
IRQ_CORRECTABLE = 1
IRQ_CMD_OVERFLOW = 2
IRQ_COMPLETION = 3
IRQ_INIT_DONE = 4
IRQ_STICKY = 0b10111

# Error tables used here
TBL_CHUNK_L = 0
TBL_CHUNK_E = 1
TBL_CMD_QUEUE = 9
TBL_CPL_QUEUE = 10

OKAY = 0
SLVERR = 2

MASK32 = 0xFFFFFFFF


def stored_command(words):
    return list(words[:CMD_QUEUE_WORDS]) + [0] * (len(words) - CMD_QUEUE_WORDS)


def words_to_int(words):
    value = 0
    for i, word in enumerate(words):
        value |= (word & MASK32) << (32 * i)
    return value


def int_to_words(value, count):
    return [(value >> (32 * i)) & MASK32 for i in range(count)]


@dataclass
class ErrorReport:
    source: int
    correctable: bool = False
    uncorrectable: bool = False
    table: int = 0
    address: int = 0
    corrected_count: int = None
    uncorrectable_count: int = None
    uncorr_table: int = None
    uncorr_address: int = None

    def __post_init__(self):
        if self.corrected_count is None:
            self.corrected_count = int(self.correctable)
        if self.uncorrectable_count is None:
            self.uncorrectable_count = int(self.uncorrectable)
        if self.uncorr_table is None:
            self.uncorr_table = self.table
        if self.uncorr_address is None:
            self.uncorr_address = self.address


@dataclass
class HostModel:
    num_tiles: int = 12
    tcam_entries: int = 64

    # Inputs that the testbench drives
    init_busy: bool = True
    engine_busy: bool = False
    epoch_busy: bool = False
    epoch: int = 0
    hdr_seq: int = 0

    staging: list = field(default_factory=lambda: [0] * STAGING_WORDS)
    irq_status: int = 0
    irq_mask: int = 0
    corr_log: int = 0
    uncorr_log: int = 0
    corr_count: int = 0
    uncorr_count: int = 0
    inject: int = 0
    trunc_count: int = 0
    nonip_count: int = 0
    scrub_enable: int = 0
    scrub_interval: int = 0
    scrub_guard: int = 0
    scrub_passes: int = 0
    scrub_corr: int = 0
    scrub_uncorr: int = 0
    cmd_queue: list = field(default_factory=list)
    cpl_queue: list = field(default_factory=list)

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------

    def reset(self):
        self.staging = [0] * STAGING_WORDS
        self.irq_status = 0
        self.irq_mask = 0
        self.corr_log = 0
        self.uncorr_log = 0
        self.corr_count = 0
        self.uncorr_count = 0
        self.inject = 0
        self.trunc_count = 0
        self.nonip_count = 0
        self.scrub_enable = 0
        self.scrub_interval = 0
        self.scrub_guard = 0
        self.scrub_passes = 0
        self.scrub_corr = 0
        self.scrub_uncorr = 0
        self.cmd_queue = []
        self.cpl_queue = []

    # ------------------------------------------------------------------------
    # Bus
    # ------------------------------------------------------------------------

    @property
    def overflow(self):
        return bool(self.irq_status >> IRQ_CMD_OVERFLOW & 1)

    def irq_status_value(self):
        value = self.irq_status & ~(1 << IRQ_COMPLETION)
        if self.cpl_queue:
            value |= 1 << IRQ_COMPLETION
        return value

    def irq(self):
        return bool(self.irq_status_value() & self.irq_mask)

    def read(self, address):
        address &= 0xFFC
        if STAGING <= address < STAGING + 4 * STAGING_WORDS:
            return self.staging[(address - STAGING) // 4]
        if COMPLETION <= address < COMPLETION + 4 * COMPLETION_WORDS:
            if not self.cpl_queue:
                return 0
            return self.cpl_queue[0][(address - COMPLETION) // 4]
        if address == ID:
            return BLOCK_ID
        if address == CONFIG:
            return self.num_tiles | self.tcam_entries << 8 | LOOKUP_LATENCY << 16
        if address == VERSION:
            return VERSION_VALUE
        if address == STATUS:
            return (int(self.init_busy) | int(self.engine_busy) << 1
                    | int(self.epoch_busy) << 2 | int(self.overflow) << 3)
        if address == EPOCH:
            return self.epoch & 0xFF
        if address == QUEUE_LEVEL:
            return len(self.cmd_queue) | len(self.cpl_queue) << 16
        if address == HDR_SEQ:
            return self.hdr_seq & MASK32
        if address == IRQ_STATUS:
            return self.irq_status_value()
        if address == IRQ_MASK:
            return self.irq_mask
        if address == ERR_CORR_LOG:
            return self.corr_log
        if address == ERR_UNCORR_LOG:
            return self.uncorr_log
        if address == ERR_COUNTS:
            return self.corr_count | self.uncorr_count << 16
        if address == ERR_INJECT:
            return self.inject
        if address == STAT_TRUNC:
            return self.trunc_count
        if address == STAT_NONIP:
            return self.nonip_count
        if address == SCRUB_CONTROL:
            return self.scrub_interval << 16 | self.scrub_enable
        if address == SCRUB_GUARD:
            return self.scrub_guard
        if address == SCRUB_PASSES:
            return self.scrub_passes
        if address == SCRUB_ERRORS:
            return self.scrub_corr | self.scrub_uncorr << 16
        return 0

    def write(self, address, data, strobe=0xF):
        """Apply one write and return the expected response."""
        address &= 0xFFC
        bit_mask = 0
        for i in range(4):
            if strobe >> i & 1:
                bit_mask |= 0xFF << (8 * i)
        if STAGING <= address < STAGING + 4 * STAGING_WORDS:
            index = (address - STAGING) // 4
            self.staging[index] = (self.staging[index] & ~bit_mask) | (data & bit_mask)
        elif address == IRQ_MASK:
            if strobe & 1:
                self.irq_mask = data & 0x1F
        elif address == IRQ_CLEAR:
            self.irq_status &= ~(data & IRQ_STICKY)
        elif address == ERR_COUNTS:
            self.corr_count = 0
            self.uncorr_count = 0
        elif address == ERR_INJECT:
            self.inject = data & 0x00FF0FF7
        elif address == STAT_TRUNC:
            self.trunc_count = 0
        elif address == STAT_NONIP:
            self.nonip_count = 0
        elif address == SCRUB_CONTROL:
            self.scrub_enable = data & 1
            self.scrub_interval = data >> 16 & 0xFFFF
        elif address == SCRUB_GUARD:
            self.scrub_guard = data & 0xFFFF
        elif address == SCRUB_ERRORS:
            self.scrub_corr = 0
            self.scrub_uncorr = 0
        elif address == CMD_PUSH:
            if len(self.cmd_queue) >= QUEUE_DEPTH or self.overflow:
                self.irq_status |= 1 << IRQ_CMD_OVERFLOW
                return SLVERR
            self.cmd_queue.append(stored_command(self.staging))
            if self.inject_armed_for(TBL_CMD_QUEUE):
                self.inject &= ~1
        elif address == CPL_POP:
            if not self.cpl_queue:
                return SLVERR
            self.cpl_queue.pop(0)
        return OKAY

    # ------------------------------------------------------------------------
    # Engine and status inputs
    # ------------------------------------------------------------------------

    def inject_armed_for(self, table):
        return bool(self.inject & 1) and (self.inject >> 4 & 0xF) == table

    def engine_pop(self):
        return self.cmd_queue.pop(0)

    def engine_push(self, words):
        assert len(self.cpl_queue) < QUEUE_DEPTH
        self.cpl_queue.append(list(words))
        if self.inject_armed_for(TBL_CPL_QUEUE):
            self.inject &= ~1

    def inject_done(self):
        self.inject &= ~1

    def set_init_busy(self, busy):
        if self.init_busy and not busy:
            self.irq_status |= 1 << IRQ_INIT_DONE
        self.init_busy = busy

    def lookup_error(self):
        self.irq_status |= 1 << IRQ_UNCORRECTABLE

    def header_stat(self, trunc, nonip):
        if trunc:
            self.trunc_count = min(self.trunc_count + 1, MASK32)
        if nonip:
            self.nonip_count = min(self.nonip_count + 1, MASK32)

    def error_cycle(self, reports):
        """Reports raised in one cycle. The lowest source index is logged and
        the counts of every report are added."""
        corrected = sorted((r for r in reports if r.correctable), key=lambda r: r.source)
        uncorrected = sorted((r for r in reports if r.uncorrectable), key=lambda r: r.source)
        if corrected:
            first = corrected[0]
            self.corr_log = 1 << 31 | (first.table & 0xF) << 16 | (first.address & 0xFFFF)
            self.irq_status |= 1 << IRQ_CORRECTABLE
        if uncorrected:
            first = uncorrected[0]
            self.uncorr_log = (1 << 31 | (first.uncorr_table & 0xF) << 16
                               | (first.uncorr_address & 0xFFFF))
            self.irq_status |= 1 << IRQ_UNCORRECTABLE
        self.corr_count = min(self.corr_count + sum(r.corrected_count for r in reports), 0xFFFF)
        self.uncorr_count = min(self.uncorr_count + sum(r.uncorrectable_count for r in reports),
                                0xFFFF)

    def scrub_cycle(self, pass_done, corrected, uncorrectable):
        """One cycle of scrubber outputs."""
        if pass_done:
            self.scrub_passes = (self.scrub_passes + 1) & MASK32
        self.scrub_corr = min(self.scrub_corr + corrected, 0xFFFF)
        self.scrub_uncorr = min(self.scrub_uncorr + uncorrectable, 0xFFFF)

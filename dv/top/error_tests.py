# ============================================================================
# error_tests.py : injected errors through the ports of dacl_top
# ============================================================================

import os
import random
from dataclasses import dataclass

import cocotb
import pyuvm
from pyuvm import uvm_sequencer

from env import headers
from env.commands import (
    DEFAULT_RULE, IRQ_COMPLETION, IRQ_CORRECTABLE, IRQ_UNCORRECTABLE, PROFILE_IPV4,
    FIELD_SRC, STATUS_ENGINE_BUSY, STATUS_EPOCH_BUSY, Reg, Rule, Status, add_boundary_image,
    commit_image, counters_image, delete_image, insert_image, ipv4_address, modify_image,
    prefix, profile_image, remove_boundary_image, restore_boundary_image, status_name,
    tcam_rule)
from env.model import (
    TILE_CHUNKS, Bank, ErrorWindow, header_chunks, reads_chunk_words, reads_rule_vector,
    rule_chunk_words, tile_rule_matches)
from env.scoreboard import (
    NOTE_BAD_ACTION, NOTE_BAD_COMPLETION, NOTE_BAD_IMAGE, NOTE_BAD_METADATA, NOTE_BAD_PROFILE,
    NOTE_MAY_REFUSE, NOTE_MAY_STALE, NOTE_METADATA_REBUILT,
    ErrorScoreboard)
from env.host import CycleClock
from env.stream import HeaderDriver, ResultMonitor
from env.tb import CLOCK_NS, TopEnv, TopTest

# ============================================================================
# Tables, injection and error registers
# ============================================================================

TABLE_CHUNK_L = 0
TABLE_CHUNK_E = 1
TABLE_VECTOR = 2
TABLE_LANE_META = 3
TABLE_SLOT_MASTER = 4
TABLE_TCAM = 5
TABLE_BOUNDARY = 6
TABLE_ACTION = 7
TABLE_COUNTER = 8
TABLE_CMD_QUEUE = 9
TABLE_CPL_QUEUE = 10
TABLE_PROFILE = 11
TABLE_SLOT_LOOKUP = 12
TABLE_DEFAULT = 13

SINGLE = 0x01
DOUBLE = 0x03
TCAM_VALID_BIT = 0x04

INJECT_ARMED = 1 << 0
INJECT_DATA = 1 << 1

# Rebuild of a lane metadata word under saturated input, from the
# specification, and the polling of the error registers on top
METADATA_REBUILD_LIMIT = 2300 + 100

# Rebuild under a stream of commands, from the cycle the word is held, under
# saturated input. The command running when the engine stops taking
# commands adds at most one landing time.
METADATA_HELD_LIMIT = 3324
RETRY_INTERVAL = 100

# Flop-table repair window and waits for the sweep. The repair window is
# read as at most 16 cycles. A sweep pass over the 512 slot records of a tile
# takes 512 cycles with no update active, and the waits allow twice that.
REPAIR_WINDOW = 16
SWEEP_PERIOD = 1024
SLOT_SWEEP_PASS = 512
INJECT_LIMIT = 4000


def inject_word(table, mask, tile=0, data=False):
    return INJECT_ARMED | (int(data) << 1) | ((table & 0xF) << 4) | ((tile & 0xF) << 8) | \
        ((mask & 0xFF) << 16)


@dataclass
class ErrorState:
    irq_status: int
    corr_log: int
    uncorr_log: int
    counts: int

    @property
    def corrected(self):
        return self.counts & 0xFFFF

    @property
    def uncorrectable(self):
        return self.counts >> 16

    def describe(self):
        return (f"IRQ_STATUS={self.irq_status:#x} ERR_CORR_LOG={self.corr_log:#010x} "
                f"ERR_UNCORR_LOG={self.uncorr_log:#010x} ERR_COUNTS={self.counts:#010x}")


def log_table(log):
    return (log >> 16) & 0xF


def log_valid(log):
    return log >> 31


def check_tile_address(log, table, chunk_values):
    """Address of a tile table error: {tile, chunk, value}, {tile, chunk, 0,
    word} or {tile, chunk, 00, vector ID}, for an error of the exact rule's
    insert into tile 0."""
    address = log & 0xFFFF
    tile, chunk, low = address >> 12, (address >> 8) & 0xF, address & 0xFF
    text = f"table {table} error address {address:#06x}"
    assert tile == 0 and chunk < len(chunk_values), text
    if table == TABLE_CHUNK_L:
        assert low == chunk_values[chunk], f"{text}, chunk value {chunk_values[chunk]}"
    elif table == TABLE_CHUNK_E:
        assert low == chunk_values[chunk] % 128, f"{text}, word {chunk_values[chunk] % 128}"
    else:
        assert 0 < low < 64, f"{text}, vector ID out of range"


def check_lane_address(log):
    """Address of a lane metadata error: the lane, 13 (t mod 3) + c, which
    for tile 0 is the chunk."""
    address = log & 0xFFFF
    assert address < TILE_CHUNKS, f"lane metadata error address {address:#06x}, tile 0 expected"


def expect_status(record, status):
    got = record.completion.status if record.completion else None
    assert got == status, (f"{record.words[0]:#010x}: status "
                           f"{status_name(got) if got is not None else 'none'}, "
                           f"expected {status.name}")


# ============================================================================
# Rules and headers
# ============================================================================

SRC_PORT = 1000
DST_PORT = 2000
EXACT_META = (46 << 10) | 7


def exact_rule(action=0x5A01, priority=4, dst="20.4.5.6", protocol=17):
    """IPv4 rule exact in all 13 chunks, so an insert writes one chunk-table
    word and one vector per chunk."""
    return Rule(priority=priority, action=action,
                src_addr=(ipv4_address("10.1.2.3"), 0xFFFFFFFF),
                dst_addr=(ipv4_address(dst), 0xFFFFFFFF),
                src_port=(SRC_PORT, SRC_PORT), dst_port=(DST_PORT, DST_PORT),
                protocol=(protocol, 0xFF), meta=(EXACT_META, 0xFFFF))


def exact_header(dst="20.4.5.6", protocol=17, frame_len=None):
    l4 = "udp" if protocol == 17 else "tcp"
    return headers.ipv4(src="10.1.2.3", dst=dst, l4=l4, sport=SRC_PORT, dport=DST_PORT,
                        dscp=46, in_port=7, frame_len=frame_len, name="exact")


BACKGROUND_RULES = [
    (256 + 3, Rule(priority=8, action=0x0100,
                   src_addr=prefix(ipv4_address("172.16.0.0"), 12))),
    (256 + 4, Rule(priority=9, action=0x0200, protocol=(6, 0xFF),
                   dst_addr=prefix(ipv4_address("192.168.0.0"), 16))),
    (3072 + 2, tcam_rule(6, 0x0300, dst_port=(443, 0xFFFF), protocol=(6, 0xFF))),
]


def background_header(rng):
    choice = rng.randrange(4)
    if choice == 0:
        return headers.ipv4(src=f"172.{16 + rng.randrange(16)}.9.8", dst="192.0.2.1",
                            l4="udp", sport=53, dport=53, name="tile_hit")
    if choice == 1:
        return headers.ipv4(src="198.51.100.7", dst=f"192.168.{rng.randrange(256)}.1",
                            l4="tcp", sport=80, dport=8080, name="tile_hit")
    if choice == 2:
        return headers.ipv4(src="203.0.113.5", dst="198.18.0.1", l4="tcp",
                            sport=5000, dport=443, name="tcam_hit")
    return headers.ipv4(src="203.0.113.9", dst="198.18.0.2", l4="udp", sport=7,
                        dport=9, name="miss")


def near_miss_header(rng):
    """Shares some chunk values with the exact rule and misses it."""
    choice = rng.randrange(3)
    if choice == 0:
        return exact_header(dst="20.4.5.7")
    if choice == 1:
        return exact_header(protocol=6)
    return headers.ipv4(src="10.1.2.3", dst="20.4.5.6", l4="udp", sport=SRC_PORT,
                        dport=DST_PORT, dscp=0, in_port=7, name="near_miss")


def mixed_header(rng):
    draw = rng.random()
    if draw < 0.4:
        return exact_header()
    if draw < 0.6:
        return near_miss_header(rng)
    return background_header(rng)


def matches_rule(rule):
    def depends(fields, bank, model):
        return fields.l3 == 1 and tile_rule_matches(rule, fields, bank)
    return depends


def uses_default(fields, bank, model):
    return not model.classify(fields, bank).hit


# ============================================================================
# Environment and base test
# ============================================================================

class ErrorEnv(TopEnv):
    scoreboard_class = ErrorScoreboard

    def build_phase(self):
        self.dut = cocotb.top
        self.clock = CycleClock(self.dut, CLOCK_NS)
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = HeaderDriver("driver", self)
        self.monitor = ResultMonitor("monitor", self)
        self.scoreboard = self.scoreboard_class("scoreboard", self)


class ErrorTest(TopTest):
    """Base of the error tests: traffic, injection and error register checks."""

    watchdog_cycles = 300000
    traffic_seed = "error_traffic"
    make_header = staticmethod(mixed_header)
    env_class = ErrorEnv

    def build_phase(self):
        self.env = self.env_class("env", self)
        self.num_tiles = int(os.environ.get("DACL_NUM_TILES", "3"))
        self.tcam_entries = int(os.environ.get("DACL_TCAM_ENTRIES", "16"))

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------

    def start_traffic(self, gaps=(0, 0, 1, 2)):
        self.traffic_on = True
        rng = random.Random(self.traffic_seed)

        async def loop():
            while self.traffic_on:
                batch = [self.make_header(rng) for _ in range(40)]
                await self.send(batch, gaps=lambda _: rng.choice(gaps))

        self.traffic_task = cocotb.start_soon(loop())

    async def stop_traffic(self):
        self.traffic_on = False
        await self.traffic_task

    async def commit_and_finish(self):
        """Commit, let the traffic see the new epoch, then stop and expect
        an error-free end."""
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        await self.expect_clean()

    # ------------------------------------------------------------------------
    # Setup
    # ------------------------------------------------------------------------

    async def setup_rules(self):
        await self.init()
        for value, field_dst in ((SRC_PORT, False), (SRC_PORT + 1, False),
                                 (DST_PORT, True), (DST_PORT + 1, True)):
            expect_status(await self.run(add_boundary_image(value, field_dst)), Status.DONE)
        for rule_id, rule in BACKGROUND_RULES:
            expect_status(await self.run(insert_image(rule_id, rule)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.clear_errors()

    def shadow_bank(self):
        """Boundaries of the bank the exact rule is written against."""
        bank = Bank.reset(self.num_tiles, self.tcam_entries)
        bank.boundaries = [[SRC_PORT, SRC_PORT + 1], [DST_PORT, DST_PORT + 1]]
        return bank

    def chunk_values(self):
        """Chunk values of the exact rule's headers in tile 0."""
        header = exact_header()
        return header_chunks(headers.dissect(header.data, header.n, header.in_port),
                             self.shadow_bank())

    # ------------------------------------------------------------------------
    # Injection and error registers
    # ------------------------------------------------------------------------

    async def clear_errors(self):
        await self.host.write(Reg.ERR_COUNTS, 0)
        await self.host.write(Reg.IRQ_CLEAR, IRQ_UNCORRECTABLE | IRQ_CORRECTABLE)

    async def wait_idle(self, limit=INJECT_LIMIT):
        start = self.clock.cycle
        while await self.host.read(Reg.STATUS) & (STATUS_ENGINE_BUSY | STATUS_EPOCH_BUSY):
            assert self.clock.cycle - start < limit, f"engine or commit busy after {limit} cycles"

    async def inject(self, table, mask, tile=0, data=False):
        """Arm an injection and return the sequence number of the next header.
        Arming waits for the last commit's resync to end, because the resync
        writes the chunk tables and would take a flip meant for the next
        command."""
        await self.wait_idle()
        await self.host.write(Reg.ERR_INJECT, inject_word(table, mask, tile, data))
        value = await self.host.read(Reg.ERR_INJECT)
        assert value & INJECT_ARMED, f"ERR_INJECT reads {value:#x} right after arming"
        return self.accepted()

    async def wait_disarmed(self, limit=INJECT_LIMIT):
        start = self.clock.cycle
        while self.clock.cycle - start < limit:
            value = await self.host.read(Reg.ERR_INJECT)
            if not value & INJECT_ARMED:
                return self.clock.cycle
        raise AssertionError(f"ERR_INJECT still armed {limit} cycles later ({value:#x})")

    async def error_state(self):
        return ErrorState(await self.host.read(Reg.IRQ_STATUS),
                          await self.host.read(Reg.ERR_CORR_LOG),
                          await self.host.read(Reg.ERR_UNCORR_LOG),
                          await self.host.read(Reg.ERR_COUNTS))

    async def expect_corrected(self, table, error_results=False):
        """error_results: error results were allowed while the record was
        repaired, and each of them sets the UNCORRECTABLE cause."""
        state = await self.error_state()
        text = f"single-bit error in table {table}: {state.describe()}"
        assert state.irq_status & IRQ_CORRECTABLE, "CORRECTABLE not set, " + text
        assert log_valid(state.corr_log), "ERR_CORR_LOG not valid, " + text
        assert log_table(state.corr_log) == table, "ERR_CORR_LOG table, " + text
        assert state.corrected >= 1, "no corrected error counted, " + text
        assert error_results or not state.irq_status & IRQ_UNCORRECTABLE, \
            "UNCORRECTABLE set, " + text
        assert state.uncorrectable == 0, "uncorrectable error counted, " + text
        await self.check_irq_pin(IRQ_CORRECTABLE)
        return state

    async def expect_uncorrectable(self, table):
        state = await self.error_state()
        text = f"double-bit error in table {table}: {state.describe()}"
        assert state.irq_status & IRQ_UNCORRECTABLE, "UNCORRECTABLE not set, " + text
        assert log_valid(state.uncorr_log), "ERR_UNCORR_LOG not valid, " + text
        assert log_table(state.uncorr_log) == table, "ERR_UNCORR_LOG table, " + text
        assert state.uncorrectable >= 1, "no uncorrectable error counted, " + text
        assert not state.irq_status & IRQ_CORRECTABLE, "CORRECTABLE set, " + text
        assert state.corrected == 0, "corrected error counted, " + text
        await self.check_irq_pin(IRQ_UNCORRECTABLE)
        return state

    async def check_irq_pin(self, cause):
        """irq follows the sticky cause through the mask."""
        await self.host.write(Reg.IRQ_MASK, cause)
        await self.cycles(2)
        assert int(self.dut.irq.value) == 1, f"irq low with cause {cause:#x} set and enabled"
        await self.host.write(Reg.IRQ_MASK, 0)
        await self.cycles(2)
        assert int(self.dut.irq.value) == 0, "irq high with every cause masked"
        await self.host.write(Reg.IRQ_MASK, IRQ_COMPLETION)

    async def expect_clean(self):
        state = await self.error_state()
        assert state.counts == 0 and not state.irq_status & (IRQ_CORRECTABLE | IRQ_UNCORRECTABLE), \
            f"error reported after the repair: {state.describe()}"

    def add_window(self, window):
        self.scoreboard.windows.append(window)

    def results(self):
        return list(zip(self.driver.log_accepted, self.monitor.observed))

    def error_cycles(self, first_cycle=0, last_cycle=None):
        """Acceptance cycles of the headers that got an error result."""
        return [accepted.cycle for accepted, observed in self.results()
                if observed.result.error and accepted.cycle >= first_cycle and
                (last_cycle is None or accepted.cycle <= last_cycle)]

    def headers_between(self, first_seq, last_seq, predicate):
        return [accepted for accepted in self.driver.log_accepted
                if first_seq <= accepted.seq <= last_seq and predicate(accepted)]

    async def run_commit(self):
        record = await self.run(commit_image())
        expect_status(record, Status.DONE)
        return record.completion.seq


# ============================================================================
# Action RAM
# ============================================================================

@pyuvm.test()
class ActionWordSingleTest(ErrorTest):
    """Data flip of the deny bit of an action word, corrected on every hit."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_ACTION, SINGLE, data=True)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        await self.run_commit()
        await self.cycles(600)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_ACTION)


@pyuvm.test()
class ActionWordDoubleTest(ErrorTest):
    """Double-bit error in an action word: its hits get the error result until
    a modify action writes the other column and is committed."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_ACTION, DOUBLE)
        record = await self.run(insert_image(9, exact_rule()))
        record.notes.append(NOTE_BAD_ACTION)
        expect_status(record, Status.DONE)
        await self.wait_disarmed()
        first = await self.run_commit()
        await self.cycles(600)
        await self.expect_uncorrectable(TABLE_ACTION)

        # Two modifies, so that both columns are written afresh
        expect_status(await self.run(modify_image(9, 0x5A02)), Status.DONE)
        repaired = await self.run_commit()
        expect_status(await self.run(modify_image(9, 0x5A03)), Status.DONE)
        await self.run_commit()
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        hits = self.headers_between(first, repaired - 1, lambda a: a.header.name == "exact")
        assert hits, "no header of the exact rule between the commits"
        await self.clear_errors()
        await self.send([exact_header() for _ in range(20)])
        await self.settle()
        await self.expect_clean()


# ============================================================================
# Counters
# ============================================================================

class CounterTest(ErrorTest):
    mask = SINGLE

    async def body(self):
        await self.setup_rules()
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.run_commit()
        await self.send([headers.ipv4(src="203.0.113.9", dst="198.18.0.2", l4="udp")] * 4)
        await self.settle()

        # The counter write of the next hit takes the flip
        first = await self.inject(TABLE_COUNTER, self.mask, data=self.mask == SINGLE)
        if self.mask == DOUBLE:
            self.scoreboard.counter_flips[first] = True
        await self.send([exact_header(frame_len=100)])
        await self.settle()
        await self.wait_disarmed(limit=200)
        self.start_traffic(gaps=(0, 3, 8))
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        record = await self.run(counters_image(9))
        await self.after_read(record)

        # Counts start again from the read and clear
        await self.send([exact_header(frame_len=64) for _ in range(6)], gaps=lambda _: 5)
        await self.settle()
        expect_status(await self.run(counters_image(9)), Status.DONE)
        expect_status(await self.run(counters_image(DEFAULT_RULE)), Status.DONE)


@pyuvm.test()
class CounterSingleTest(CounterTest):
    """Data flip of packet count bit 0 in a counter word: corrected by the next
    hit, exact counts."""

    async def after_read(self, record):
        expect_status(record, Status.DONE)
        await self.expect_corrected(TABLE_COUNTER)


@pyuvm.test()
class CounterDoubleTest(CounterTest):
    """Double-bit error in a counter word: later hits do not hide it, and the
    read and clear returns UNCORRECTABLE and clears the word."""

    mask = DOUBLE

    async def after_read(self, record):
        expect_status(record, Status.UNCORRECTABLE)
        await self.expect_uncorrectable(TABLE_COUNTER)
        await self.clear_errors()


# ============================================================================
# Command and completion queues
# ============================================================================

@pyuvm.test()
class CommandQueueSingleTest(ErrorTest):
    """Data flip of opcode bit 0 in a queued insert, corrected before it runs."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.inject(TABLE_CMD_QUEUE, SINGLE, data=True)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed(limit=200)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_CMD_QUEUE)


@pyuvm.test()
class CommandQueueDoubleTest(ErrorTest):
    """Double-bit error in a queued insert: refused with UNCORRECTABLE and
    nothing changes, the same insert pushed again lands."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.inject(TABLE_CMD_QUEUE, DOUBLE)
        record = await self.run(insert_image(9, exact_rule()))
        record.notes.append(NOTE_BAD_IMAGE)
        await self.wait_disarmed(limit=200)
        expect_status(record, Status.UNCORRECTABLE)
        await self.run_commit()
        await self.cycles(300)
        await self.expect_uncorrectable(TABLE_CMD_QUEUE)
        await self.clear_errors()
        # Staging still holds the image, so the push is a plain write
        record = await self.push(insert_image(9, exact_rule()))
        await self.drain_commands()
        expect_status(record, Status.DONE)
        await self.commit_and_finish()


@pyuvm.test()
class CompletionQueueSingleTest(ErrorTest):
    """Data flip of status bit 0 in a completion record, read back corrected."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.inject(TABLE_CPL_QUEUE, SINGLE, data=True)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed(limit=200)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_CPL_QUEUE)


@pyuvm.test()
class CompletionQueueDoubleTest(ErrorTest):
    """Double-bit error in a completion record: reported when read, and the
    command behind it has still taken effect."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.inject(TABLE_CPL_QUEUE, DOUBLE)
        record = await self.run(insert_image(9, exact_rule()))
        record.notes.append(NOTE_BAD_COMPLETION)
        await self.wait_disarmed(limit=200)
        await self.expect_uncorrectable(TABLE_CPL_QUEUE)
        await self.clear_errors()
        await self.commit_and_finish()


# ============================================================================
# Chunk tables and vector memories
# ============================================================================

class LookupRamTest(ErrorTest):
    """Error in a chunk-table or vector word that the exact rule's insert
    writes in tile 0, with headers reading that word under traffic."""

    table = TABLE_CHUNK_L
    mask = SINGLE
    check_clean = True

    def touched(self):
        return reads_chunk_words(rule_chunk_words(exact_rule(), self.shadow_bank()))

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        armed = await self.inject(self.table, self.mask, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        first = await self.run_commit()
        await self.cycles(800)
        if self.mask == SINGLE:
            await self.stop_traffic()
            await self.settle()
            state = await self.expect_corrected(self.table)
            check_tile_address(state.corr_log, self.table, self.chunk_values())
            return
        state = await self.expect_uncorrectable(self.table)
        check_tile_address(state.uncorr_log, self.table, self.chunk_values())
        repaired = await self.repair()
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        self.add_window(ErrorWindow(f"table {self.table} word", armed, repaired - 1,
                                    depends=self.touched()))
        self.add_window(ErrorWindow(f"table {self.table} word read by the rule", first,
                                    repaired - 1, depends=matches_rule(exact_rule()),
                                    certain=True))
        await self.clear_errors()
        await self.send([exact_header() for _ in range(10)] +
                        [near_miss_header(random.Random(n)) for n in range(10)])
        await self.settle()
        if self.check_clean:
            await self.expect_clean()

    async def repair(self):
        """Delete the rule and commit: the bad bank half is rewritten by the
        purge and the resync."""
        expect_status(await self.run(delete_image(9)), Status.DONE)
        return await self.run_commit()


@pyuvm.test()
class ChunkLookupSingleTest(LookupRamTest):
    """Single-bit error in a lookup-copy chunk word, corrected in flight."""


@pyuvm.test()
class ChunkLookupDoubleTest(LookupRamTest):
    """Double-bit error in a lookup-copy chunk word: headers reading it get the
    error result until the word is rewritten."""

    mask = DOUBLE


@pyuvm.test()
class VectorSingleTest(LookupRamTest):
    """Single-bit error in a vector, corrected in flight."""

    table = TABLE_VECTOR


@pyuvm.test()
class VectorDoubleTest(LookupRamTest):
    """Double-bit error in a vector: headers reading it get the error result,
    the delete's purge leaves the slot stale, and a profile command clears
    the tile."""

    table = TABLE_VECTOR
    mask = DOUBLE

    check_clean = False

    async def repair(self):
        record = await self.run(delete_image(9))
        record.notes.append(NOTE_MAY_STALE)
        expect_status(record, Status.DONE_STALE)
        expect_status(await self.run(profile_image(0, PROFILE_IPV4)), Status.DONE)
        return await self.run_commit()


@pyuvm.test()
class ChunkEngineSingleTest(ErrorTest):
    """Single-bit error in an engine-copy chunk word, corrected by the resync
    and the next walk, with every result and status exact."""

    mask = SINGLE

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_CHUNK_E, self.mask, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        await self.run_commit()

        # Second rule over the same chunk words as the first
        expect_status(await self.run(insert_image(10, exact_rule(action=0x5A03, priority=3,
                                                                 protocol=6))), Status.DONE)
        await self.run_commit()
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.run_commit()
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        await self.check_errors()

    async def check_errors(self):
        state = await self.expect_corrected(TABLE_CHUNK_E)
        check_tile_address(state.corr_log, TABLE_CHUNK_E, self.chunk_values())


@pyuvm.test()
class ChunkEngineDoubleTest(ChunkEngineSingleTest):
    """Double-bit error in an engine-copy chunk word: the resync and the next
    insert over that word take the lookup copy, so results and statuses are
    exact and the error is reported."""

    mask = DOUBLE

    async def check_errors(self):
        state = await self.expect_uncorrectable(TABLE_CHUNK_E)
        check_tile_address(state.uncorr_log, TABLE_CHUNK_E, self.chunk_values())


@pyuvm.test()
class ChunkEngineRereadTest(ErrorTest):
    """Double-bit error in an engine-copy chunk word met by the walk of the
    next insert in the same batch: the tile rebuilds the word from L, the
    engine reads it again and the insert completes."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_CHUNK_E, DOUBLE, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()

        # No commit in between, so no resync rewrites the word first
        second = exact_rule(action=0x5A03, priority=3, protocol=6)
        expect_status(await self.run(insert_image(10, second)), Status.DONE)
        state = await self.expect_uncorrectable(TABLE_CHUNK_E)
        check_tile_address(state.uncorr_log, TABLE_CHUNK_E, self.chunk_values())
        await self.run_commit()
        await self.cycles(300)

        # Rebuilt word: the next walk over it finds nothing
        await self.clear_errors()
        expect_status(await self.run(delete_image(9)), Status.DONE)
        expect_status(await self.run(insert_image(11, exact_rule(action=0x5A05, priority=5))),
                      Status.DONE)
        await self.commit_and_finish()


@pyuvm.test()
class VectorMidUpdateTest(ErrorTest):
    """Uncorrectable vector read in the middle of an update under traffic:
    the insert over the bad vector is refused and changes nothing, the
    delete's purge leaves the slot stale, and only headers that read the
    stale rule's vectors after the commit get the error result."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_VECTOR, DOUBLE, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()

        # Same chunk values as the first rule, so every touched vector is read
        record = await self.run(insert_image(11, exact_rule(action=0x5A04, priority=2)))
        record.notes.append(NOTE_MAY_REFUSE)
        expect_status(record, Status.UNCORRECTABLE)
        await self.expect_uncorrectable(TABLE_VECTOR)
        record = await self.run(delete_image(9))
        record.notes.append(NOTE_MAY_STALE)
        expect_status(record, Status.DONE_STALE)
        stale = await self.run_commit()
        await self.cycles(300)
        expect_status(await self.run(profile_image(0, PROFILE_IPV4)), Status.DONE)
        cleared = await self.run_commit()
        self.add_window(ErrorWindow("vector of the stale rule", stale, cleared - 1,
                                    depends=reads_chunk_words(
                                        rule_chunk_words(exact_rule(), self.shadow_bank()))))
        await self.clear_errors()
        expect_status(await self.run(insert_image(11, exact_rule(action=0x5A04, priority=2))),
                      Status.DONE)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()


# ============================================================================
# Purge over an uncorrectable vector
# ============================================================================

NOTE_BAD_VECTOR = "writes an uncorrectable vector"

OTHER_SRC_PORTS = (SRC_PORT + 1, 0xFFFF)
OTHER_DST_PORTS = (DST_PORT + 1, 0xFFFF)
OTHER_META = (10 << 10) | 3
OTHER_META_MASK = 0xFCFF


def other_rule(action=0x6B01, priority=6):
    """IPv4 rule on tile 0 that shares no chunk value with the exact rule."""
    return Rule(priority=priority, action=action,
                src_addr=(ipv4_address("11.9.8.7"), 0xFFFFFFFF),
                dst_addr=(ipv4_address("30.1.2.3"), 0xFFFFFFFF),
                src_port=OTHER_SRC_PORTS, dst_port=OTHER_DST_PORTS,
                protocol=(6, 0xFF), meta=(OTHER_META, OTHER_META_MASK))


def other_header():
    # SYN and ACK fall outside the rule's metadata mask
    return headers.ipv4(src="11.9.8.7", dst="30.1.2.3", l4="tcp", sport=5000, dport=6000,
                        dscp=10, in_port=3, name="other")


def purge_header(rng):
    draw = rng.random()
    if draw < 0.3:
        return exact_header()
    if draw < 0.6:
        return other_header()
    if draw < 0.7:
        return near_miss_header(rng)
    return background_header(rng)


class VectorErrorScoreboard(ErrorScoreboard):
    def execute_command(self, model, record):
        if NOTE_BAD_VECTOR in record.notes:
            model.bad_vector_pending = True
        return super().execute_command(model, record)


class VectorErrorEnv(ErrorEnv):
    scoreboard_class = VectorErrorScoreboard


@pyuvm.test()
class PurgeVectorDoubleTest(ErrorTest):
    """Delete whose purge reads an uncorrectable vector, under traffic. The
    bad vector is written by a second rule's insert into the shadow bank
    only, so no header reads it before the commit, and the delete's purge,
    which reads every vector of the shadow bank, is the first read. The
    delete clears the record and leaves the slot stale with DONE_STALE, the
    tables unchanged and the interrupt raised. Until a profile command
    clears the tile, headers reading the vector get the error result."""

    env_class = VectorErrorEnv
    make_header = staticmethod(purge_header)

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.run_commit()
        await self.cycles(200)

        # Bad vector in the shadow bank only
        await self.inject(TABLE_VECTOR, DOUBLE, tile=0)
        record = await self.run(insert_image(10, other_rule()))
        record.notes.append(NOTE_BAD_VECTOR)
        expect_status(record, Status.DONE)
        await self.wait_disarmed()
        await self.cycles(200)
        await self.expect_clean()

        # Purge meets the bad vector
        expect_status(await self.run(delete_image(9)), Status.DONE_STALE)
        state = await self.expect_uncorrectable(TABLE_VECTOR)
        check_tile_address(state.uncorr_log, TABLE_VECTOR, self.chunk_values())
        chunk = (state.uncorr_log >> 8) & 0xF
        self.logger.info(f"purge read the bad vector {state.uncorr_log & 0x3F} of chunk {chunk}")
        await self.clear_errors()
        await self.cycles(200)
        await self.expect_clean()
        stale = await self.run_commit()
        await self.cycles(400)

        # Stale slots: each delete purges again and meets the vector again
        expect_status(await self.run(delete_image(9)), Status.DONE_STALE)
        expect_status(await self.run(delete_image(10)), Status.DONE_STALE)
        await self.run_commit()
        await self.cycles(300)
        await self.expect_uncorrectable(TABLE_VECTOR)

        # Profile command clears the tile
        expect_status(await self.run(profile_image(0, PROFILE_IPV4)), Status.DONE)
        cleared = await self.run_commit()
        self.add_window(ErrorWindow("bad vector of the stale batch", stale, cleared - 1,
                                    depends=reads_rule_vector(other_rule(), chunk),
                                    certain=True))
        await self.cycles(300)
        await self.clear_errors()
        expect_status(await self.run(delete_image(9)), Status.SLOT_EMPTY)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        expect_status(await self.run(insert_image(10, other_rule())), Status.DONE)
        await self.run_commit()
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        await self.expect_clean()
        for name in ("exact", "other"):
            assert self.headers_between(stale, cleared - 1, lambda a: a.header.name == name), \
                f"no {name} header between the stale commit and the clearing commit"


# ============================================================================
# Lane metadata
# ============================================================================

class LaneMetadataTest(ErrorTest):
    mask = SINGLE

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_LANE_META, self.mask, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        await self.run_commit()
        records = [await self.run(insert_image(10, exact_rule(action=0x5A03, priority=3,
                                                              protocol=6))),
                   await self.run(delete_image(9))]
        await self.run_commit()
        await self.cycles(300)
        await self.check(records)
        await self.stop_traffic()
        await self.settle()


@pyuvm.test()
class LaneMetadataSingleTest(LaneMetadataTest):
    """Single-bit error in a lane metadata word, corrected by the next command."""

    async def check(self, records):
        for record in records:
            expect_status(record, Status.DONE)
        await self.expect_corrected(TABLE_LANE_META)


@pyuvm.test()
class LaneMetadataDoubleTest(LaneMetadataTest):
    """Double-bit error in a lane metadata word read by the engine: the command
    that reads it may be refused, the word is rebuilt, and later commands on
    the tile succeed."""

    mask = DOUBLE

    async def check(self, records):
        records[0].notes.append(NOTE_MAY_REFUSE)
        records[1].notes.append(NOTE_MAY_REFUSE)
        records[1].notes.append(NOTE_MAY_STALE)
        await self.expect_uncorrectable(TABLE_LANE_META)
        await self.clear_errors()
        await self.cycles(2 * SWEEP_PERIOD)
        for rule_id, rule in ((12, exact_rule(action=0x5A05, priority=5, dst="20.4.5.8")),
                              (13, exact_rule(action=0x5A06, priority=6, dst="20.4.5.9"))):
            expect_status(await self.run(insert_image(rule_id, rule)), Status.DONE)
        expect_status(await self.run(delete_image(12)), Status.DONE)
        await self.run_commit()


# ============================================================================
# Slot records
# ============================================================================

@pyuvm.test()
class SlotLookupSingleTest(ErrorTest):
    """Single-bit upset in the lookup copy of a shadow slot record, repaired
    before any header can depend on it."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_SLOT_LOOKUP, SINGLE, data=True)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        await self.cycles(100)
        await self.run_commit()
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_SLOT_LOOKUP)


@pyuvm.test()
class SlotLookupCommitTest(ErrorTest):
    """Data flip in the lookup copy of a slot record, committed at once so that
    the repair may not have run: headers of the rule may get the error result
    for at most the repair window, and never a wrong result."""

    make_header = staticmethod(lambda rng: exact_header() if rng.random() < 0.7
                               else background_header(rng))

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.inject(TABLE_SLOT_LOOKUP, SINGLE, data=True)
        insert = await self.push(insert_image(9, exact_rule()))
        commit = await self.push(commit_image())
        await self.drain_commands()
        expect_status(insert, Status.DONE)
        expect_status(commit, Status.DONE)
        self.add_window(ErrorWindow("slot record repair", insert.push_cycle,
                                    commit.pop_cycle + REPAIR_WINDOW,
                                    depends=matches_rule(exact_rule()), by_cycle=True))
        await self.cycles(600)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_SLOT_LOOKUP, error_results=True)
        check_repair_window(self, insert, "slot record")


@pyuvm.test()
class SweepPeriodTest(ErrorTest):
    """Two-bit upset in the lookup copy of a slot record, which the parity
    cannot see. Committed at once, it may give wrong results until the sweep
    rewrites the record from the master copy, within the sweep period."""

    make_header = staticmethod(lambda rng: exact_header() if rng.random() < 0.7
                               else background_header(rng))

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        armed = self.clock.cycle
        await self.inject(TABLE_SLOT_LOOKUP, DOUBLE, data=True)
        insert = await self.push(insert_image(9, exact_rule()))
        commit = await self.push(commit_image())
        await self.drain_commands()
        expect_status(insert, Status.DONE)
        expect_status(commit, Status.DONE)
        limit = commit.pop_cycle + 330 + SLOT_SWEEP_PASS
        self.add_window(ErrorWindow("silent slot record upset", armed, limit,
                                    depends=matches_rule(exact_rule()), silent=True,
                                    by_cycle=True))
        await self.cycles(2 * SWEEP_PERIOD + 400)
        await self.stop_traffic()
        await self.settle()

        wanted = (1, 9, exact_rule().action, 0)
        wrong = [accepted.cycle for accepted, observed in self.results()
                 if accepted.seq >= commit.completion.seq and accepted.header.name == "exact"
                 and (observed.result.hit, observed.result.rule_id, observed.result.action,
                      observed.result.error) != wanted]
        assert wrong, "the upset never changed a result, so the sweep period was not measured"
        self.logger.info(f"MEASURED sweep: wrong results of the upset record for "
                         f"{wrong[-1] - wrong[0] + 1} cycles, the last "
                         f"{wrong[-1] - commit.pop_cycle} cycles after the commit completion "
                         f"(limit {330 + SLOT_SWEEP_PASS})")
        assert wrong[-1] <= limit, f"upset still visible {wrong[-1] - commit.pop_cycle} cycles " \
                                   f"after the commit completion"


class SlotMasterTest(ErrorTest):
    mask = SINGLE

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_SLOT_MASTER, self.mask)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        if self.mask == DOUBLE:
            # An engine read before the sweep has rebuilt the word from the
            # lookup copy is refused, so the modify waits for a sweep pass
            await self.cycles(SWEEP_PERIOD)
        expect_status(await self.run(modify_image(9, 0x5A07)), Status.DONE)
        await self.run_commit()
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        # A record bad in one copy and rebuilt from the other is a corrected
        # error of the record, whatever the weight of the upset
        await self.expect_corrected(TABLE_SLOT_MASTER)


@pyuvm.test()
class SlotMasterSingleTest(SlotMasterTest):
    """Single-bit error in a slot-record master word, corrected when the engine
    reads it for a modify action."""


@pyuvm.test()
class SlotMasterDoubleTest(SlotMasterTest):
    """Double-bit error in a slot-record master word: the sweep rebuilds the
    master from the lookup copy and logs a corrected error, so the commands
    on that slot after a sweep pass succeed and results stay exact."""

    mask = DOUBLE


PAIR_SLOT = 5
PAIR_TILES = (0, 1)
PHASE_TILE = 2
PAIR_MARGIN = 24
SETTLE_CYCLES = 64

# Second record of the rebuild scan, in slots after the first
REBUILD_OFFSETS = range(1, 11)

# Slot-record sweep pass of one tile with no update active
SWEEP_PASS = 512


def pair_rule(tile):
    return Rule(priority=6, action=0x7A00 + tile,
                dst_addr=prefix(ipv4_address(f"198.18.{tile}.0"), 24))


def slot_log(log):
    """Table, tile and slot of a slot-record error log, or None when it is
    not valid. The bank is left out, because both records are written into
    the same shadow bank."""
    if not log_valid(log):
        return None
    return log_table(log), (log >> 8) & 0xF, log & 0xFF


def describe_trace(trace, start):
    return ", ".join(f"{value:#x} read in cycles {first - start} to {last - start}"
                     for first, last, value in trace) or "no read"


class SlotPairTest(ErrorTest):
    """Two master slot-record upsets written between two visits of the sweep
    to the first one's slot, timed from an upset of the same slot in a third
    tile."""

    async def counts_trace(self, done, limit):
        """Read ERR_COUNTS back to back until done(value) holds. Returns the
        first and last cycle of every read that saw a new value, with the
        value, and the last cycle of the read before the final one."""
        trace = []
        start = self.clock.cycle
        before = None
        while self.clock.cycle - start < limit:
            first = self.clock.cycle
            counts = await self.host.read(Reg.ERR_COUNTS)
            if not trace or trace[-1][2] != counts:
                trace.append((first, self.clock.cycle, counts))
            if done(counts):
                return trace, before
            before = self.clock.cycle
        raise AssertionError(f"ERR_COUNTS did not reach the expected value within {limit} "
                             f"cycles: {describe_trace(trace, start)}")

    async def write_pair(self, first, second, mask):
        """Write the records of first and second, each (tile, slot), with the
        mask in the master copy. The first is written just after a visit of
        the sweep to its slot and the second an insert later, both before the
        next visit. Returns the cycle of that visit."""
        assert self.num_tiles > PHASE_TILE, f"needs {PHASE_TILE + 1} tiles"

        # Phase of the sweep and time from push to record write
        image = insert_image(256 * PHASE_TILE + first[1], pair_rule(PHASE_TILE))
        await self.host.stage(image)
        await self.inject(TABLE_SLOT_MASTER, SINGLE, tile=PHASE_TILE)
        pushed = self.clock.cycle
        record = await self.push(image)
        landing = await self.wait_disarmed() - pushed
        trace, _ = await self.counts_trace(lambda counts: counts, 2 * SWEEP_PERIOD)
        assert len(trace) > 1, f"upset of tile {PHASE_TILE} found before the first read, so " \
                               f"the sweep phase is unknown: {describe_trace(trace, pushed)}"
        visit = trace[-1][1]
        await self.drain_commands()
        expect_status(record, Status.DONE)
        await self.clear_errors()

        # Both records written between two visits
        images = [insert_image(256 * tile + slot, pair_rule(tile))
                  for tile, slot in (first, second)]
        await self.host.write(Reg.ERR_INJECT, inject_word(TABLE_SLOT_MASTER, mask, first[0]))
        await self.host.stage(images[0])
        push_at = visit + PAIR_MARGIN - landing
        push_at += -(-(self.clock.cycle + 8 - push_at) // SWEEP_PASS) * SWEEP_PASS
        await self.cycles(push_at - self.clock.cycle)
        start = push_at + landing - PAIR_MARGIN
        records = [await self.push(images[0])]
        await self.host.stage(images[1])
        written = [await self.wait_disarmed() - start]
        await self.host.write(Reg.ERR_INJECT, inject_word(TABLE_SLOT_MASTER, mask, second[0]))
        records.append(await self.push(images[1]))
        written.append(await self.wait_disarmed() - start)
        self.logger.info(f"insert landing {landing} cycles, records {first} and {second} "
                         f"written by cycles {written[0]} and {written[1]} after a sweep visit")
        self.pair_records = records
        return start

    async def finish_pair(self):
        await self.drain_commands()
        for record in self.pair_records:
            expect_status(record, Status.DONE)


@pyuvm.test()
class SlotSweepPairTest(SlotPairTest):
    """Single-bit upsets in the master records of one slot in tiles 0 and 1,
    which the sweeps of the two tiles find in one cycle. ERR_COUNTS must go
    from none to both between two back-to-back reads and count both, and
    ERR_CORR_LOG must take the first of them in log order, tile 0."""

    async def body(self):
        await self.init()
        await self.clear_errors()
        pair = [(tile, PAIR_SLOT) for tile in PAIR_TILES]
        start = await self.write_pair(pair[0], pair[1], SINGLE)
        trace, before = await self.counts_trace(lambda counts: counts & 0xFFFF >= 2,
                                                2 * SWEEP_PERIOD)
        steps = describe_trace(trace, start)
        if before is not None:
            steps += f", the read before the last one ended in cycle {before - start}"
        self.logger.info(f"ERR_COUNTS after the pair: {steps}")
        corrected = [value & 0xFFFF for _, _, value in trace]
        assert corrected == [0, 2], \
            f"the two upsets were not found between the same two reads: {steps}"
        await self.finish_pair()

        # Corrected in place, so a further pass finds nothing
        await self.cycles(SWEEP_PERIOD)
        state = await self.error_state()
        text = state.describe()
        assert state.corrected == 2 and state.uncorrectable == 0, \
            f"two corrected errors expected: {text}"
        assert state.irq_status & IRQ_CORRECTABLE, "CORRECTABLE not set, " + text
        assert not state.irq_status & IRQ_UNCORRECTABLE, "UNCORRECTABLE set, " + text
        assert slot_log(state.corr_log) == (TABLE_SLOT_MASTER, PAIR_TILES[0], PAIR_SLOT), \
            f"ERR_CORR_LOG should name slot {PAIR_SLOT} of tile {PAIR_TILES[0]}, the first " \
            f"of the pair: " + text
        await self.check_irq_pin(IRQ_CORRECTABLE)


@pyuvm.test()
class SlotRebuildPairTest(SlotPairTest):
    """Double-bit upsets in the master records of two slots of tile 0, the
    second one 1 to 10 slots after the first, written in one sweep pass. The
    sweep finds the first uncorrectable and rebuilds it from its lookup
    record, a corrected error. When the sweep reaches the second while that
    rebuild is pending, the second is an uncorrectable error with a count of
    one and is rebuilt on the next pass. Otherwise it is rebuilt in turn.
    At the largest offset with the first outcome, the sweep's report of the
    second record and the rebuild's report of the first fall in one cycle, a
    corrected and an uncorrectable error of the resolver. Every offset is
    checked for ERR_COUNTS, both logs and the error causes."""

    async def scan(self, offset, base):
        first, second = (0, base), (0, base + offset)
        before = await self.error_state()
        start = await self.write_pair(first, second, DOUBLE)

        # Both found in one pass, then left to settle
        trace, _ = await self.counts_trace(lambda counts: counts, 2 * SWEEP_PERIOD)
        await self.cycles(SETTLE_CYCLES)
        found = await self.error_state()
        await self.cycles(SWEEP_PASS + SETTLE_CYCLES)
        after = await self.error_state()
        await self.finish_pair()
        text = (f"offset {offset}: ERR_COUNTS {describe_trace(trace, start)}, then "
                f"{found.describe()}, a pass later {after.describe()}")
        self.logger.info(text)

        first_log = (TABLE_SLOT_MASTER,) + first
        second_log = (TABLE_SLOT_MASTER,) + second
        both = IRQ_CORRECTABLE | IRQ_UNCORRECTABLE
        if found.counts == 0x00010001:
            assert found.irq_status & both == both, "both error causes should be set, " + text
            assert slot_log(found.corr_log) == first_log, \
                "ERR_CORR_LOG should name the first record's rebuild, " + text
            assert slot_log(found.uncorr_log) == second_log, \
                "ERR_UNCORR_LOG should name the second record, " + text
            assert after.counts == 0x00010002, \
                "the second record should be rebuilt on the next pass, " + text
            assert slot_log(after.corr_log) == second_log, \
                "ERR_CORR_LOG should name the second record's rebuild, " + text
            pending = True
        else:
            assert found.counts == 0x00000002, \
                "two rebuilds, or a rebuild and an uncorrectable error, expected, " + text
            assert found.irq_status & both == IRQ_CORRECTABLE, \
                "only CORRECTABLE should be set, " + text
            assert slot_log(found.corr_log) == second_log, \
                "ERR_CORR_LOG should name the second record's rebuild, " + text
            assert found.uncorr_log == before.uncorr_log, "ERR_UNCORR_LOG changed, " + text
            assert after.counts == found.counts, "error counted a pass later, " + text
            pending = False
        await self.clear_errors()
        return pending

    async def body(self):
        await self.init()
        await self.clear_errors()
        outcomes = {}
        for index, offset in enumerate(REBUILD_OFFSETS):
            outcomes[offset] = await self.scan(offset, 20 + 16 * index)
        pending = [offset for offset, value in outcomes.items() if value]
        self.logger.info(f"MEASURED second record found while the first is rebuilt at "
                         f"offsets {pending} of {list(REBUILD_OFFSETS)}")
        assert pending and pending[-1] < REBUILD_OFFSETS[-1], \
            f"the scan does not reach past the rebuild of the first record: {outcomes}"
        assert pending == list(range(REBUILD_OFFSETS[0], pending[-1] + 1)), \
            f"outcome not monotonic in the offset: {outcomes}"


# ============================================================================
# TCAM entries
# ============================================================================

TCAM_ENTRY = 3072 + 5
TCAM_RULE = tcam_rule(2, 0x0500, dst_port=(9, 0xFFFF), protocol=(17, 0xFF))


@pyuvm.test()
class TcamSingleTest(ErrorTest):
    """Single-bit TCAM error under saturated input with no update: every
    header depends on the entry, and the error results last at most the
    repair window."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.inject(TABLE_TCAM, SINGLE)
        record = await self.run(insert_image(TCAM_ENTRY, TCAM_RULE))
        expect_status(record, Status.DONE)
        await self.wait_disarmed()
        self.add_window(ErrorWindow("TCAM repair", record.push_cycle,
                                    record.pop_cycle + REPAIR_WINDOW, by_cycle=True))
        await self.cycles(400)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_TCAM, error_results=True)
        check_repair_window(self, record, "TCAM")


def check_repair_window(test, record, name):
    cycles = test.error_cycles(record.push_cycle)
    span = cycles[-1] - cycles[0] + 1 if cycles else 0
    test.logger.info(f"MEASURED {name} repair: error results over {span} cycles "
                     f"({len(cycles)} headers, limit {REPAIR_WINDOW})")
    assert span <= REPAIR_WINDOW, f"{name} error results over {span} cycles"
    return cycles


@pyuvm.test()
class TcamDoubleTest(ErrorTest):
    """Double-bit error in the content of a TCAM entry inserted into the
    shadow bank. The parity cannot see it, and the sweep logs it as
    uncorrectable. A header depends on the content only of entries valid in
    its own bank, and the entry is deleted and rewritten before any commit
    makes it valid, so no header gets the error result."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_TCAM, DOUBLE)
        record = await self.run(insert_image(TCAM_ENTRY, TCAM_RULE))
        expect_status(record, Status.DONE)
        await self.wait_disarmed()
        await self.cycles(SWEEP_PERIOD + 400)
        await self.expect_uncorrectable(TABLE_TCAM)
        expect_status(await self.run(delete_image(TCAM_ENTRY)), Status.DONE)
        await self.run_commit()
        rewrite = await self.run(insert_image(TCAM_ENTRY, TCAM_RULE))
        expect_status(rewrite, Status.DONE)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        cycles = self.error_cycles(record.push_cycle)
        assert not cycles, f"error results from an entry invalid in the active bank, " \
                           f"first at cycle {cycles[0]}"


@pyuvm.test()
class TcamValidBitTest(ErrorTest):
    """Single-bit upset in the shadow valid bit of a deny TCAM entry, written
    by a modify action. Headers depend on their own bank's bits only, and
    the repair port corrects the upset long before the commit, so every
    result stays exact and the new action follows the commit."""

    make_header = staticmethod(lambda rng: background_header(random.Random(1))
                               if rng.random() < 0.6 else background_header(rng))

    async def body(self):
        await self.setup_rules()
        deny = tcam_rule(1, 0x0001, src_addr=prefix(ipv4_address("198.51.100.0"), 24),
                         protocol=(6, 0xFF))
        expect_status(await self.run(insert_image(3072 + 6, deny)), Status.DONE)
        await self.run_commit()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.inject(TABLE_TCAM, TCAM_VALID_BIT, data=True)
        record = await self.run(modify_image(3072 + 6, 0x0003))
        expect_status(record, Status.DONE)
        await self.wait_disarmed()
        await self.cycles(300)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_TCAM)
        cycles = self.error_cycles(record.push_cycle)
        assert not cycles, f"error results from a shadow bank upset, first at cycle {cycles[0]}"


@pyuvm.test()
class TcamValidBitCommitTest(ErrorTest):
    """Single-bit upset in the shadow valid bit of a deny TCAM entry, written
    by a modify action and committed at once, so the commit may make the
    upset bank active before the repair. Headers may get the error result for
    at most the repair window, then the deny with the new action, and never
    a missed deny without the error flag."""

    make_header = staticmethod(lambda rng: background_header(random.Random(1))
                               if rng.random() < 0.6 else background_header(rng))

    async def body(self):
        await self.setup_rules()
        deny = tcam_rule(1, 0x0001, src_addr=prefix(ipv4_address("198.51.100.0"), 24),
                         protocol=(6, 0xFF))
        expect_status(await self.run(insert_image(3072 + 6, deny)), Status.DONE)
        await self.run_commit()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.inject(TABLE_TCAM, TCAM_VALID_BIT, data=True)
        modify = await self.push(modify_image(3072 + 6, 0x0003))
        commit = await self.push(commit_image())
        await self.drain_commands()
        expect_status(modify, Status.DONE)
        expect_status(commit, Status.DONE)
        await self.wait_disarmed()
        self.add_window(ErrorWindow("TCAM valid bit repair", modify.push_cycle,
                                    commit.pop_cycle + REPAIR_WINDOW, by_cycle=True))
        await self.cycles(600)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_TCAM, error_results=True)
        check_repair_window(self, modify, "TCAM valid bit")


# ============================================================================
# Port boundaries
# ============================================================================

@pyuvm.test()
class BoundarySingleTest(ErrorTest):
    """Single-bit boundary error under saturated input with no update: the
    shadow record is repaired before the commit, so no result changes."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.inject(TABLE_BOUNDARY, SINGLE)
        record = await self.run(add_boundary_image(3000, field_dst=False))
        expect_status(record, Status.DONE)
        await self.wait_disarmed()
        await self.cycles(400)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        await self.expect_corrected(TABLE_BOUNDARY)
        check_repair_window(self, record, "boundary")


class RecoveryScoreboard(ErrorScoreboard):
    """Marks in the model the boundary records that a command leaves
    known-uncorrectable, listed by the test on the command's record as
    lost_boundaries, (field, position) pairs."""

    def execute_command(self, model, record):
        expected = super().execute_command(model, record)
        model.boundary_marks |= set(getattr(record, "lost_boundaries", ()))
        return expected


class RecoveryEnv(ErrorEnv):
    scoreboard_class = RecoveryScoreboard


def boundary_position(log):
    return log & 0x7F


def boundary_field(log):
    return (log >> 7) & 1


@pyuvm.test()
class BoundaryDoubleTest(ErrorTest):
    """Double-bit error in a boundary written by an insert, which the sweep
    finds and marks in the shadow list. The commit makes the list active
    and its resync copies the record with its mark, so from the commit every
    header gets the error result and a boundary command is refused. A
    restore of the lost value and a commit end the error results."""

    env_class = RecoveryEnv

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_BOUNDARY, DOUBLE)
        added = await self.run(add_boundary_image(3000, field_dst=False))
        expect_status(added, Status.DONE)
        added.lost_boundaries = [(FIELD_SRC, 2)]
        await self.wait_disarmed()
        await self.cycles(SWEEP_PERIOD + 200)
        first = await self.run_commit()
        await self.cycles(300)
        state = await self.expect_uncorrectable(TABLE_BOUNDARY)
        assert (boundary_field(state.uncorr_log), boundary_position(state.uncorr_log)) == \
            (FIELD_SRC, 2), f"boundary error address, {state.describe()}"
        expect_status(await self.run(remove_boundary_image(3000, field_dst=False)),
                      Status.UNCORRECTABLE)

        restore = await self.run(restore_boundary_image(3000, 2, field_dst=False))
        expect_status(restore, Status.DONE)
        recovered = await self.run_commit()
        await self.wait_idle()
        await self.cycles(300)
        await self.clear_errors()
        expect_status(await self.run(remove_boundary_image(3000, field_dst=False)), Status.DONE)
        await self.commit_and_finish()
        self.add_window(ErrorWindow("poisoned boundary list", first, recovered - 1,
                                    certain=True))


# ============================================================================
# Boundary record marked during a boundary command
# ============================================================================

MARKED_RULE_ID = 1
MARKED_ACTION = 0x5151
MARKED_RANGE = (2000, 2999)
MARKED_VALUE = 5000
MARKED_POSITION = 3
MARKED_POINTS = [1000, 2000, 3000]
MARKED_PORTS = (0, 499, 500, 999, 1000, 1999, 2000, 2999, 3000, 4999, 5000, 65535)

# Delays of the command under test after the completion of the add that
# writes the bad record, over the whole sweep pass
MARKED_DELAYS = range(0, 521, 40)

# Idle gaps tried before the add of the bad record, until the sweep marks
# it at least MARK_AFTER_MIN cycles after the add completes. The delays then
# place the mark before the probe of the command under test, after it, and
# for a short enough command after its completion.
MARK_GAPS = range(0, 521, 40)
MARK_AFTER_MIN = 160
SYNC_GAP = 128
SYNC_TRIES = 4

# A refusal at the edit would take at least this much longer than one at the
# probe
EDIT_REFUSAL_MARGIN = 16


def marked_rule():
    return Rule(priority=5, action=MARKED_ACTION, src_port=MARKED_RANGE)


def source_port_header(port):
    return headers.ipv4(src="10.1.2.3", dst="20.4.5.6", l4="udp", sport=port, dport=53,
                        name=f"source_port_{port}")


@dataclass
class MarkedRound:
    delay: int
    probe_latency: int = None
    status: int = None
    latency: int = None
    mark_seen: int = None
    position: int = None
    wrong: list = None

    def describe(self):
        mark = "not seen" if self.mark_seen is None else f"seen at {self.mark_seen}"
        text = (f"delay {self.delay}: {status_name(self.status)} after {self.latency} "
                f"cycles (refusal at the probe {self.probe_latency}), mark {mark}, "
                f"logged position {self.position}")
        if self.wrong:
            text += ", wrong results: " + "; ".join(self.wrong)
        return text


class BoundaryMarkedTest(ErrorTest):
    """Base of a boundary command that meets a record of the source list
    with a double-bit check flip, at delays before and after the sweep marks
    it. The probe hands an unmarked bad record to the repair port, so every
    round must be refused at its probe. command is the command under test,
    undo takes its effect back, and edited gives the list after it."""

    env_class = RecoveryEnv
    command = None
    undo = None

    def edited(self, points):
        raise NotImplementedError

    async def body(self):
        await self.init()
        for value in MARKED_POINTS:
            expect_status(await self.run(add_boundary_image(value, field_dst=False)),
                          Status.DONE)
        expect_status(await self.run(insert_image(MARKED_RULE_ID, marked_rule())), Status.DONE)
        await self.run_commit()
        await self.run_commit()

        # Gap that puts the mark well after the add
        await self.sync_to_sweep()
        for gap in MARK_GAPS:
            after, _ = await self.marked_cycle(gap)
            when = "before the first poll" if after is None else f"{after} cycles after the add"
            self.logger.info(f"MEASURED gap {gap}: bad record marked {when}")
            if after is not None and after >= MARK_AFTER_MIN:
                break
            if after is None:
                await self.sync_to_sweep()
        else:
            raise AssertionError(f"no gap before the add puts the mark {MARK_AFTER_MIN} "
                                 f"cycles after it")

        rounds = []
        for delay in MARKED_DELAYS:
            rounds.append(await self.marked_round(gap, delay))
            self.logger.info(f"MEASURED round {rounds[-1].describe()}")

        failed = [item.describe() for item in rounds if item.wrong]
        assert not failed, "rounds failed: " + " | ".join(failed)
        late = [item.describe() for item in rounds if item.status != Status.UNCORRECTABLE or
                item.latency >= item.probe_latency + EDIT_REFUSAL_MARGIN]
        assert not late, "rounds not refused at the probe: " + " | ".join(late)

    # ------------------------------------------------------------------------
    # Bad record and its mark
    # ------------------------------------------------------------------------

    async def marked_cycle(self, gap):
        """Add the bad record after an idle gap, wait for its mark, have the
        command under test refused at its probe, then take the list back to
        1000, 2000, 3000. Returns the cycles from the completion of the add
        to the mark, None for a mark before the first poll, and the latency
        of the refusal."""
        added, added_cycle = await self.add_bad_record(gap)
        early = await self.host.read(Reg.IRQ_STATUS) & IRQ_UNCORRECTABLE
        mark = await self.wait_mark_bit(added_cycle + SWEEP_PERIOD)
        assert mark is not None, "bad boundary record not marked by the sweep"
        refused, latency, _ = await self.watch(1)
        await self.host.drain(self.accepted)
        expect_status(added, Status.DONE)
        expect_status(refused, Status.UNCORRECTABLE)
        added.lost_boundaries = [(FIELD_SRC, MARKED_POSITION)]
        position = await self.marked_position()
        assert position == MARKED_POSITION, f"bad record logged at position {position}"
        await self.restore_marked(position)
        expect_status(await self.run(remove_boundary_image(MARKED_VALUE, field_dst=False)),
                      Status.DONE)
        return (None if early else mark - added_cycle), latency

    async def sync_to_sweep(self):
        """A marked cycle whose mark is seen within one poll. Every later step
        then keeps the same timing against the sweep, so the same gap gives
        the same mark. A mark made before the first poll gives no timing, and
        the next try waits another SYNC_GAP first. Returns the latency of the
        refusal at the probe."""
        for attempt in range(SYNC_TRIES):
            after, latency = await self.marked_cycle(attempt * SYNC_GAP)
            if after is not None:
                return latency
        raise AssertionError(f"the sweep marked the bad record before the first poll in "
                             f"{SYNC_TRIES} tries")

    async def add_bad_record(self, gap):
        """Push the armed add of boundary 5000, whose record takes a
        double-bit flip of its check bits that only the sweep finds. The
        completion stays in the queue. Returns the record and the cycle of
        the completion, seen on irq."""
        self.points = MARKED_POINTS + [MARKED_VALUE]
        await self.cycles(gap)
        await self.clear_errors()
        await self.inject(TABLE_BOUNDARY, DOUBLE)
        rises = len(self.irq.rises)
        added = await self.push(add_boundary_image(MARKED_VALUE, field_dst=False))
        await self.host.stage(self.command)
        start = self.clock.cycle
        while len(self.irq.rises) == rises:
            assert self.clock.cycle - start < INJECT_LIMIT, "no completion of the armed add"
            await self.cycles(1)
        return added, self.irq.rises[rises]

    async def wait_mark_bit(self, deadline):
        """Cycle at which IRQ_STATUS shows an uncorrectable error, or None."""
        while not await self.host.read(Reg.IRQ_STATUS) & IRQ_UNCORRECTABLE:
            if self.clock.cycle > deadline:
                return None
        return self.clock.cycle

    async def marked_position(self):
        """Position of the marked record, from ERR_UNCORR_LOG."""
        state = await self.error_state()
        shadow = (await self.host.read(Reg.EPOCH) + 1) % 2
        log = state.uncorr_log
        text = f"mark of the bad boundary record, {state.describe()}"
        assert log_valid(log) and log_table(log) == TABLE_BOUNDARY, text
        assert (log >> 8) & 1 == shadow, f"bank, shadow bank {shadow} expected, {text}"
        assert boundary_field(log) == FIELD_SRC, text
        position = boundary_position(log)
        assert position < len(self.points), text
        return position

    async def restore_marked(self, position):
        record = await self.run(restore_boundary_image(self.points[position], position,
                                                       field_dst=False))
        expect_status(record, Status.DONE)

    async def watch(self, queued):
        """Push the command under test behind `queued` completions and poll
        until its completion. Returns its record, its latency and the cycle
        after the push at which IRQ_STATUS first showed an uncorrectable
        error, or None."""
        record = await self.push(self.command)
        record.notes.append(NOTE_MAY_REFUSE)
        mark = None
        while True:
            level = (await self.host.read(Reg.QUEUE_LEVEL) >> 16) & 0x7F
            latency = self.clock.cycle - record.push_cycle
            if mark is None and await self.host.read(Reg.IRQ_STATUS) & IRQ_UNCORRECTABLE:
                mark = self.clock.cycle - record.push_cycle
            if level > queued:
                return record, latency, mark
            assert latency < INJECT_LIMIT, "no completion of the boundary command"

    # ------------------------------------------------------------------------
    # One round
    # ------------------------------------------------------------------------

    async def marked_round(self, gap, delay):
        result = MarkedRound(delay)
        result.probe_latency = await self.sync_to_sweep()
        added, added_cycle = await self.add_bad_record(gap)
        await self.cycles(added_cycle + delay - self.clock.cycle)
        record, result.latency, result.mark_seen = await self.watch(1)
        await self.host.drain(self.accepted)
        expect_status(added, Status.DONE)
        assert not await self.host.read(Reg.ERR_INJECT) & INJECT_ARMED, \
            "injection still armed after the add of the bad record"
        result.status = record.completion.status
        assert result.status in (Status.DONE, Status.UNCORRECTABLE), \
            f"round {result.describe()}"
        if result.status == Status.DONE:
            self.points = self.edited(self.points)

        # Mark of the bad record, which a command that completes DONE may have
        # rewritten clean
        if await self.wait_mark_bit(self.clock.cycle + SWEEP_PERIOD) is None:
            assert result.status == Status.DONE, \
                f"refused with no mark logged, {(await self.error_state()).describe()}"
        else:
            result.position = await self.marked_position()
            assert result.status == Status.DONE or result.position == MARKED_POSITION, \
                f"refused command, bad record logged at position {result.position}"
            record.lost_boundaries = [(FIELD_SRC, result.position)]
            await self.restore_marked(result.position)
        if result.status == Status.DONE:
            expect_status(await self.run(self.undo), Status.DONE)
            self.points = MARKED_POINTS + [MARKED_VALUE]
        await self.run_commit()
        await self.run_commit()
        await self.wait_idle()

        sent = [source_port_header(port) for port in MARKED_PORTS]
        await self.send(sent, gaps=lambda _: 0)
        await self.settle()
        result.wrong = []
        for port, observed in zip(MARKED_PORTS, self.monitor.observed[-len(sent):]):
            got = observed.result
            if MARKED_RANGE[0] <= port <= MARKED_RANGE[1]:
                fine = (got.hit, got.rule_id, got.action, got.error) == \
                    (1, MARKED_RULE_ID, MARKED_ACTION, 0)
            else:
                fine = (got.hit, got.rule_id, got.error) == (0, DEFAULT_RULE, 0)
            if not fine:
                result.wrong.append(f"port {port} {got.describe()}")
        if result.wrong:
            await self.rewrite_tile()
        expect_status(await self.run(remove_boundary_image(MARKED_VALUE, field_dst=False)),
                      Status.DONE)
        return result

    async def rewrite_tile(self):
        """A profile command rewrites every shadow table of tile 0, so the
        next round starts from tables that match the list."""
        expect_status(await self.run(profile_image(0, PROFILE_IPV4)), Status.DONE)
        expect_status(await self.run(insert_image(MARKED_RULE_ID, marked_rule())), Status.DONE)
        await self.run_commit()
        await self.run_commit()


@pyuvm.test()
class BoundaryAddMarkedTest(BoundaryMarkedTest):
    """Add of source boundary 500 over a bad record of the list, at delays
    over a whole sweep pass. An add refused for the record must leave the
    port-chunk tables as they were, so after a restore and two commits every
    header is still classified by the list 1000, 2000, 3000, 5000."""

    command = add_boundary_image(500, field_dst=False)
    undo = remove_boundary_image(500, field_dst=False)

    def edited(self, points):
        return sorted(points + [500])


@pyuvm.test()
class BoundaryRemoveMarkedTest(BoundaryMarkedTest):
    """Remove of source boundary 1000, whose two intervals rule 1 treats
    alike, over a bad record of the list, at delays over a whole sweep pass.
    A remove refused for the record must leave every table as it was."""

    command = remove_boundary_image(1000, field_dst=False)
    undo = add_boundary_image(1000, field_dst=False)

    def edited(self, points):
        return [value for value in points if value != 1000]


# ============================================================================
# Even-weight boundary upsets met by the engine
# ============================================================================

UPSET_PRIORITY = 20
UPSET_SETTLE = 600
COUNT_POSITION = 127
WIDE_RULE_ID = 2
WIDE_ACTION = 0x6000
WIDE_PRIORITY = 10
UPSET_PORTS = (0, 999, 1000, 1999, 2000, 2999, 3000, 3499, 3500, 65535)


def upset_rule():
    """Rule 1 of the marked-record tests, with a priority value above that of
    the wide rule, so that the wide rule wins wherever both match."""
    return Rule(priority=UPSET_PRIORITY, action=MARKED_ACTION, src_port=MARKED_RANGE)


def wide_rule(src_port=(0, 65535)):
    return Rule(priority=WIDE_PRIORITY, action=WIDE_ACTION, src_port=src_port)


def narrow_result(port):
    """Result of a header when rule 1 is the only rule."""
    if MARKED_RANGE[0] <= port <= MARKED_RANGE[1]:
        return (1, MARKED_RULE_ID, MARKED_ACTION)
    return (0, DEFAULT_RULE, 0)


def boundary_address(bank, field_index, position):
    return (bank << 8) | (field_index << 7) | position


class UpsetChecks:
    """Problems found by a test, kept so that one run reports all of them."""

    def __init__(self):
        self.problems = []

    def status(self, what, record, status):
        got = record.completion.status if record.completion else None
        if got != status:
            name = status_name(got) if got is not None else "no completion"
            self.problems.append(f"{what}: {name}, expected {status.name}")

    def that(self, condition, text):
        if not condition:
            self.problems.append(text)


class UpsetTest(ErrorTest):
    """Base of the tests of an even-weight upset in the source list that the
    engine meets before the sweep."""

    async def build_list(self, checks):
        """Source list 1000, 2000, 3000 and rule 1 in both banks."""
        await self.init()
        for value in MARKED_POINTS:
            checks.status(f"add of {value}",
                          await self.run(add_boundary_image(value, field_dst=False)),
                          Status.DONE)
        checks.status("insert of rule 1",
                      await self.run(insert_image(MARKED_RULE_ID, upset_rule())), Status.DONE)
        await self.run_commit()
        await self.run_commit()
        await self.wait_idle()
        await self.clear_errors()

    async def probe_list(self, checks, present=(), absent=()):
        """Refused commands that read the shadow list and change nothing."""
        for value in present:
            checks.status(f"probe add of {value}",
                          await self.run(add_boundary_image(value, field_dst=False)),
                          Status.BOUNDARY_PRESENT)
        for value in absent:
            checks.status(f"probe remove of {value}",
                          await self.run(remove_boundary_image(value, field_dst=False)),
                          Status.BOUNDARY_ABSENT)

    async def classify(self, checks, expected):
        sent = [source_port_header(port) for port in UPSET_PORTS]
        await self.send(sent, gaps=lambda _: 0)
        await self.settle()
        for port, observed in zip(UPSET_PORTS, self.monitor.observed[-len(sent):]):
            got = observed.result
            wanted = expected(port)
            checks.that((got.hit, got.rule_id, got.action, got.error) == wanted + (0,),
                        f"port {port}: {got.describe()}, expected hit={wanted[0]} "
                        f"rule={wanted[1]} action={wanted[2]:#x}")

    async def wait_completion_irq(self, rises, what):
        start = self.clock.cycle
        while len(self.irq.rises) == rises:
            assert self.clock.cycle - start < INJECT_LIMIT, f"no completion of the {what}"
            await self.cycles(1)
        return self.irq.rises[rises]


# ----------------------------------------------------------------------------
# Count upset written by a resync
# ----------------------------------------------------------------------------

class CountUpsetTest(UpsetTest):
    """The resync of a commit writes the source count of the shadow bank
    with data bits 1:0 inverted, so it reads 0 with the check bits of 3 and
    its written flag clear. The command under test is pushed as soon as the
    commit completes, ahead of the sweep. It must act on the count restored
    from the active bank, which is reported as a corrected error of table 6
    at the count of the shadow bank."""

    command = None
    present = ()
    absent = ()

    def expected(self, port):
        raise NotImplementedError

    async def body(self):
        checks = UpsetChecks()
        await self.build_list(checks)

        # Commit whose resync takes the flip. The commit carries the other
        # words of the command under test, which it ignores, so that only
        # word 0 is left to write before the push.
        await self.inject(TABLE_BOUNDARY, DOUBLE, data=True)
        rises = len(self.irq.rises)
        commit = await self.push([commit_image()[0]] + list(self.command[1:]))
        completed = await self.wait_completion_irq(rises, "commit")
        record = await self.push(self.command)
        await self.host.drain(self.accepted)
        checks.status("commit that takes the flip", commit, Status.DONE)
        checks.status("command under test", record, Status.DONE)
        bank = (commit.completion.epoch + 1) % 2
        armed = await self.host.read(Reg.ERR_INJECT) & INJECT_ARMED
        checks.that(not armed, "injection not taken by the resync")
        self.logger.info(f"MEASURED command pushed {record.push_cycle - completed} cycles "
                         f"after the commit completed, popped "
                         f"{record.pop_cycle - record.push_cycle} cycles after its push")

        # Restore reported by the time the command completes
        state = await self.error_state()
        checks.that(state.corrected == 1 and state.uncorrectable == 0,
                    f"after the command: {state.describe()}")

        await self.cycles(UPSET_SETTLE)
        await self.probe_list(checks, self.present, self.absent)
        await self.run_commit()
        await self.run_commit()
        await self.wait_idle()
        await self.classify(checks, self.expected)

        state = await self.error_state()
        address = boundary_address(bank, FIELD_SRC, COUNT_POSITION)
        checks.that(log_valid(state.corr_log) and log_table(state.corr_log) == TABLE_BOUNDARY
                    and state.corr_log & 0xFFFF == address,
                    f"ERR_CORR_LOG, table 6 address {address:#05x} expected: "
                    f"{state.describe()}")
        checks.that(state.corrected == 1 and state.uncorrectable == 0,
                    f"ERR_COUNTS, one corrected error expected: {state.describe()}")
        checks.that(not state.irq_status & IRQ_UNCORRECTABLE,
                    f"UNCORRECTABLE set: {state.describe()}")
        assert not checks.problems, "; ".join(checks.problems)
        await self.expect_corrected(TABLE_BOUNDARY)


@pyuvm.test()
class BoundaryAddCountUpsetTest(CountUpsetTest):
    """Add of source boundary 3500 over the count upset."""

    command = add_boundary_image(3500, field_dst=False)
    present = MARKED_POINTS + [3500]

    def expected(self, port):
        return narrow_result(port)


@pyuvm.test()
class InsertCountUpsetTest(CountUpsetTest):
    """Insert of a rule on every source port over the count upset. Its range
    must be translated into every interval of the list 1000, 2000, 3000."""

    command = insert_image(WIDE_RULE_ID, wide_rule())
    present = MARKED_POINTS

    def expected(self, port):
        return (1, WIDE_RULE_ID, WIDE_ACTION)


@pyuvm.test()
class BoundaryRemoveCountUpsetTest(CountUpsetTest):
    """Remove of source boundary 1000 over the count upset. Rule 1 treats
    the two intervals beside 1000 alike, so the remove is applied."""

    command = remove_boundary_image(1000, field_dst=False)
    present = [2000, 3000]
    absent = [1000]

    def expected(self, port):
        return narrow_result(port)


# ----------------------------------------------------------------------------
# Written boundary record with an even-weight upset
# ----------------------------------------------------------------------------

WRITTEN_VALUE = 3500
WRITTEN_POSITION = 3
WRITTEN_DELAYS = range(0, 521, 40)

# The gap before the add is chosen so that the sweep marks the record this
# many cycles after the add completes, which puts the first delays ahead of
# the mark and the last ones behind it.
WRITTEN_GAPS = range(0, 521, 40)
WRITTEN_MARK_AFTER = (160, 400)


@dataclass
class WrittenRound:
    delay: int
    marked_before: bool = None
    status: int = None
    latency: int = None
    problems: list = None

    def describe(self):
        order = "mark seen before the push" if self.marked_before else "pushed before the mark"
        text = (f"delay {self.delay}: {status_name(self.status)}, popped {self.latency} "
                f"cycles after its push, {order}")
        if self.problems:
            text += ", " + "; ".join(self.problems)
        return text


class WrittenUpsetTest(UpsetTest):
    """An add of source boundary 3500 takes a data flip of bits 1:0, so its
    record at position 3 holds 3503 with the check bits of 3500 and its
    written flag set. The command under test is pushed at delays over a
    sweep pass after the add. Every round must be refused UNCORRECTABLE for
    the marked record with every table unchanged, and a restore of 3500 and
    two commits must bring back the list 1000, 2000, 3000, 3500. Every round
    starts from a reset, so its timing against the sweep depends only on
    the gap and the delay."""

    env_class = RecoveryEnv
    command = None

    async def unchanged(self, checks):
        raise NotImplementedError

    async def body(self):
        self.fresh = True
        gap = await self.choose_gap()
        rounds = []
        for delay in WRITTEN_DELAYS:
            rounds.append(await self.written_round(gap, delay))
            self.logger.info(f"MEASURED round {rounds[-1].describe()}")
        failed = [item.describe() for item in rounds if item.problems]
        assert not failed, f"{len(failed)} of {len(rounds)} rounds failed: " + " | ".join(failed)
        orders = {item.marked_before for item in rounds}
        assert orders == {False, True}, \
            "rounds do not cover both orders of the push and the mark: " + \
            " | ".join(item.describe() for item in rounds)

    async def start_round(self, checks):
        if not self.fresh:
            await self.apply_reset(mid_test=True)
        self.fresh = False
        await self.build_list(checks)

    async def add_written_record(self, gap):
        """Push the armed add of 3500 after an idle gap and stage the command
        under test. Returns the add and the cycle of its completion."""
        await self.inject(TABLE_BOUNDARY, DOUBLE, data=True)
        await self.cycles(gap)
        rises = len(self.irq.rises)
        added = await self.push(add_boundary_image(WRITTEN_VALUE, field_dst=False))
        added.lost_boundaries = [(FIELD_SRC, WRITTEN_POSITION)]
        await self.host.stage(self.command)
        return added, await self.wait_completion_irq(rises, "add of 3500")

    async def choose_gap(self):
        for gap in WRITTEN_GAPS:
            checks = UpsetChecks()
            await self.start_round(checks)
            added, added_cycle = await self.add_written_record(gap)
            early = await self.host.read(Reg.IRQ_STATUS) & IRQ_UNCORRECTABLE
            marked = await self.wait_mark_bit(added_cycle + SWEEP_PERIOD)
            await self.host.drain(self.accepted)
            checks.status("add of 3500", added, Status.DONE)
            assert marked is not None, f"gap {gap}: written record never marked by the sweep"
            assert not checks.problems, f"gap {gap}: " + "; ".join(checks.problems)
            after = None if early else marked - added_cycle
            when = "by the first read" if early else f"{after} cycles after the add"
            self.logger.info(f"MEASURED gap {gap}: record marked {when}")
            if after is not None and WRITTEN_MARK_AFTER[0] <= after <= WRITTEN_MARK_AFTER[1]:
                return gap
        raise AssertionError(f"no gap puts the mark {WRITTEN_MARK_AFTER[0]} to "
                             f"{WRITTEN_MARK_AFTER[1]} cycles after the add")

    async def wait_mark_bit(self, deadline):
        while not await self.host.read(Reg.IRQ_STATUS) & IRQ_UNCORRECTABLE:
            if self.clock.cycle > deadline:
                return None
        return self.clock.cycle

    async def written_round(self, gap, delay):
        checks = UpsetChecks()
        result = WrittenRound(delay)
        await self.start_round(checks)
        added, added_cycle = await self.add_written_record(gap)
        await self.cycles(added_cycle + delay - self.clock.cycle)
        result.marked_before = bool(await self.host.read(Reg.IRQ_STATUS) & IRQ_UNCORRECTABLE)
        record = await self.push(self.command)
        await self.host.drain(self.accepted)
        checks.status("add of 3500", added, Status.DONE)
        checks.that(not await self.host.read(Reg.ERR_INJECT) & INJECT_ARMED,
                    "injection not taken by the add")
        result.status = record.completion.status
        result.latency = record.pop_cycle - record.push_cycle
        checks.status("command under test", record, Status.UNCORRECTABLE)

        # Mark logged by the time of the refusal
        state = await self.error_state()
        shadow = (await self.host.read(Reg.EPOCH) + 1) % 2
        address = boundary_address(shadow, FIELD_SRC, WRITTEN_POSITION)
        checks.that(state.irq_status & IRQ_UNCORRECTABLE and log_valid(state.uncorr_log) and
                    log_table(state.uncorr_log) == TABLE_BOUNDARY and
                    state.uncorr_log & 0xFFFF == address,
                    f"mark, table 6 address {address:#05x} expected: {state.describe()}")
        checks.that(state.uncorrectable == 1 and state.corrected == 0 and
                    not state.irq_status & IRQ_CORRECTABLE,
                    f"ERR_COUNTS, one uncorrectable error expected: {state.describe()}")

        # Restore and recovery
        await self.clear_errors()
        checks.status("restore of 3500",
                      await self.run(restore_boundary_image(WRITTEN_VALUE, WRITTEN_POSITION,
                                                            field_dst=False)),
                      Status.DONE)
        await self.probe_list(checks, present=MARKED_POINTS + [WRITTEN_VALUE])
        await self.unchanged(checks)
        await self.run_commit()
        await self.run_commit()
        await self.wait_idle()
        await self.cycles(UPSET_SETTLE)
        await self.classify(checks, narrow_result)
        state = await self.error_state()
        checks.that(state.counts == 0 and
                    not state.irq_status & (IRQ_CORRECTABLE | IRQ_UNCORRECTABLE),
                    f"error reported after the restore: {state.describe()}")
        result.problems = checks.problems
        return result


@pyuvm.test()
class BoundaryWrittenUpsetTest(WrittenUpsetTest):
    """Add of source boundary 500 on the list with the bad written record."""

    command = add_boundary_image(500, field_dst=False)

    async def unchanged(self, checks):
        await self.probe_list(checks, absent=[500])


@pyuvm.test()
class InsertWrittenUpsetTest(WrittenUpsetTest):
    """Insert of a rule on source ports 3000 to 3499, whose upper end is the
    bad written record."""

    command = insert_image(WIDE_RULE_ID, wide_rule((3000, 3499)))

    async def unchanged(self, checks):
        checks.status("delete of rule 2", await self.run(delete_image(WIDE_RULE_ID)),
                      Status.SLOT_EMPTY)


# ============================================================================
# Profiles and default action
# ============================================================================

class BankRecordTest(ErrorTest):
    """Error in a profile or the default action of the shadow bank, committed.
    Both are decoded in full on every use."""

    table = TABLE_PROFILE
    mask = SINGLE

    def write(self, index):
        # The resync copies a bad profile into the shadow bank, where a
        # single-tile command is refused, so the rewrite names the whole gang
        if self.table == TABLE_PROFILE:
            return profile_image(0 if index else 2, PROFILE_IPV4, whole_gang=bool(index))
        return modify_image(DEFAULT_RULE, 0x0700 + index)

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(self.table, self.mask)
        expect_status(await self.run(self.write(0)), Status.DONE)
        await self.wait_disarmed()
        first = await self.run_commit()
        await self.cycles(400)
        if self.mask == SINGLE:
            await self.stop_traffic()
            await self.settle()
            await self.expect_corrected(self.table)
            return
        await self.expect_uncorrectable(self.table)
        expect_status(await self.run(self.write(1)), Status.DONE)
        repaired = await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        if self.table == TABLE_DEFAULT:
            self.add_window(ErrorWindow("bad default action", first, repaired - 1,
                                        depends=uses_default, certain=True, any_action=True))
        else:
            self.add_window(ErrorWindow("bad profile", first, repaired - 1, certain=True))


@pyuvm.test()
class ProfileSingleTest(BankRecordTest):
    """Single-bit error in a tile profile, corrected on every use."""


@pyuvm.test()
class ProfileDoubleTest(BankRecordTest):
    """Double-bit error in a tile profile: every header of that bank gets the
    error result until the profile is written again and committed."""

    mask = DOUBLE


@pyuvm.test()
class DefaultActionSingleTest(BankRecordTest):
    """Single-bit error in the default action, corrected on every use."""

    table = TABLE_DEFAULT


@pyuvm.test()
class DefaultActionDoubleTest(BankRecordTest):
    """Double-bit error in the default action: every header of that bank that
    uses the default action gets the error result until the default action
    is written again."""

    table = TABLE_DEFAULT
    mask = DOUBLE


# ============================================================================
# Injection during a resync
# ============================================================================

@pyuvm.test()
class ResyncInjectionTest(ErrorTest):
    """Errors armed right after a commit. The engine's copy of the chunk
    tables in the resync takes a chunk-table flip. The resync copy of the
    slot records is not an engine write, so a slot-record flip waits for the
    next insert or modify in the tile. No repair may restore a record older
    than the last batch, so its rules still hit after the next commits."""

    async def commit_and_inject(self, table):
        record = await self.push(commit_image())
        await self.host.write(Reg.ERR_INJECT, inject_word(table, SINGLE))
        await self.drain_commands()
        expect_status(record, Status.DONE)
        return record

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        start = self.clock.cycle
        batches = [
            [(20, exact_rule(action=0xA1)),
             (512 + 5, Rule(priority=3, action=0xA2,
                            src_addr=prefix(ipv4_address("198.51.100.0"), 24)))],
            [(21, exact_rule(action=0xB1, dst="20.4.5.7")),
             (256 + 30, Rule(priority=2, action=0xB2,
                             dst_addr=prefix(ipv4_address("198.18.0.0"), 16)))],
            [(20, 0xA3)],
        ]
        for rule_id, rule in batches[0]:
            expect_status(await self.run(insert_image(rule_id, rule)), Status.DONE)

        # Slot records: still armed after the resync, taken by the next batch
        for table, batch in zip((TABLE_SLOT_MASTER, TABLE_SLOT_LOOKUP), batches[1:]):
            await self.commit_and_inject(table)
            await self.wait_idle()
            value = await self.host.read(Reg.ERR_INJECT)
            assert value & INJECT_ARMED, f"table {table} injection taken by the resync"
            for rule_id, rule in batch:
                image = modify_image(rule_id, rule) if isinstance(rule, int) \
                    else insert_image(rule_id, rule)
                expect_status(await self.run(image), Status.DONE)
            await self.wait_disarmed(limit=600)

        # Chunk tables: taken by the resync
        for table in (TABLE_CHUNK_L, TABLE_CHUNK_E):
            last = await self.commit_and_inject(table)
            await self.wait_disarmed(limit=600)
        await self.cycles(600)
        await self.run_commit()
        await self.cycles(600)
        await self.stop_traffic()
        await self.settle()
        self.add_window(ErrorWindow("repair of an injected upset", start,
                                    last.pop_cycle + 330 + REPAIR_WINDOW, by_cycle=True))
        state = await self.error_state()
        assert state.uncorrectable == 0, \
            f"uncorrectable error from single-bit upsets: {state.describe()}"
        assert state.irq_status & IRQ_CORRECTABLE and state.corrected >= 1, \
            f"no corrected error reported for the injected upsets: {state.describe()}"


# ============================================================================
# Counting of error results
# ============================================================================

COUNTED_SLOT = 6
CLEAN_SLOT = 5
TCAM_CATCH_ALL = 3072 + 1
COUNTED_HEADERS = 10
COUNTED_SRC = "10.1.2.3"
COUNTED_DST = "20.4.5.6"
COUNTED_DSCP = 46
COUNTED_IN_PORT = 7
COUNTED_META = (COUNTED_DSCP << 10) | COUNTED_IN_PORT


def catch_all_rule():
    """Every mask zero and both port ranges 0 to 65535."""
    return Rule(priority=30, action=0x0C06)


def address_rule():
    """Exact on addresses, protocol and metadata, with full port ranges. With
    no boundaries each chunk of the rule covers one chunk value, so its
    insert writes one chunk-table word and one vector per chunk, and every
    header of the rule reads all of them."""
    return Rule(priority=20, action=0x0C07,
                src_addr=(ipv4_address(COUNTED_SRC), 0xFFFFFFFF),
                dst_addr=(ipv4_address(COUNTED_DST), 0xFFFFFFFF),
                protocol=(17, 0xFF), meta=(COUNTED_META, 0xFFFF))


def counted_headers():
    """IPv4 headers that match both rules, each with its own frame length."""
    return [headers.ipv4(src=COUNTED_SRC, dst=COUNTED_DST, l4="udp", sport=3000 + index,
                         dport=4000 + 7 * index, dscp=COUNTED_DSCP, in_port=COUNTED_IN_PORT,
                         frame_len=64 + 97 * index, name="counted")
            for index in range(COUNTED_HEADERS)]


def describe_counts(columns):
    return ", ".join(f"generation {gen}: {packets} packets, {byte_count} bytes"
                     for gen, (packets, byte_count) in enumerate(columns))


class ErrorCountTest(ErrorTest):
    """Headers that would hit a rule get the error result, and each of them
    must be counted on the default action in generation 0, never on the
    rule. No header is sent before them, so every counter starts at zero.
    make_error leaves an error that every counted header meets, and returns
    the rules that must count nothing. The model gives the counted headers
    the error result from the notes of the command records, or else from an
    error window over them."""

    env_class = RecoveryEnv
    certain_window = True
    any_action = False

    def stream(self):
        """Headers in sending order, each with the rule and generation of the
        counter it must add to and the error flag of its result."""
        return [(header, DEFAULT_RULE, 0, 1) for header in counted_headers()]

    async def body(self):
        await self.init()
        quiet = await self.make_error()
        await self.wait_idle()
        stream = self.stream()
        sent = [header for header, _, _, _ in stream]
        first = self.accepted()
        if self.certain_window:
            self.add_window(ErrorWindow(f"{type(self).__name__} error", first,
                                        first + len(sent) - 1, certain=True,
                                        any_action=self.any_action))
        await self.send(sent, gaps=lambda _: 0)
        await self.settle()

        # Error result exactly where the default counts
        results = [observed.result for observed in self.monitor.observed[-len(sent):]]
        wrong = []
        for index, ((header, rule_id, _, error), result) in enumerate(zip(stream, results)):
            wanted = (0, DEFAULT_RULE, error) if rule_id == DEFAULT_RULE else (1, rule_id, 0)
            if (result.hit, result.rule_id, result.error) != wanted:
                wrong.append(f"header {first + index} ({header.name}) expected "
                             f"hit={wanted[0]} rule={wanted[1]} error={wanted[2]}, "
                             f"observed {result.describe()}")
        assert not wrong, "; ".join(wrong)

        # Read and clear every rule involved
        expected = {rule_id: [[0, 0], [0, 0]] for rule_id in [DEFAULT_RULE] + list(quiet)}
        for header, rule_id, gen, _ in stream:
            column = expected.setdefault(rule_id, [[0, 0], [0, 0]])[gen]
            column[0] += 1
            column[1] += header.frame_len
        observed = {}
        for rule_id in expected:
            record = await self.run(counters_image(rule_id))
            expect_status(record, Status.DONE)
            completion = record.completion
            observed[rule_id] = [[completion.packets[gen], completion.bytes[gen]]
                                 for gen in (0, 1)]
        text = "; ".join(f"rule {rule_id} {describe_counts(observed[rule_id])}"
                         for rule_id in expected)
        wanted = "; ".join(f"rule {rule_id} {describe_counts(columns)}"
                           for rule_id, columns in expected.items())
        assert observed == expected, f"expected {wanted}, observed {text}"

    async def insert(self, rule_id, rule, notes=()):
        record = await self.run(insert_image(rule_id, rule))
        record.notes.extend(notes)
        expect_status(record, Status.DONE)
        return record


@pyuvm.test()
class ActionWordErrorCountTest(ErrorCountTest):
    """Uncorrectable action word of a catch-all rule: its hits are error
    results, counted on the default action."""

    certain_window = False

    async def make_error(self):
        await self.inject(TABLE_ACTION, DOUBLE)
        await self.insert(COUNTED_SLOT, catch_all_rule(), [NOTE_BAD_ACTION])
        await self.wait_disarmed()
        await self.run_commit()
        return [COUNTED_SLOT]


@pyuvm.test()
class TcamActionWordErrorCountTest(ErrorCountTest):
    """Uncorrectable action word of a catch-all TCAM rule."""

    certain_window = False

    async def make_error(self):
        await self.inject(TABLE_ACTION, DOUBLE)
        await self.insert(TCAM_CATCH_ALL, tcam_rule(3, 0x0C08), [NOTE_BAD_ACTION])
        await self.wait_disarmed()
        await self.run_commit()
        return [TCAM_CATCH_ALL]


def bad_action_header(index):
    """Hits the catch-all rule only."""
    return headers.ipv4(src="10.1.2.4", dst=COUNTED_DST, l4="tcp", sport=5000 + index, dport=80,
                        frame_len=70 + 31 * index, name="bad_action")


@pyuvm.test()
class ActionWordMixedCountTest(ErrorCountTest):
    """Back-to-back headers that hit either a clean rule or a catch-all rule
    with an uncorrectable action word, in runs of one to three, so that the
    counter stage takes hits and error results in turn and in runs."""

    certain_window = False

    async def make_error(self):
        await self.insert(CLEAN_SLOT, address_rule())
        await self.inject(TABLE_ACTION, DOUBLE)
        await self.insert(COUNTED_SLOT, catch_all_rule(), [NOTE_BAD_ACTION])
        await self.wait_disarmed()
        await self.run_commit()
        return [COUNTED_SLOT]

    def stream(self):
        rng = random.Random("action_word_mixed_count")
        clean = counted_headers()
        stream = []
        while len(stream) < 60:
            for _ in range(rng.randint(1, 3)):
                header = clean[rng.randrange(len(clean))]
                stream.append((header, CLEAN_SLOT, 1, 0))
            for _ in range(rng.randint(1, 3)):
                header = bad_action_header(rng.randrange(COUNTED_HEADERS))
                stream.append((header, DEFAULT_RULE, 0, 1))
        return stream


@pyuvm.test()
class ActionWordMixedStallCountTest(ActionWordMixedCountTest):
    """The mixed stream under 30 % output backpressure."""

    stall_chance = 0.3


def miss_header(index):
    """IPv6 or non-IP, which no rule of an IPv4 tile matches."""
    if index % 2:
        return headers.arp(frame_len=90 + 13 * index, name="miss_arp")
    return headers.ipv6(src="2001:db8:6::1", dst="2001:db8:6::2", l4="udp", sport=7000 + index,
                        dport=53, frame_len=80 + 17 * index, name="miss_ipv6")


@pyuvm.test()
class ActionWordMissCountTest(ActionWordMixedCountTest):
    """Back-to-back runs of hits on the clean rule, error results from the
    catch-all rule and misses. Misses and error results both count on the
    default in generation 0, so the counter stage meets one default word
    from headers next to each other whatever their kind."""

    def stream(self):
        rng = random.Random("action_word_miss_count")
        clean = counted_headers()
        kinds = []
        while len(kinds) < 40:
            kind = rng.choice([k for k in ("hit", "error", "miss") if kinds[-1:] != [k]])
            kinds += [kind] * rng.randint(1, 3)
        pairs = {(first, second) for first, second in zip(kinds, kinds[1:]) if first != second}
        assert len(pairs) == 6, f"stream lacks a change of kind, {sorted(pairs)}"

        stream = []
        for kind in kinds:
            index = rng.randrange(COUNTED_HEADERS)
            if kind == "hit":
                stream.append((clean[index], CLEAN_SLOT, 1, 0))
            elif kind == "error":
                stream.append((bad_action_header(index), DEFAULT_RULE, 0, 1))
            else:
                stream.append((miss_header(index), DEFAULT_RULE, 0, 0))
        return stream


@pyuvm.test()
class ActionWordMissStallCountTest(ActionWordMissCountTest):
    """The stream with misses under 30 % output backpressure."""

    stall_chance = 0.3


@pyuvm.test()
class ChunkLookupErrorCountTest(ErrorCountTest):
    """Uncorrectable lookup-copy chunk word written by the rule's insert."""

    async def make_error(self):
        await self.inject(TABLE_CHUNK_L, DOUBLE, tile=0)
        await self.insert(COUNTED_SLOT, address_rule())
        await self.wait_disarmed()
        await self.run_commit()
        return [COUNTED_SLOT]


@pyuvm.test()
class VectorErrorCountTest(ErrorCountTest):
    """Uncorrectable vector written by the rule's insert."""

    async def make_error(self):
        await self.inject(TABLE_VECTOR, DOUBLE, tile=0)
        await self.insert(COUNTED_SLOT, address_rule())
        await self.wait_disarmed()
        await self.run_commit()
        return [COUNTED_SLOT]


@pyuvm.test()
class TcamContentErrorCountTest(ErrorCountTest):
    """Poisoned content of a valid TCAM entry, which gives every IPv4 header
    the error result, also the hits of a tile rule."""

    async def make_error(self):
        await self.insert(COUNTED_SLOT, catch_all_rule())
        await self.inject(TABLE_TCAM, DOUBLE)
        await self.insert(TCAM_ENTRY, TCAM_RULE)
        await self.wait_disarmed()
        await self.run_commit()
        await self.wait_idle()

        # The sweep marks the entry within 4 cycles per entry
        await self.cycles(2 * 4 * self.tcam_entries + 200)
        await self.expect_uncorrectable(TABLE_TCAM)
        return [COUNTED_SLOT, TCAM_ENTRY]


@pyuvm.test()
class TcamBitsErrorCountTest(ErrorCountTest):
    """Poisoned bank bits of a live TCAM entry, written by a modify action,
    marked by the sweep and made active by a commit. Every IPv4 header then
    gets the error result, also the hits of a tile rule."""

    async def make_error(self):
        await self.insert(COUNTED_SLOT, catch_all_rule())
        await self.insert(TCAM_ENTRY, TCAM_RULE)
        await self.run_commit()
        await self.inject(TABLE_TCAM, DOUBLE)
        expect_status(await self.run(modify_image(TCAM_ENTRY, 0x0C0A)), Status.DONE)
        await self.wait_disarmed()
        await self.cycles(2 * 4 * self.tcam_entries + 200)
        await self.expect_uncorrectable(TABLE_TCAM)
        await self.run_commit()
        return [COUNTED_SLOT]


@pyuvm.test()
class BoundaryErrorCountTest(ErrorCountTest):
    """Poisoned source-port boundary made active by a commit, which gives
    every IPv4 header the error result."""

    async def make_error(self):
        await self.insert(COUNTED_SLOT, catch_all_rule())
        await self.inject(TABLE_BOUNDARY, DOUBLE)
        added = await self.run(add_boundary_image(3000, field_dst=False))
        expect_status(added, Status.DONE)
        added.lost_boundaries = [(FIELD_SRC, 0)]
        await self.wait_disarmed()
        await self.cycles(SWEEP_PERIOD + 200)
        await self.run_commit()
        await self.wait_idle()
        await self.expect_uncorrectable(TABLE_BOUNDARY)
        return [COUNTED_SLOT]


@pyuvm.test()
class ProfileErrorCountTest(ErrorCountTest):
    """Uncorrectable profile of tile 0 made active by a commit, which gives
    every header the error result, also the hits of a TCAM rule."""

    certain_window = False

    async def make_error(self):
        await self.inject(TABLE_PROFILE, DOUBLE)
        record = await self.run(profile_image(0, PROFILE_IPV4))
        record.notes.append(NOTE_BAD_PROFILE)
        expect_status(record, Status.DONE)
        await self.wait_disarmed()
        await self.insert(TCAM_CATCH_ALL, tcam_rule(3, 0x0C08))
        await self.run_commit()
        return [TCAM_CATCH_ALL]


@pyuvm.test()
class DefaultActionErrorCountTest(ErrorCountTest):
    """Uncorrectable default action made active by a commit. Every header
    misses, so each gets the error result."""

    any_action = True

    async def make_error(self):
        await self.inject(TABLE_DEFAULT, DOUBLE)
        expect_status(await self.run(modify_image(DEFAULT_RULE, 0x0C09)), Status.DONE)
        await self.wait_disarmed()
        await self.run_commit()
        return []


# ============================================================================
# Scrubber
# ============================================================================

REG_SCRUB_CONTROL = 0x060
REG_SCRUB_GUARD = 0x064
REG_SCRUB_PASSES = 0x068
REG_SCRUB_ERRORS = 0x06C

SCRUB_FASTEST = 0x00000001
UPDATE_THROUGHPUT_MIN = 2 / 3
LANDING_LIMIT = 1200


def scrub_pass_limit(tiles, entries):
    """Longest pass without traffic at the fastest interval: the tile walk
    (chunk tables L and E, then the vector memories), the action RAM walk or
    the update engine walk (lane metadata, then the profiles)."""
    tile_walk = 8 * (128 + 128) + 6 * 64
    action_walk = 4 * (2 * (256 * tiles + entries) + 2)
    engine_walk = 64 * 13 * (6 + 2 * tiles) + 4
    return max(tile_walk, action_walk, engine_walk) + 3


class ScrubTest(ErrorTest):
    watchdog_cycles = 400000

    async def enable_scrubber(self):
        """Start the scrubber at its fastest interval."""
        await self.host.write(REG_SCRUB_CONTROL, SCRUB_FASTEST)
        control = await self.host.read(REG_SCRUB_CONTROL)
        assert control == SCRUB_FASTEST, \
            f"SCRUB_CONTROL reads {control:#010x} after enabling the scrubber"

    async def wait_passes(self, count, limit):
        start_cycle = self.clock.cycle
        start = await self.host.read(REG_SCRUB_PASSES)
        while self.clock.cycle - start_cycle < limit:
            passes = await self.host.read(REG_SCRUB_PASSES)
            if (passes - start) % (1 << 32) >= count:
                return self.clock.cycle - start_cycle
        raise AssertionError(f"fewer than {count} scrub passes in {limit} cycles")

    async def scrub_two_passes(self):
        """Clear SCRUB_ERRORS, run two passes at the fastest interval, stop
        the scrubber and return SCRUB_ERRORS."""
        await self.host.write(REG_SCRUB_ERRORS, 0)
        await self.enable_scrubber()
        await self.wait_passes(2, 8 * scrub_pass_limit(self.num_tiles, self.tcam_entries))
        await self.host.write(REG_SCRUB_CONTROL, 0)
        return await self.host.read(REG_SCRUB_ERRORS)


@pyuvm.test()
class ScrubPassTest(ScrubTest):
    """Length of a scrub pass at the fastest interval without traffic."""

    async def body(self):
        await self.setup_rules()
        limit = scrub_pass_limit(self.num_tiles, self.tcam_entries)
        control = await self.host.read(REG_SCRUB_CONTROL)
        assert control == 0, f"SCRUB_CONTROL reads {control:#010x} after reset"
        await self.enable_scrubber()
        await self.wait_passes(1, 2 * limit + 200)
        cycles = await self.wait_passes(3, 4 * limit)
        self.logger.info(f"MEASURED scrub pass without traffic: {cycles / 3:.0f} cycles "
                         f"(limit {limit})")
        assert 3 * (limit - 16) <= cycles <= 3 * limit + 3 * 8, \
            f"three scrub passes took {cycles} cycles"
        await self.expect_clean()


class ScrubRepairTest(ScrubTest):
    """Single-bit error left in a word, then found and corrected in place by
    the scrubber, so lookups report no further error."""

    table = TABLE_ACTION

    def write(self):
        return insert_image(9, exact_rule())

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0, 2, 4))
        await self.cycles(100)
        await self.inject(self.table, SINGLE, tile=0)
        expect_status(await self.run(self.write()), Status.DONE)
        await self.wait_disarmed()
        await self.run_commit()
        await self.cycles(300)
        await self.expect_corrected(self.table)
        await self.host.write(REG_SCRUB_ERRORS, 0)
        await self.enable_scrubber()
        await self.wait_passes(2, 8 * scrub_pass_limit(self.num_tiles, self.tcam_entries))
        found = await self.host.read(REG_SCRUB_ERRORS)
        assert found & 0xFFFF >= 1 and found >> 16 == 0, \
            f"SCRUB_ERRORS {found:#010x} after two passes over a single-bit error"
        await self.host.write(REG_SCRUB_CONTROL, 0)
        await self.clear_errors()
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        await self.expect_clean()


@pyuvm.test()
class ActionWordScrubTest(ScrubRepairTest):
    """Scrub repair of a single-bit error in an action word."""


@pyuvm.test()
class ChunkLookupScrubTest(ScrubRepairTest):
    """Scrub repair of a single-bit error in a lookup-copy chunk word."""

    table = TABLE_CHUNK_L


@pyuvm.test()
class VectorScrubTest(ScrubRepairTest):
    """Scrub repair of a single-bit error in a vector."""

    table = TABLE_VECTOR


@pyuvm.test()
class ChunkEngineScrubTest(ScrubTest):
    """Single-bit error in an engine-copy chunk word, left until two scrub
    passes have walked E and corrected it in place, so the next walks of the
    engine over the word report nothing."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0, 2, 4))
        await self.cycles(100)
        await self.inject(TABLE_CHUNK_E, SINGLE, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        found = await self.scrub_two_passes()
        assert found & 0xFFFF >= 1 and found >> 16 == 0, \
            f"SCRUB_ERRORS {found:#010x} after two passes over a single-bit error"
        state = await self.expect_corrected(TABLE_CHUNK_E)
        check_tile_address(state.corr_log, TABLE_CHUNK_E, self.chunk_values())

        # Walks over the repaired words
        await self.clear_errors()
        expect_status(await self.run(insert_image(10, exact_rule(action=0x5A03, priority=3,
                                                                 protocol=6))), Status.DONE)
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.commit_and_finish()


@pyuvm.test()
class DefaultActionScrubTest(ScrubRepairTest):
    """Scrub repair of a single-bit error in the default action, which the
    action RAM walk visits after the two columns."""

    table = TABLE_DEFAULT

    def write(self):
        return modify_image(DEFAULT_RULE, 0x0705)


class EngineWalkTest(ScrubTest):
    """Error in a word of the update engine's walk, left there until the
    scrubber finds it."""

    mask = SINGLE

    async def scrub_until_found(self):
        """Run the scrubber at its fastest until it reports an error of the
        injected kind, then stop it. Returns SCRUB_ERRORS."""
        await self.host.write(REG_SCRUB_ERRORS, 0)
        await self.enable_scrubber()
        limit = 2 * scrub_pass_limit(self.num_tiles, self.tcam_entries) + 200
        start = self.clock.cycle
        while True:
            found = await self.host.read(REG_SCRUB_ERRORS)
            if (found >> 16 if self.mask == DOUBLE else found & 0xFFFF) >= 1:
                break
            assert self.clock.cycle - start < limit, \
                f"SCRUB_ERRORS {found:#010x} {limit} cycles after enabling the scrubber"
        await self.host.write(REG_SCRUB_CONTROL, 0)
        if self.mask == SINGLE:
            assert found >> 16 == 0, f"SCRUB_ERRORS {found:#010x} for a single-bit error"
        return found


@pyuvm.test()
class LaneMetadataScrubTest(EngineWalkTest):
    """Single-bit error in the lane metadata of an insert, found by the
    engine walk and corrected in place, so once the pass has ended the next
    command on the tile reports nothing."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_LANE_META, SINGLE, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        await self.scrub_until_found()
        state = await self.expect_corrected(TABLE_LANE_META)
        check_lane_address(state.corr_log)

        # The insert put the flip into all 13 lanes and a step checks one
        # lane, so the pass that found the first word runs to its end
        await self.enable_scrubber()
        await self.wait_passes(1, 2 * scrub_pass_limit(self.num_tiles, self.tcam_entries) + 200)
        await self.host.write(REG_SCRUB_CONTROL, 0)

        await self.clear_errors()
        expect_status(await self.run(insert_image(10, exact_rule(action=0x5A03, priority=3,
                                                                 protocol=6))), Status.DONE)
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.commit_and_finish()


@pyuvm.test()
class LaneMetadataRebuildTest(ErrorTest):
    """Double-bit errors in the lane metadata of tile 0, met first by an
    insert, which is refused, and after a second injection by a delete,
    which leaves its slot stale. The engine rebuilds the word once idle, and
    every later status and result follows the model."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        second = exact_rule(action=0x5A03, priority=3, protocol=6)
        third = exact_rule(action=0x5A05, priority=5, dst="20.4.5.8")

        # Insert meets the bad word
        await self.inject_metadata(insert_image(9, exact_rule()))
        await self.run_and_rebuild(insert_image(10, second), Status.UNCORRECTABLE)
        record = await self.run(insert_image(10, second))
        record.notes.append(NOTE_METADATA_REBUILT)
        expect_status(record, Status.DONE)

        # Delete meets the bad word
        await self.inject_metadata(insert_image(11, third))
        await self.run_and_rebuild(delete_image(9), Status.DONE_STALE)
        record = await self.run(delete_image(9))
        record.notes.append(NOTE_METADATA_REBUILT)
        expect_status(record, Status.DONE)
        await self.run_commit()

        # Rebuilt words: the next commands on the tile report nothing
        await self.clear_errors()
        expect_status(await self.run(delete_image(11)), Status.DONE)
        await self.commit_and_finish()

    async def inject_metadata(self, image):
        await self.inject(TABLE_LANE_META, DOUBLE, tile=0)
        record = await self.run(image)
        expect_status(record, Status.DONE)
        record.notes.append(NOTE_BAD_METADATA)
        await self.wait_disarmed()
        await self.clear_errors()

    async def run_and_rebuild(self, image, status):
        """Run the first command that reads the bad word, then wait for the
        rebuild, which is logged as a corrected error with one count per
        lane. The exact rule's insert writes back all 13 lanes of tile 0."""
        record = await self.run(image)
        expect_status(record, status)
        start = self.clock.cycle
        while True:
            state = await self.error_state()
            if state.corrected:
                break
            assert self.clock.cycle - start < METADATA_REBUILD_LIMIT, \
                f"no rebuild logged {METADATA_REBUILD_LIMIT} cycles after the refusal, " \
                f"{state.describe()}"
        await self.cycles(20)
        state = await self.error_state()
        self.logger.info(f"MEASURED lane metadata rebuild under traffic: at most "
                         f"{self.clock.cycle - start} cycles after the completion "
                         f"(limit {METADATA_REBUILD_LIMIT})")
        text = state.describe()
        assert state.irq_status & IRQ_UNCORRECTABLE and state.uncorrectable >= 1, \
            "uncorrectable read not reported, " + text
        assert log_valid(state.uncorr_log) and log_table(state.uncorr_log) == TABLE_LANE_META, \
            "ERR_UNCORR_LOG, " + text
        check_lane_address(state.uncorr_log)
        assert state.irq_status & IRQ_CORRECTABLE and state.corrected == TILE_CHUNKS, \
            f"rebuild of {TILE_CHUNKS} lanes not counted as corrected, " + text
        assert log_valid(state.corr_log) and log_table(state.corr_log) == TABLE_LANE_META, \
            "ERR_CORR_LOG, " + text
        check_lane_address(state.corr_log)
        await self.clear_errors()


@pyuvm.test()
class LaneMetadataRetryTest(LaneMetadataRebuildTest):
    """Double-bit error in the lane metadata of tile 0, met by an insert that
    the host pushes again every 100 cycles under traffic. Refused retries
    keep the rebuild's progress, so the word is rebuilt within the bound
    under a stream of commands, the first retry after it is taken, and every
    later status and result follows the model."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject_metadata(insert_image(9, exact_rule()))

        # Retries until the insert is taken
        image = insert_image(10, exact_rule(action=0x5A03, priority=3, protocol=6))
        rebuild_limit = METADATA_HELD_LIMIT + LANDING_LIMIT
        start = None
        rebuilt = None
        refused = 0
        while True:
            record = await self.run(image)
            start = record.push_cycle if start is None else start
            if record.completion and record.completion.status == Status.DONE:
                break
            expect_status(record, Status.UNCORRECTABLE)
            refused += 1
            assert rebuilt is None, (f"insert pushed at cycle {record.push_cycle} refused after "
                                     f"the rebuild was logged at cycle {rebuilt}")
            assert self.clock.cycle - start <= rebuild_limit + RETRY_INTERVAL, \
                f"insert still refused {self.clock.cycle - start} cycles after the first push"
            while self.clock.cycle < record.push_cycle + RETRY_INTERVAL:
                if rebuilt is None and await self.host.read(Reg.ERR_COUNTS) & 0xFFFF:
                    rebuilt = self.clock.cycle
                await self.cycles(1)
        record.notes.append(NOTE_METADATA_REBUILT)
        taken = record.pop_cycle - start
        seen = f"{rebuilt - start}" if rebuilt is not None else "not seen before the insert"
        self.logger.info(f"MEASURED lane metadata rebuild under retries every {RETRY_INTERVAL} "
                         f"cycles: logged {seen} cycles after the first push, insert taken "
                         f"after {taken} cycles and {refused} refusals (limit {rebuild_limit})")
        assert rebuilt is None or rebuilt - start <= rebuild_limit, \
            f"rebuild logged {rebuilt - start} cycles after the first push"
        assert taken <= rebuild_limit + RETRY_INTERVAL + LANDING_LIMIT, \
            f"insert taken {taken} cycles after the first push"

        state = await self.error_state()
        text = state.describe()
        assert state.irq_status & IRQ_UNCORRECTABLE and state.uncorrectable >= 1, \
            "uncorrectable read not reported, " + text
        assert log_valid(state.uncorr_log) and log_table(state.uncorr_log) == TABLE_LANE_META, \
            "ERR_UNCORR_LOG, " + text
        assert state.irq_status & IRQ_CORRECTABLE and state.corrected == TILE_CHUNKS, \
            f"rebuild of {TILE_CHUNKS} lanes not counted as corrected, " + text
        assert log_valid(state.corr_log) and log_table(state.corr_log) == TABLE_LANE_META, \
            "ERR_CORR_LOG, " + text

        # Rebuilt words: the next commands on the tile report nothing
        await self.run_commit()
        await self.clear_errors()
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.commit_and_finish()


class ProfileScrubTest(EngineWalkTest):
    """Error in the shadow profile word of tile 2, found by the engine walk
    before any command or commit uses it."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(TABLE_PROFILE, self.mask)
        record = await self.run(profile_image(2, PROFILE_IPV4))
        expect_status(record, Status.DONE)
        await self.wait_disarmed()
        if self.mask == DOUBLE:
            record.notes.append(NOTE_BAD_PROFILE)
        await self.scrub_until_found()
        if self.mask == SINGLE:
            await self.expect_corrected(TABLE_PROFILE)
        else:
            await self.expect_uncorrectable(TABLE_PROFILE)
            await self.refused_until_rewritten()

        await self.clear_errors()
        expect_status(await self.run(insert_image(512 + 5, exact_rule(action=0x5A07))),
                      Status.DONE)
        await self.run_commit()
        await self.send([exact_header() for _ in range(10)])
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        await self.expect_clean()

    async def refused_until_rewritten(self):
        """Commands that need the bad shadow profile are refused. A
        whole-gang command writes the gang's profiles afresh, and clears its
        shadow rules, which are then inserted again."""
        expect_status(await self.run(insert_image(512 + 5, exact_rule(action=0x5A07))),
                      Status.UNCORRECTABLE)
        expect_status(await self.run(add_boundary_image(3000, True)), Status.UNCORRECTABLE)
        expect_status(await self.run(profile_image(2, PROFILE_IPV4)), Status.UNCORRECTABLE)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        expect_status(await self.run(profile_image(0, PROFILE_IPV4, whole_gang=True)),
                      Status.DONE)
        for rule_id, rule in BACKGROUND_RULES[:2]:
            expect_status(await self.run(insert_image(rule_id, rule)), Status.DONE)


@pyuvm.test()
class ProfileScrubSingleTest(ProfileScrubTest):
    """Single-bit error in a shadow profile, corrected in place by the walk."""


@pyuvm.test()
class ProfileScrubDoubleTest(ProfileScrubTest):
    """Double-bit error in a shadow profile, reported by the walk. Commands
    that need the profile are refused until a whole-gang command writes it."""

    mask = DOUBLE


@pyuvm.test()
class ScrubThroughputIdleTest(ScrubTest):
    """One header per cycle with the scrubber at its fastest and no update."""

    async def body(self):
        await self.setup_rules()
        await self.enable_scrubber()
        rng = random.Random("scrub_throughput_idle")
        await self.send([mixed_header(rng) for _ in range(3000)])
        await self.settle()
        log = self.driver.log_accepted[-3000:]
        cycles = log[-1].cycle - log[0].cycle + 1
        self.logger.info(f"MEASURED throughput with the scrubber at its fastest, no update: "
                         f"{len(log)} headers in {cycles} cycles = {len(log) / cycles:.4f}")
        assert len(log) == cycles, f"input not ready every cycle ({len(log)} in {cycles})"


@pyuvm.test()
class ScrubThroughputUpdatesTest(ScrubTest):
    """Header rate with the scrubber at its fastest and updates back to back."""

    async def body(self):
        await self.setup_rules()
        await self.enable_scrubber()
        rng = random.Random("scrub_throughput_updates")
        task = await self.send([mixed_header(rng) for _ in range(30000)], wait=False)
        await self.cycles(100)
        first = self.accepted()
        start = self.clock.cycle
        for index in range(12):
            slot = 16 + index % 4
            rule = Rule(priority=20 + index, action=index,
                        src_addr=prefix(rng.getrandbits(32), 8), protocol=(6, 0xFF))
            await self.push(insert_image(slot, rule))
            await self.push(delete_image(slot))
        await self.drain_commands(limit=40000)
        rate = (self.accepted() - first) / (self.clock.cycle - start)
        self.logger.info(f"MEASURED throughput with the scrubber at its fastest and "
                         f"back-to-back updates: {rate:.4f} headers per cycle "
                         f"(target {UPDATE_THROUGHPUT_MIN:.4f})")
        await task
        assert rate >= UPDATE_THROUGHPUT_MIN, f"update throughput {rate:.4f}"


@pyuvm.test()
class ScrubLandingTimeTest(ScrubTest):
    """Insert and delete landing under full load with the scrubber at its
    fastest, from the push to the completion interrupt."""

    async def measure(self, image):
        await self.host.write(Reg.IRQ_CLEAR, 0x1F)
        record = await self.push(image)
        limit = record.push_cycle + 4 * LANDING_LIMIT
        while not [c for c in self.irq.rises if c >= record.push_cycle - 2]:
            assert self.clock.cycle < limit, "no completion interrupt"
            await self.cycles(1)
        rise = [c for c in self.irq.rises if c >= record.push_cycle - 2][0]
        await self.drain_commands()
        return rise - record.push_cycle

    async def body(self):
        await self.setup_rules()
        await self.enable_scrubber()
        rng = random.Random("scrub_landing_time")
        task = await self.send([mixed_header(rng) for _ in range(12000)], wait=False)
        await self.cycles(50)
        figures = []
        for index in range(4):
            rule = Rule(priority=index, action=index, src_addr=prefix(rng.getrandbits(32), 4),
                        dst_addr=prefix(rng.getrandbits(32), 2))
            figures.append(await self.measure(insert_image(256 + 100 + index, rule)))
            figures.append(await self.measure(delete_image(256 + 100 + index)))
        await task
        self.logger.info(f"MEASURED landing time with the scrubber at its fastest: "
                         f"{figures} cycles, worst {max(figures)} (limit {LANDING_LIMIT})")
        assert max(figures) <= LANDING_LIMIT, f"landing time {max(figures)} cycles"


class ScrubGuardTest(ScrubTest):
    """Cost of the starvation guard in headers under saturated input with
    no update, against the stated one header in max(G, 4) cycles."""

    guard = 16

    async def body(self):
        await self.setup_rules()
        await self.host.write(REG_SCRUB_GUARD, self.guard)
        await self.enable_scrubber()
        rng = random.Random("scrub_guard")
        count = 4000
        await self.send([mixed_header(rng) for _ in range(count)])
        await self.settle()
        log = self.driver.log_accepted[-count:]
        cycles = log[-1].cycle - log[0].cycle + 1
        rate = count / cycles
        floor = 1 - 1 / max(self.guard, 4)
        passes = await self.host.read(REG_SCRUB_PASSES)
        self.logger.info(f"MEASURED throughput with the scrubber guard at {self.guard}: "
                         f"{rate:.4f} headers per cycle, cost {1 - rate:.4f} "
                         f"(at most {1 - floor:.4f}), {passes} passes")
        assert rate >= floor - 1 / cycles, f"guard cost {1 - rate:.4f}"


@pyuvm.test()
class ScrubGuardSixteenTest(ScrubGuardTest):
    """Starvation guard at 16 cycles."""


@pyuvm.test()
class ScrubGuardFourTest(ScrubGuardTest):
    """Starvation guard at its shortest useful setting, 4 cycles."""

    guard = 4

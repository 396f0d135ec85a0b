# ============================================================================
# rebuild_time_tests.py : commit and landing times across an E rebuild
# ============================================================================

import random

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from env import headers
from env.commands import (
    DEFAULT_RULE, IRQ_COMPLETION, IRQ_CORRECTABLE, IRQ_UNCORRECTABLE, PORT_MAX,
    STATUS_EPOCH_BUSY, Reg, Rule, Status, add_boundary_image, commit_image, insert_image,
    ipv4_address, modify_image)
from env.model import header_chunks
from error_tests import (
    DOUBLE, EXACT_META, SRC_PORT, TABLE_CHUNK_E, ErrorTest, check_tile_address, exact_header,
    exact_rule, expect_status, inject_word, log_valid)

LANDING_LIMIT = 1200
COMMIT_LIMIT = 330

# Polling runs well past the limits, so that a case over the limit is
# measured rather than cut off
POLL_SPAN = 8

# Tile 0 rule over source-port interval 2 and the boundary that splits that
# interval, so the shift writes the source-port chunk without reading its
# word 0
PORT_SLOT = 12
PORT_RULE = Rule(priority=6, action=0x5A21,
                 src_addr=(ipv4_address("10.1.2.3"), 0xFFFFFFFF),
                 dst_addr=(ipv4_address("20.4.5.8"), 0xFFFFFFFF),
                 src_port=(SRC_PORT + 1, PORT_MAX), dst_port=(2000, 2000),
                 protocol=(17, 0xFF), meta=(EXACT_META, 0xFFFF))
PORT_SPLIT = 5000


class LoadSampler:
    """Cycles without a header offered and cycles of output stall, sampled
    mid-cycle while a measurement runs."""

    def __init__(self, dut):
        self.dut = dut
        self.cycles = 0
        self.idle = 0
        self.stalled = 0
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.clk)
            self.cycles += 1
            self.idle += not int(dut.s_axis_hdr_tvalid.value)
            self.stalled += not int(dut.m_axis_res_tready.value)

    def describe(self):
        return (f"{self.cycles} cycles, {self.idle} without a header offered, "
                f"{self.stalled} with the output stalled")


class RebuildTimeTest(ErrorTest):
    """Base of the tests whose commands meet E words uncorrectable in E
    only, under saturated input without output stall."""

    traffic_seed = "rebuild_time"

    def start_traffic(self, gaps=(0,)):
        # Each batch is queued before the previous one has been taken, so a
        # header is offered in every cycle
        self.traffic_on = True
        rng = random.Random(self.traffic_seed)

        async def loop():
            previous = None
            while self.traffic_on:
                batch = [self.make_header(rng) for _ in range(40)]
                task = await self.send(batch, gaps=lambda _: rng.choice(gaps), wait=False)
                if previous is not None:
                    await previous
                previous = task
            await previous

        self.traffic_task = cocotb.start_soon(loop())

    def start_sampler(self):
        sampler = LoadSampler(self.dut)
        cocotb.start_soon(sampler.run())
        return sampler

    def check_load(self, sampler, name):
        sampler.running = False
        self.logger.info(f"{name}: {sampler.describe()}")
        assert sampler.idle == 0 and sampler.stalled == 0, \
            f"{name} not under full load without output stall: {sampler.describe()}"

    def header_chunk_values(self, header):
        """Chunk values an IPv4 header reads in tile 0."""
        fields = headers.dissect(header.data, header.n, header.in_port)
        return header_chunks(fields, self.shadow_bank())

    async def two_bad_words(self):
        """Two flips into the shadow half of E words of tile 0 with no walk
        of the tile between them. The first is armed right after a commit is
        pushed and is taken by the first write of its resync, which copies
        into the shadow half of every word (word 0 takes it in these runs).
        The second is taken by the shift of a boundary command, whose scan
        reads only the source-port entries from interval 2 up, so it never
        reads word 0."""
        expect_status(await self.run(insert_image(PORT_SLOT, PORT_RULE)), Status.DONE)
        await self.wait_idle()
        await self.push(commit_image())
        await self.host.write(Reg.ERR_INJECT, inject_word(TABLE_CHUNK_E, DOUBLE, tile=0))
        await self.drain_commands()
        await self.wait_disarmed()
        await self.inject(TABLE_CHUNK_E, DOUBLE, tile=0)
        expect_status(await self.run(add_boundary_image(PORT_SPLIT, field_dst=False)),
                      Status.DONE)
        await self.wait_disarmed()

    async def expect_nothing_reported(self, name):
        state = await self.error_state()
        assert state.counts == 0, f"error counted before {name}, {state.describe()}"


# ============================================================================
# Commit whose resync meets an E rebuild
# ============================================================================

# Inserts of the rounds of one bad word per tile, each rule exact in every
# chunk. The second puts a rule with the first one's chunk values but the
# protocol into every tile. The rules of the inserts between the rounds have
# the first one's chunk values but the destination address.
TILE_ROUNDS = [
    [(9, exact_rule(), exact_header())],
    [(256 * tile + 10, exact_rule(action=0x5A03 + 0x10 * tile, priority=3 + tile, protocol=6),
      exact_header(protocol=6)) for tile in range(3)],
]
BETWEEN_INSERTS = [
    (11, exact_rule(action=0x5A05, priority=5, dst="20.4.5.7")),
    (13, exact_rule(action=0x5A07, priority=7, dst="20.4.5.9")),
]
LATER_INSERT = (15, exact_rule(action=0x5A0B, priority=8, dst="20.4.5.11"))

# ERR_UNCORR_LOG address and table fields
ADDRESS_AND_TABLE = 0xFFFFF


class CommitRebuildTest(RebuildTimeTest):
    async def tile_round(self, inserts):
        """Flip armed for each insert in the tile of its slot."""
        await self.clear_errors()
        for slot, rule, _ in inserts:
            await self.inject(TABLE_CHUNK_E, DOUBLE, tile=slot // 256)
            expect_status(await self.run(insert_image(slot, rule)), Status.DONE)
            await self.wait_disarmed()

    async def bad_word_commit(self, name, bad_words):
        """Commit measured over at least bad_words bad E words. Returns the
        cycles from the push to EPOCH_BUSY clear and from the push to the
        first uncorrectable report, and the error state after it."""
        push, clear, rise = await self.measure_commit(name)
        assert rise is not None, \
            f"{name}: no uncorrectable error reported between the push and the end " \
            f"of EPOCH_BUSY {clear - push} cycles later"
        state = await self.expect_uncorrectable(TABLE_CHUNK_E)
        assert state.uncorrectable >= bad_words, \
            f"{name}: fewer uncorrectable errors than bad words, {state.describe()}"
        return clear - push, rise - push, state

    def check_word_address(self, log, inserts):
        """The logged E word is one of the words the inserts wrote: {tile,
        chunk, word} with the tile of an insert and the word of its chunk
        value."""
        address = log & 0xFFFF
        tile, chunk, word = address >> 12, (address >> 8) & 0xF, address & 0xFF
        words = {(slot // 256, index, value % 128)
                 for slot, _, header in inserts
                 for index, value in enumerate(self.header_chunk_values(header))}
        assert (tile, chunk, word) in words, \
            f"E error address {address:#06x} names no word written by the inserts"

    async def measure_commit(self, name):
        """Cycles from the push to the STATUS read that finds EPOCH_BUSY
        clear, as in CommitTimeTest, and the first irq rise after the push."""
        await self.wait_idle()
        await self.clear_errors()
        await self.expect_nothing_reported(name)
        await self.host.write(Reg.IRQ_MASK, IRQ_UNCORRECTABLE)
        sampler = self.start_sampler()
        before = self.accepted()
        record = await self.push(commit_image())
        first_busy = None
        start = self.clock.cycle
        while self.clock.cycle - start < POLL_SPAN * COMMIT_LIMIT:
            status = await self.host.read(Reg.STATUS)
            if status & STATUS_EPOCH_BUSY:
                first_busy = first_busy if first_busy is not None else self.clock.cycle
            elif first_busy is not None:
                break
        clear = self.clock.cycle
        after = self.accepted()
        self.check_load(sampler, name)
        await self.host.write(Reg.IRQ_MASK, IRQ_COMPLETION)
        await self.drain_commands()
        expect_status(record, Status.DONE)
        assert first_busy is not None, f"{name}: EPOCH_BUSY never seen after the push"
        assert status & STATUS_EPOCH_BUSY == 0, \
            f"{name}: EPOCH_BUSY still set {clear - record.push_cycle} cycles after the push"
        assert before <= record.completion.seq < after, \
            f"{name}: first header of the new epoch {record.completion.seq}, " \
            f"{before} accepted at the push and {after} when EPOCH_BUSY cleared"
        rises = [cycle for cycle in self.irq.rises if record.push_cycle < cycle <= clear]
        return record.push_cycle, clear, rises[0] if rises else None


@pyuvm.test()
class CommitRebuildTimeTest(CommitRebuildTest):
    """Commit whose resync reads E words that are uncorrectable in E only.

    A double-bit flip of table 1 is armed before each insert of a round, in
    the tile of its slot, and the insert's rewrite writes it into the shadow
    half of its first E word. The commit then makes those halves active,
    and its resync, which reads the active half of every E word, is the
    first read of each, because the scrubber is off and the inserts walk
    only their own tiles. The tiles rebuild the words from L while the
    resync holds. The first round makes one word of tile 0 bad, the second
    two words of tile 0 (two_bad_words) and the third one word in each
    tile. Lookups read only L, so with only the uncorrectable cause enabled
    the rise of irq dates the resync's first read of a bad word, which must
    fall between the push and the end of EPOCH_BUSY.

    An insert with no flip armed runs between the rounds, so that a walk
    meeting the last resync copy is over before the next flip is armed.
    What that walk finds is checked by CommitRebuildCopyTest."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)

        # Commit with no bad word, for comparison
        expect_status(await self.run(modify_image(DEFAULT_RULE, 0x0D01)), Status.DONE)
        push, clear, rise = await self.measure_commit("plain commit")
        assert rise is None, f"uncorrectable error reported {rise - push} cycles after the " \
            f"push of a commit with no bad word"
        plain = clear - push

        figures = []
        await self.tile_round(TILE_ROUNDS[0])
        cycles, read, state = await self.bad_word_commit("commit over a bad word", 1)
        self.check_word_address(state.uncorr_log, TILE_ROUNDS[0])
        figures.append(("one word of tile 0", cycles, read))

        slot, rule = BETWEEN_INSERTS[0]
        expect_status(await self.run(insert_image(slot, rule)), Status.DONE)
        await self.clear_errors()
        await self.two_bad_words()
        cycles, read, state = await self.bad_word_commit("commit over two bad words", 2)
        assert state.uncorr_log >> 12 & 0xF == 0, \
            f"E error outside tile 0 after two flips in tile 0, {state.describe()}"
        figures.append(("two words of tile 0", cycles, read))

        slot, rule = BETWEEN_INSERTS[1]
        expect_status(await self.run(insert_image(slot, rule)), Status.DONE)
        await self.tile_round(TILE_ROUNDS[1])
        cycles, read, state = await self.bad_word_commit("commit over a bad word per tile", 3)
        self.check_word_address(state.uncorr_log, TILE_ROUNDS[1])
        figures.append(("one word in each tile", cycles, read))
        await self.stop_traffic()
        await self.settle()

        self.logger.info(f"MEASURED commit without a bad word: {plain} cycles from the push")
        for words, cycles, read in figures:
            self.logger.info(f"MEASURED commit meeting an E rebuild of {words}: {cycles} "
                             f"cycles from the push, first uncorrectable read reported at "
                             f"cycle {read}, {cycles - plain} cycles over the plain commit")
        worst = max(cycles for _, cycles, _ in figures)
        self.logger.info(f"MEASURED worst commit meeting an E rebuild: {worst} cycles "
                         f"(limit {COMMIT_LIMIT})")
        assert worst <= COMMIT_LIMIT, f"commit meeting an E rebuild took {worst} cycles"


@pyuvm.test()
class CommitRebuildCopyTest(CommitRebuildTest):
    """Reads of an E word after a resync that found it bad in E only.

    The first round of CommitRebuildTimeTest makes the active half of a word
    of tile 0 bad in E, and the commit's resync reports it and copies the
    value corrected from L into the shadow half. No rewrite is made while a
    resync runs, so the source half stays bad in E. The next insert into
    tile 0, with no flip armed, walks every word of the tile. It may report
    that word once more, at the address the resync logged and with one
    uncorrectable count, after which the tile rewrites the word from L. A
    second insert in the same batch, the commit after it, an insert after
    that commit and a last commit must then report nothing."""

    walk_state = None

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.tile_round(TILE_ROUNDS[0])
        _, _, self.source_state = await self.bad_word_commit("commit over a bad word", 1)
        self.check_word_address(self.source_state.uncorr_log, TILE_ROUNDS[0])
        await self.cycles(300)

        self.after_reads = []
        for slot, rule in BETWEEN_INSERTS:
            await self.clear_errors()
            expect_status(await self.run(insert_image(slot, rule)), Status.DONE)
            self.after_reads.append((f"insert into slot {slot}", await self.error_state()))
        self.walk_state = self.after_reads.pop(0)[1]

        await self.clear_errors()
        await self.run_commit()
        await self.wait_idle()
        self.after_reads.append(("commit after the inserts", await self.error_state()))

        await self.clear_errors()
        expect_status(await self.run(insert_image(*LATER_INSERT)), Status.DONE)
        self.after_reads.append((f"insert into slot {LATER_INSERT[0]} after the commit",
                                 await self.error_state()))

        await self.clear_errors()
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()
        self.after_reads.append(("last commit", await self.error_state()))

    # Judged after the scoreboard's replay, which then checks the results
    # and completions also when a read reports
    def check_phase(self):
        assert self.walk_state is not None, "test body ended before the walk after the resync"
        source = self.source_state
        walk = self.walk_state
        self.logger.info(f"resync over the bad word: {source.describe()}")
        self.logger.info(f"first walk after the resync: {walk.describe()}")
        for name, state in self.after_reads:
            self.logger.info(f"{name}: {state.describe()}")

        assert walk.corrected == 0 and not walk.irq_status & IRQ_CORRECTABLE, \
            f"first walk after the resync reported a corrected error, {walk.describe()}"
        assert walk.uncorrectable <= 1, \
            f"first walk after the resync counted more than the source word once, " \
            f"{walk.describe()}"
        if walk.uncorrectable or walk.irq_status & IRQ_UNCORRECTABLE:
            assert walk.uncorrectable == 1 and walk.irq_status & IRQ_UNCORRECTABLE, \
                f"uncorrectable count and cause disagree after the first walk, " \
                f"{walk.describe()}"
            assert log_valid(walk.uncorr_log) and walk.uncorr_log & ADDRESS_AND_TABLE == \
                source.uncorr_log & ADDRESS_AND_TABLE, \
                f"first walk after the resync reported {walk.uncorr_log:#010x}, not the " \
                f"source word {source.uncorr_log:#010x}"

        for name, state in self.after_reads:
            assert state.counts == 0 and \
                not state.irq_status & (IRQ_CORRECTABLE | IRQ_UNCORRECTABLE), \
                f"{name} reported an error after the word was rewritten, {state.describe()}"


# ============================================================================
# Insert whose walk meets an E rebuild
# ============================================================================

@pyuvm.test()
class LandingRebuildTimeTest(RebuildTimeTest):
    """Inserts whose walk reads E words that are uncorrectable in E only.

    A double-bit flip of table 1 in tile 0 is armed before the insert of
    the exact rule into slot 9, whose rewrite writes it into the shadow half
    of its first E word. The next insert, into slot 10 in the same batch,
    walks the shadow half of every E word of the tile, so its walk is the
    first read of the word. The tile rebuilds the word from L while the
    engine requests maintenance slots, and after the walk the engine reads
    the kept word again. A later insert into slot 14 meets the two words of
    two_bad_words, which the engine keeps and re-reads in the same way. The
    landing time is taken as in LandingTimeTest,
    from the push to the completion interrupt, and ERR_COUNTS is polled
    meanwhile, so each uncorrectable read must be reported while the insert
    that meets it runs, and none during the insert that writes the flip."""

    async def measure(self, image, name):
        """Landing time and the uncorrectable reports seen meanwhile, as
        (cycle from the push, count, ERR_UNCORR_LOG)."""
        await self.host.write(Reg.IRQ_CLEAR, 0x1F)
        await self.host.write(Reg.ERR_COUNTS, 0)
        sampler = self.start_sampler()
        record = await self.push(image)
        limit = record.push_cycle + POLL_SPAN * LANDING_LIMIT
        reports = []
        while not [c for c in self.irq.rises if c >= record.push_cycle - 2]:
            assert self.clock.cycle < limit, \
                f"{name}: no completion interrupt {limit - record.push_cycle} cycles after " \
                f"the push"
            count = await self.host.read(Reg.ERR_COUNTS) >> 16
            if count > (reports[-1][1] if reports else 0):
                reports.append((self.clock.cycle - record.push_cycle, count,
                                await self.host.read(Reg.ERR_UNCORR_LOG)))
        rise = [c for c in self.irq.rises if c >= record.push_cycle - 2][0]
        self.check_load(sampler, name)
        await self.drain_commands()
        expect_status(record, Status.DONE)
        landing = rise - record.push_cycle
        assert all(cycle < landing for cycle, _, _ in reports), \
            f"{name}: uncorrectable reports {reports} after the landing at {landing}"
        return landing, reports

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)

        await self.inject(TABLE_CHUNK_E, DOUBLE, tile=0)
        plain, reports = await self.measure(insert_image(9, exact_rule()), "first insert")
        await self.wait_disarmed()
        assert not reports, f"uncorrectable reads {reports} while the flip was written"

        second = exact_rule(action=0x5A03, priority=3, protocol=6)
        one_word, reports = await self.measure(insert_image(10, second), "insert over one word")
        assert reports, f"no uncorrectable read reported while the insert over one bad " \
            f"word ran ({one_word} cycles)"
        one_word_reports = reports
        state = await self.expect_uncorrectable(TABLE_CHUNK_E)
        check_tile_address(state.uncorr_log, TABLE_CHUNK_E,
                           self.header_chunk_values(exact_header()))
        await self.run_commit()
        await self.cycles(300)

        # Rebuilt word and its resync copy, walked by one more insert
        await self.clear_errors()
        expect_status(await self.run(insert_image(11, exact_rule(action=0x5A05, priority=5,
                                                                 dst="20.4.5.7"))),
                      Status.DONE)
        await self.expect_nothing_reported("the insert over two words")

        await self.two_bad_words()
        fourth = exact_rule(action=0x5A09, priority=1, dst="20.4.5.10")
        two_words, reports = await self.measure(insert_image(14, fourth),
                                                "insert over two words")
        assert reports and reports[-1][1] >= 2, \
            f"fewer than two uncorrectable reads {reports} while the insert over two bad " \
            f"words ran ({two_words} cycles)"
        assert all(log >> 12 & 0xF == 0 for _, _, log in reports), \
            f"E error outside tile 0 after two flips in tile 0: {reports}"
        two_word_reports = reports
        await self.clear_errors()
        await self.commit_and_finish()

        self.logger.info(f"MEASURED landing time of the insert that writes the bad word: "
                         f"{plain} cycles")
        for name, cycles, seen in (("one bad word", one_word, one_word_reports),
                                   ("two bad words", two_words, two_word_reports)):
            text = ", ".join(f"{count} by cycle {cycle} (log {log:#010x})"
                             for cycle, count, log in seen)
            self.logger.info(f"MEASURED landing time of an insert meeting {name}: {cycles} "
                             f"cycles, {cycles - plain} over the first insert, uncorrectable "
                             f"reads {text} (limit {LANDING_LIMIT})")
        worst = max(one_word, two_words)
        assert worst <= LANDING_LIMIT, f"insert meeting an E rebuild landed in {worst} cycles"

# ============================================================================
# rebuild_time_tests.py : commit and landing times across an E rebuild
# ============================================================================

import random

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from env import headers
from env.commands import (
    DEFAULT_RULE, IRQ_COMPLETION, IRQ_UNCORRECTABLE, STATUS_EPOCH_BUSY, Reg, Status,
    commit_image, insert_image, modify_image)
from env.model import header_chunks
from error_tests import (
    DOUBLE, TABLE_CHUNK_E, ErrorTest, check_tile_address, exact_header, exact_rule,
    expect_status)

LANDING_LIMIT = 1200
COMMIT_LIMIT = 330

# Polling runs well past the limits, so that a case over the limit is
# measured rather than cut off
POLL_SPAN = 8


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
    """Saturated input, no output stall and an E word of tile 0 made
    uncorrectable by the insert that writes it."""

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

    async def expect_nothing_reported(self, name):
        state = await self.error_state()
        assert state.counts == 0, f"error counted before {name}, {state.describe()}"


# ============================================================================
# Commit whose resync meets an E rebuild
# ============================================================================

# Rules of the rounds, each exact in every chunk of tile 0. The second
# round's rule shares every chunk value but the protocol with the first, and
# the rule between the rounds every chunk value but the destination address.
COMMIT_ROUNDS = [
    (9, exact_rule(), exact_header()),
    (10, exact_rule(action=0x5A03, priority=3, protocol=6), exact_header(protocol=6)),
]
BETWEEN_SLOT = 11
BETWEEN_RULE = exact_rule(action=0x5A05, priority=5, dst="20.4.5.7")


class CommitRebuildTest(RebuildTimeTest):
    async def bad_word_commit(self, slot, rule, header, name):
        """Flip armed for the insert into the slot, then the commit measured.
        Returns the cycles from the push to EPOCH_BUSY clear and from the
        push to the uncorrectable report."""
        await self.clear_errors()
        await self.inject(TABLE_CHUNK_E, DOUBLE, tile=0)
        expect_status(await self.run(insert_image(slot, rule)), Status.DONE)
        await self.wait_disarmed()
        push, clear, rise = await self.measure_commit(name)
        assert rise is not None, \
            f"{name}: no uncorrectable error reported between the push and the end " \
            f"of EPOCH_BUSY {clear - push} cycles later"
        state = await self.expect_uncorrectable(TABLE_CHUNK_E)
        check_tile_address(state.uncorr_log, TABLE_CHUNK_E, self.header_chunk_values(header))
        return clear - push, rise - push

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
    """Commit whose resync reads an E word that is uncorrectable in E only.

    Each round arms a double-bit flip of table 1 in tile 0 and inserts an
    exact rule, whose rewrite writes the flip into the shadow half of its
    first E word. The commit then makes that half active, and its resync,
    which reads the active half of every E word, is the first read of the
    word, because the scrubber is off and no command runs between the insert
    and the commit. The tile rebuilds the word from L while the resync
    holds. Lookups read only L, so with only the uncorrectable cause
    enabled the rise of irq dates the resync's read, which must fall between
    the push and the end of EPOCH_BUSY.

    An insert with no flip armed runs between the rounds, so that a walk
    meeting the first round's resync copy is over before the second flip is
    armed. What that walk finds is checked by CommitRebuildCopyTest."""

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
        for index, (slot, rule, header) in enumerate(COMMIT_ROUNDS):
            if index:
                expect_status(await self.run(insert_image(BETWEEN_SLOT, BETWEEN_RULE)),
                              Status.DONE)
            name = f"commit after the insert into slot {slot}"
            figures.append((slot,) + await self.bad_word_commit(slot, rule, header, name))
        await self.stop_traffic()
        await self.settle()

        self.logger.info(f"MEASURED commit without a bad word: {plain} cycles from the push")
        for slot, cycles, read in figures:
            self.logger.info(f"MEASURED commit meeting an E rebuild (insert into slot {slot}): "
                             f"{cycles} cycles from the push, uncorrectable read reported at "
                             f"cycle {read}, {cycles - plain} cycles over the plain commit")
        worst = max(cycles for _, cycles, _ in figures)
        self.logger.info(f"MEASURED worst commit meeting an E rebuild: {worst} cycles "
                         f"(limit {COMMIT_LIMIT})")
        assert worst <= COMMIT_LIMIT, f"commit meeting an E rebuild took {worst} cycles"


@pyuvm.test()
class CommitRebuildCopyTest(CommitRebuildTest):
    """Resync copy of an E word that the tile rebuilt while the resync held.

    The first round of CommitRebuildTimeTest, then an insert over the same
    words with no flip armed. Its walk reads the shadow half of every E word
    of the tile, which holds the resync's copy. L can correct the half, so
    the copy holds the corrected value and the walk must report nothing. A
    further commit must report nothing either."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        slot, rule, header = COMMIT_ROUNDS[0]
        await self.bad_word_commit(slot, rule, header, f"commit after the insert into slot {slot}")
        await self.cycles(300)

        await self.clear_errors()
        expect_status(await self.run(insert_image(BETWEEN_SLOT, BETWEEN_RULE)), Status.DONE)
        self.walk_state = await self.error_state()
        await self.clear_errors()
        await self.commit_and_finish()

    # Judged after the scoreboard's replay, which then checks the results
    # and completions also when the walk fails
    def check_phase(self):
        state = self.walk_state
        assert state.counts == 0, \
            f"walk of the resync copy of the rebuilt word reported an error, {state.describe()}"


# ============================================================================
# Insert whose walk meets an E rebuild
# ============================================================================

@pyuvm.test()
class LandingRebuildTimeTest(RebuildTimeTest):
    """Insert whose walk reads an E word that is uncorrectable in E only.

    A double-bit flip of table 1 in tile 0 is armed before the insert of
    the exact rule into slot 9, whose rewrite writes it into the shadow half
    of its first E word. The next insert, into slot 10 in the same batch,
    walks the shadow half of every E word of the tile, so its walk is the
    first read of the word. The tile rebuilds the word from L, and the
    engine waits, requesting maintenance slots, and walks again. The landing
    time of both inserts is taken as in LandingTimeTest, from the push to
    the completion interrupt, and ERR_COUNTS is polled meanwhile, so the
    uncorrectable read must be reported while the second insert runs and
    never during the first."""

    async def measure(self, image, name):
        await self.host.write(Reg.IRQ_CLEAR, 0x1F)
        await self.host.write(Reg.ERR_COUNTS, 0)
        sampler = self.start_sampler()
        record = await self.push(image)
        limit = record.push_cycle + POLL_SPAN * LANDING_LIMIT
        reported = None
        while not [c for c in self.irq.rises if c >= record.push_cycle - 2]:
            assert self.clock.cycle < limit, \
                f"{name}: no completion interrupt {limit - record.push_cycle} cycles after " \
                f"the push"
            if reported is not None:
                await self.cycles(1)
            elif await self.host.read(Reg.ERR_COUNTS) >> 16:
                reported = self.clock.cycle
        rise = [c for c in self.irq.rises if c >= record.push_cycle - 2][0]
        self.check_load(sampler, name)
        await self.drain_commands()
        expect_status(record, Status.DONE)
        return (rise - record.push_cycle,
                None if reported is None else reported - record.push_cycle)

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)

        await self.inject(TABLE_CHUNK_E, DOUBLE, tile=0)
        plain, reported = await self.measure(insert_image(9, exact_rule()), "first insert")
        await self.wait_disarmed()
        assert reported is None, \
            f"uncorrectable error reported {reported} cycles after the push of the insert " \
            f"that writes the flip"
        await self.expect_nothing_reported("the second insert")

        second = exact_rule(action=0x5A03, priority=3, protocol=6)
        landing, reported = await self.measure(insert_image(10, second), "second insert")
        assert reported is not None and reported < landing, \
            f"no uncorrectable read reported while the second insert ran ({landing} cycles)"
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
        await self.expect_nothing_reported("the closing commit")
        await self.commit_and_finish()

        self.logger.info(f"MEASURED landing time of the insert that writes the bad word: "
                         f"{plain} cycles")
        self.logger.info(f"MEASURED landing time of an insert meeting an E rebuild: {landing} "
                         f"cycles, uncorrectable read reported by cycle {reported}, "
                         f"{landing - plain} cycles over the first insert (limit "
                         f"{LANDING_LIMIT})")
        assert landing <= LANDING_LIMIT, f"insert meeting an E rebuild landed in {landing} cycles"

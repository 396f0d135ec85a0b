# ============================================================================
# update_tests.py : top-level tests of command statuses, purges and counters
# ============================================================================

import random

import pyuvm

from env import headers
from env.commands import (
    COUNT_POSITION, FIELD_SRC, PROFILE_IPV4, STATUS_EPOCH_BUSY, TCAM_RULE_BASE, Reg, Rule,
    Status, add_boundary_image, commit_image, counters_image, delete_image, insert_image,
    ipv4_address, modify_image, prefix, profile_image, remove_boundary_image,
    restore_boundary_image, status_name, tcam_rule)
from env.scoreboard import NOTE_MAY_REFUSE
from error_tests import (
    DOUBLE, REPAIR_WINDOW, SINGLE, SWEEP_PERIOD, TABLE_BOUNDARY, TABLE_PROFILE, TABLE_TCAM,
    ErrorEnv, ErrorTest, RecoveryScoreboard, boundary_field, boundary_position, expect_status,
    log_table, log_valid)
from modelled import ModelledTest

WILDCARD_SLOT = 200
STALL_CYCLES = 400


def exact_rule(slot, tile=0):
    """Exact on the last source byte, so each rule owns one chunk 3 vector."""
    return Rule(priority=100, action=0x1000 + 256 * tile + slot,
                src_addr=((10 << 24) | (tile << 16) | (slot + 1), 0xFFFFFFFF))


class PurgeTest(ModelledTest):
    """Wildcard and exact rules of the purge cases."""

    async def wildcard_over_exact(self, tile, count):
        base = 256 * tile
        await self.command(insert_image(base + WILDCARD_SLOT, Rule(priority=1, action=0xD0 + tile)))
        for slot in range(count):
            await self.command(insert_image(base + slot, exact_rule(slot, tile)))

    def traffic(self, rng, count, tiles=(0, 1)):
        out = []
        for _ in range(count):
            tile = rng.choice(tiles)
            last = rng.choice((1, 5, 39, 40, 50, 51, 200))
            dst = rng.choice(("12.0.0.1", "11.0.0.1"))
            out.append(headers.ipv4(src=f"10.0.{tile}.{last}", dst=dst, l4="udp",
                                    sport=1000, dport=80))
        return out


@pyuvm.test()
class PartialPurgeTest(PurgeTest):
    """Wildcards among 39 and 50 exact rules are deleted under traffic and
    purged partly, commit by commit, until their slots are free."""

    async def body(self):
        self.start_model()
        await self.init()
        await self.wildcard_over_exact(0, 39)
        await self.wildcard_over_exact(1, 50)
        await self.command(commit_image())
        rng = random.Random("partial_purge")
        task = await self.send(self.traffic(rng, 3000), wait=False)

        # Tile 0 retries before the commit, then one delete per commit
        statuses = {0: [], 1: []}
        for round_index in range(6):
            for tile in (0, 1):
                rule_id = 256 * tile + WILDCARD_SLOT
                if round_index == 0 or self.stale(rule_id):
                    record = await self.command(delete_image(rule_id))
                    statuses[tile].append(status_name(record.completion.status))
            if round_index == 0:
                record = await self.command(delete_image(WILDCARD_SLOT))
                statuses[0].append(status_name(record.completion.status))
            await self.command(commit_image())
        await task
        await self.send(self.traffic(rng, 200))
        for tile, seen in statuses.items():
            self.logger.info(f"wildcard of tile {tile}: {', '.join(seen)}")
        assert statuses[0] == ["DONE_STALE", "DONE_STALE", "DONE"], f"tile 0 {statuses[0]}"
        assert len(statuses[1]) >= 3 and statuses[1][-1] == "DONE", f"tile 1 {statuses[1]}"


def first_byte_rule(value, priority=10):
    return Rule(priority=priority, action=0x2000 + value, src_addr=(value << 24, 0xFF << 24))


@pyuvm.test()
class PartialPurgeOrderTest(PurgeTest):
    """Partial purge of a wildcard over 40 first-byte rules inserted in
    descending order, so that an ID order and the chunk value order clean
    different vectors. Two inserts after the purge tell the orders apart."""

    async def body(self):
        self.start_model()
        await self.init()
        await self.command(insert_image(WILDCARD_SLOT, Rule(priority=1, action=0xDA)))
        for value in reversed(range(40)):
            await self.command(insert_image(value, first_byte_rule(value)))
        await self.command(insert_image(51, Rule(priority=10, action=0x51,
                                                 src_addr=(64 << 24, 0xC0 << 24))))
        await self.command(commit_image())
        rng = random.Random("partial_purge_order")
        traffic = [headers.ipv4(src=f"{rng.choice((5, 25, 30, 70, 200))}.1.2.3", dst="12.0.0.1",
                                l4="udp", sport=1000, dport=80) for _ in range(1500)]
        task = await self.send(traffic, wait=False)

        # Chunk value order cleans first bytes 0 to 20 and leaves 21 to 39.
        # Byte 5 then has a vector of the shadow bank alone and byte 30 does not.
        statuses = [await self.command(delete_image(WILDCARD_SLOT)),
                    await self.command(insert_image(60, first_byte_rule(5, priority=3))),
                    await self.command(insert_image(61, first_byte_rule(30, priority=3)))]
        names = [status_name(record.completion.status) for record in statuses]
        assert names == ["DONE_STALE", "DONE", "NO_VECTOR_SPACE"], f"case statuses {names}"

        await self.command(commit_image())
        record = await self.command(delete_image(WILDCARD_SLOT))
        assert record.completion.status == Status.DONE, "wildcard not purged after the commit"
        await self.command(insert_image(61, first_byte_rule(30, priority=3)))
        await self.command(commit_image())
        await task
        await self.send(traffic[:200])


@pyuvm.test()
class StaleSlotInsertTest(PurgeTest):
    """A stale slot whose leftover bits block its purge takes a rule whose
    final state fits the budget, and lookups after the commit follow it."""

    async def body(self):
        self.start_model()
        await self.init()
        await self.wildcard_over_exact(0, 39)
        await self.command(commit_image())
        rng = random.Random("stale_slot_insert")
        task = await self.send(self.traffic(rng, 1500, tiles=(0,)), wait=False)
        record = await self.command(delete_image(WILDCARD_SLOT))
        assert record.completion.status == Status.DONE_STALE, "case needs a stale slot"

        # Exact source needs chunk 3 clean, the destination rule does not
        exact = Rule(priority=2, action=0xE1, src_addr=(0x0A000063, 0xFFFFFFFF),
                     dst_addr=(0x0B000001, 0xFFFFFFFF))
        record = await self.command(insert_image(WILDCARD_SLOT, exact))
        assert record.completion.status == Status.NO_VECTOR_SPACE, "case needs a refusal"
        fitting = Rule(priority=2, action=0xE2, src_addr=(0x0A000000, 0xFFFFFF00),
                       dst_addr=(0x0B000001, 0xFFFFFFFF), protocol=(17, 0xFF))
        record = await self.command(insert_image(WILDCARD_SLOT, fitting))
        assert record.completion.status == Status.DONE, "case needs the insert to fit"
        await self.command(commit_image())
        await task
        await self.send(self.traffic(rng, 300, tiles=(0,)))
        hits = sum(1 for observed in self.monitor.observed[-300:]
                   if observed.result.rule_id == WILDCARD_SLOT)
        assert hits, "no header hit the new rule after the commit"


@pyuvm.test()
class StalledCounterReadTest(ModelledTest):
    """Read-and-clear with hits on the same rule in flight while the
    result output is held for 400 cycles. The scoreboard checks each
    completion's sequence number and counts against the model."""

    watchdog_cycles = 300000

    async def body(self):
        self.start_model()
        await self.init()
        rule = Rule(priority=5, action=0xC0, protocol=(17, 0xFF))
        await self.command(insert_image(7, rule))
        await self.command(commit_image())
        rng = random.Random("stalled_counter_read")
        pool = [headers.ipv4(src=f"10.2.0.{i}", l4="udp", sport=i, dport=53,
                             frame_len=64 + 4 * i) for i in range(8)]
        pool.append(headers.ipv4(src="10.2.0.99", l4="tcp"))
        task = await self.send([rng.choice(pool) for _ in range(24000)], wait=False)
        await self.cycles(100)

        # Hold the output from a few cycles after each push
        records = []
        for delay in range(0, 66, 5):
            record = await self.push(counters_image(7))
            await self.cycles(delay)
            self.monitor.stall_chance = 1.0
            await self.cycles(STALL_CYCLES)
            self.monitor.stall_chance = 0.0
            await self.drain_commands()
            records.append((delay, record))
            await self.cycles(rng.randrange(20, 60))

        # A modify action just ahead puts an earlier slot in the pipeline
        for delay in range(0, 40, 4):
            self.monitor.stall_chance = 0.9
            await self.push(modify_image(7, 0xC1 + delay))
            record = await self.push(counters_image(7))
            await self.cycles(delay)
            self.monitor.stall_chance = 1.0
            await self.cycles(STALL_CYCLES)
            self.monitor.stall_chance = 0.0
            await self.drain_commands()
            records.append((delay, record))
            await self.cycles(rng.randrange(20, 60))

        # A delete just ahead ends on a vector write, far from the counter stage
        for index, delay in enumerate(range(0, 320, 16)):
            await self.command(insert_image(256 + index, exact_rule(index, 1)))
            await self.push(delete_image(256 + index))
            record = await self.push(counters_image(7))
            await self.cycles(delay)
            self.monitor.stall_chance = 1.0
            await self.cycles(STALL_CYCLES)
            self.monitor.stall_chance = 0.0
            await self.drain_commands()
            records.append((delay, record))
        await task
        await self.settle()

        # Counts against the headers below each sequence number
        hits = [observed.result.rule_id == 7 for observed in self.monitor.observed]
        lengths = [accepted.header.frame_len for accepted in self.driver.log_accepted]
        previous = 0
        for delay, record in records:
            completion = record.completion
            assert completion.status == Status.DONE, f"delay {delay}: {completion.describe()}"
            seq = completion.seq
            assert record.accepted_at_push <= seq <= record.accepted_at_pop, (
                f"delay {delay}: sequence {seq} outside {record.accepted_at_push}.."
                f"{record.accepted_at_pop}")
            packets = sum(hits[previous:seq])
            octets = sum(length for hit, length in zip(hits[previous:seq], lengths[previous:seq])
                         if hit)
            gen = completion.gen_active
            got = (completion.packets[gen], completion.bytes[gen])
            assert got == (packets, octets), (
                f"delay {delay}: counts {got} for sequence {seq}, headers "
                f"{previous}..{seq - 1} give {(packets, octets)}")
            assert completion.packets[1 - gen] == 0, f"delay {delay}: other generation counted"
            previous = seq
        self.logger.info(f"{len(records)} reads under a {STALL_CYCLES}-cycle output stall, "
                         f"{sum(hits)} hits")


# ============================================================================
# TCAM deletes
# ============================================================================

TCAM_ENTRY = TCAM_RULE_BASE + 3
TCAM_NEIGHBOUR = TCAM_RULE_BASE + 4
NEIGHBOUR_RULE = tcam_rule(4, 0x0E04, src_addr=prefix(ipv4_address("198.51.100.0"), 24))


def entry_rule(action=0x0E03):
    return tcam_rule(3, action, dst_port=(9, 0xFFFF), protocol=(17, 0xFF))


def tcam_traffic(rng, count):
    """Headers of the entry rule, of its neighbour, of both, and misses."""
    out = []
    for _ in range(count):
        src = rng.choice((f"10.7.0.{rng.randrange(256)}", f"198.51.100.{rng.randrange(256)}",
                          "203.0.113.9"))
        l4, dport = rng.choice((("udp", 9), ("udp", 10), ("tcp", 9)))
        out.append(headers.ipv4(src=src, dst="12.0.0.1", l4=l4, sport=1000, dport=dport))
    return out


@pyuvm.test()
class TcamDeleteEmptyTest(ModelledTest):
    """Delete of the last TCAM entry, never inserted, as the only command
    after initialization. It returns SLOT_EMPTY, the commit leaves every
    header on the default, and the entry then takes a rule."""

    async def body(self):
        self.start_model()
        await self.init()
        last = TCAM_RULE_BASE + self.tcam_entries - 1
        await self.command(delete_image(last))
        await self.command(commit_image())
        rng = random.Random("tcam_delete_empty")
        await self.send(tcam_traffic(rng, 100))
        await self.command(insert_image(last, entry_rule()))
        await self.command(commit_image())
        await self.send(tcam_traffic(rng, 200))


@pyuvm.test()
class TcamDeleteTwiceTest(ModelledTest):
    """A committed TCAM entry deleted twice in one batch under traffic. The
    first delete returns DONE, the second finds the entry valid in the
    active bank only and returns SLOT_EMPTY, and so does a modify action.
    After the commit the entry misses and its neighbour still hits."""

    async def body(self):
        self.start_model()
        await self.init()
        await self.command(insert_image(TCAM_ENTRY, entry_rule()))
        await self.command(insert_image(TCAM_NEIGHBOUR, NEIGHBOUR_RULE))
        await self.command(commit_image())
        rng = random.Random("tcam_delete_twice")
        task = await self.send(tcam_traffic(rng, 1500), wait=False)

        statuses = []
        for image in (delete_image(TCAM_ENTRY), delete_image(TCAM_ENTRY),
                      modify_image(TCAM_ENTRY, 0x0E05),
                      insert_image(TCAM_ENTRY, entry_rule(0x0E06))):
            record = await self.command(image)
            statuses.append(status_name(record.completion.status))
        assert statuses == ["DONE", "SLOT_EMPTY", "SLOT_EMPTY", "TCAM_ENTRY_BUSY"], \
            f"batch statuses {statuses}"
        await self.command(commit_image())
        await task
        await self.send(tcam_traffic(rng, 200))

        await self.command(insert_image(TCAM_ENTRY, entry_rule(0x0E07)))
        await self.command(commit_image())
        await self.send(tcam_traffic(rng, 200))


class MarkScoreboard(RecoveryScoreboard):
    """Also marks in the model the TCAM entries whose shadow bits a command
    leaves poisoned, listed by the test on the command's record as
    poisoned_entries."""

    def execute_command(self, model, record):
        expected = super().execute_command(model, record)
        model.tcam_marks |= set(getattr(record, "poisoned_entries", ()))
        return expected


class MarkEnv(ErrorEnv):
    scoreboard_class = MarkScoreboard


def tcam_sweep(entries):
    """Reach of the TCAM sweep, four cycles per entry."""
    return 4 * entries + 4


@pyuvm.test()
class TcamDeletePoisonedTest(ErrorTest):
    """Double-bit flip in the shadow bits that a delete writes invalid,
    marked by the sweep. A second delete writes the poisoned bits invalid
    and returns DONE, and a third finds them invalid and returns
    SLOT_EMPTY. The entry takes a rule again after the commit."""

    env_class = MarkEnv

    async def body(self):
        await self.setup_rules()
        entry = TCAM_ENTRY - TCAM_RULE_BASE
        expect_status(await self.run(insert_image(TCAM_ENTRY, entry_rule())), Status.DONE)
        await self.run_commit()
        await self.run_commit()
        self.start_traffic()
        await self.cycles(100)

        await self.inject(TABLE_TCAM, DOUBLE)
        flipped = await self.run(delete_image(TCAM_ENTRY))
        expect_status(flipped, Status.DONE)
        flipped.poisoned_entries = [entry]
        await self.wait_disarmed()
        await self.cycles(2 * tcam_sweep(self.tcam_entries) + 100)
        state = await self.expect_uncorrectable(TABLE_TCAM)
        assert state.uncorr_log & 0xFFFF == entry, \
            f"TCAM error address, entry {entry} expected, {state.describe()}"
        await self.clear_errors()

        expect_status(await self.run(delete_image(TCAM_ENTRY)), Status.DONE)
        expect_status(await self.run(delete_image(TCAM_ENTRY)), Status.SLOT_EMPTY)
        await self.run_commit()
        expect_status(await self.run(insert_image(TCAM_ENTRY, entry_rule(0x0E08))), Status.DONE)
        await self.commit_and_finish()


# ============================================================================
# Single-bit errors met by the engine
# ============================================================================

# Source boundaries and a rule over the upper intervals, so that the rule
# ends on boundary 65535 and keeps it in use
SOURCE_BOUNDARIES = (1, 6075, 65535)
UPPER_RULE_ID = 4
UPPER_RULE = Rule(priority=5, action=0x0604, src_port=(6075, 65534))
LOWER_RULE_ID = 5
LOWER_RULE = Rule(priority=6, action=0x0605, src_port=(1, 6074), protocol=(6, 0xFF))

# One check bit of the source count, a correctable flip
COUNT_CHECK_BIT = 0x04

SOURCE_PORTS = (0, 1, 2999, 3000, 6074, 6075, 30000, 65534, 65535)


def sample_headers():
    """Every sampled source port over TCP and UDP, and the entry rule's port."""
    out = []
    for sport in SOURCE_PORTS:
        for l4, dport in (("tcp", 80), ("udp", 9)):
            out.append(headers.ipv4(src="10.7.0.1", dst="12.0.0.1", l4=l4, sport=sport,
                                    dport=dport))
    return out


def count_address(bank):
    return (bank << 8) | (FIELD_SRC << 7) | COUNT_POSITION


class EngineReadTest(ErrorTest):
    """Flips armed with the engine idle, and probes that wait behind a
    commit. The engine starts no command until the resync has ended, and
    the repair port is held for the resync, so a probe pushed while the
    commit is busy starts before a flip of the resync can be repaired."""

    env_class = MarkEnv

    async def setup_list(self):
        await self.init()
        for value in SOURCE_BOUNDARIES:
            expect_status(await self.run(add_boundary_image(value, field_dst=False)),
                          Status.DONE)
        expect_status(await self.run(insert_image(UPPER_RULE_ID, UPPER_RULE)), Status.DONE)
        await self.run_commit()
        await self.run_commit()
        await self.clear_errors()

    async def setup_entry(self):
        await self.init()
        expect_status(await self.run(insert_image(TCAM_ENTRY, entry_rule())), Status.DONE)
        await self.run_commit()
        await self.run_commit()
        await self.clear_errors()

    async def behind_commit(self, table, mask, images):
        """Arm a flip, push a commit and the images right behind it, and
        return the commit and image records once all have completed."""
        await self.inject(table, mask)
        commit = await self.push(commit_image())
        records = [await self.push(image) for image in images]
        status = await self.host.read(Reg.STATUS)
        await self.drain_commands()
        expect_status(commit, Status.DONE)
        assert status & STATUS_EPOCH_BUSY, \
            f"commands pushed after the commit's resync had ended (STATUS {status:#x})"
        return commit, records

    async def expect_single(self, table, address):
        """Only a corrected error reported, logged at the given address."""
        await self.cycles(REPAIR_WINDOW)
        state = await self.error_state()
        text = state.describe()
        assert state.uncorrectable == 0, f"uncorrectable error counted, {text}"
        assert not log_valid(state.uncorr_log), f"ERR_UNCORR_LOG valid, {text}"
        assert state.corrected >= 1 and log_valid(state.corr_log) and \
            log_table(state.corr_log) == table, f"no corrected error of table {table}, {text}"
        assert state.corr_log & 0xFFFF == address, \
            f"corrected error address, {address:#05x} expected, {text}"
        return state

    async def finish(self):
        """Commit, then every sampled header against the model with nothing
        reported."""
        await self.clear_errors()
        await self.run_commit()
        await self.wait_idle()
        await self.send(sample_headers())
        await self.settle()
        await self.expect_clean()


def observed_status(record, state):
    return f"{status_name(record.completion.status)}, {state.describe()}"


@pyuvm.test()
class CountSingleRemoveTest(EngineReadTest):
    """Single-bit flip in the source count that a resync writes into the
    shadow bank, with the remove of boundary 65535 waiting behind the
    commit. The remove must answer as for the corrected list, with
    BOUNDARY_IN_USE, and only a corrected error of the count is reported."""

    async def body(self):
        await self.setup_list()
        commit, (remove,) = await self.behind_commit(
            TABLE_BOUNDARY, COUNT_CHECK_BIT, [remove_boundary_image(65535, field_dst=False)])
        state = await self.error_state()
        assert remove.completion.status == Status.BOUNDARY_IN_USE, \
            f"remove of 65535 behind the commit: {observed_status(remove, state)}"
        shadow = 1 - commit.completion.epoch % 2
        await self.expect_single(TABLE_BOUNDARY, count_address(shadow))
        expect_status(await self.run(remove_boundary_image(65535, field_dst=False)),
                      Status.BOUNDARY_IN_USE)
        await self.finish()


@pyuvm.test()
class CountSingleInsertTest(EngineReadTest):
    """As CountSingleRemoveTest with a tile insert over source ports 1 to
    6074 behind the commit, whose range translation reads the list. The
    insert must complete with DONE as for a clean list."""

    async def body(self):
        await self.setup_list()

        # The insert starts as the resync ends, but its range translation
        # follows the slot checks and can come after the repair. No later
        # write of the list takes an injection.
        commit, (insert,) = await self.behind_commit(
            TABLE_BOUNDARY, COUNT_CHECK_BIT, [insert_image(LOWER_RULE_ID, LOWER_RULE)])
        state = await self.error_state()
        assert insert.completion.status == Status.DONE, \
            f"insert behind the commit: {observed_status(insert, state)}"
        shadow = 1 - commit.completion.epoch % 2
        await self.expect_single(TABLE_BOUNDARY, count_address(shadow))
        await self.finish()


@pyuvm.test()
class TcamBitsSingleTest(EngineReadTest):
    """Single-bit flip in the shadow bits of a live TCAM entry, written by a
    modify action that waits behind a commit. A modify action on the entry
    must then return DONE and an insert SLOT_OCCUPIED, as with clean bits,
    both right behind the flipped write and behind a second commit whose
    resync copies it. Only corrected errors of the entry are reported."""

    async def body(self):
        await self.setup_entry()
        entry = TCAM_ENTRY - TCAM_RULE_BASE
        probes = ((modify_image(TCAM_ENTRY, 0x0E11), Status.DONE),
                  (insert_image(TCAM_ENTRY, entry_rule(0x0E12)), Status.SLOT_OCCUPIED))
        cases = [(probe, between) for between in ((), (commit_image(),)) for probe in probes]
        for index, ((probe_image, wanted), between) in enumerate(cases):
            # Commands run one at a time, so the probe reads the bits some
            # cycles after the flipped write and the repair can come first.
            # A commit between them holds the repair for its resync.
            await self.run_commit()
            images = [modify_image(TCAM_ENTRY, 0x0E21 + index), *between, probe_image]
            _, records = await self.behind_commit(TABLE_TCAM, SINGLE, images)
            state = await self.error_state()
            expect_status(records[0], Status.DONE)
            probe = records[-1]
            assert probe.completion.status == wanted, \
                f"case {index}, {wanted.name} expected: {observed_status(probe, state)}"
            await self.expect_single(TABLE_TCAM, entry)
            await self.clear_errors()
        await self.finish()


@pyuvm.test()
class TcamBitsSingleProbeTest(EngineReadTest):
    """Single-bit flip in the bank bits of a TCAM entry, made active by a
    commit whose resync holds the repair, with the probe right behind the
    resync. A read and clear of the live entry returns DONE with both
    generations, a delete returns DONE and keeps the generation, and for
    bits written invalid a delete returns SLOT_EMPTY and an insert DONE.
    Only corrected errors of the entry are reported."""

    async def probe(self, images):
        """Flip the first image's write and commit it, then run the other
        images. Returns their records and the error registers."""
        _, records = await self.behind_commit(TABLE_TCAM, SINGLE,
                                              [images[0], commit_image(), *images[1:]])
        expect_status(records[0], Status.DONE)
        expect_status(records[1], Status.DONE)
        state = await self.error_state()
        self.logger.info(f"single-bit TCAM bits behind a commit: {state.describe()}")
        return records[2:], state

    async def expect_repaired(self):
        await self.expect_single(TABLE_TCAM, TCAM_ENTRY - TCAM_RULE_BASE)
        await self.clear_errors()

    async def body(self):
        await self.setup_entry()

        # Live entry of generation 1 in both banks
        (read,), state = await self.probe([modify_image(TCAM_ENTRY, 0x0E31),
                                           counters_image(TCAM_ENTRY)])
        seen = (read.completion.status, read.completion.gen_active, read.completion.gen_shadow)
        assert seen == (Status.DONE, 1, 1), \
            f"read and clear, DONE with generations 1 1 expected: " \
            f"{observed_status(read, state)}, generations {seen[1]} {seen[2]}"
        await self.expect_repaired()

        (deleted,), state = await self.probe([modify_image(TCAM_ENTRY, 0x0E32),
                                              delete_image(TCAM_ENTRY)])
        assert deleted.completion.status == Status.DONE, \
            f"delete of the live entry: {observed_status(deleted, state)}"
        await self.expect_repaired()
        read = await self.run(counters_image(TCAM_ENTRY))
        expect_status(read, Status.DONE)
        assert read.completion.gen_shadow == 1, "delete did not keep the counter generation"

        # Invalid bits
        await self.run_commit()
        expect_status(await self.run(insert_image(TCAM_ENTRY, entry_rule(0x0E33))), Status.DONE)
        (again, inserted), state = await self.probe([
            delete_image(TCAM_ENTRY), delete_image(TCAM_ENTRY),
            insert_image(TCAM_ENTRY, entry_rule(0x0E34))])
        seen = [status_name(record.completion.status) for record in (again, inserted)]
        assert seen == ["SLOT_EMPTY", "DONE"], \
            f"delete and insert of the invalid entry: {seen}, {state.describe()}"
        await self.expect_repaired()
        await self.finish()


@pyuvm.test()
class ProfileSingleCommandsTest(EngineReadTest):
    """Single-bit flip in the shadow profile of tile 0, which stays in the
    word while the scrubber is off. Boundary commands, inserts and a delete,
    each of which checks the profile, complete as with a clean word, and
    after the commit every result is exact with no uncorrectable error."""

    async def body(self):
        await self.init()
        await self.inject(TABLE_PROFILE, SINGLE)
        expect_status(await self.run(profile_image(0, PROFILE_IPV4)), Status.DONE)
        await self.wait_disarmed()

        probes = [(add_boundary_image(value, field_dst=False), "DONE")
                  for value in SOURCE_BOUNDARIES]
        probes += [(insert_image(UPPER_RULE_ID, UPPER_RULE), "DONE"),
                   (remove_boundary_image(65535, field_dst=False), "BOUNDARY_IN_USE"),
                   (remove_boundary_image(1, field_dst=False), "DONE"),
                   (delete_image(UPPER_RULE_ID), "DONE"),
                   (insert_image(UPPER_RULE_ID, UPPER_RULE), "DONE")]
        seen = []
        for image, _ in probes:
            record = await self.run(image)
            seen.append(status_name(record.completion.status))
        state = await self.error_state()
        wanted = [status for _, status in probes]
        assert seen == wanted, f"statuses {seen}, expected {wanted}, {state.describe()}"
        assert state.uncorrectable == 0 and not log_valid(state.uncorr_log), \
            f"uncorrectable error reported, {state.describe()}"
        assert state.corrected >= 1 and log_valid(state.corr_log) and \
            log_table(state.corr_log) == TABLE_PROFILE, \
            f"no corrected profile error, {state.describe()}"

        await self.run_commit()
        await self.wait_idle()
        await self.send(sample_headers())
        await self.settle()
        state = await self.error_state()
        assert state.uncorrectable == 0 and not log_valid(state.uncorr_log), \
            f"uncorrectable error after the commit, {state.describe()}"


# ============================================================================
# Uncorrectable errors met by the engine
# ============================================================================

@pyuvm.test()
class BoundaryMarkedRefusalTest(EngineReadTest):
    """Double-bit flip in boundary 3000 added to the source list, marked by
    the sweep in the shadow bank. A remove on the list and an insert whose
    range translation reads it return UNCORRECTABLE, and the error is
    logged and counted. The restore of the lost value ends both."""

    async def body(self):
        await self.setup_list()
        await self.inject(TABLE_BOUNDARY, DOUBLE)
        added = await self.run(add_boundary_image(3000, field_dst=False))
        expect_status(added, Status.DONE)
        added.lost_boundaries = [(FIELD_SRC, 1)]
        await self.wait_disarmed()
        await self.cycles(SWEEP_PERIOD + 200)

        for image in (remove_boundary_image(65535, field_dst=False),
                      insert_image(LOWER_RULE_ID, LOWER_RULE)):
            expect_status(await self.run(image), Status.UNCORRECTABLE)
        state = await self.expect_uncorrectable(TABLE_BOUNDARY)
        assert (boundary_field(state.uncorr_log), boundary_position(state.uncorr_log)) == \
            (FIELD_SRC, 1), f"boundary error address, {state.describe()}"

        expect_status(await self.run(restore_boundary_image(3000, 1, field_dst=False)),
                      Status.DONE)
        expect_status(await self.run(remove_boundary_image(65535, field_dst=False)),
                      Status.BOUNDARY_IN_USE)
        expect_status(await self.run(insert_image(LOWER_RULE_ID, LOWER_RULE)), Status.DONE)
        await self.finish()


@pyuvm.test()
class TcamBitsDoubleTest(EngineReadTest):
    """As TcamBitsSingleTest with a double-bit flip. The modify action right
    behind the flipped one and a later insert return UNCORRECTABLE, and the
    error is logged and counted. A delete writes the bits invalid, and the
    entry takes a rule again after the commit."""

    async def body(self):
        await self.setup_entry()
        entry = TCAM_ENTRY - TCAM_RULE_BASE
        _, (flipped, probe) = await self.behind_commit(
            TABLE_TCAM, DOUBLE, [modify_image(TCAM_ENTRY, 0x0E21),
                                 modify_image(TCAM_ENTRY, 0x0E22)])
        expect_status(flipped, Status.DONE)
        probe.notes.append(NOTE_MAY_REFUSE)
        expect_status(probe, Status.UNCORRECTABLE)
        refused = await self.run(insert_image(TCAM_ENTRY, entry_rule(0x0E23)))
        refused.notes.append(NOTE_MAY_REFUSE)
        expect_status(refused, Status.UNCORRECTABLE)
        state = await self.expect_uncorrectable(TABLE_TCAM)
        assert state.uncorr_log & 0xFFFF == entry, \
            f"TCAM error address, entry {entry} expected, {state.describe()}"

        expect_status(await self.run(delete_image(TCAM_ENTRY)), Status.DONE)
        await self.run_commit()
        expect_status(await self.run(insert_image(TCAM_ENTRY, entry_rule(0x0E24))), Status.DONE)
        await self.finish()


@pyuvm.test()
class TcamDeleteBothBanksTest(EngineReadTest):
    """Double-bit flip in the shadow bits of a live TCAM entry, marked by the
    sweep and committed, so that the resync copies the bits with their mark
    into the other bank. A delete writes the shadow bits zero and returns
    DONE. With the active bank alone poisoned a second delete returns
    SLOT_EMPTY, and an insert, a modify action and a read and clear are
    refused. The commit makes the zero bits active, the entry takes a rule
    again, and a delete of it after its deletion was committed returns
    SLOT_EMPTY. No header is sent while a poisoned bank is active."""

    async def body(self):
        await self.setup_entry()
        await self.inject(TABLE_TCAM, DOUBLE)
        flipped = await self.run(modify_image(TCAM_ENTRY, 0x0E41))
        expect_status(flipped, Status.DONE)
        flipped.poisoned_entries = [TCAM_ENTRY - TCAM_RULE_BASE]
        await self.wait_disarmed()
        await self.cycles(2 * tcam_sweep(self.tcam_entries) + 100)
        await self.expect_uncorrectable(TABLE_TCAM)
        await self.run_commit()
        await self.wait_idle()

        seen = []
        for _ in range(2):
            record = await self.run(delete_image(TCAM_ENTRY))
            seen.append(status_name(record.completion.status))
        for image in (insert_image(TCAM_ENTRY, entry_rule(0x0E42)),
                      modify_image(TCAM_ENTRY, 0x0E43), counters_image(TCAM_ENTRY)):
            record = await self.run(image)
            record.notes.append(NOTE_MAY_REFUSE)
            seen.append(status_name(record.completion.status))
        wanted = ["DONE", "SLOT_EMPTY", "UNCORRECTABLE", "UNCORRECTABLE", "UNCORRECTABLE"]
        assert seen == wanted, f"delete, delete, insert, modify, read and clear: {seen}, " \
                               f"expected {wanted}"

        await self.run_commit()
        read = await self.run(counters_image(TCAM_ENTRY))
        expect_status(read, Status.DONE)
        assert (read.completion.gen_active, read.completion.gen_shadow) == (0, 0), \
            "poisoned bits not written zero by the delete"
        expect_status(await self.run(insert_image(TCAM_ENTRY, entry_rule(0x0E44))), Status.DONE)
        await self.run_commit()
        expect_status(await self.run(delete_image(TCAM_ENTRY)), Status.DONE)
        await self.run_commit()
        expect_status(await self.run(delete_image(TCAM_ENTRY)), Status.SLOT_EMPTY)
        await self.finish()

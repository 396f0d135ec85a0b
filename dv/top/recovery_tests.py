# ============================================================================
# recovery_tests.py : flop-table recovery and rebuild bounds at the top
# ============================================================================

import ipaddress
import random

import pyuvm

from env import headers
from env.commands import (
    COUNT_POSITION, DEFAULT_RULE, FIELD_SRC, PROFILE_DISABLED, PROFILE_IPV4, PROFILE_IPV6, Op,
    Reg, Rule, Status, add_boundary_image, ipv4_address, prefix,
    commit_image, counters_image, delete_image, insert_image, modify_image, profile_image,
    remove_boundary_image, restore_boundary_image, simple_image, tcam_rule)
from env.model import TILE_CHUNKS, ErrorWindow, reads_chunk_words, rule_chunk_words
from env.tb import TopTest
from env.scoreboard import (
    NOTE_BAD_IMAGE, NOTE_BAD_METADATA, NOTE_MAY_REFUSE, NOTE_METADATA_REBUILT)
from error_tests import (
    DOUBLE, METADATA_HELD_LIMIT, REPAIR_WINDOW, SINGLE, SWEEP_PERIOD, TABLE_BOUNDARY,
    TABLE_CMD_QUEUE, TABLE_PROFILE, TABLE_SLOT_MASTER, REG_SCRUB_CONTROL, ScrubTest,
    scrub_pass_limit,
    TABLE_CHUNK_E, TABLE_CHUNK_L, TABLE_LANE_META, TABLE_TCAM, ErrorTest, RecoveryEnv,
    BACKGROUND_RULES, background_header, boundary_field, boundary_position, check_tile_address, exact_header,
    exact_rule, expect_status, inject_word, log_table, log_valid, matches_rule,
    near_miss_header)

INJECT_BOTH_COPIES = 1 << 2

# TCAM sweep reach at the test's 16 entries, four cycles per entry
TCAM_SWEEP = 4 * 16 + 4

COMMIT_LIMIT = 330

# Master sweep pass with no update, the rebuild's write bound after it
# starts, and the polling of ERR_COUNTS on top
MASTER_SWEEP_PASS = 512
MASTER_REBUILD_LIMIT = 32
POLL_MARGIN = 16
IDLE_REBUILD_LIMIT = 800
STREAM_DEPTH = 4
RESTART_SHARE = 0.75


# ============================================================================
# Chunk table bad in both copies
# ============================================================================

@pyuvm.test()
class ChunkBothCopiesTest(ErrorTest):
    """Double-bit error in both copies of the chunk words the exact rule's
    insert writes in tile 0. Headers that read the words get the error
    result, an insert over them is refused, and a profile command that
    rewrites the tile ends both."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.wait_idle()
        armed = self.accepted()
        word = inject_word(TABLE_CHUNK_L, DOUBLE, tile=0) | INJECT_BOTH_COPIES
        await self.host.write(Reg.ERR_INJECT, word)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        first = await self.run_commit()
        await self.cycles(800)

        state = await self.error_state()
        text = state.describe()
        assert log_valid(state.uncorr_log) and \
            log_table(state.uncorr_log) in (TABLE_CHUNK_L, TABLE_CHUNK_E), \
            "no uncorrectable chunk-table error logged, " + text
        check_tile_address(state.uncorr_log, log_table(state.uncorr_log), self.chunk_values())
        refused = await self.run(insert_image(10, exact_rule(action=0x5A03, priority=3,
                                                             protocol=6)))
        refused.notes.append(NOTE_MAY_REFUSE)
        expect_status(refused, Status.UNCORRECTABLE)

        expect_status(await self.run(profile_image(0, PROFILE_IPV4)), Status.DONE)
        repaired = await self.run_commit()
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        self.add_window(ErrorWindow("chunk word bad in both copies", armed, repaired - 1,
                                    depends=self.touched()))
        self.add_window(ErrorWindow("chunk word bad in both copies, read by the rule", first,
                                    repaired - 1, depends=matches_rule(exact_rule()),
                                    certain=True))

        await self.clear_errors()
        await self.send([exact_header() for _ in range(10)] +
                        [near_miss_header(random.Random(n)) for n in range(10)])
        await self.settle()
        await self.expect_clean()

    def touched(self):
        return reads_chunk_words(rule_chunk_words(exact_rule(), self.shadow_bank()))


# ============================================================================
# Poisoned TCAM content
# ============================================================================

TCAM_ENTRY = 3072 + 5
TCAM_RULE = tcam_rule(2, 0x0500, dst_port=(9, 0xFFFF), protocol=(17, 0xFF))


@pyuvm.test()
class TcamContentRecoveryTest(ErrorTest):
    """Double-bit error in the content of a TCAM entry valid in both banks,
    poisoned by the sweep. Every header gets the error result until a delete
    and a commit make the entry invalid in the active bank, and the entry
    takes a new rule after the resync."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        armed = await self.inject(TABLE_TCAM, DOUBLE)
        insert = await self.push(insert_image(TCAM_ENTRY, TCAM_RULE))
        commit = await self.push(commit_image())
        await self.drain_commands()
        expect_status(insert, Status.DONE)
        expect_status(commit, Status.DONE)
        await self.wait_idle()
        await self.cycles(2 * TCAM_SWEEP + 200)
        await self.expect_uncorrectable(TABLE_TCAM)

        poisoned_until = self.clock.cycle
        delete = await self.run(delete_image(TCAM_ENTRY))
        expect_status(delete, Status.DONE)
        recovered = await self.run_commit()
        await self.wait_idle()
        await self.cycles(200)
        rewrite = await self.run(insert_image(TCAM_ENTRY, TCAM_RULE))
        expect_status(rewrite, Status.DONE)
        await self.run_commit()
        await self.wait_idle()
        await self.clear_errors()
        await self.cycles(400)
        await self.stop_traffic()
        await self.settle()
        await self.expect_clean()

        self.add_window(ErrorWindow("poisoned TCAM content", armed, recovered - 1))
        self.add_window(ErrorWindow("poisoned TCAM content", commit.pop_cycle + COMMIT_LIMIT +
                                    TCAM_SWEEP, poisoned_until, certain=True, by_cycle=True))
        late = [accepted.seq for accepted, observed in self.results()
                if observed.result.error and accepted.seq >= recovered]
        assert not late, (f"{len(late)} error results after the commit that made the entry "
                          f"invalid in the active bank, the first for header {late[0]}")


@pyuvm.test()
class TcamBankBitsRecoveryTest(ErrorTest):
    """Double-bit error in the shadow bank bits of a live TCAM entry, written
    by a modify action and marked by the sweep. A modify and an insert on the
    entry are refused, a delete writes the bits invalid and succeeds, and
    after the commit the entry takes a new rule. No header sees the shadow
    bits, so every result stays exact."""

    async def body(self):
        await self.setup_rules()
        expect_status(await self.run(insert_image(TCAM_ENTRY, TCAM_RULE)), Status.DONE)
        await self.run_commit()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.inject(TABLE_TCAM, DOUBLE)
        expect_status(await self.run(modify_image(TCAM_ENTRY, 0x0501)), Status.DONE)
        await self.wait_disarmed()
        await self.cycles(2 * TCAM_SWEEP + 100)
        await self.expect_uncorrectable(TABLE_TCAM)

        for image in (modify_image(TCAM_ENTRY, 0x0502), insert_image(TCAM_ENTRY, TCAM_RULE)):
            record = await self.run(image)
            record.notes.append(NOTE_MAY_REFUSE)
            expect_status(record, Status.UNCORRECTABLE)
        expect_status(await self.run(delete_image(TCAM_ENTRY)), Status.DONE)
        await self.run_commit()
        await self.wait_idle()
        await self.clear_errors()
        expect_status(await self.run(insert_image(TCAM_ENTRY, TCAM_RULE)), Status.DONE)
        await self.commit_and_finish()


# ============================================================================
# Slot-record master rebuild
# ============================================================================

@pyuvm.test()
class MasterRebuildMatchingTest(ErrorTest):
    """Double-bit error in the master slot record of the exact rule, under
    saturated input in which every header matches in tile 0 through a
    catch-all rule. The sweep finds the record and the rebuild from the
    lookup copy must still be written within the sweep pass and the
    rebuild bound, after which a modify action on the slot succeeds."""

    async def body(self):
        await self.setup_rules()
        catch_all = Rule(priority=60, action=0x0C01)
        expect_status(await self.run(insert_image(20, catch_all)), Status.DONE)
        await self.run_commit()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.inject(TABLE_SLOT_MASTER, DOUBLE)
        record = await self.run(insert_image(9, exact_rule()))
        expect_status(record, Status.DONE)
        await self.wait_disarmed()

        start = record.pop_cycle
        limit = MASTER_SWEEP_PASS + MASTER_REBUILD_LIMIT + POLL_MARGIN
        while not await self.host.read(Reg.ERR_COUNTS) & 0xFFFF:
            assert self.clock.cycle - start <= 4 * limit, \
                f"master record not rebuilt {4 * limit} cycles after the insert"
        rebuilt = self.clock.cycle - start
        self.logger.info(f"MEASURED master rebuild under matching saturated input: logged "
                         f"{rebuilt} cycles after the insert completion (limit {limit})")
        assert rebuilt <= limit, f"master record rebuilt {rebuilt} cycles after the insert"
        await self.expect_corrected(TABLE_SLOT_MASTER)

        expect_status(await self.run(modify_image(9, 0x5A07)), Status.DONE)
        await self.run_commit()
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()


# ============================================================================
# Poisoned profile restored by the scrubber
# ============================================================================

@pyuvm.test()
class ProfileRestoreTest(ScrubTest):
    """Double-bit flip in the shadow profile of tile 0 written by a resync,
    so not written since it. The profile step of the scrubber restores it
    from the active bank, and the next commit and an insert into the tile
    then report nothing and change no result."""

    async def body(self):
        await self.setup_rules()
        await self.inject(TABLE_PROFILE, DOUBLE)
        await self.run_commit()
        await self.wait_disarmed()
        await self.wait_idle()
        state = await self.error_state()
        assert log_valid(state.uncorr_log) and log_table(state.uncorr_log) == TABLE_PROFILE, \
            f"no uncorrectable profile logged after the resync, {state.describe()}"

        await self.enable_scrubber()
        limit = scrub_pass_limit(self.num_tiles, self.tcam_entries)
        await self.wait_passes(1, 2 * limit + 200)
        await self.host.write(REG_SCRUB_CONTROL, 0)
        await self.clear_errors()
        self.start_traffic()
        await self.run_commit()
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.commit_and_finish()


# ============================================================================
# Poisoned port boundaries
# ============================================================================

class BoundaryRecoveryTest(ErrorTest):
    env_class = RecoveryEnv

    async def arm_resync(self, mask):
        """Arm a boundary injection for the next resync, which writes the
        count of the source list in the shadow bank."""
        await self.inject(TABLE_BOUNDARY, mask)

    def check_count_address(self, log, state):
        assert log_valid(log) and log_table(log) == TABLE_BOUNDARY and \
            (boundary_field(log), boundary_position(log)) == (FIELD_SRC, COUNT_POSITION), \
            f"no error logged for the count of the source list, {state.describe()}"


@pyuvm.test()
class BoundaryShadowRestoreTest(BoundaryRecoveryTest):
    """Double-bit error in the count of the source list of the shadow bank,
    written by a resync and so not written since it: the repair restores it
    from the active bank without a command. The next commit makes it live
    with no error result, and a boundary command on the list succeeds."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.arm_resync(DOUBLE)
        await self.run_commit()
        await self.wait_disarmed()
        await self.wait_idle()
        await self.cycles(SWEEP_PERIOD)
        state = await self.error_state()
        log = state.corr_log if log_valid(state.corr_log) else state.uncorr_log
        self.check_count_address(log, state)

        await self.run_commit()
        await self.cycles(300)
        await self.clear_errors()
        expect_status(await self.run(add_boundary_image(3000, field_dst=False)), Status.DONE)
        await self.commit_and_finish()


@pyuvm.test()
class BoundaryActiveRestoreTest(BoundaryRecoveryTest):
    """Double-bit error in the count of the source list, written by the
    resync of a commit that a second commit follows at once, so the second
    flip can make the record active before the repair. Either bank is
    restored from the other without a command, and error results last at
    most the repair window."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.arm_resync(DOUBLE)
        first = await self.push(commit_image())
        second = await self.push(commit_image())
        await self.drain_commands()
        expect_status(first, Status.DONE)
        expect_status(second, Status.DONE)
        await self.wait_disarmed()
        await self.wait_idle()
        self.add_window(ErrorWindow("count restored from the other bank", first.push_cycle,
                                    second.pop_cycle + COMMIT_LIMIT + REPAIR_WINDOW,
                                    by_cycle=True))
        await self.cycles(SWEEP_PERIOD)
        state = await self.error_state()
        log = state.corr_log if log_valid(state.corr_log) else state.uncorr_log
        self.check_count_address(log, state)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()

        cycles = self.error_cycles(first.push_cycle)
        span = cycles[-1] - cycles[0] + 1 if cycles else 0
        self.logger.info(f"MEASURED count restore: error results over {span} cycles "
                         f"({len(cycles)} headers, limit {REPAIR_WINDOW}). With none, the "
                         f"record was restored while its bank was still the shadow bank.")
        assert span <= REPAIR_WINDOW, f"count error results over {span} cycles"


@pyuvm.test()
class BoundaryMarkedRepairTest(BoundaryRecoveryTest):
    """A poisoned boundary of the source list, committed, so both banks hold
    it marked and every header gets the error result. A single-bit error that
    the next resync writes into the count of the same list is still repaired
    within the window. A restore out of order or at an unmarked position is
    refused, and the restore of the lost value and a commit end the error
    results."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        await self.inject(TABLE_BOUNDARY, DOUBLE)
        added = await self.run(add_boundary_image(3000, field_dst=False))
        expect_status(added, Status.DONE)
        added.lost_boundaries = [(FIELD_SRC, 2)]
        await self.wait_disarmed()
        await self.cycles(SWEEP_PERIOD + 200)
        first = await self.run_commit()
        await self.wait_idle()
        await self.cycles(100)
        await self.clear_errors()

        await self.arm_resync(SINGLE)
        second = await self.run(commit_image())
        expect_status(second, Status.DONE)
        start = second.pop_cycle
        limit = COMMIT_LIMIT + REPAIR_WINDOW
        while not await self.host.read(Reg.ERR_COUNTS) & 0xFFFF:
            assert self.clock.cycle - start <= limit + SWEEP_PERIOD, \
                f"single-bit count error not corrected {limit + SWEEP_PERIOD} cycles " \
                f"after the commit completion, beside a marked boundary"
        corrected = self.clock.cycle - start
        self.logger.info(f"MEASURED single-bit repair beside a marked boundary: corrected "
                         f"{corrected} cycles after the commit completion (limit {limit})")
        assert corrected <= limit, f"corrected {corrected} cycles after the commit completion"
        state = await self.error_state()
        self.check_count_address(state.corr_log, state)

        for image, status in ((restore_boundary_image(500, 2, field_dst=False),
                               Status.OUT_OF_ORDER),
                              (restore_boundary_image(1001, 1, field_dst=False),
                               Status.BOUNDARY_PRESENT),
                              (restore_boundary_image(3000, 2, field_dst=False), Status.DONE)):
            expect_status(await self.run(image), status)
        recovered = await self.run_commit()
        await self.wait_idle()
        await self.cycles(300)
        await self.clear_errors()
        expect_status(await self.run(remove_boundary_image(3000, field_dst=False)), Status.DONE)
        await self.commit_and_finish()
        self.add_window(ErrorWindow("marked boundary", first, recovered - 1, certain=True))


# ============================================================================
# Lane metadata rebuild
# ============================================================================

class MetadataRebuildTest(ErrorTest):

    async def hold_word(self, rule_id, rule, refused_id):
        """Insert a rule whose metadata write-back takes a double-bit flip,
        then have a second insert on the tile load the word, which the lane
        holds for the rebuild. Returns the refused record."""
        await self.inject(TABLE_LANE_META, DOUBLE, tile=0)
        record = await self.run(insert_image(rule_id, rule))
        expect_status(record, Status.DONE)
        record.notes.append(NOTE_BAD_METADATA)
        await self.wait_disarmed()
        await self.clear_errors()
        refused = await self.run(insert_image(refused_id, exact_rule(
            action=0x5A20 + refused_id, priority=20, dst="20.4.6.1")))
        expect_status(refused, Status.UNCORRECTABLE)
        return refused

    async def rebuilt(self):
        return await self.host.read(Reg.ERR_COUNTS) & 0xFFFF

    async def wait_rebuilt(self, start, limit):
        while not await self.rebuilt():
            assert self.clock.cycle - start <= limit, \
                f"no rebuild logged {limit} cycles after cycle {start}"
        return self.clock.cycle

    async def check_rebuilt(self):
        state = await self.error_state()
        assert log_valid(state.corr_log) and log_table(state.corr_log) == TABLE_LANE_META and \
            state.corrected == TILE_CHUNKS, \
            f"rebuild of {TILE_CHUNKS} lanes not logged, {state.describe()}"
        await self.clear_errors()


@pyuvm.test()
class MetadataSaturatedBoundTest(MetadataRebuildTest):
    """A held lane metadata word under saturated input and a stream of
    commands on another tile that keeps the queue full: the engine stops
    taking commands after 1,024 cycles and the word is rebuilt within 3,324
    cycles of being held, plus the rest of the command then running."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0,))
        await self.cycles(100)
        refused = await self.hold_word(9, exact_rule(), 10)
        start = refused.push_cycle

        # Modify stream on tile 1, kept a few commands deep
        longest = 0
        action = 0x0100
        rebuilt = None
        while rebuilt is None:
            while len(self.host.pending) < STREAM_DEPTH:
                action += 1
                await self.push(modify_image(256 + 3, action))
            if await self.host.completion_level():
                record = self.host.pending[0]
                await self.host.pop(self.accepted)
                longest = max(longest, record.pop_cycle - record.push_cycle)
            if await self.rebuilt():
                rebuilt = self.clock.cycle
            assert self.clock.cycle - start <= 2 * METADATA_HELD_LIMIT, \
                f"no rebuild logged {2 * METADATA_HELD_LIMIT} cycles after the word was held"
        await self.drain_commands()
        limit = METADATA_HELD_LIMIT + longest
        self.logger.info(f"MEASURED lane metadata rebuild under saturated input and a command "
                         f"stream: logged {rebuilt - start} cycles after the refused insert was "
                         f"pushed (limit {METADATA_HELD_LIMIT} plus {longest} for the running "
                         f"command)")
        assert rebuilt - start <= limit, f"rebuild logged {rebuilt - start} cycles after the " \
                                         f"word was held, limit {limit}"
        await self.check_rebuilt()

        record = await self.run(insert_image(11, exact_rule(action=0x5A05, priority=5,
                                                            dst="20.4.5.8")))
        record.notes.append(NOTE_METADATA_REBUILT)
        expect_status(record, Status.DONE)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()


class MetadataRestartTest(MetadataRebuildTest):
    """A held word is first rebuilt undisturbed without traffic, which gives
    the rebuild time. A second held word is then interrupted three quarters
    of the way by the command under test. A command that restarts the
    rebuild leaves it at least half a rebuild to run after its completion,
    and a command that keeps the progress leaves it less."""

    restarts = True

    def interrupt(self):
        raise NotImplementedError

    async def prepare(self):
        pass

    async def body(self):
        await self.setup_rules()
        await self.prepare()
        refused = await self.hold_word(9, exact_rule(), 10)
        rebuilt = await self.wait_rebuilt(refused.pop_cycle, METADATA_HELD_LIMIT)
        duration = rebuilt - refused.pop_cycle
        assert duration <= IDLE_REBUILD_LIMIT + POLL_MARGIN, \
            f"rebuild without traffic logged after {duration} cycles"
        await self.check_rebuilt()
        record = await self.run(insert_image(11, exact_rule(action=0x5A05, priority=5,
                                                            dst="20.4.5.8")))
        record.notes.append(NOTE_METADATA_REBUILT)
        expect_status(record, Status.DONE)

        refused = await self.hold_word(12, exact_rule(action=0x5A06, priority=6,
                                                      dst="20.4.5.9"), 10)
        await self.cycles(max(0, int(RESTART_SHARE * duration) -
                              (self.clock.cycle - refused.pop_cycle)))
        assert not await self.rebuilt(), \
            f"second rebuild ended before three quarters of the first ({duration} cycles)"
        command = await self.run(self.interrupt())
        expect_status(command, Status.DONE)
        rebuilt = await self.wait_rebuilt(command.pop_cycle, METADATA_HELD_LIMIT)
        rest = rebuilt - command.pop_cycle
        self.logger.info(f"MEASURED lane metadata rebuild: {duration} cycles undisturbed, "
                         f"{rest} cycles after the completion of "
                         f"{type(self).__name__.removeprefix('MetadataRestart')}")
        if self.restarts:
            assert rest >= duration // 2, \
                f"rebuild ended {rest} cycles after a restarting command, a full rebuild " \
                f"takes {duration}"
        else:
            assert rest < duration // 2, \
                f"rebuild ended {rest} cycles after a command that keeps its progress, a full " \
                f"rebuild takes {duration}"
        await self.check_rebuilt()

        record = await self.run(delete_image(12))
        record.notes.append(NOTE_METADATA_REBUILT)
        expect_status(record, Status.DONE)
        await self.run_commit()
        await self.send([exact_header() for _ in range(10)] +
                        [background_header(random.Random(n)) for n in range(10)])
        await self.settle()


@pyuvm.test()
class MetadataRestartCommitTest(MetadataRestartTest):
    """Commit during a paused rebuild restarts it."""

    def interrupt(self):
        return commit_image()


@pyuvm.test()
class MetadataRestartAddBoundaryTest(MetadataRestartTest):
    """Boundary insert, which writes the port chunks of every tile, restarts
    a paused rebuild."""

    def interrupt(self):
        return add_boundary_image(3000, field_dst=False)


@pyuvm.test()
class MetadataRestartRemoveBoundaryTest(MetadataRestartTest):
    """Removal of a boundary that no rule uses restarts a paused rebuild."""

    async def prepare(self):
        expect_status(await self.run(add_boundary_image(3000, field_dst=False)), Status.DONE)

    def interrupt(self):
        return remove_boundary_image(3000, field_dst=False)


@pyuvm.test()
class MetadataRestartOtherTileTest(MetadataRestartTest):
    """Insert into another tile keeps the progress of a paused rebuild."""

    restarts = False

    def interrupt(self):
        return insert_image(256 + 20, exact_rule(action=0x5A30, priority=30, dst="20.4.7.1"))


# ============================================================================
# Refused commands
# ============================================================================

class BadImageTest(ErrorTest):
    """Double-bit error in the queued image of each command in turn: each is
    refused with UNCORRECTABLE and changes nothing, and the engine is idle
    again after it."""

    def images(self):
        raise NotImplementedError

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        for image in self.images():
            await self.inject(TABLE_CMD_QUEUE, DOUBLE)
            record = await self.run(image)
            record.notes.append(NOTE_BAD_IMAGE)
            await self.wait_disarmed(limit=200)
            expect_status(record, Status.UNCORRECTABLE)
        await self.wait_idle()
        await self.expect_uncorrectable(TABLE_CMD_QUEUE)
        await self.clear_errors()
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()


@pyuvm.test()
class BadImageEveryOpcodeTest(BadImageTest):
    """Every opcode but the commit, which has a test of its own."""

    def images(self):
        images = [insert_image(9, exact_rule()), delete_image(256 + 3),
                  modify_image(256 + 4, 0x0207), add_boundary_image(3000, field_dst=False),
                  remove_boundary_image(1001, field_dst=False), profile_image(1, PROFILE_IPV4),
                  counters_image(256 + 3), restore_boundary_image(3000, 2, field_dst=False)]
        assert sorted(image[0] & 0xF for image in images) == \
            sorted(int(op) for op in Op if op != Op.COMMIT)
        return images


@pyuvm.test()
class BadCommitImageTest(BadImageTest):
    """A commit refused for its image, which must leave the engine idle."""

    def images(self):
        return [commit_image()]


@pyuvm.test()
class MalformedEveryOpcodeTest(ErrorTest):
    """Every opcode that can return MALFORMED, given a rule ID, value, tile
    or reserved bits that the interface refuses, and opcodes 0 and 10."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        images = [insert_image(3000, exact_rule()), delete_image(DEFAULT_RULE),
                  modify_image(3000, 0x0207), add_boundary_image(0, field_dst=True),
                  profile_image(self.num_tiles + 2, PROFILE_IPV4), counters_image(3000),
                  simple_image(Op.RESTORE_BOUNDARY, word1=3000 | 2 << 16 | 1 << 23),
                  restore_boundary_image(200, COUNT_POSITION, field_dst=False),
                  simple_image(0), simple_image(10)]
        for image in images:
            expect_status(await self.run(image), Status.MALFORMED)
        await self.commit_and_finish()


@pyuvm.test()
class CommandStatusesTest(ErrorTest):
    """A command refused with each status that a tile, TCAM or boundary
    command can return besides the error statuses and the full boundary
    list, which BoundaryListFullTest reaches, under traffic."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        tcam_id, tcam = BACKGROUND_RULES[2]
        cases = [
            (insert_image(*BACKGROUND_RULES[0]), Status.SLOT_OCCUPIED),
            (insert_image(9, Rule(priority=4, action=0x5A01, src_port=(1000, 1500))),
             Status.RANGE_NOT_ON_BOUNDARIES),
            (delete_image(tcam_id), Status.DONE),
            (insert_image(tcam_id, tcam), Status.TCAM_ENTRY_BUSY),
            (delete_image(5), Status.SLOT_EMPTY),
            (modify_image(6, 0x0207), Status.SLOT_EMPTY),
            (add_boundary_image(1000, field_dst=False), Status.BOUNDARY_PRESENT),
            (remove_boundary_image(1500, field_dst=False), Status.BOUNDARY_ABSENT),
            (insert_image(9, exact_rule()), Status.DONE),
            (remove_boundary_image(1001, field_dst=False), Status.BOUNDARY_IN_USE),
            (profile_image(1, PROFILE_IPV6), Status.GANG_NOT_ALIGNED),
            (counters_image(BACKGROUND_RULES[0][0]), Status.DONE),
        ]
        for image, status in cases:
            expect_status(await self.run(image), status)
        await self.run_commit()
        await self.cycles(300)
        await self.stop_traffic()
        await self.settle()


# ============================================================================
# Header kinds and profiles
# ============================================================================

V6_PREFIX = ((1 << 48) - 1) << 80


def v6(text):
    return int(ipaddress.IPv6Address(text))


def ipv4_kinds(src):
    """Plain, non-first fragment and truncated IPv4 headers from one source.
    The truncated one ends two bytes into its TCP header."""
    return [headers.ipv4(src=src, name="ipv4"),
            headers.ipv4(src=src, frag_offset=10, name="ipv4_fragment"),
            headers.ipv4(src=src, n=14 + 20 + 2, name="truncated")]


def ipv6_kinds(src):
    return [headers.ipv6(src=src, name="ipv6"),
            headers.ipv6(src=src, ext=(headers.ext_header("fragment", frag_offset=5),),
                         name="ipv6_fragment"),
            headers.ipv6(src=src, n=14 + 40 + 2, name="truncated")]


@pyuvm.test()
class HeaderKindsTest(TopTest):
    """Every header kind against a tile hit, a TCAM hit and a miss, in IPv4
    tiles and then in an IPv6 gang, with the profile commands of every
    profile with and without the whole-gang bit, and commits with and
    without traffic."""

    async def body(self):
        await self.init()
        tile_v4 = Rule(priority=10, action=0x0901, src_addr=prefix(ipv4_address("10.9.0.0"), 16))
        tcam_v4 = tcam_rule(5, 0x0801, src_addr=prefix(ipv4_address("10.8.0.0"), 16))
        tcam_v6 = tcam_rule(5, 0x0802, ipv6=True, src_addr=(v6("2001:db8:8::"), V6_PREFIX))
        tile_v6 = Rule(priority=10, action=0x0902, ipv6=True,
                       src_addr=(v6("2001:db8:9::"), V6_PREFIX))
        expect_status(await self.run(insert_image(1, tile_v4)), Status.DONE)
        expect_status(await self.run(insert_image(3072 + 1, tcam_v4)), Status.DONE)
        expect_status(await self.run(insert_image(3072 + 2, tcam_v6)), Status.DONE)
        expect_status(await self.run(profile_image(2, PROFILE_DISABLED)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)

        mixed = []
        for src in ("10.9.1.1", "10.8.1.1", "10.7.1.1"):
            mixed += ipv4_kinds(src)
        for src in ("2001:db8:8::5", "2001:db8:7::5"):
            mixed += ipv6_kinds(src)
        mixed.append(headers.arp())
        task = await self.send(mixed * 4, gaps=lambda _: 1, wait=False)
        await self.cycles(10)
        expect_status(await self.run(commit_image()), Status.DONE)
        await task

        # IPv6 gang over all three tiles
        expect_status(await self.run(profile_image(0, PROFILE_IPV6, whole_gang=True)), Status.DONE)
        expect_status(await self.run(insert_image(3, tile_v6)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.send(ipv6_kinds("2001:db8:9::5") + ipv6_kinds("2001:db8:8::5"))

        for image in (profile_image(0, PROFILE_DISABLED, whole_gang=True),
                      profile_image(0, PROFILE_IPV4, whole_gang=True),
                      profile_image(1, PROFILE_IPV4)):
            expect_status(await self.run(image), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.send(ipv4_kinds("10.8.1.1") + ipv6_kinds("2001:db8:8::5"))
        await self.settle()

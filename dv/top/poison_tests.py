# ============================================================================
# poison_tests.py : chunk-table halves bad in both copies
# ============================================================================

import random

import pyuvm

from env import headers
from env.commands import (
    PORT_MAX, PROFILE_IPV4, Reg, Rule, Status, add_boundary_image,
    delete_image, insert_image, ipv4_address, profile_image, remove_boundary_image)
from env.model import L3_IPV4, ErrorWindow, reads_chunk_words, rule_chunk_words
from env.scoreboard import NOTE_MAY_REFUSE, NOTE_MAY_STALE
from error_tests import (
    DOUBLE, EXACT_META, SRC_PORT, TABLE_CHUNK_E, TABLE_CHUNK_L, ErrorTest, ScrubTest,
    check_tile_address,
    exact_header, exact_rule, expect_status, inject_word, log_table, log_valid,
    matches_rule, mixed_header, near_miss_header)

INJECT_BOTH_COPIES = 1 << 2

# Source-port chunk of an IPv4 tile
PORT_CHUNK = 8

# Sampled source ports, at least one in every interval the tests make
PORT_SAMPLES = (0, 53, 499, 500, 999, 1000, 1001, 2999, 3000, 65535)


def interval_ports(points, index):
    """First and last port of an interval of a sorted boundary list."""
    lo = 0 if index == 0 else points[index - 1]
    hi = PORT_MAX if index == len(points) else points[index] - 1
    return lo, hi


def reads_source_ports(lo, hi):
    """Predicate: an IPv4 header whose source port lies in lo..hi, which
    reads the port chunk entry of that interval in every IPv4 tile."""
    def depends(fields, bank, model):
        return fields.l3 == L3_IPV4 and lo <= fields.src_port <= hi
    return depends


def port_chunk_entry(log):
    """Entry of tile 0's source-port chunk named by a chunk-table error
    log, or None for any other address."""
    table = log_table(log)
    address = log & 0xFFFF
    if not log_valid(log) or table not in (TABLE_CHUNK_L, TABLE_CHUNK_E):
        return None
    if address >> 12 != 0 or (address >> 8) & 0xF != PORT_CHUNK:
        return None
    return address & 0x7F


class PoisonTest(ErrorTest):
    async def arm_both_copies(self, data=True):
        """Arm a double-bit flip of both chunk-table copies of tile 0. With
        data set the flip reaches the vector ID, so a copy that re-encodes
        the word points the entry at another vector."""
        await self.wait_idle()
        word = inject_word(TABLE_CHUNK_L, DOUBLE, tile=0, data=data) | INJECT_BOTH_COPIES
        await self.host.write(Reg.ERR_INJECT, word)
        return self.accepted()

    async def rewrite_tile(self):
        """A commit first, which makes the half the last resync copied live,
        so a copy that lost the error shows in the results. Then a profile
        command on tile 0, which writes every word of its shadow tables, and
        the commit that makes it live."""
        await self.run_commit()
        await self.cycles(400)
        expect_status(await self.run(profile_image(0, PROFILE_IPV4)), Status.DONE)
        return await self.run_commit()

    async def finish_clean(self, rule=None):
        """Rule 9 inserted again into the rewritten tile, with nothing
        reported from here on."""
        await self.cycles(300)
        await self.clear_errors()
        expect_status(await self.run(insert_image(9, rule or exact_rule())), Status.DONE)
        await self.commit_and_finish()


# ============================================================================
# Port chunk entry renumbered by a boundary command
# ============================================================================

PORT_RULE_SRC = "10.9.7.3"
PORT_RULE_DST = "20.4.5.6"
PORT_RULE_DST_PORT = 3000


def port_rule(src_port):
    """Tile rule exact in every chunk, whose source-port interval has the
    lowest word index of all its chunk values. The flip armed for the insert
    is taken by the first word written, which in an ascending rewrite is in
    the source-port chunk alone. The tests check the entry in the error log."""
    return Rule(priority=4, action=0x5A11,
                src_addr=(ipv4_address(PORT_RULE_SRC), 0xFFFFFFFF),
                dst_addr=(ipv4_address(PORT_RULE_DST), 0xFFFFFFFF),
                src_port=src_port, dst_port=(PORT_RULE_DST_PORT, PORT_MAX),
                protocol=(17, 0xFF), meta=(EXACT_META, 0xFFFF))


def port_header(rng):
    """Mixed traffic, half of it with the port rule's fields but a source
    port drawn from the samples."""
    if rng.random() < 0.5:
        return mixed_header(rng)
    return port_sample(rng.choice(PORT_SAMPLES))


def port_sample(port):
    return headers.ipv4(src=PORT_RULE_SRC, dst=PORT_RULE_DST, l4="udp", sport=port,
                        dport=5000, dscp=46, in_port=7, name="port_sample")


class PortShiftTest(PoisonTest):
    """The insert of the port rule makes its source-port chunk entry in tile
    0 bad in both copies. In the same batch a boundary command whose shift
    would move the entry is refused with UNCORRECTABLE and changes nothing,
    and one whose shift starts above the entry completes. After the commit
    every header of the entry's port interval gets the error result, and an
    insert over the interval is refused, until a profile command rewrites
    the tile."""

    make_header = staticmethod(port_header)
    prepare_values = ()
    entry = None
    probe_range = None

    def boundary_steps(self):
        """Boundary commands after the bad insert, with their statuses."""
        raise NotImplementedError

    async def body(self):
        await self.setup_rules()
        points = [SRC_PORT, SRC_PORT + 1]
        for value in self.prepare_values:
            expect_status(await self.run(add_boundary_image(value, field_dst=False)),
                          Status.DONE)
            points = sorted(points + [value])
        expect_status(await self.run(add_boundary_image(PORT_RULE_DST_PORT, field_dst=True)),
                      Status.DONE)
        await self.run_commit()
        self.start_traffic()
        await self.cycles(100)

        await self.arm_both_copies()
        expect_status(await self.run(insert_image(9, port_rule((SRC_PORT, SRC_PORT)))),
                      Status.DONE)
        await self.wait_disarmed()
        await self.clear_errors()

        # The first step is refused, and its scan names the bad entry
        index = None
        for image, status in self.boundary_steps():
            record = await self.run(image)
            if status == Status.UNCORRECTABLE:
                record.notes.append(NOTE_MAY_REFUSE)
            expect_status(record, status)
            if index is None:
                state = await self.error_state()
                index = port_chunk_entry(state.uncorr_log)
                assert log_table(state.uncorr_log) == TABLE_CHUNK_E and index == self.entry, \
                    f"no uncorrectable engine read of source-port entry {self.entry} " \
                    f"logged by the refused boundary command, {state.describe()}"
        lo, hi = interval_ports(points, index)

        # Range on the boundaries of the refused command only, so the model
        # checks that it left the list as it was
        await self.run(insert_image(512 + 5, Rule(priority=7, action=0x0A05,
                                                  src_port=self.probe_range)))

        await self.clear_errors()
        first = await self.run_commit()
        await self.cycles(800)
        state = await self.error_state()
        errors = [accepted.seq for accepted, observed in self.results()
                  if accepted.seq >= first and lo <= accepted.fields.src_port <= hi and
                  observed.result.error]
        assert log_table(state.uncorr_log) == TABLE_CHUNK_L and \
            port_chunk_entry(state.uncorr_log) == index, \
            f"ports {lo} to {hi} not read as uncorrectable at entry {index} after the " \
            f"commit ({len(errors)} error results), {state.describe()}"

        refused = await self.run(insert_image(10, Rule(
            priority=3, action=0x5A03, src_port=(lo, hi),
            dst_addr=(ipv4_address("20.4.5.7"), 0xFFFFFFFF))))
        refused.notes.append(NOTE_MAY_REFUSE)
        expect_status(refused, Status.UNCORRECTABLE)

        repaired = await self.rewrite_tile()
        self.add_window(ErrorWindow("port chunk entry bad in both copies", first,
                                    repaired - 1, depends=reads_source_ports(lo, hi),
                                    certain=True))
        await self.finish_clean(port_rule((lo, hi)))


@pyuvm.test()
class PortShiftAddTest(PortShiftTest):
    """Bad entry of interval 1 (port 1000). Boundary 500, whose interval
    lies below the entry, is refused, and boundary 2000, in the interval
    right above it, is inserted."""

    entry = 1
    probe_range = (500, 999)

    def boundary_steps(self):
        return [(add_boundary_image(500, field_dst=False), Status.UNCORRECTABLE),
                (add_boundary_image(2000, field_dst=False), Status.DONE)]


@pyuvm.test()
class PortShiftRemoveTest(PortShiftTest):
    """Bad entry of interval 2 (port 1000). The removal of boundary 500,
    whose two sides hold the same vectors in every tile, and of boundary
    1001, whose lower interval is the entry's, are refused. Boundary 3000 is
    then inserted and removed, whose lower interval lies right above the
    entry."""

    prepare_values = (500,)
    entry = 2
    probe_range = (0, 499)

    def boundary_steps(self):
        return [(remove_boundary_image(500, field_dst=False), Status.UNCORRECTABLE),
                (remove_boundary_image(SRC_PORT + 1, field_dst=False), Status.UNCORRECTABLE),
                (add_boundary_image(3000, field_dst=False), Status.DONE),
                (remove_boundary_image(3000, field_dst=False), Status.DONE)]


# ============================================================================
# Bad shadow half deleted before its commit
# ============================================================================

@pyuvm.test()
class ShadowDeleteTest(PoisonTest):
    """Chunk words of the exact rule's insert made bad in both copies, and
    the rule deleted in the same batch. The purge meets the bad half, so
    the delete leaves the slot stale with every table unchanged. The commit
    makes the bad half live: headers of the rule get the error result and
    hit nothing, an insert into the tile is refused, a second delete leaves
    the slot stale again, and a profile command on the tile ends both."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        await self.arm_both_copies()
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        await self.clear_errors()

        stale = await self.run(delete_image(9))
        stale.notes.append(NOTE_MAY_STALE)
        expect_status(stale, Status.DONE_STALE)
        state = await self.error_state()
        assert log_valid(state.uncorr_log) and \
            log_table(state.uncorr_log) in (TABLE_CHUNK_L, TABLE_CHUNK_E), \
            f"no uncorrectable chunk-table read logged by the purge, {state.describe()}"
        check_tile_address(state.uncorr_log, log_table(state.uncorr_log), self.chunk_values())

        first = await self.run_commit()
        await self.cycles(800)
        state = await self.error_state()
        assert log_valid(state.uncorr_log) and log_table(state.uncorr_log) == TABLE_CHUNK_L, \
            f"no uncorrectable lookup read logged after the commit, {state.describe()}"
        check_tile_address(state.uncorr_log, TABLE_CHUNK_L, self.chunk_values())

        refused = await self.run(insert_image(10, exact_rule(action=0x5A03, priority=3,
                                                             protocol=6)))
        refused.notes.append(NOTE_MAY_REFUSE)
        expect_status(refused, Status.UNCORRECTABLE)
        again = await self.run(delete_image(9))
        again.notes.append(NOTE_MAY_STALE)
        expect_status(again, Status.DONE_STALE)

        repaired = await self.rewrite_tile()
        self.add_window(ErrorWindow("chunk word bad in both copies", first, repaired - 1,
                                    depends=reads_chunk_words(
                                        rule_chunk_words(exact_rule(), self.shadow_bank()))))
        self.add_window(ErrorWindow("chunk word bad in both copies, read by the rule", first,
                                    repaired - 1, depends=matches_rule(exact_rule()),
                                    certain=True))
        await self.finish_clean()


# ============================================================================
# Half bad in one copy
# ============================================================================

@pyuvm.test()
class OneCopyResyncTest(PoisonTest):
    """Double-bit error in the lookup copy only of the chunk words the exact
    rule's insert writes, made live by a commit. Headers that read the words
    get the error result, and the resync copies the half from the engine
    copy, so the next commit, which makes that copy live, ends the error
    results without any command on the tile, and inserts and a delete over
    the words complete with nothing reported."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic()
        await self.cycles(100)
        armed = await self.inject(TABLE_CHUNK_L, DOUBLE, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        first = await self.run_commit()
        await self.cycles(800)
        state = await self.expect_uncorrectable(TABLE_CHUNK_L)
        check_tile_address(state.uncorr_log, TABLE_CHUNK_L, self.chunk_values())

        flipped = await self.run_commit()
        self.add_window(ErrorWindow("chunk word bad in the lookup copy", armed, flipped - 1,
                                    depends=reads_chunk_words(
                                        rule_chunk_words(exact_rule(), self.shadow_bank()))))
        self.add_window(ErrorWindow("chunk word bad in the lookup copy, read by the rule",
                                    first, flipped - 1, depends=matches_rule(exact_rule()),
                                    certain=True))
        await self.wait_idle()
        await self.cycles(300)
        await self.clear_errors()
        await self.send([exact_header() for _ in range(10)] +
                        [near_miss_header(random.Random(n)) for n in range(10)])
        await self.expect_clean()

        expect_status(await self.run(insert_image(10, exact_rule(action=0x5A03, priority=3,
                                                                 protocol=6))), Status.DONE)
        await self.run_commit()
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.commit_and_finish()


@pyuvm.test()
class OneCopyScrubTest(ScrubTest):
    """Double-bit error in the lookup copy only of the shadow chunk words of
    the exact rule's insert. Two scrub passes take the half from the engine
    copy, the commit makes the repaired half live and its resync copies it
    into the other bank, and a second commit makes that copy live. No
    header gets the error result at any point, and commands over the words
    complete with nothing reported."""

    async def body(self):
        await self.setup_rules()
        self.start_traffic(gaps=(0, 2, 4))
        await self.cycles(100)
        await self.inject(TABLE_CHUNK_L, DOUBLE, tile=0)
        expect_status(await self.run(insert_image(9, exact_rule())), Status.DONE)
        await self.wait_disarmed()
        found = await self.scrub_two_passes()
        state = await self.error_state()
        log = state.uncorr_log if log_valid(state.uncorr_log) else state.corr_log
        assert found and log_valid(log) and log_table(log) == TABLE_CHUNK_L, \
            f"SCRUB_ERRORS {found:#010x} after two passes over a lookup-copy half bad in " \
            f"one copy, {state.describe()}"
        check_tile_address(log, TABLE_CHUNK_L, self.chunk_values())

        await self.clear_errors()
        await self.run_commit()
        await self.cycles(400)
        await self.run_commit()
        await self.cycles(400)
        expect_status(await self.run(insert_image(10, exact_rule(action=0x5A03, priority=3,
                                                                 protocol=6))), Status.DONE)
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.commit_and_finish()


class OneCopyShiftTest(PoisonTest):
    """Double-bit error in one copy only of the port rule's source-port
    entry, renumbered by the insert of boundary 500 in the same batch. The
    shift takes the half from the good copy, so the boundary command
    completes, and every result after the commit is exact."""

    make_header = staticmethod(port_header)
    table = None

    async def check_shift(self):
        raise NotImplementedError

    async def body(self):
        await self.setup_rules()
        expect_status(await self.run(add_boundary_image(PORT_RULE_DST_PORT, field_dst=True)),
                      Status.DONE)
        await self.run_commit()
        self.start_traffic()
        await self.cycles(100)
        await self.inject(self.table, DOUBLE, tile=0)
        expect_status(await self.run(insert_image(9, port_rule((SRC_PORT, SRC_PORT)))),
                      Status.DONE)
        await self.wait_disarmed()
        expect_status(await self.run(add_boundary_image(500, field_dst=False)), Status.DONE)
        await self.check_shift()
        await self.run_commit()
        await self.cycles(400)
        await self.clear_errors()

        expect_status(await self.run(insert_image(10, Rule(
            priority=3, action=0x5A03, src_port=(SRC_PORT, SRC_PORT),
            dst_addr=(ipv4_address("20.4.5.7"), 0xFFFFFFFF)))), Status.DONE)
        await self.run_commit()
        expect_status(await self.run(delete_image(9)), Status.DONE)
        await self.commit_and_finish()


@pyuvm.test()
class OneCopyShiftEngineTest(OneCopyShiftTest):
    """Bad half in the engine copy, which the shift reads."""

    table = TABLE_CHUNK_E

    async def check_shift(self):
        state = await self.error_state()
        assert log_table(state.uncorr_log) == TABLE_CHUNK_E and \
            port_chunk_entry(state.uncorr_log) == 1, \
            f"no uncorrectable engine read of source-port entry 1 logged by the shift, " \
            f"{state.describe()}"


@pyuvm.test()
class OneCopyShiftLookupTest(OneCopyShiftTest):
    """Bad half in the lookup copy, which the shift overwrites."""

    table = TABLE_CHUNK_L

    async def check_shift(self):
        pass

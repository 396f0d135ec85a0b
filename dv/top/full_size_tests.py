# ============================================================================
# full_size_tests.py : dacl_top tests at 12 tiles and 64 TCAM entries
# ============================================================================

import ipaddress
import random
from collections import Counter

import cocotb
import pyuvm
from cocotbext.axi import AxiResp

from env import headers
from env.commands import (
    GANG_TILES, PROFILE_IPV4, PROFILE_IPV6, SLOTS, TCAM_RULE_BASE, Op, Rule, Status,
    commit_image, delete_image, image_opcode, image_rule_id, insert_image, ipv4_address,
    prefix, profile_image, status_name, tcam_rule)
from env.stimulus import BatchPlanner, aimed_headers, header_for_rule
from env.tb import TopTest
from top_tests import expect_status

FULL_TILES = 12
FULL_ENTRIES = 64
GANG_LEADS = tuple(range(0, FULL_TILES, GANG_TILES))


def v6(text):
    return int(ipaddress.IPv6Address(text))


class FullSizeTest(TopTest):
    def start_of_simulation_phase(self):
        assert (self.num_tiles, self.tcam_entries) == (FULL_TILES, FULL_ENTRIES), \
            f"built with {self.num_tiles} tiles and {self.tcam_entries} TCAM entries"


# ============================================================================
# Random rule sets with gangs moving
# ============================================================================

# Gang lead and profile moved in each round. Every gang is IPv6 at some
# point, all four together once, and each moves both ways.
GANG_SCHEDULE = [
    (3, PROFILE_IPV6), (9, PROFILE_IPV6), (0, PROFILE_IPV4), (6, PROFILE_IPV4),
    (0, PROFILE_IPV6), (3, PROFILE_IPV4), (6, PROFILE_IPV6), (9, PROFILE_IPV4),
]

# Kinds of command that a random run must complete DONE at least once
REQUIRED_DONE = ("tile insert", "TCAM insert", "delete", "added boundary", "removed boundary",
                 "commit")


def command_kind(words):
    opcode = image_opcode(words)
    if opcode == Op.INSERT:
        return "TCAM insert" if image_rule_id(words) >= TCAM_RULE_BASE else "tile insert"
    return {Op.DELETE: "delete", Op.ADD_BOUNDARY: "added boundary",
            Op.REMOVE_BOUNDARY: "removed boundary", Op.COMMIT: "commit"}.get(opcode)


class FullSizeRandom(FullSizeTest):
    """Random batches over 12 tiles and the TCAM, with a scheduled gang move
    in every round of traffic."""

    seed_name = "full_size_random"
    first_gangs = (0, 6)
    warmup_batches = 4
    schedule = GANG_SCHEDULE
    headers_per_round = 200
    stall_chance = 0.2
    watchdog_cycles = 1000000

    async def body(self):
        await self.init()
        rng = random.Random(self.seed_name)
        planner = BatchPlanner(rng, FULL_TILES, FULL_ENTRIES, ipv6_gangs=True)
        setup = [planner.apply(profile_image(lead, PROFILE_IPV6, whole_gang=True))
                 for lead in self.first_gangs]
        setup.append(planner.apply(commit_image()))
        for image in setup:
            expect_status(await self.run(image), Status.DONE)
        for _ in range(self.warmup_batches):
            for image in planner.batch(rng.randint(10, 16)):
                await self.push(image)
            await self.drain_commands()

        # Each move and its commit, with the headers accepted before and
        # after the round's traffic
        self.moves = []
        for round_index, (lead, profile) in enumerate(self.schedule):
            batch = planner.batch(rng.randint(6, 14), commit=False)
            move = planner.apply(profile_image(lead, profile, whole_gang=True))
            batch.insert(rng.randrange(len(batch) + 1), move)
            commit = planner.apply(commit_image())
            batch.append(commit)
            batch += planner.batch(rng.randint(4, 10))
            traffic = aimed_headers(rng, planner.model, self.headers_per_round)
            gap_rng = random.Random(f"{self.seed_name}_gaps_{round_index}")
            more_rng = random.Random(f"{self.seed_name}_more_{round_index}")
            first = self.accepted()
            self.round_running = True
            task = cocotb.start_soon(self.stream(traffic, gap_rng, more_rng, planner.model))
            records = {}
            for image in batch:
                record = await self.push(image)
                if image is move or image is commit:
                    records[id(image)] = record
                if rng.random() < 0.2:
                    await self.cycles(rng.randrange(30))
            await self.drain_commands(limit=20000)
            self.round_running = False
            await task
            self.moves.append((profile, records[id(move)], records[id(commit)], first,
                               self.accepted()))
        await self.settle()
        profiles = planner.model.active.profiles
        self.logger.info(f"final profiles {profiles}")

    async def stream(self, traffic, gap_rng, more_rng, model):
        """The round's headers nearly back to back, then sparse headers aimed
        at the same rules until the round's commands have completed."""
        await self.send(traffic, gaps=lambda _: gap_rng.choice((0, 0, 0, 1, 2)))
        while self.round_running:
            await self.send(aimed_headers(more_rng, model, 8),
                            gaps=lambda _: more_rng.randrange(10, 40))

    # Judged after the scoreboard's replay, which leaves the model's
    # completion on every command record
    def check_phase(self):
        scoreboard = self.scoreboard
        commands = [record for record in self.host.commands if record.response == AxiResp.OKAY]
        assert scoreboard.checked_results == self.accepted(), \
            f"{scoreboard.checked_results} results checked of {self.accepted()} accepted"
        assert scoreboard.checked_completions == len(commands), \
            f"{scoreboard.checked_completions} completions checked of {len(commands)}"

        # Statuses reached, from the model
        statuses = Counter((Op(image_opcode(record.words)).name,
                            status_name(record.expected.status)) for record in commands)
        for (opcode, status), count in sorted(statuses.items()):
            self.logger.info(f"REACHED {opcode:18} {status:24} {count:5}")
        done = {command_kind(record.words) for record in commands
                if record.expected.status == Status.DONE}
        missing = [kind for kind in REQUIRED_DONE if kind not in done]
        assert not missing, f"no command completed DONE among: {', '.join(missing)}"

        # A move counts as under traffic when its commit falls inside the
        # round's stream, with headers of the round on both sides of it
        under_traffic = 0
        for profile, move, commit, first, last in self.moves:
            moved = move.expected.status == Status.DONE and commit.expected.status == Status.DONE
            inside = first < commit.completion.seq < last
            self.logger.info(f"REACHED gang move to {profile_name(profile)}: move "
                             f"{status_name(move.expected.status)}, commit at header "
                             f"{commit.completion.seq} of {first}..{last}")
            if moved and inside and profile == PROFILE_IPV6:
                under_traffic += 1
        assert under_traffic, "no IPv6 gang move committed inside its stream of headers"
        self.logger.info(f"REACHED {self.accepted()} results, {len(commands)} completions, "
                         f"{under_traffic} IPv6 gang moves under traffic, "
                         f"{self.clock.cycle} cycles")


def profile_name(profile):
    return {PROFILE_IPV4: "IPv4", PROFILE_IPV6: "IPv6"}.get(profile, str(profile))


@pyuvm.test()
class FullSizeRandomTest(FullSizeRandom):
    """Random batches over 12 tiles, IPv6 gangs moving under traffic, 64 TCAM entries."""


@pyuvm.test()
class FullSizeRandomSeedElm(FullSizeRandom):
    """Shorter random run at full size for CI, with one gang moving each way."""

    seed_name = "full_size_random_elm"
    first_gangs = (6,)
    warmup_batches = 1
    schedule = [(3, PROFILE_IPV6), (6, PROFILE_IPV4)]
    headers_per_round = 150


# ============================================================================
# Gang moves
# ============================================================================

@pyuvm.test()
class FullSizeGangMoveTest(FullSizeTest):
    """Every gang moves from IPv4 to IPv6 and back under traffic, with rules in each tile."""

    watchdog_cycles = 600000

    async def body(self):
        await self.init()
        rng = random.Random("full_size_gang_move")

        def v4_rule(tile):
            return Rule(priority=20 + tile, action=0x4000 + tile, protocol=(17, 0xFF),
                        src_addr=prefix(ipv4_address(f"10.60.{tile}.0"), 24))

        def v6_rule(lead, index):
            return Rule(priority=10 + index, action=0x6000 + 16 * lead + index, ipv6=True,
                        dst_addr=(v6(f"2001:db8:60:{lead}::"), ((1 << 64) - 1) << 64),
                        src_port=(0, 0xFFFF), protocol=(6, 0xFF) if index else (0, 0))

        for tile in range(FULL_TILES):
            expect_status(await self.run(insert_image(SLOTS * tile + tile, v4_rule(tile))),
                          Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)

        v4_traffic = [header_for_rule(rng, v4_rule(tile)) for tile in range(FULL_TILES)]
        v6_traffic = [header_for_rule(rng, v6_rule(lead, index))
                      for lead in GANG_LEADS for index in range(2)]

        def traffic(count):
            return [rng.choice(v4_traffic if rng.random() < 0.5 else v6_traffic)
                    for _ in range(count)]

        # IPv4 to IPv6, one gang at a time, ending with no IPv4 tile
        for lead in GANG_LEADS:
            task = await self.send(traffic(300), gaps=lambda _: rng.choice((0, 0, 1)), wait=False)
            await self.cycles(rng.randrange(20, 60))
            expect_status(await self.run(profile_image(lead, PROFILE_IPV6, whole_gang=True)),
                          Status.DONE)
            for index in range(2):
                expect_status(await self.run(insert_image(SLOTS * lead + 40 + index,
                                                          v6_rule(lead, index))), Status.DONE)
            expect_status(await self.run(insert_image(SLOTS * (lead + 1) + 1, v4_rule(lead))),
                          Status.PROFILE_MISMATCH)
            expect_status(await self.run(commit_image()), Status.DONE)
            await task

        # IPv6 to IPv4, in another order, refilling every tile of the gang
        for lead in (6, 0, 9, 3):
            task = await self.send(traffic(300), gaps=lambda _: rng.choice((0, 0, 1)), wait=False)
            await self.cycles(rng.randrange(20, 60))
            expect_status(await self.run(profile_image(lead + 1, PROFILE_IPV4)),
                          Status.GANG_NOT_ALIGNED)
            expect_status(await self.run(profile_image(lead, PROFILE_IPV4, whole_gang=True)),
                          Status.DONE)
            for tile in range(lead, lead + GANG_TILES):
                expect_status(await self.run(insert_image(SLOTS * tile + tile, v4_rule(tile))),
                              Status.DONE)
            expect_status(await self.run(commit_image()), Status.DONE)
            await task
        await self.send(traffic(200))


# ============================================================================
# TCAM full
# ============================================================================

@pyuvm.test()
class FullSizeTcamTest(FullSizeTest):
    """All 64 TCAM entries in use, rules replaced through a free entry under traffic."""

    watchdog_cycles = 600000
    stall_chance = 0.1

    async def body(self):
        await self.init()
        rng = random.Random("full_size_tcam")

        def entry_rule(number):
            dst_port = (rng.randrange(4) << 8, 0x0300) if rng.random() < 0.5 else (0, 0)
            return tcam_rule(priority=rng.choice((4, 8, 8, 12)), action=0xC000 + number,
                             src_addr=prefix(ipv4_address(f"10.70.{number % 40}.0"), 24),
                             dst_port=dst_port)

        # Tile rules tie with some TCAM priorities
        for tile in (0, 5, 11):
            rule = Rule(priority=8, action=0x8000 + tile,
                        src_addr=prefix(ipv4_address("10.70.0.0"), 16))
            expect_status(await self.run(insert_image(SLOTS * tile + 3, rule)), Status.DONE)
        live = {}
        for entry in range(FULL_ENTRIES - 1):
            live[entry] = entry_rule(entry)
            expect_status(await self.run(insert_image(TCAM_RULE_BASE + entry, live[entry])),
                          Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)

        def traffic(count):
            rules = list(live.values())
            return [header_for_rule(rng, rng.choice(rules), tcam=True) if rng.random() < 0.8
                    else headers.ipv4(src=f"10.70.{rng.randrange(64)}.9", l4="udp")
                    for _ in range(count)]

        # Each replacement goes into the free entry, and the entry it leaves
        # becomes the free one after the commit
        free = FULL_ENTRIES - 1
        for number in range(10):
            old = rng.choice(sorted(live))
            task = await self.send(traffic(150), wait=False)
            replacement = entry_rule(100 + number)
            expect_status(await self.run(insert_image(TCAM_RULE_BASE + old, replacement)),
                          Status.SLOT_OCCUPIED)
            expect_status(await self.run(insert_image(TCAM_RULE_BASE + free, replacement)),
                          Status.DONE)
            expect_status(await self.run(delete_image(TCAM_RULE_BASE + old)), Status.DONE)
            expect_status(await self.run(insert_image(TCAM_RULE_BASE + old, replacement)),
                          Status.TCAM_ENTRY_BUSY)
            expect_status(await self.run(commit_image()), Status.DONE)
            del live[old]
            live[free] = replacement
            free = old
            await task

        # Fill the last entry: every one of the 64 is live
        live[free] = entry_rule(200)
        expect_status(await self.run(insert_image(TCAM_RULE_BASE + free, live[free])),
                      Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        task = await self.send(traffic(300), wait=False)
        for entry in rng.sample(range(FULL_ENTRIES), 4):
            expect_status(await self.run(insert_image(TCAM_RULE_BASE + entry, entry_rule(300))),
                          Status.SLOT_OCCUPIED)
        await task
        await self.settle()
        assert len(live) == FULL_ENTRIES


# ============================================================================
# Merge of 12 tiles and the TCAM
# ============================================================================

@pyuvm.test()
class FullSizeMergeTest(FullSizeTest):
    """Equal priorities in all 12 tiles and in the TCAM: the lowest rule ID
    wins, seen while winners are deleted one commit at a time."""

    watchdog_cycles = 600000
    stall_chance = 0.1

    async def body(self):
        await self.init()
        rng = random.Random("full_size_merge")
        v4_match = dict(protocol=(17, 0xFF), src_addr=prefix(ipv4_address("10.80.0.0"), 16))
        v6_match = dict(ipv6=True, protocol=(17, 0xFF),
                        src_addr=(v6("2001:db8:80::"), ((1 << 48) - 1) << 80))
        v4_header = headers.ipv4(src="10.80.3.3", l4="udp", dport=7, name="merge_v4")
        v6_header = headers.ipv6(src="2001:db8:80::3", l4="udp", dport=7, name="merge_v6")

        # Candidates per family: rule ID -> (priority, rule)
        candidates = {False: {}, True: {}}

        async def insert(rule_id, rule):
            expect_status(await self.run(insert_image(rule_id, rule)), Status.DONE)
            candidates[rule.ipv6][rule_id] = rule.priority

        async def delete(rule_id):
            expect_status(await self.run(delete_image(rule_id)), Status.DONE)
            for family in candidates.values():
                family.pop(rule_id, None)

        # Winner per family and epoch, worked out from the candidates
        winners = {}

        async def commit():
            record = await self.run(commit_image())
            expect_status(record, Status.DONE)
            epoch = record.completion.epoch
            for family, rules in candidates.items():
                best = min(rules.items(), key=lambda item: (item[1], item[0]), default=None)
                winners[(family, epoch)] = best[0] if best else None

        # IPv6 gangs at tiles 3 and 9, IPv4 in the other six tiles
        for lead in (3, 9):
            expect_status(await self.run(profile_image(lead, PROFILE_IPV6, whole_gang=True)),
                          Status.DONE)
        v4_tiles = [tile for tile in range(FULL_TILES) if tile // GANG_TILES in (0, 2)]
        for tile in v4_tiles:
            await insert(SLOTS * tile + 255 - tile, Rule(priority=7, action=0x7000 + tile,
                                                         **v4_match))
        for lead in (3, 9):
            await insert(SLOTS * lead + 200 - lead, Rule(priority=7, action=0x7600 + lead,
                                                         **v6_match))
        for entry in (63, 5, 0):
            await insert(TCAM_RULE_BASE + entry, tcam_rule(7, 0x7C00 + entry, protocol=(17, 0xFF),
                                                           src_addr=v4_match["src_addr"]))
        for entry in (40, 6):
            await insert(TCAM_RULE_BASE + entry, tcam_rule(7, 0x7D00 + entry, **v6_match))
        await commit()

        task = await self.send([v4_header, v6_header] * 1500,
                               gaps=lambda _: rng.choice((0, 0, 0, 2)), wait=False)

        # Delete the winner of each family, one commit each, until only the
        # last TCAM rule of the family is left
        for _ in range(20):
            progressed = False
            for family in (False, True):
                rules = candidates[family]
                if len(rules) > 1:
                    winner = min(rules.items(), key=lambda item: (item[1], item[0]))[0]
                    await delete(winner)
                    progressed = True
            if not progressed:
                break
            await commit()
            await self.cycles(rng.randrange(20, 60))

        # A lower priority in the TCAM wins, and a tile rule tying with it
        # wins on rule ID
        await insert(TCAM_RULE_BASE + 20, tcam_rule(6, 0x7E20, protocol=(17, 0xFF),
                                                    src_addr=v4_match["src_addr"]))
        await commit()
        await self.cycles(40)
        await insert(SLOTS * 8 + 1, Rule(priority=6, action=0x7E08, **v4_match))
        await insert(SLOTS * 9 + 1, Rule(priority=6, action=0x7E09, **v6_match))
        await commit()
        await task
        await self.settle()

        checked = 0
        for accepted, observed in zip(self.driver.log_accepted, self.monitor.observed):
            family = accepted.header.name == "merge_v6"
            wanted = winners.get((family, observed.result.epoch))
            assert wanted is not None, f"result {observed.index}: epoch {observed.result.epoch}"
            assert observed.result.rule_id == wanted, \
                (f"result {observed.index} ({accepted.header.name}, epoch "
                 f"{observed.result.epoch}): rule {observed.result.rule_id}, expected {wanted}")
            checked += 1
        epochs = sorted({epoch for _, epoch in winners})
        self.logger.info(f"merge winners checked on {checked} results over epochs {epochs}")

# ============================================================================
# update_tests.py : top-level tests of purges and counter reads
# ============================================================================

import random

import pyuvm

from env import headers
from env.commands import (
    Rule, Status, commit_image, counters_image, delete_image, insert_image, modify_image,
    status_name)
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

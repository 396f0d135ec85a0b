# ============================================================================
# top_tests.py : cocotb and pyuvm tests of dacl_top
# ============================================================================

import ipaddress
import random
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiResp
from scapy.layers.inet6 import IPv6, IPv6ExtHdrFragment
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from env import headers
from env.commands import (
    BLOCK_ID, DEFAULT_RULE, IRQ_CMD_OVERFLOW, IRQ_COMPLETION, IRQ_INIT_DONE, IRQ_UNCORRECTABLE,
    LATENCY_LIMIT, LOOKUP_LATENCY, PROFILE_IPV4, PROFILE_IPV6, STATUS_ENGINE_BUSY,
    STATUS_EPOCH_BUSY, STATUS_INIT_BUSY, STATUS_OVERFLOW, TCAM_RULE_BASE, VERSION_VALUE, Reg, Rule,
    Status, add_boundary_image, commit_image, counters_image, delete_image, describe_image,
    insert_image, ipv4_address, modify_image, prefix, profile_image, remove_boundary_image,
    status_name, tcam_rule)
from env.five_rule import FIVE_RULE_BOUNDARIES, FIVE_RULE_CASES, five_rules
from env.host import INIT_CYCLES_MAX, RAW_LIMIT
from env.stimulus import BatchPlanner, BudgetPlanner, aimed_headers, header_for_rule
from env.tb import TopTest
from modelled import ModelledTest

UPDATE_THROUGHPUT_MIN = 2 / 3
LANDING_LIMIT = 1200
COMMIT_LIMIT = 330


def expect_status(record, status):
    got = record.completion.status if record.completion else None
    assert got == status, (f"{record.words[0]:#010x}: status "
                           f"{status_name(got) if got is not None else 'none'}, "
                           f"expected {status.name}")


def host_rule(first_byte, priority=10):
    return Rule(priority=priority, action=0x1000 + first_byte,
                src_addr=(first_byte << 24, 0xFF << 24))


def v6(text):
    return int(ipaddress.IPv6Address(text))


# ============================================================================
# Five-rule classifier
# ============================================================================

@pyuvm.test()
class FiveRuleTest(TopTest):
    """Table 1 rules through the ports, every result against the worked winners."""

    async def body(self):
        await self.init()
        for value in FIVE_RULE_BOUNDARIES:
            expect_status(await self.run(add_boundary_image(value, field_dst=True)), Status.DONE)
        for rule_id, rule in five_rules():
            expect_status(await self.run(insert_image(rule_id, rule)), Status.DONE)

        before = [case.header for case in FIVE_RULE_CASES]
        await self.send(before)
        expect_status(await self.run(commit_image()), Status.DONE)
        rng = random.Random("five_rule_garbage")
        after = [case.header.with_garbage(rng) for case in FIVE_RULE_CASES] * 2
        await self.send(after)
        await self.settle()

        observed = self.monitor.observed
        assert len(observed) == len(before) + len(after), "result count"
        for index, case in enumerate(FIVE_RULE_CASES):
            result = observed[index].result
            assert (result.hit, result.rule_id, result.epoch) == (0, DEFAULT_RULE, 0), \
                f"{case.name} before the commit: {result.describe()}"
        rules = dict(five_rules())
        for index, header in enumerate(after):
            case = FIVE_RULE_CASES[index % len(FIVE_RULE_CASES)]
            result = observed[len(before) + index].result
            action = rules[case.winner].action if case.winner in rules else 0
            wanted = (int(case.winner != DEFAULT_RULE), case.winner, action, 1, 0)
            seen = (result.hit, result.rule_id, result.action, result.epoch, result.error)
            assert seen == wanted, f"{case.name}: expected {wanted}, observed {seen}"


# ============================================================================
# Random rule sets and traffic
# ============================================================================

class RandomTraffic(TopTest):
    seed_name = "random_rules_base"
    rounds = 10
    stall_chance = 0.25
    headers_per_round = 120
    watchdog_cycles = 400000

    async def body(self):
        await self.init()
        rng = random.Random(self.seed_name)
        planner = BatchPlanner(rng, self.num_tiles, self.tcam_entries, ipv6_gangs=True)
        for _ in range(3):
            for image in planner.batch(rng.randint(4, 10)):
                await self.push(image)
            await self.drain_commands()
        for round_index in range(self.rounds):
            batch = planner.batch(rng.randint(2, 12))
            traffic = aimed_headers(rng, planner.model, self.headers_per_round)
            gap_rng = random.Random(f"{self.seed_name}_gaps_{round_index}")
            task = await self.send(traffic, gaps=lambda _: gap_rng.choice((0, 0, 0, 1, 3)),
                                   wait=False)
            for image in batch:
                await self.push(image)
                if rng.random() < 0.3:
                    await self.cycles(rng.randrange(40))
            await self.drain_commands()
            await task
        await self.settle()


@pyuvm.test()
class RandomSeedAlder(RandomTraffic):
    seed_name = "random_rules_alder"


@pyuvm.test()
class RandomSeedBirch(RandomTraffic):
    seed_name = "random_rules_birch"
    stall_chance = 0.5


@pyuvm.test()
class RandomSeedCedar(RandomTraffic):
    seed_name = "random_rules_cedar"
    stall_chance = 0.0
    rounds = 6


@pyuvm.test()
class RandomSeedDogwood(RandomTraffic):
    seed_name = "random_rules_dogwood"
    stall_chance = 0.3


@pyuvm.test()
class RandomBudgetTest(TopTest):
    """Crowded tile: refusals and stale deletes at random, under traffic."""

    stall_chance = 0.2
    watchdog_cycles = 400000

    # The stream's only DONE_STALE comes in round 15, so no shorter run
    # reaches every status of the full-length one
    rounds = 15

    async def body(self):
        await self.init()
        rng = random.Random("random_budget_dense")
        planner = BudgetPlanner(rng)
        for round_index in range(self.rounds):
            batch = planner.batch(rng.randint(10, 20))
            traffic = aimed_headers(rng, planner.model, 150, random_share=0.1)
            task = await self.send(traffic, wait=False)
            for image in batch:
                await self.push(image)
            await self.drain_commands(limit=20000)
            await task
        await self.settle()


# ============================================================================
# Corner cases
# ============================================================================

@pyuvm.test()
class CommitUnderTrafficTest(TopTest):
    """Back-to-back headers, every commit flips between two of them."""

    async def body(self):
        await self.init()
        rule = Rule(priority=3, action=0xA0, protocol=(17, 0xFF))
        expect_status(await self.run(insert_image(7, rule)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        rng = random.Random("commit_under_traffic")
        pool = [headers.ipv4(src=f"10.0.0.{i}", l4="udp", dport=i) for i in range(8)]
        traffic = [rng.choice(pool) for _ in range(1500)]
        task = await self.send(traffic, wait=False)
        commits = []
        for index in range(8):
            await self.run(modify_image(7, 0xA1 + index))
            commits.append(await self.run(commit_image()))
            await self.cycles(rng.randrange(5, 60))
        await task
        await self.settle()

        observed = self.monitor.observed
        for record in commits:
            expect_status(record, Status.DONE)
            seq, epoch = record.completion.seq, record.completion.epoch
            if 0 < seq < len(observed):
                assert observed[seq - 1].result.epoch == (epoch - 1) % 256, \
                    f"header {seq - 1} before commit to epoch {epoch}"
                assert observed[seq].result.epoch == epoch, \
                    f"header {seq}, first of epoch {epoch}"


@pyuvm.test()
class CommitsFasterThanDrainTest(TopTest):
    """Commits queued back to back behind a stalled output."""

    stall_chance = 0.7

    async def body(self):
        await self.init()
        expect_status(await self.run(insert_image(3, Rule(priority=1, action=0x11))), Status.DONE)
        pool = [headers.ipv4(src=f"10.1.0.{i}") for i in range(4)]
        task = await self.send(pool * 150, wait=False)
        await self.cycles(50)
        records = []
        for index in range(6):
            records.append(await self.push(modify_image(3, 0x20 + index)))
            records.append(await self.push(commit_image()))
        await self.drain_commands(limit=20000)
        await task
        self.monitor.stall_chance = 0.0
        await self.settle()
        epochs = [r.completion.epoch for r in records[1::2]]
        seqs = [r.completion.seq for r in records[1::2]]
        assert epochs == list(range(1, 7)), f"commit epochs {epochs}"
        assert seqs == sorted(seqs), f"commit sequence numbers {seqs}"


@pyuvm.test()
class BoundarySplitTest(TopTest):
    """A boundary splits an interval that rules in three tiles use."""

    async def body(self):
        await self.init()
        for value in (100, 201):
            expect_status(await self.run(add_boundary_image(value, field_dst=False)), Status.DONE)
        for tile in range(3):
            rule = Rule(priority=5 - tile, action=0x300 + tile, src_port=(100, 200),
                        src_addr=prefix(ipv4_address(f"10.{tile}.0.0"), 16))
            expect_status(await self.run(insert_image(256 * tile + 9, rule)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        rng = random.Random("boundary_split")
        ports = (99, 100, 149, 150, 151, 200, 201)

        def traffic(count):
            return [headers.ipv4(src=f"10.{rng.randrange(4)}.1.1", l4="tcp",
                                 sport=rng.choice(ports), dport=80) for _ in range(count)]

        task = await self.send(traffic(300), wait=False)
        expect_status(await self.run(add_boundary_image(150, field_dst=False)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        expect_status(await self.run(remove_boundary_image(100, field_dst=False)),
                      Status.BOUNDARY_IN_USE)
        expect_status(await self.run(remove_boundary_image(150, field_dst=False)), Status.DONE)
        expect_status(await self.run(add_boundary_image(150, field_dst=False)), Status.DONE)
        rule = Rule(priority=1, action=0x3FF, src_port=(150, 200),
                    src_addr=prefix(ipv4_address("10.1.0.0"), 16))
        expect_status(await self.run(insert_image(256 + 10, rule)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await task
        await self.send(traffic(200))


@pyuvm.test()
class BoundaryListFullTest(TopTest):
    """The 128th boundary of a field is refused, the other field still takes one."""

    async def body(self):
        await self.init()
        for value in range(1000, 1127):
            await self.run(add_boundary_image(value, field_dst=True))
        await self.run(add_boundary_image(2000, field_dst=True))
        await self.run(add_boundary_image(2000, field_dst=False))
        rule = Rule(priority=1, action=0x55, dst_port=(1050, 1099), protocol=(17, 0xFF))
        await self.run(insert_image(3, rule))
        await self.run(commit_image())
        ports = (999, 1000, 1049, 1050, 1099, 1100, 1126, 1127, 2000)
        await self.send([headers.ipv4(l4="udp", dport=port) for port in ports])


@pyuvm.test()
class BudgetRefusalTest(TopTest):
    """The 65th distinct vector of a chunk is refused and changes nothing."""

    async def body(self):
        await self.init()
        for value in range(63):
            expect_status(await self.run(insert_image(256 + value, host_rule(value))), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        rng = random.Random("budget_refusal")
        traffic = [headers.ipv4(src=f"{rng.choice((0, 5, 62, 63, 64))}.9.9.9")
                   for _ in range(200)]
        task = await self.send(traffic, wait=False)
        expect_status(await self.run(insert_image(256 + 63, host_rule(63))),
                      Status.NO_VECTOR_SPACE)
        expect_status(await self.run(insert_image(256 + 64, host_rule(64, priority=1))),
                      Status.NO_VECTOR_SPACE)
        expect_status(await self.run(insert_image(256 + 63, host_rule(5, priority=1))),
                      Status.NO_VECTOR_SPACE)
        expect_status(await self.run(commit_image()), Status.DONE)

        # Freeing one vector in the live bank makes room for one more
        expect_status(await self.run(delete_image(256 + 62)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        expect_status(await self.run(insert_image(256 + 63, host_rule(5, priority=1))),
                      Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await task
        await self.send(traffic)


@pyuvm.test()
class BudgetReuseTest(TopTest):
    """Vectors superseded inside one batch are referenced by neither bank, so
    four wildcard inserts over 20 host rules stay at 42 vectors."""

    async def body(self):
        await self.init()
        for value in range(20):
            rule = Rule(priority=10, action=value,
                        src_addr=((10 << 24) | (value << 16), 0xFFFF0000))
            expect_status(await self.run(insert_image(value, rule)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        for index in range(4):
            await self.run(insert_image(100 + index, Rule(priority=50 + index, action=index)))
        await self.run(commit_image())
        await self.send([headers.ipv4(src=f"10.{value}.1.1") for value in range(24)])


@pyuvm.test()
class BudgetChurnTest(TopTest):
    """A wildcard inserted and deleted over 20 host rules, one commit each,
    for many rounds. The live vector count never passes 42."""

    async def body(self):
        await self.init()
        for value in range(20):
            rule = Rule(priority=10, action=value,
                        src_addr=((10 << 24) | (value << 16), 0xFFFF0000))
            expect_status(await self.run(insert_image(value, rule)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        for index in range(24):
            await self.run(insert_image(100, Rule(priority=50, action=index)))
            await self.run(commit_image())
            await self.run(delete_image(100))
            await self.run(commit_image())
        await self.send([headers.ipv4(src=f"10.{value}.1.1") for value in range(24)])


@pyuvm.test()
class StaleDeleteTest(ModelledTest):
    """A wildcard rule over 40 host rules is deleted and left stale, retried
    across a commit until purged, and its slot reused. Every status comes
    from the model."""

    async def body(self):
        self.start_model()
        await self.init()
        await self.command(insert_image(200, Rule(priority=1, action=0xDD)))
        for value in range(40):
            await self.command(insert_image(value, host_rule(value)))
        await self.command(commit_image())
        rng = random.Random("stale_delete")
        traffic = [headers.ipv4(src=f"{rng.randrange(50)}.1.2.3") for _ in range(150)]
        task = await self.send(traffic, wait=False)

        # Delete, retry in the same batch, then retry after each commit
        statuses = []
        for _ in range(2):
            record = await self.command(delete_image(200))
            statuses.append(record.completion.status)
        await self.command(commit_image())
        for _ in range(3):
            if not self.stale(200):
                break
            record = await self.command(delete_image(200))
            statuses.append(record.completion.status)
            await self.command(commit_image())
        names = [status_name(status) for status in statuses]
        self.logger.info(f"deletes of the wildcard: {', '.join(names)}")
        assert statuses[:2] == [Status.DONE_STALE] * 2, f"case needs a stale slot: {names}"
        assert statuses[-1] == Status.DONE, f"wildcard never purged: {names}"

        # Host rules leave, the freed slot takes a rule of its own
        for value in range(20):
            await self.command(delete_image(value))
        await self.command(commit_image())
        await task
        await self.command(delete_image(200))
        await self.command(insert_image(200, host_rule(45, priority=0)))
        await self.command(commit_image())
        await self.send(traffic)


@pyuvm.test()
class QueueOverflowTest(TopTest):
    """A push into a full queue is refused until the overflow is cleared."""

    watchdog_cycles = 150000

    async def body(self):
        await self.init()
        expect_status(await self.run(insert_image(1, Rule(priority=1, action=1))), Status.DONE)
        pool = [headers.ipv4(src=f"10.2.0.{i}") for i in range(4)]
        task = await self.send(pool * 20, wait=False)
        await self.cycles(40)
        self.monitor.stall_chance = 1.0
        await self.cycles(40)
        first = await self.push(commit_image())
        assert first.response == AxiResp.OKAY, "first commit refused"
        refused = None
        for index in range(80):
            level = await self.host.read(Reg.QUEUE_LEVEL) & 0x7F
            record = await self.push(modify_image(1, 0x100 + index))
            if record.response != AxiResp.OKAY:
                refused = (index, level)
                break
        assert refused is not None, "no push was refused with the output held"
        assert refused[1] == 64, f"push refused at queue level {refused[1]}"
        status = await self.host.read(Reg.STATUS)
        irq_status = await self.host.read(Reg.IRQ_STATUS)
        assert status & STATUS_OVERFLOW, "STATUS.OVERFLOW clear after refused push"
        assert irq_status & IRQ_CMD_OVERFLOW, "IRQ_STATUS.CMD_OVERFLOW clear"

        self.monitor.stall_chance = 0.0
        await task
        await self.drain_commands(limit=20000)
        late = await self.push(commit_image())
        assert late.response != AxiResp.OKAY, "commit accepted while CMD_OVERFLOW set"
        await self.host.write(Reg.IRQ_CLEAR, IRQ_CMD_OVERFLOW)
        assert not await self.host.read(Reg.STATUS) & STATUS_OVERFLOW, "overflow not cleared"
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.send(pool * 4)


@pyuvm.test()
class ResetTest(TopTest):
    """Reset in mid-traffic and mid-command, then an access in the first cycle."""

    watchdog_cycles = 150000

    async def body(self):
        await self.init()
        expect_status(await self.run(profile_image(0, PROFILE_IPV6, whole_gang=True)),
                      Status.DONE)
        expect_status(await self.run(insert_image(5, Rule(priority=1, action=5, ipv6=True))),
                      Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        pool = [headers.ipv4(src=f"10.3.0.{i}") for i in range(4)] + \
            [headers.ipv6(src=f"2001:db8::{i}") for i in range(4)]
        task = await self.send(pool * 60, wait=False)
        await self.cycles(100)

        # Reset while an IPv6 insert is running and headers are in flight
        v6_rule = Rule(priority=2, action=0x66, ipv6=True,
                       dst_addr=(v6("2001:db8:83:4::"), ((1 << 64) - 1) << 64))
        await self.push(insert_image(3, v6_rule))
        busy_seen = False
        for _ in range(50):
            if await self.host.read(Reg.STATUS) & STATUS_ENGINE_BUSY:
                busy_seen = True
                break
        assert busy_seen, "ENGINE_BUSY never seen for the IPv6 insert"
        await self.apply_reset(mid_test=True)

        # First cycle after release: push straight away
        record = await self.push(insert_image(6, Rule(priority=1, action=0x77,
                                                      protocol=(17, 0xFF))))
        assert record.response == AxiResp.OKAY, "push during initialization refused"
        status = await self.host.read(Reg.STATUS)
        assert status & STATUS_INIT_BUSY, f"INIT_BUSY clear right after reset ({status:#x})"
        await self.init()
        await self.drain_commands()
        expect_status(record, Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await task
        await self.send(pool * 4)
        errors = await self.host.read(Reg.ERR_COUNTS)
        irq_status = await self.host.read(Reg.IRQ_STATUS)
        assert errors == 0, f"ERR_COUNTS {errors:#x} after reset"
        assert not irq_status & IRQ_UNCORRECTABLE, "uncorrectable error logged after reset"


# First cycle after initialization, counted from cycle 0 that begins at the
# edge releasing the logic. The header input is ready and STATUS.INIT_BUSY
# is clear from that cycle, and IRQ_STATUS.INIT_DONE is set from the next.
# A register read returns the value of the cycle after its address
# handshake.
RELEASE_EDGES = 2
READ_DELAY = 1


def init_end_cycle(tiles, entries):
    return 256 * tiles + entries + 1


@dataclass
class InitTimes:
    """First cycle after a release with the header input ready and with irq
    high, sampled mid-cycle. Cycle 0 is the first cycle after the release."""
    ready: int = None
    irq: int = None


@pyuvm.test()
class InitEndTest(TopTest):
    """Headers offered and commands pushed from the first cycle after each
    reset release, once over the random power-up state and once over tables
    full of committed rules. The first header is taken only when every table
    is written, so it misses without an error, and the pushed insert lands.
    The header input ready, STATUS.INIT_BUSY and IRQ_STATUS.INIT_DONE are
    checked against the initialization length to the cycle."""

    watchdog_cycles = 150000

    def start_of_simulation_phase(self):
        end = init_end_cycle(self.num_tiles, self.tcam_entries)
        assert end <= INIT_CYCLES_MAX, f"initialization of {end} cycles above the limit"
        self.ready_cycles = self.busy_cycles = end
        self.done_cycles = end + 1

    # ------------------------------------------------------------------------
    # Timing of one release
    # ------------------------------------------------------------------------

    def watch_release(self):
        """Start sampling at the edge after which rst_n rose. Returns the
        release edge and the times, filled in as they are seen."""
        release = self.clock.cycle + RELEASE_EDGES
        times = InitTimes()
        cocotb.start_soon(self.sample_release(release, times))
        return release, times

    async def sample_release(self, release, times):
        dut = self.dut
        cycle = -RELEASE_EDGES
        limit = INIT_CYCLES_MAX + 100
        while (times.ready is None or times.irq is None) and cycle <= limit:
            await FallingEdge(dut.clk)
            if times.ready is None and int(dut.s_axis_hdr_tready.value):
                times.ready = cycle
            if times.irq is None and int(dut.irq.value):
                times.irq = cycle
            cycle += 1

    async def enable_done_irq(self, release):
        """Let irq follow INIT_DONE alone, before initialization ends."""
        await self.host.write(Reg.IRQ_MASK, IRQ_INIT_DONE)
        written = self.clock.cycle - release
        assert written < self.done_cycles, \
            f"IRQ_MASK written in cycle {written}, after INIT_DONE is due"

    async def read_at(self, address, cycle):
        """Read one register with its address taken in the given cycle,
        driven beside the AXI4-Lite master while it is idle."""
        dut = self.dut
        host = self.host
        await host.axil.write_if.wait()
        await host.axil.read_if.wait()
        now = self.clock.edge_index(0)
        assert cycle > now, f"read for cycle {cycle} placed in cycle {now}"
        await self.clock.edges(cycle - now)
        dut.s_axil_araddr.value = address
        dut.s_axil_arvalid.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.s_axil_arready.value), f"read of {address:#05x} not taken in its cycle"
        await RisingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
        for _ in range(RAW_LIMIT):
            await FallingEdge(dut.clk)
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                break
        else:
            raise AssertionError(f"no read data for {address:#05x} within {RAW_LIMIT} cycles")
        data = int(dut.s_axil_rdata.value)

        # The master's response sink took the beat as well
        await RisingEdge(dut.clk)
        host.axil.read_if.r_channel.clear()
        return data

    async def wait_times(self, times, release):
        while times.ready is None or times.irq is None:
            assert self.clock.cycle - release <= INIT_CYCLES_MAX + 100, \
                f"initialization not seen to end: {times}"
            await self.cycles(16)

    def check_times(self, times, what):
        self.logger.info(f"MEASURED {what}: header input ready in cycle {times.ready} after the "
                         f"release, irq for INIT_DONE in cycle {times.irq}")
        assert times.ready == self.ready_cycles, \
            f"{what}: header input ready in cycle {times.ready} after the release, " \
            f"expected {self.ready_cycles}"

        # No delay from a cause to irq is given, so irq is only checked not
        # to rise before INIT_DONE is set
        assert times.irq >= self.done_cycles, \
            f"{what}: irq for INIT_DONE high from cycle {times.irq} after the release, " \
            f"before INIT_DONE is set in cycle {self.done_cycles}"

    # ------------------------------------------------------------------------
    # Traffic and commands from the release
    # ------------------------------------------------------------------------

    async def from_release(self, rng, traffic, release, times, what):
        task = await self.send(traffic, wait=False)
        await self.enable_done_irq(release)
        rule = Rule(priority=3, action=0x5A, dst_addr=prefix(ipv4_address("0.83.4.0"), 22))
        insert = await self.push(insert_image(2, rule))
        commit = await self.push(commit_image())

        # The read samples STATUS between its first and last cycle
        first = self.clock.cycle - release
        busy = await self.host.read(Reg.STATUS) & STATUS_INIT_BUSY
        last = self.clock.cycle - release
        assert (first < self.busy_cycles) if busy else (last >= self.busy_cycles), \
            f"STATUS.INIT_BUSY reads {int(bool(busy))} in cycles {first} to {last} after the " \
            f"release"
        await self.wait_times(times, release)
        self.check_times(times, what)

        irq_status = await self.host.read(Reg.IRQ_STATUS)
        assert irq_status & IRQ_INIT_DONE, f"IRQ_STATUS.INIT_DONE clear ({irq_status:#x})"
        assert not await self.host.read(Reg.STATUS) & STATUS_INIT_BUSY, \
            "STATUS.INIT_BUSY set after the header input became ready"
        await self.host.write(Reg.IRQ_MASK, IRQ_COMPLETION)
        await self.drain_commands()
        expect_status(insert, Status.DONE)
        expect_status(commit, Status.DONE)
        await task

        # The rule pushed during initialization is live
        await self.send([headers.ipv4(src=f"10.{rng.randrange(256)}.0.1",
                                      dst=f"0.83.{4 + rng.randrange(4)}.{rng.randrange(256)}")
                         for _ in range(40)])
        errors = await self.host.read(Reg.ERR_COUNTS)
        irq_status = await self.host.read(Reg.IRQ_STATUS)
        assert errors == 0, f"ERR_COUNTS {errors:#x} after initialization"
        assert not irq_status & IRQ_UNCORRECTABLE, "uncorrectable error after initialization"

    async def probe(self, register, cycle, bit):
        """Reset and return one bit of a register as it is in the given
        cycle after the release, read with its address handshake in the
        cycle before."""
        await self.apply_reset(mid_test=True)
        release, times = self.watch_release()
        await self.enable_done_irq(release)
        value = await self.read_at(register, release + cycle - READ_DELAY)
        await self.wait_times(times, release)
        self.check_times(times, f"release before the {register.name} read of cycle {cycle}")
        return bool(value & bit)

    async def body(self):
        release, times = self.watch_release()
        rng = random.Random("init_end")
        mixed = [headers.random_header(rng) for _ in range(300)]
        await self.from_release(rng, mixed, release, times, "power-up release")

        # Tables full of rules, actions and counts ahead of the second reset,
        # and a default action other than the reset value in both banks
        planner = BatchPlanner(rng, self.num_tiles, self.tcam_entries, ipv6_gangs=False)
        for _ in range(3):
            for image in planner.batch(10):
                await self.push(image)
            await self.drain_commands()
        for action in (0xDEF1, 0xDEF2):
            expect_status(await self.run(modify_image(DEFAULT_RULE, action)), Status.DONE)
            expect_status(await self.run(commit_image()), Status.DONE)
        aimed = aimed_headers(rng, planner.model, 300)
        await self.send(aimed + mixed[:50])

        await self.apply_reset(mid_test=True)
        release, times = self.watch_release()
        await self.from_release(rng, aimed + mixed[:100], release, times, "release over rules")

        # Each status bit read on both sides of its change, one reset per read
        busy_before = await self.probe(Reg.STATUS, self.busy_cycles - 1, STATUS_INIT_BUSY)
        busy_after = await self.probe(Reg.STATUS, self.busy_cycles, STATUS_INIT_BUSY)
        done_before = await self.probe(Reg.IRQ_STATUS, self.done_cycles - 1, IRQ_INIT_DONE)
        done_after = await self.probe(Reg.IRQ_STATUS, self.done_cycles, IRQ_INIT_DONE)
        self.logger.info(f"MEASURED STATUS.INIT_BUSY {int(busy_before)} in cycle "
                         f"{self.busy_cycles - 1}, {int(busy_after)} in cycle {self.busy_cycles}; "
                         f"IRQ_STATUS.INIT_DONE {int(done_before)} in cycle "
                         f"{self.done_cycles - 1}, {int(done_after)} in cycle {self.done_cycles}")
        assert busy_before and not busy_after, \
            f"STATUS.INIT_BUSY reads {int(busy_before)} in cycle {self.busy_cycles - 1} and " \
            f"{int(busy_after)} in cycle {self.busy_cycles} after the release, expected 1 then 0"
        assert not done_before and done_after, \
            f"IRQ_STATUS.INIT_DONE reads {int(done_before)} in cycle {self.done_cycles - 1} and " \
            f"{int(done_after)} in cycle {self.done_cycles} after the release, expected 0 then 1"
        await self.host.write(Reg.IRQ_MASK, IRQ_COMPLETION)


REG_SCRUB_CONTROL = 0x060
REG_SCRUB_PASSES = 0x068
REG_SCRUB_ERRORS = 0x06C
SCRUB_FASTEST = 0x00000001


def scrub_pass_cycles(tiles, entries):
    """Scrub pass at the fastest interval without traffic, design specification 8.1"""
    return max(2432, 4 * (2 * (256 * tiles + entries) + 2), 1664 * tiles + 4996) + 3


@pyuvm.test()
class InitDefaultCountTest(TopTest):
    """Misses offered, the scrubber enabled and default-action commands pushed
    from the first cycle after the reset release. The commands run after
    initialization in their order, each read of the default counters returns
    exactly the misses accepted before it, and the first scrub pass ends
    without an error."""

    async def body(self):
        rng = random.Random("init_default_count")
        misses = [headers.ipv4(src=f"10.{rng.randrange(256)}.0.1", dst="198.51.100.7", l4="udp",
                               frame_len=64 + rng.randrange(1400)) for _ in range(120)]
        release = self.clock.cycle
        task = await self.send(misses, gaps=(0, 0, 1, 3), wait=False)

        # Pushed during initialization
        await self.host.write(REG_SCRUB_CONTROL, SCRUB_FASTEST)
        early = [await self.push(image) for image in (
            counters_image(DEFAULT_RULE), modify_image(DEFAULT_RULE, 0x0A01),
            commit_image(), counters_image(DEFAULT_RULE))]
        for record in early:
            assert record.response == AxiResp.OKAY, \
                f"{describe_image(record.words)}: push during initialization refused"
        accepted = self.accepted()
        if await self.host.read(Reg.STATUS) & STATUS_INIT_BUSY:
            assert accepted == 0, f"{accepted} headers accepted before STATUS.INIT_BUSY read set"
        self.logger.info(f"pushes ended {self.clock.cycle - release} cycles after the release")

        await self.init()
        await self.drain_commands()
        for record in early:
            expect_status(record, Status.DONE)
        await task
        await self.settle()
        expect_status(await self.run(counters_image(DEFAULT_RULE)), Status.DONE)

        limit = 4 * scrub_pass_cycles(self.num_tiles, self.tcam_entries)
        while not await self.host.read(REG_SCRUB_PASSES):
            assert self.clock.cycle - release <= limit, \
                f"no scrub pass {limit} cycles after the release"
        scrub_errors = await self.host.read(REG_SCRUB_ERRORS)
        errors = await self.host.read(Reg.ERR_COUNTS)
        irq_status = await self.host.read(Reg.IRQ_STATUS)
        assert (scrub_errors, errors) == (0, 0), \
            f"SCRUB_ERRORS {scrub_errors:#x}, ERR_COUNTS {errors:#x} after the first pass"
        assert irq_status & IRQ_INIT_DONE, f"IRQ_STATUS.INIT_DONE clear ({irq_status:#x})"
        assert not irq_status & IRQ_UNCORRECTABLE, f"IRQ_STATUS {irq_status:#x}"


@pyuvm.test()
class TileToGangTest(TopTest):
    """Three IPv4 tiles become an IPv6 gang under traffic, and back."""

    async def body(self):
        await self.init()
        rng = random.Random("tile_to_gang")
        for tile in range(3):
            rule = Rule(priority=10 + tile, action=0x400 + tile,
                        src_addr=prefix(ipv4_address(f"10.{tile}.0.0"), 16))
            expect_status(await self.run(insert_image(256 * tile + 1, rule)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)

        v6_rules = [Rule(priority=5 + i, action=0x600 + i, ipv6=True,
                         src_addr=(v6(f"2001:db8:{i}::"), ((1 << 48) - 1) << 80))
                    for i in range(3)]
        traffic = []
        for _ in range(400):
            if rng.random() < 0.5:
                traffic.append(headers.ipv4(src=f"10.{rng.randrange(4)}.7.7"))
            else:
                traffic.append(header_for_rule(rng, rng.choice(v6_rules)))
        task = await self.send(traffic, gaps=lambda _: rng.choice((0, 0, 2)), wait=False)
        expect_status(await self.run(profile_image(0, PROFILE_IPV6, whole_gang=True)),
                      Status.DONE)
        for index, rule in enumerate(v6_rules):
            expect_status(await self.run(insert_image(index * 7, rule)), Status.DONE)
        expect_status(await self.run(insert_image(256 + 7, v6_rules[0])),
                      Status.PROFILE_MISMATCH)
        expect_status(await self.run(commit_image()), Status.DONE)
        expect_status(await self.run(profile_image(1, PROFILE_IPV4)), Status.GANG_NOT_ALIGNED)
        expect_status(await self.run(profile_image(0, PROFILE_IPV6)), Status.GANG_NOT_ALIGNED)
        await self.cycles(300)
        expect_status(await self.run(profile_image(0, PROFILE_IPV4, whole_gang=True)),
                      Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await task


@pyuvm.test()
class Ipv6BeyondWindowTest(TopTest):
    """IPv6 transport header past byte 128: zero ports, counted as truncated."""

    async def body(self):
        await self.init()
        expect_status(await self.run(profile_image(0, PROFILE_IPV6, whole_gang=True)),
                      Status.DONE)
        for value in (80, 81):
            expect_status(await self.run(add_boundary_image(value, field_dst=True)), Status.DONE)
        expect_status(await self.run(add_boundary_image(1, field_dst=True)), Status.DONE)
        dst = (v6("2001:db8:83:4::"), ((1 << 64) - 1) << 64)
        expect_status(await self.run(insert_image(1, Rule(
            priority=1, action=0x80, ipv6=True, dst_addr=dst, dst_port=(80, 80)))), Status.DONE)
        expect_status(await self.run(insert_image(2, Rule(
            priority=2, action=0x00, ipv6=True, dst_addr=dst, dst_port=(0, 0)))), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.host.write(Reg.STAT_TRUNC, 0)

        # Either the second extension header or the TCP header crosses byte 128
        beyond = []
        for dest_length in (40, 32, 40, 32, 40, 32):
            ext = [headers.ext_header("hbh", length=40),
                   headers.ext_header("dest", length=dest_length)]
            beyond.append(headers.ipv6(ext=ext, l4="tcp", dport=80, name="v6_beyond_window"))
        inside = [headers.ipv6(l4="tcp", dport=80, name="v6_inside") for _ in range(6)]
        await self.send([h for pair in zip(beyond, inside) for h in pair])
        await self.settle()
        trunc = await self.host.read(Reg.STAT_TRUNC)
        assert trunc == len(beyond), f"STAT_TRUNC {trunc}, expected {len(beyond)}"
        for index, observed in enumerate(self.monitor.observed):
            wanted = 2 if index % 2 == 0 else 1
            assert observed.result.rule_id == wanted, \
                f"header {index}: rule {observed.result.rule_id}, expected {wanted}"


@pyuvm.test()
class RuleIdEdgesTest(TopTest):
    """Rule IDs that name no slot, and TCAM replacement through a free entry.
    Statuses are left to the scoreboard so that every case is reported."""

    async def body(self):
        await self.init()
        rule = tcam_rule(4, 0x44, protocol=(17, 0xFF))
        images = [
            counters_image(3 * 256),
            counters_image(3072 + self.tcam_entries),
            modify_image(3 * 256, 1),
            delete_image(3 * 256),
            insert_image(3 * 256, Rule(priority=1, action=1)),
            insert_image(3072, rule),
            commit_image(),
            delete_image(3072),
            insert_image(3072, rule),
            insert_image(3073, rule),
            commit_image(),
        ]
        for image in images:
            await self.run(image)
        await self.send([headers.ipv4(l4="udp") for _ in range(10)])
        await self.settle()
        await self.run(counters_image(3073))
        await self.run(counters_image(DEFAULT_RULE))


@pyuvm.test()
class CounterGenerationTest(TopTest):
    """Counter generations of a slot reused after a delete and after a profile command."""

    async def body(self):
        await self.init()
        rules = {rule_id: Rule(priority=1, action=0x90 + tile, protocol=(17, 0xFF),
                               src_addr=prefix(ipv4_address(f"10.9.{tile}.0"), 24))
                 for tile, rule_id in enumerate((0, 256))}
        traffic = {rule_id: [headers.ipv4(src=f"10.9.{tile}.1", l4="udp", frame_len=100)] * 5
                   for tile, rule_id in enumerate((0, 256))}
        for rule_id, rule in rules.items():
            expect_status(await self.run(insert_image(rule_id, rule)), Status.DONE)
            expect_status(await self.run(commit_image()), Status.DONE)
            await self.send(traffic[rule_id])
            await self.settle()
            expect_status(await self.run(counters_image(rule_id)), Status.DONE)
        expect_status(await self.run(delete_image(0)), Status.DONE)
        expect_status(await self.run(profile_image(1, PROFILE_IPV4)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        for rule_id, rule in rules.items():
            expect_status(await self.run(insert_image(rule_id, rule)), Status.DONE)
            expect_status(await self.run(commit_image()), Status.DONE)
            await self.send(traffic[rule_id])
            await self.settle()
            expect_status(await self.run(counters_image(rule_id)), Status.DONE)


@pyuvm.test()
class SlotRewriteTest(TopTest):
    """One slot deleted and written twice in a batch while its live rule counts."""

    async def body(self):
        await self.init()
        slot = 5
        match = dict(protocol=(17, 0xFF), src_addr=prefix(ipv4_address("10.7.0.0"), 24))
        live, first, second = (Rule(priority=2, action=action, **match)
                               for action in (0xA1, 0xB2, 0xC3))
        traffic = [headers.ipv4(src="10.7.0.9", l4="udp", frame_len=100)]
        expect_status(await self.run(insert_image(slot, live)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.send(traffic * 5)
        await self.settle()
        for rule in (first, second):
            expect_status(await self.run(delete_image(slot)), Status.DONE)
            expect_status(await self.run(insert_image(slot, rule)), Status.DONE)
        await self.send(traffic * 3)
        await self.settle()
        expect_status(await self.run(counters_image(slot)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.send(traffic * 4)
        await self.settle()
        expect_status(await self.run(counters_image(slot)), Status.DONE)


# ============================================================================
# IPv6 non-first fragments
# ============================================================================

FRAGMENT_SRC = "2001:db8:44::5"
FRAGMENT_DST = "2001:db8:185::9"
FRAGMENT_OFFSET = 185
FRAGMENT_DSCP = 10
FRAGMENT_IN_PORT = 5
FRAGMENT_ENTRY = TCAM_RULE_BASE
OPTIONS_NUMBERS = {"hbh": headers.EXT_HOP_BY_HOP, "dest": headers.EXT_DEST_OPTIONS}


def fragment_data(opening):
    """Fragment data whose first eight bytes read like an extension header
    and the next four like a UDP header with nonzero ports."""
    return bytes(opening).ljust(8, b"\0") + bytes((0x13, 0x88, 0x00, 0x35)) + bytes(range(16, 112))


def nonfirst_fragment(opening=(headers.PROTO_UDP, 0), options=None, vlans=(), name="v6_nonfirst"):
    """IPv6 non-first fragment whose fragment header names destination
    options, after an optional hop-by-hop or destination options header,
    with every one of the 128 bytes valid."""
    fragment = IPv6ExtHdrFragment(nh=headers.EXT_DEST_OPTIONS, offset=FRAGMENT_OFFSET, m=1,
                                  id=0x5EED)
    chain = [fragment]
    first = headers.EXT_FRAGMENT
    if options is not None:
        layer = headers.ext_header(options).copy()
        layer.nh = headers.EXT_FRAGMENT
        chain.insert(0, layer)
        first = OPTIONS_NUMBERS[options]
    packet = headers.ethernet(vlans, headers.ETH_IPV6) / \
        IPv6(src=FRAGMENT_SRC, dst=FRAGMENT_DST, tc=FRAGMENT_DSCP << 2, nh=first)
    for layer in chain:
        packet = packet / layer
    header = headers.from_packet(packet / Raw(fragment_data(opening)), in_port=FRAGMENT_IN_PORT,
                                 name=name)
    assert header.n == headers.HDR_BYTES, f"{name}: {header.n} valid bytes"
    return header


def rfc_fields(header):
    """Key fields of a non-first fragment as scapy reads the frame. The
    header chain ends at the fragment header, whose next header is the
    protocol, and ports and TCP flags are zero (RFC 8200, section 4.5)."""
    packet = Ether(header.data[:header.n])
    ip6 = packet[IPv6]
    fragment = packet[IPv6ExtHdrFragment]
    assert fragment.offset != 0, f"{header.name}: first fragment"
    return headers.HdrFields(l3=headers.L3_IPV6, src_addr=v6(ip6.src), dst_addr=v6(ip6.dst),
                             protocol=fragment.nh, dscp=ip6.tc >> 2, fragment=1,
                             in_port=header.in_port)


def fragment_rule(fields):
    """TCAM rule exact on the addresses, protocol, zero ports and metadata."""
    every_bit = (1 << 128) - 1
    return tcam_rule(1, 0x0F44, ipv6=True, src_addr=(fields.src_addr, every_bit),
                     dst_addr=(fields.dst_addr, every_bit), src_port=(0, 0xFFFF),
                     dst_port=(0, 0xFFFF), protocol=(fields.protocol, 0xFF),
                     meta=(fields.meta, 0xFFFF))


class NonFirstFragmentTest(TopTest):
    """Non-first IPv6 fragments against a TCAM entry on the key that RFC 8200
    gives them. Each must hit the entry and none may count in STAT_TRUNC."""

    def fragments(self):
        raise NotImplementedError

    async def body(self):
        await self.init()
        sent = self.fragments()

        # RFC reading and the model agree on every key
        wanted = rfc_fields(sent[0])
        for header in sent:
            expected = rfc_fields(header)
            modelled = headers.dissect(header.data, header.n, header.in_port)
            assert modelled == expected and not modelled.truncated, \
                f"{header.name}: model {modelled.describe()} truncated={modelled.truncated}, " \
                f"RFC 8200 {expected.describe()}"
            assert expected == wanted, f"{header.name}: key differs from {sent[0].name}"

        expect_status(await self.run(insert_image(FRAGMENT_ENTRY, fragment_rule(wanted))),
                      Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.host.write(Reg.STAT_TRUNC, 0)
        await self.send(sent)
        await self.settle()
        trunc = await self.host.read(Reg.STAT_TRUNC)

        observed = [item.result for item in self.monitor.observed[-len(sent):]]
        wrong = [f"{header.name}: {result.describe()}" for header, result in zip(sent, observed)
                 if (result.hit, result.rule_id) != (1, FRAGMENT_ENTRY)]
        assert not wrong and trunc == 0, \
            (f"expected a hit on rule {FRAGMENT_ENTRY} (protocol {wanted.protocol}, ports 0, "
             f"fragment flag) for all {len(sent)} headers and STAT_TRUNC 0, observed "
             f"{len(wrong)} other results ({'; '.join(wrong) or 'none'}) and STAT_TRUNC {trunc}")


@pyuvm.test()
class Ipv6NonFirstFragmentTest(NonFirstFragmentTest):
    """Fragment header first, its data opening like destination options that
    name UDP."""

    def fragments(self):
        return [nonfirst_fragment()]


@pyuvm.test()
class Ipv6NonFirstFragmentSecondTest(NonFirstFragmentTest):
    """Fragment header after a hop-by-hop or a destination options header."""

    def fragments(self):
        return [nonfirst_fragment(options=kind, name=f"v6_{kind}_nonfirst")
                for kind in OPTIONS_NUMBERS]


@pyuvm.test()
class Ipv6NonFirstFragmentVlanTest(NonFirstFragmentTest):
    """Fragment header first, behind one and two VLAN tags."""

    def fragments(self):
        return [nonfirst_fragment(vlans=[(headers.TPID_CTAG, 100)], name="v6_ctag_nonfirst"),
                nonfirst_fragment(vlans=[(headers.TPID_STAG, 200), (headers.TPID_CTAG, 100)],
                                  name="v6_qinq_nonfirst")]


@pyuvm.test()
class Ipv6NonFirstFragmentDataTest(NonFirstFragmentTest):
    """Fragment data that opens like a hop-by-hop, fragment, or destination
    options header, or like destination options reaching past byte 128.
    None of it is parsed or counted as truncated."""

    def fragments(self):
        openings = {"hbh": (headers.EXT_HOP_BY_HOP, 0), "fragment": (headers.EXT_FRAGMENT, 0),
                    "dest": (headers.EXT_DEST_OPTIONS, 0), "long_dest": (headers.PROTO_UDP, 0xFF)}
        return [nonfirst_fragment(opening, name=f"v6_nonfirst_data_{kind}")
                for kind, opening in openings.items()] + \
            [nonfirst_fragment((headers.EXT_HOP_BY_HOP, 0), options="hbh",
                               name="v6_hbh_nonfirst_data_hbh")]


# ============================================================================
# Measured targets
# ============================================================================

def _repeat(pool, count):
    return [pool[i % len(pool)] for i in range(count)]


@pyuvm.test()
class LatencyTest(TopTest):
    """Every result leaves a fixed number of cycles after acceptance."""

    async def body(self):
        await self.init()
        config = await self.host.read(Reg.CONFIG)
        expect_status(await self.run(insert_image(2, Rule(priority=1, action=2,
                                                          protocol=(6, 0xFF)))), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        rng = random.Random("latency")
        pool = [headers.random_header(rng) for _ in range(32)]
        await self.send(_repeat(pool, 400), gaps=lambda i: rng.choice((0, 0, 0, 1, 7)))
        await self.settle()
        latencies = {result.cycle - accepted.cycle
                     for accepted, result in zip(self.driver.log_accepted, self.monitor.observed)}
        self.logger.info(f"MEASURED lookup latency: {sorted(latencies)} cycles "
                         f"(CONFIG reports {(config >> 16) & 0xFF}, limit {LATENCY_LIMIT})")
        assert len(latencies) == 1, f"latency varies: {sorted(latencies)}"
        latency = latencies.pop()
        assert latency <= LATENCY_LIMIT, f"latency {latency} above {LATENCY_LIMIT}"
        assert latency == (config >> 16) & 0xFF, "latency differs from CONFIG"
        assert latency == LOOKUP_LATENCY, f"latency {latency}, specified {LOOKUP_LATENCY}"


@pyuvm.test()
class ThroughputIdleTest(TopTest):
    """One header per cycle with no update running."""

    async def body(self):
        await self.init()
        rng = random.Random("throughput_idle")
        pool = [headers.random_header(rng) for _ in range(16)]
        await self.send(_repeat(pool, 2000))
        await self.settle()
        log = self.driver.log_accepted
        cycles = log[-1].cycle - log[0].cycle + 1
        rate = len(log) / cycles
        self.logger.info(f"MEASURED throughput without updates: {len(log)} headers in "
                         f"{cycles} cycles = {rate:.4f} per cycle")
        assert len(log) == cycles, f"input not ready every cycle ({rate:.4f} per cycle)"


@pyuvm.test()
class ThroughputUpdatesTest(TopTest):
    """Header rate while insert and delete batches run back to back."""

    watchdog_cycles = 400000

    async def body(self):
        await self.init()
        rng = random.Random("throughput_updates")
        pool = [headers.random_header(rng) for _ in range(16)]
        task = await self.send(_repeat(pool, 30000), wait=False)
        await self.cycles(100)
        first = self.driver.accepted
        start = self.clock.cycle
        for index in range(12):
            slot = 16 + index % 4
            rule = Rule(priority=20 + index, action=index,
                        src_addr=prefix(rng.getrandbits(32), 8), protocol=(6, 0xFF))
            await self.push(insert_image(slot, rule))
            await self.push(delete_image(slot))
        await self.drain_commands(limit=40000)
        end = self.clock.cycle
        rate = (self.driver.accepted - first) / (end - start)
        self.logger.info(f"MEASURED throughput with back-to-back updates: {rate:.4f} headers "
                         f"per cycle over {end - start} cycles (target {UPDATE_THROUGHPUT_MIN:.4f})")
        await task
        assert rate >= UPDATE_THROUGHPUT_MIN, f"update throughput {rate:.4f}"


@pyuvm.test()
class LandingTimeTest(TopTest):
    """Insert and delete landing under full lookup load, IPv4 and IPv6."""

    watchdog_cycles = 200000

    async def measure(self, image):
        await self.host.write(Reg.IRQ_CLEAR, 0x1F)
        record = await self.push(image)
        limit = record.push_cycle + 4 * LANDING_LIMIT
        while not [c for c in self.irq.rises if c >= record.push_cycle - 2]:
            assert self.clock.cycle < limit, "no completion interrupt"
            await RisingEdge(self.dut.clk)
        rise = [c for c in self.irq.rises if c >= record.push_cycle - 2][0]
        await self.drain_commands()
        return rise - record.push_cycle, record

    async def body(self):
        await self.init()
        rng = random.Random("landing_time")
        pool = [headers.random_header(rng) for _ in range(16)]
        task = await self.send(_repeat(pool, 14000), wait=False)
        await self.cycles(50)
        figures = []
        for index in range(6):
            rule = Rule(priority=index, action=index, src_addr=prefix(rng.getrandbits(32), 4),
                        dst_addr=prefix(rng.getrandbits(32), 2))
            figures.append(("ipv4 insert",) + await self.measure(insert_image(256 + index, rule)))
        figures.append(("ipv4 delete",) + await self.measure(delete_image(256)))
        expect_status(await self.run(profile_image(0, PROFILE_IPV6, whole_gang=True)),
                      Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        for index in range(3):
            rule = Rule(priority=index, action=index, ipv6=True,
                        src_addr=(rng.getrandbits(128), ((1 << 8) - 1) << 120))
            figures.append(("ipv6 insert",) + await self.measure(insert_image(index, rule)))
        figures.append(("ipv6 delete",) + await self.measure(delete_image(0)))
        await task
        for name, cycles, record in figures:
            self.logger.info(f"MEASURED landing time {name}: {cycles} cycles "
                             f"({status_name(record.completion.status)})")
        worst = max(cycles for _, cycles, _ in figures)
        self.logger.info(f"MEASURED worst landing time: {worst} cycles (limit {LANDING_LIMIT})")
        assert worst <= LANDING_LIMIT, f"landing time {worst} cycles"


@pyuvm.test()
class CommitTimeTest(TopTest):
    """Drain and resync of a commit, seen through STATUS.EPOCH_BUSY."""

    async def body(self):
        await self.init()
        rng = random.Random("commit_time")
        pool = [headers.random_header(rng) for _ in range(16)]
        task = await self.send(_repeat(pool, 6000), wait=False)
        await self.cycles(50)
        durations = []
        for index in range(4):
            expect_status(await self.run(modify_image(DEFAULT_RULE, index)), Status.DONE)
            record = await self.push(commit_image())
            first_busy = last_busy = None
            start = self.clock.cycle
            while self.clock.cycle - start < 4 * COMMIT_LIMIT:
                status = await self.host.read(Reg.STATUS)
                if status & STATUS_EPOCH_BUSY:
                    first_busy = first_busy if first_busy is not None else self.clock.cycle
                    last_busy = self.clock.cycle
                elif first_busy is not None:
                    break
            assert first_busy is not None, "EPOCH_BUSY never seen after a commit"
            durations.append((record.push_cycle, first_busy, last_busy, self.clock.cycle))
            await self.drain_commands()
        await task
        for push, first, last, clear in durations:
            self.logger.info(f"MEASURED commit: EPOCH_BUSY from cycle {first - push} to "
                             f"{last - push}..{clear - push} after the push")
        worst = max(clear - push for push, _, _, clear in durations)
        self.logger.info(f"MEASURED worst commit drain and resync: at most {worst} cycles "
                         f"from the push (limit {COMMIT_LIMIT})")
        assert worst <= COMMIT_LIMIT, f"commit drain and resync {worst} cycles"


# ============================================================================
# TCAM action edits
# ============================================================================

@pyuvm.test()
class TcamModifyTest(TopTest):
    """Modify action on TCAM rules under traffic takes effect exactly at the commit."""

    stall_chance = 0.2

    async def body(self):
        await self.init()
        v4_id, v6_id = TCAM_RULE_BASE + 2, TCAM_RULE_BASE + 9
        v4_rule = tcam_rule(3, 0x7000, protocol=(17, 0xFF),
                            src_addr=prefix(ipv4_address("10.20.0.0"), 16))
        v6_rule = tcam_rule(3, 0x7600, ipv6=True, protocol=(6, 0xFF),
                            dst_addr=(v6("2001:db8:20::"), ((1 << 48) - 1) << 80))
        backstop = Rule(priority=9, action=0x7F00, protocol=(17, 0xFF))
        expect_status(await self.run(insert_image(v4_id, v4_rule)), Status.DONE)
        expect_status(await self.run(insert_image(v6_id, v6_rule)), Status.DONE)
        expect_status(await self.run(insert_image(4, backstop)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)

        rng = random.Random("tcam_modify")
        pool = [headers.ipv4(src=f"10.20.{i}.1", l4="udp", dport=53) for i in range(4)] + \
            [headers.ipv6(dst=f"2001:db8:20::{i}", l4="tcp", dport=80) for i in range(4)]
        task = await self.send([rng.choice(pool) for _ in range(2500)], wait=False)

        # Committed action of each TCAM rule, by epoch
        actions = {v4_id: {1: v4_rule.action}, v6_id: {1: v6_rule.action}}
        epoch = 1
        for round_index in range(8):
            staged = {}
            for rule_id in (v4_id, v6_id):
                if rng.random() < 0.7:
                    for _ in range(rng.choice((1, 1, 2))):
                        staged[rule_id] = 0x10000 * (round_index + 1) + rng.getrandbits(12)
                        expect_status(await self.run(modify_image(rule_id, staged[rule_id])),
                                      Status.DONE)
            if round_index % 3 == 1:
                expect_status(await self.run(counters_image(v4_id)), Status.DONE)
            await self.cycles(rng.randrange(10, 80))
            expect_status(await self.run(commit_image()), Status.DONE)
            epoch += 1
            for rule_id in (v4_id, v6_id):
                actions[rule_id][epoch] = staged.get(rule_id, actions[rule_id][epoch - 1])
            await self.cycles(rng.randrange(10, 80))
        await task
        await self.settle()

        checked = 0
        for observed in self.monitor.observed:
            result = observed.result
            if result.rule_id in actions:
                wanted = actions[result.rule_id].get(result.epoch)
                assert result.action == wanted, \
                    (f"result {observed.index}: rule {result.rule_id} epoch {result.epoch} "
                     f"action {result.action:#x}, committed {wanted}")
                checked += 1
        self.logger.info(f"TCAM actions checked on {checked} results over {epoch} epochs")
        assert checked > 1000, f"only {checked} results hit the TCAM rules"


# ============================================================================
# Register port
# ============================================================================

def same_cycle(seen):
    return len({seen[name] for name in ("aw", "w", "ar")}) == 1


@pyuvm.test()
class RegisterConcurrencyTest(TopTest):
    """Reads in the cycle of a write to the same register, and byte strobes."""

    async def body(self):
        await self.init()
        host = self.host

        # Identity registers, and a write to VERSION that must be ignored
        config = self.num_tiles | self.tcam_entries << 8 | LOOKUP_LATENCY << 16
        identity = {Reg.ID: BLOCK_ID, Reg.CONFIG: config, Reg.VERSION: VERSION_VALUE}
        for register, value in identity.items():
            got = await host.read(register)
            assert got == value, f"{register.name} reads {got:#010x}, expected {value:#010x}"
        seen, response, value = await host.raw_access((Reg.VERSION, 0x0002FFFF, 0xF),
                                                      Reg.VERSION)
        assert same_cycle(seen), f"VERSION write and read not taken together: {seen}"
        assert response == AxiResp.OKAY, f"VERSION write answered {response}, expected OKAY"
        assert value == VERSION_VALUE, f"VERSION read beside the write returned {value:#x}"
        assert await host.write(Reg.VERSION, 0) == AxiResp.OKAY, "VERSION write not OKAY"
        for register, value in identity.items():
            got = await host.read(register)
            assert got == value, (f"{register.name} reads {got:#010x} after the VERSION "
                                  f"writes, expected {value:#010x}")

        # Same register, read and write in one cycle
        await host.write(Reg.IRQ_MASK, IRQ_COMPLETION | IRQ_CMD_OVERFLOW)
        seen, response, value = await host.raw_access((Reg.IRQ_MASK, 0x13, 0xF), Reg.IRQ_MASK)
        assert same_cycle(seen), f"IRQ_MASK write and read not taken together: {seen}"
        assert response == AxiResp.OKAY and value == IRQ_COMPLETION | IRQ_CMD_OVERFLOW, \
            f"IRQ_MASK read beside the write returned {value:#x}"
        assert await host.read(Reg.IRQ_MASK) == 0x13, "IRQ_MASK after the write"
        await host.write(Reg.IRQ_MASK, IRQ_COMPLETION)

        await host.write(Reg.STAGING + 4 * 5, 0x5A5A0001)
        seen, _, value = await host.raw_access((Reg.STAGING + 4 * 5, 0x0BADCAFE, 0xF),
                                               Reg.STAGING + 4 * 5)
        assert same_cycle(seen), f"STAGING write and read not taken together: {seen}"
        assert value == 0x5A5A0001, f"STAGING read beside the write returned {value:#x}"
        assert await host.read(Reg.STAGING + 4 * 5) == 0x0BADCAFE, "STAGING after the write"
        host.staged[5] = 0x0BADCAFE

        # Clear-on-write counters return the count before the clear
        await self.send([headers.arp(name="arp") for _ in range(7)])
        await self.settle()
        assert await host.read(Reg.STAT_NONIP) == 7, "STAT_NONIP before the clear"
        seen, _, value = await host.raw_access((Reg.STAT_NONIP, 0, 0xF), Reg.STAT_NONIP)
        assert same_cycle(seen), f"STAT_NONIP write and read not taken together: {seen}"
        assert value == 7, f"STAT_NONIP read beside the clear returned {value}"
        assert await host.read(Reg.STAT_NONIP) == 0, "STAT_NONIP after the clear"

        # Pop beside a COMPLETION read returns the record before the pop
        for index in range(3):
            await host.push(modify_image(DEFAULT_RULE, 0xD0 + index), self.accepted)
        start = self.clock.cycle
        while await host.completion_level() < 3:
            assert self.clock.cycle - start < 4000, "completions did not arrive"
        for word in (0, 1, 2):
            before, seen, value = await host.raw_pop(read_word=word, accepted=self.accepted)
            assert same_cycle(seen), f"CPL_POP write and COMPLETION read not together: {seen}"
            assert value == before[word], \
                f"COMPLETION[{word}] beside the pop {value:#x}, before it {before[word]:#x}"
        await self.drain_commands()

        # Byte strobes on STAGING build an insert image lane by lane
        rng = random.Random("register_strobes")
        rule = Rule(priority=2, action=0x51B0_0001, protocol=(17, 0xFF),
                    src_addr=prefix(ipv4_address("10.31.0.0"), 16))
        image = insert_image(40, rule)
        for word in range(len(image)):
            await host.write(Reg.STAGING + 4 * word, rng.getrandbits(32))
        lanes = [(word, lane) for word in range(len(image)) for lane in range(4)]
        rng.shuffle(lanes)
        while lanes:
            word, lane = lanes.pop()
            data = (image[word] >> (8 * lane)) & 0xFF
            if lane % 2 == 0 and (word, lane + 1) in lanes:
                lanes.remove((word, lane + 1))
                data = (image[word] >> (8 * lane)) & 0xFFFF
                await host.axil.write(Reg.STAGING + 4 * word + lane, data.to_bytes(2, "little"))
            else:
                await host.axil.write(Reg.STAGING + 4 * word + lane, bytes([data]))
        readback = [await host.read(Reg.STAGING + 4 * word) for word in range(len(image))]
        mismatched = [word for word in range(len(image)) if readback[word] != image[word]]
        assert not mismatched, f"STAGING words {mismatched} differ after byte writes"
        host.staged = list(image)
        expect_status(await self.run(insert_image(40, rule)), Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.send([headers.ipv4(src=f"10.31.{i}.2", l4="udp") for i in range(8)])

        # IRQ_MASK takes its lanes, byte 1 holds nothing
        await host.axil.write(Reg.IRQ_MASK + 1, b"\x1f")
        assert await host.read(Reg.IRQ_MASK) == IRQ_COMPLETION, "IRQ_MASK byte 1 write"
        await host.axil.write(Reg.IRQ_MASK, b"\x15")
        assert await host.read(Reg.IRQ_MASK) == 0x15, "IRQ_MASK byte 0 write"
        await host.write(Reg.IRQ_MASK, IRQ_COMPLETION)

        # Other registers take the whole word whatever the strobes
        await self.send([headers.arp(name="arp") for _ in range(3)])
        await self.settle()
        seen, response, _ = await host.raw_access((Reg.STAT_NONIP, 0, 0x4))
        assert response == AxiResp.OKAY
        assert await host.read(Reg.STAT_NONIP) == 0, "STAT_NONIP not cleared by a lane 2 write"
        record, _, _ = await host.raw_push(modify_image(40, 0x51B0_0002), strobe=0x8,
                                           accepted=self.accepted)
        assert record.response == AxiResp.OKAY, "lane 3 push refused"
        assert await host.wait_completion(), "no completion for the lane 3 push"
        await host.raw_pop(strobe=0x2, accepted=self.accepted)
        assert await host.completion_level() == 0, "lane 1 pop left the completion queued"
        expect_status(record, Status.DONE)
        expect_status(await self.run(commit_image()), Status.DONE)
        await self.send([headers.ipv4(src=f"10.31.{i}.2", l4="udp") for i in range(8)])


# ============================================================================
# Maintenance share
# ============================================================================

class ReadySampler:
    """Header waiting and maintenance slot per cycle, sampled mid-cycle."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.samples = []
        self.output_stalled = 0
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.clk)
            waiting = int(dut.s_axis_hdr_tvalid.value)
            ready = int(dut.s_axis_hdr_tready.value)
            self.output_stalled += not int(dut.m_axis_res_tready.value)
            self.samples.append((self.clock.cycle, waiting, int(waiting and not ready)))


class EngineWatch:
    """STATUS.ENGINE_BUSY and the completion queue level, read back to back
    on the read channel while commands are pushed on the write channel."""

    def __init__(self, host, clock):
        self.host = host
        self.clock = clock
        self.samples = []
        self.running = True

    @property
    def completed(self):
        return self.samples[-1][2] if self.samples else 0

    async def run(self):
        while self.running:
            status = await self.host.read(Reg.STATUS)
            level = await self.host.read(Reg.QUEUE_LEVEL)
            self.samples.append((self.clock.cycle, bool(status & STATUS_ENGINE_BUSY),
                                 (level >> 16) & 0x7F))

    def completion_cycles(self, count):
        cycles = []
        for cycle, _, level in self.samples:
            while len(cycles) < min(level, count):
                cycles.append(cycle)
        return cycles


class Window:
    """One measured batch: its cycles, commands and engine samples."""

    def __init__(self, start, end, accepted, records, watch):
        self.start = start
        self.end = end
        self.accepted = accepted
        self.records = records
        self.watch = watch


class MaintenanceShare(TopTest):
    """Maintenance slots while the engine runs update batches, with headers
    offered every cycle. Only the batches run through measure() count."""

    watchdog_cycles = 400000
    host_rules = 20
    # Least share of the engine's busy cycles spent at the vector-phase slot
    # rate, for a mix meant to keep the engine in that phase
    vector_phase_min = None

    async def body(self):
        await self.init()
        self.windows = []
        rng = random.Random("maintenance_share")
        pool = [headers.random_header(rng) for _ in range(16)]
        self.sampler = ReadySampler(self.dut, self.clock)
        offering = [True]

        # Headers are offered in every cycle until the last batch is done
        async def offer():
            while offering[0]:
                await self.send(_repeat(pool, 1000))

        task = cocotb.start_soon(offer())
        await self.cycles(50)
        sample_task = cocotb.start_soon(self.sampler.run())
        await self.batches()
        self.sampler.running = False
        offering[0] = False
        await sample_task
        await task
        await self.settle()
        self.report()

    async def setup(self, images):
        for image in images:
            expect_status(await self.run(image), Status.DONE)

    async def measure(self, images, limit=60000):
        """Push a batch back to back and wait until every command completed.
        Completions are popped only after the batch, so that each one shows
        in QUEUE_LEVEL."""
        assert len(images) <= 64, "batch longer than the completion queue"
        watch = EngineWatch(self.host, self.clock)
        start, first = self.clock.cycle, self.driver.accepted
        watch_task = cocotb.start_soon(watch.run())
        records = [await self.push(image) for image in images]
        while watch.completed < len(images):
            assert self.clock.cycle - start < limit, \
                f"{watch.completed} of {len(images)} commands completed in {limit} cycles"
            await RisingEdge(self.dut.clk)
        end, accepted = self.clock.cycle, self.driver.accepted - first
        watch.running = False
        await watch_task
        await self.drain_commands()
        self.windows.append(Window(start, end, accepted, records, watch))

    def report(self):
        slots_by_cycle = {cycle: (waiting, slot) for cycle, waiting, slot in self.sampler.samples}
        waiting = slots = cycles = accepted = busy = polls = 0
        worst, crowded = 0, []
        per_opcode = {}
        for window in self.windows:
            span = range(window.start, window.end)
            marks = [slots_by_cycle.get(cycle, (0, 0)) for cycle in span]
            cycles += len(span)
            accepted += window.accepted
            waiting += sum(w for w, _ in marks)
            slots += sum(m for _, m in marks)
            for index in range(len(marks) - 3):
                group = marks[index:index + 4]
                if all(w for w, _ in group):
                    count = sum(m for _, m in group)
                    worst = max(worst, count)
                    if count > 1 and len(crowded) < 5:
                        crowded.append(window.start + index)
            inside = [busy_now for cycle, busy_now, _ in window.watch.samples
                      if window.start <= cycle < window.end]
            busy += sum(inside)
            polls += len(inside)

            # Each command runs from its push, or the previous completion,
            # to its own completion
            done = window.watch.completion_cycles(len(window.records))
            previous = window.start
            for record, finish in zip(window.records, done):
                begin = max(previous, record.push_cycle)
                taken = sum(slots_by_cycle.get(cycle, (0, 0))[1] for cycle in range(begin, finish))
                name = status_name(record.completion.status) if record.completion else "none"
                key = (describe_image(record.words).split()[0], name)
                entry = per_opcode.setdefault(key, [0, 0, 0])
                entry[0] += 1
                entry[1] += finish - begin
                entry[2] += taken
                previous = finish

        for (opcode, status), (count, length, taken) in sorted(per_opcode.items()):
            self.logger.info(f"MEASURED {opcode} {status}: {count} commands, {length / count:.0f} "
                             f"cycles and {taken / count:.1f} maintenance slots each")
        busy_share = busy / polls if polls else 0.0
        busy_cycles = busy_share * cycles
        vector_phase = 4 * slots / busy_cycles if busy_cycles else 0.0
        share = slots / waiting if waiting else 0.0
        pipeline = slots / (slots + accepted) if slots + accepted else 0.0
        rate = accepted / cycles if cycles else 0.0
        self.logger.info(f"MEASURED engine busy in {busy_share:.4f} of {cycles} cycles of "
                         f"{len(self.windows)} batches, from {polls} STATUS reads")
        self.logger.info(f"MEASURED maintenance share: {slots} slots in {waiting} cycles with a "
                         f"header waiting = {share:.4f} (bound 0.25), worst {worst} in 4 cycles, "
                         f"{pipeline:.4f} of the pipeline slots")
        self.logger.info(f"MEASURED slots per busy engine cycle at the one-in-four rate: "
                         f"{vector_phase:.4f}")
        self.logger.info(f"MEASURED throughput with vector-phase batches: {rate:.4f} headers "
                         f"per cycle over {cycles} cycles (target {UPDATE_THROUGHPUT_MIN:.4f})")
        assert self.sampler.output_stalled == 0, "result output stalled during the measurement"
        assert waiting > 10000, f"only {waiting} cycles with a header waiting"
        assert worst <= 1, f"{worst} maintenance slots in 4 cycles, first at cycles {crowded}"
        assert share <= 0.25, f"maintenance share {share:.4f}"
        assert rate >= UPDATE_THROUGHPUT_MIN, f"update throughput {rate:.4f}"
        if self.vector_phase_min is not None:
            assert busy_share >= 0.9, f"engine busy in only {busy_share:.4f} of the batch cycles"
            assert vector_phase >= self.vector_phase_min, \
                f"slots per busy cycle {vector_phase:.4f} of the one-in-four rate"


@pyuvm.test()
class MaintenanceShareTest(MaintenanceShare):
    """Wide IPv4 rules over 20 host rules, inserted and purged, boundary
    splits, IPv6 inserts into a gang and commits, measured as one run."""

    async def batches(self):
        for value in range(1000, 1600, 40):
            expect_status(await self.run(add_boundary_image(value, field_dst=True)), Status.DONE)
        await self.setup([insert_image(256 + value, host_rule_16(value))
                          for value in range(self.host_rules)] + [commit_image()])

        # Wide IPv4 rules over every source vector, inserted and purged
        images = []
        for index in range(6):
            wide = Rule(priority=5 + index, action=0x3100 + index,
                        dst_port=(1000 + 40 * index, 1559))
            images += [insert_image(256 + 100 + index, wide),
                       insert_image(256 + 120 + index, Rule(priority=1, action=index)),
                       delete_image(256 + 120 + index)]
        images += [add_boundary_image(1020, field_dst=True),
                   add_boundary_image(1061, field_dst=True), commit_image()]
        images += [delete_image(256 + 100 + index) for index in range(6)] + [commit_image()]

        # IPv6 gang over the same tiles
        images += [profile_image(0, PROFILE_IPV6, whole_gang=True), commit_image()]
        for index in range(20):
            v6_rule = Rule(priority=20, action=0x6000 + index, ipv6=True,
                           src_addr=(v6(f"2001:db8:{index}::"), ((1 << 48) - 1) << 80))
            images.append(insert_image(index, v6_rule))
        for index in range(4):
            images += [insert_image(100 + index, Rule(priority=2, action=index, ipv6=True,
                                                      dst_port=(1000, 1559))),
                       delete_image(100 + index)]
        images.append(commit_image())
        await self.measure(images)


def host_rule_16(value):
    return Rule(priority=30, action=0x3000 + value,
                src_addr=((10 << 24) | (value << 16), 0xFFFF0000))


def v6_host_rule(value):
    return Rule(priority=20, action=0x6000 + value, ipv6=True,
                src_addr=(v6(f"2001:db8:{value:x}::"), ((1 << 48) - 1) << 80))


def wide_rule(index, ipv6=False):
    """Every source and one destination port range, so the rule covers
    every vector of the source chunks. Only priority and action vary."""
    return Rule(priority=2 + index % 8, action=0x3100 + index, ipv6=ipv6,
                dst_port=(1000, 1559))


@pyuvm.test()
class MaintenanceShareDenseTest(MaintenanceShare):
    """A wide rule loaded ahead of 60 host rules holds its bit in all 62
    vectors of a chunk memory. Each batch deletes it twice and inserts it
    again in its slot, two times over. A delete ends stale, since a full
    purge would need a new vector for every host rule, and the insert into
    the stale slot fits because its final vectors equal the committed ones.
    Every delete and insert touches every vector. The batches run in an
    IPv4 tile, the first with a port interval split, and then in an IPv6
    gang, each ending with a commit. Loading the rules and the gang is left
    out of the measurement."""

    host_rules = 60
    vector_phase_min = 0.5

    def batch(self, rule_id, round_index, ipv6=False, split=False):
        images = []
        for index in range(2):
            images += [delete_image(rule_id), delete_image(rule_id),
                       insert_image(rule_id, wide_rule(4 * round_index + index + 1, ipv6))]
        if split:
            images.append(add_boundary_image(1020, field_dst=True))
        return images + [commit_image()]

    async def batches(self):
        await self.setup([add_boundary_image(value, field_dst=True)
                          for value in range(1000, 1600, 40)])
        await self.setup([insert_image(256 + 100, wide_rule(0))] +
                         [insert_image(256 + value, host_rule_16(value))
                          for value in range(self.host_rules)] + [commit_image()])
        for round_index in range(3):
            await self.measure(self.batch(256 + 100, round_index, split=round_index == 0))

        await self.setup([profile_image(0, PROFILE_IPV6, whole_gang=True), commit_image()])
        await self.setup([insert_image(100, wide_rule(16, ipv6=True))] +
                         [insert_image(value, v6_host_rule(value))
                          for value in range(self.host_rules)] + [commit_image()])
        for round_index in range(4, 7):
            await self.measure(self.batch(100, round_index, ipv6=True))

# ============================================================================
# scrub_tests.py : cocotb tests of dacl_scrubber sequencing
# ============================================================================

import os
import random
import zlib
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

NUM_TILES = int(os.environ["DACL_NUM_TILES"])
TCAM_ENTRIES = int(os.environ["DACL_TCAM_ENTRIES"])
LANE_META_WORDS = int(os.environ["DACL_LANE_META_WORDS"])
PROFILE_WORDS = int(os.environ["DACL_PROFILE_WORDS"])

SLOTS = 256
TABLE_WORDS = 128
VEC_IDS = 64
QUEUE_DEPTH = 64
RULE_ID_W = 12
DEFAULT_RULE_ID = 4095
COUNT_MASK = 0x3F
TILE_COUNT_MASK = 0xFF
REQ_W = 21
RSP_W = 13
TILE_RSP_W = 17

# Table codes
TBL_CHUNK_L, TBL_CHUNK_E, TBL_VECTOR, TBL_LANE_META = 0, 1, 2, 3
TBL_ACTION, TBL_COUNTER, TBL_CMD_QUEUE, TBL_CPL_QUEUE = 7, 8, 9, 10
TBL_PROFILE, TBL_DEFAULT = 11, 13

WALKS = ["tiles", "action", "counters", "queues", "engine"]
OWNERS = ["action", "counters", "queues", "engine"]
PORT_NAMES = {
    "action": ("scrub_action_req", "action_scrub_rsp"),
    "counters": ("scrub_counter_req", "counter_scrub_rsp"),
    "queues": ("scrub_queue_req", "queue_scrub_rsp"),
    "engine": ("scrub_engine_req", "engine_scrub_rsp"),
}


def seed_of(name):
    return zlib.crc32(name.encode())


# ============================================================================
# Expected walks
# ============================================================================

def expected_walk(walk):
    """(table, address) of every step of one pass, in order. Tile addresses
    leave out the tile number, which each tile port adds."""
    action_words = NUM_TILES * SLOTS + TCAM_ENTRIES
    if walk == "tiles":
        return ([(TBL_CHUNK_L, i) for i in range(TABLE_WORDS)]
                + [(TBL_CHUNK_E, i) for i in range(TABLE_WORDS)]
                + [(TBL_VECTOR, i) for i in range(VEC_IDS)])
    if walk == "action":
        return ([(TBL_ACTION, i) for i in range(action_words)]
                + [(TBL_ACTION, 1 << RULE_ID_W | i) for i in range(action_words)]
                + [(TBL_DEFAULT, bank << RULE_ID_W | DEFAULT_RULE_ID) for bank in range(2)])
    if walk == "counters":
        return [(TBL_COUNTER, i) for i in range(action_words + 1)]
    if walk == "queues":
        return ([(TBL_CMD_QUEUE, i) for i in range(QUEUE_DEPTH)]
                + [(TBL_CPL_QUEUE, i) for i in range(QUEUE_DEPTH)])
    return ([(TBL_LANE_META, i) for i in range(LANE_META_WORDS)]
            + [(TBL_PROFILE, i) for i in range(PROFILE_WORDS)])


def unpack_req(value):
    return (value >> 20 & 1, value >> 16 & 0xF, value & 0xFFFF)


def pack_rsp(done, corrected, uncorrectable):
    assert corrected <= COUNT_MASK and uncorrectable <= COUNT_MASK
    return done << 12 | corrected << 6 | uncorrectable


def pack_tile_rsp(done, corrected, uncorrectable):
    """A tile answers with counts of up to 255."""
    assert corrected <= TILE_COUNT_MASK and uncorrectable <= TILE_COUNT_MASK
    return done << 16 | corrected << 8 | uncorrectable


# ============================================================================
# Owners
# ============================================================================

class Owner:
    """One table owner: answers a held request after a random delay and
    checks that the request stays put until then."""

    def __init__(self, bench, name, latencies, tile=False):
        self.tile = tile
        self.bench = bench
        self.name = name
        self.latencies = latencies
        self.current = None
        self.waited = 0
        self.latency = 0
        self.done_now = False
        self.waited_done = False
        self.counts = (0, 0)
        self.steps = []
        self.last_done_cycle = None
        self.gaps = []

    def sample(self, request, cycle):
        """Request seen in this cycle. Returns the response to drive."""
        bench = self.bench
        valid, table, address = request
        self.done_now = False
        if self.current is not None and self.waited_done:
            self.current = None
        if not valid:
            if self.current is not None:
                bench.error(f"{self.name}: request {self.current} dropped before done")
                self.current = None
            return 0
        if self.current is None:
            self.current = (table, address)
            self.waited = 0
            self.waited_done = False
            self.latency = bench.rng.choice(self.latencies)
            if self.last_done_cycle is not None:
                self.gaps.append(cycle - self.last_done_cycle - 1)
            bench.starts.append((self.name, cycle))
        elif self.current != (table, address):
            bench.error(f"{self.name}: request changed from {self.current} to "
                        f"{(table, address)} before done")
            self.current = (table, address)
        self.waited += 1
        if self.waited > self.latency:
            self.done_now = True
            self.waited_done = True
            if self.tile:
                self.counts = (bench.rng.choice([0, 0, 0, 1, 2, 64, 255]),
                               bench.rng.choice([0, 0, 0, 0, 1, 100]))
            else:
                self.counts = (bench.rng.choice([0, 0, 0, 1, 2, 63]),
                               bench.rng.choice([0, 0, 0, 0, 1]))
            self.steps.append(self.current)
            self.last_done_cycle = cycle
            return (pack_tile_rsp if self.tile else pack_rsp)(1, *self.counts)
        return 0


# ============================================================================
# Bench
# ============================================================================

class Bench:

    def __init__(self, dut, name, latencies=(0, 1, 3)):
        self.dut = dut
        self.rng = random.Random(seed_of(name))
        self.errors = []
        self.cycle = 0
        self.owners = {walk: Owner(self, walk, latencies) for walk in OWNERS}
        self.tiles = [Owner(self, f"tile {t}", latencies, tile=True) for t in range(NUM_TILES)]
        self.tile_steps = []
        self.tile_gaps = []
        self.starts = []
        self.passes = 0
        self.expected_counts = [(0, 0), (0, 0)]
        self.counts_checked = 0
        self.resync_rate = 0.0
        self.resync_busy = 0
        self.enable = 1
        self.interval = 0
        self.allowed_last = False
        self.counters = Counter()

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        if len(self.errors) <= 10:
            self.dut._log.error(self.errors[-1])

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.init_busy.value = 1
        dut.epoch_unit_resync_busy.value = 0
        dut.regs_scrub_enable.value = 0
        dut.regs_scrub_interval.value = 0
        dut.tile_scrub_rsp.value = 0
        dut.ingress_scrub_slot_grant.value = 0
        for _, rsp in PORT_NAMES.values():
            getattr(dut, rsp).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.regs_scrub_enable.value = 1
        for _ in range(6):
            await FallingEdge(dut.clk)
            self.quiet("init busy")
        dut.init_busy.value = 0

    def quiet(self, why):
        dut = self.dut
        valid = 0
        for walk in OWNERS:
            valid |= int(getattr(dut, PORT_NAMES[walk][0]).value) >> 20
        tile_reqs = int(dut.scrub_tile_req.value)
        for tile in range(NUM_TILES):
            valid |= tile_reqs >> (REQ_W * tile + 20) & 1
        if valid or int(dut.scrub_ingress_slot_req.value):
            self.error(f"request while {why}")

    async def step(self):
        """One cycle: sample the requests, answer them, check the rules. The
        scrubber's outputs come from flops, so they are read at the falling
        edge and the answers are driven there too."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        starts_before = len(self.starts)

        # Owners
        corrected = uncorrectable = 0
        for walk in OWNERS:
            req_name, rsp_name = PORT_NAMES[walk]
            owner = self.owners[walk]
            response = owner.sample(unpack_req(int(getattr(dut, req_name).value)), self.cycle)
            getattr(dut, rsp_name).value = response
            if owner.done_now:
                corrected += owner.counts[0]
                uncorrectable += owner.counts[1]

        # Tiles: every tile must see the same word until it answers
        tile_reqs = int(dut.scrub_tile_req.value)
        tile_rsp = 0
        words = set()
        slot_wanted = False
        for tile, owner in enumerate(self.tiles):
            valid, table, address = unpack_req(tile_reqs >> (REQ_W * tile))
            if valid:
                if address >> 12 != tile:
                    self.error(f"tile {tile} got address 0x{address:04x}")
                words.add((table, address & 0xFFF))
                slot_wanted |= table in (TBL_CHUNK_L, TBL_VECTOR)
            tile_rsp |= owner.sample((valid, table, address & 0xFFF),
                                     self.cycle) << (TILE_RSP_W * tile)
            if owner.done_now:
                corrected += owner.counts[0]
                uncorrectable += owner.counts[1]
        dut.tile_scrub_rsp.value = tile_rsp
        if len(words) > 1:
            self.error(f"tiles see different words {sorted(words)}")
        if int(dut.scrub_ingress_slot_req.value) != int(slot_wanted):
            self.error(f"slot request {int(dut.scrub_ingress_slot_req.value)} with tile words "
                       f"{sorted(words)}")
        self.counters["slot_req"] += slot_wanted

        # A request starts only after a cycle in which the scrubber may issue
        for name, _ in self.starts[starts_before:]:
            if not self.allowed_last:
                self.error(f"{name}: request started after a cycle with enable low or resync")
            self.counters["starts"] += 1

        # Counts reach the register block two cycles after the answers
        got = (int(dut.scrub_regs_corrected.value), int(dut.scrub_regs_uncorrectable.value))
        if got != self.expected_counts[-2]:
            self.error(f"scrub counts {got}, expected {self.expected_counts[-2]}")
        self.expected_counts.append((corrected, uncorrectable))
        self.counters["counted"] += corrected + uncorrectable
        if int(dut.scrub_regs_pass_done.value):
            self.passes += 1
            self.check_pass()

        # Inputs for this cycle
        if self.resync_rate and self.rng.random() < self.resync_rate:
            self.resync_busy = int(not self.resync_busy)
        dut.regs_scrub_enable.value = self.enable
        dut.regs_scrub_interval.value = self.interval
        dut.epoch_unit_resync_busy.value = self.resync_busy
        self.allowed_last = bool(self.enable and not self.resync_busy)
        self.counters["resync_cycles"] += self.resync_busy

    def check_pass(self):
        """At a pass end every walk has finished exactly as many passes. Idle
        cycles are counted within a pass only."""
        for owner in list(self.owners.values()) + self.tiles:
            owner.last_done_cycle = None
        for walk in WALKS:
            expected = expected_walk(walk)
            if walk == "tiles":
                for tile, owner in enumerate(self.tiles):
                    self.compare(f"tile {tile}", owner.steps, expected)
            else:
                self.compare(walk, self.owners[walk].steps, expected)

    def compare(self, name, steps, expected):
        want = expected * self.passes
        if steps != want:
            first = next((i for i, (a, b) in enumerate(zip(steps, want)) if a != b),
                         min(len(steps), len(want)))
            self.error(f"{name}: {len(steps)} steps after {self.passes} passes, expected "
                       f"{len(want)}, first difference at step {first}")

    def finish(self, passes):
        self.dut._log.info(f"passes {self.passes}, counters {dict(self.counters)}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        assert self.passes >= passes, f"only {self.passes} passes"


async def run_passes(bench, passes, limit):
    for _ in range(limit):
        await bench.step()
        if bench.passes >= passes:
            return
    raise AssertionError(f"watchdog: {bench.passes} of {passes} passes in {limit} cycles")


def pass_steps():
    return max(len(expected_walk(walk)) for walk in WALKS)


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def walks_fastest(dut):
    """Interval 0, owners answering at once: every walk visits every word in
    order, back to back, and the pass ends when the longest walk ends."""
    bench = Bench(dut, "walks_fastest", latencies=(0,))
    await bench.start()
    await run_passes(bench, 2, 4 * pass_steps() + 100)
    bench.finish(2)
    for walk in OWNERS:
        gaps = Counter(bench.owners[walk].gaps)
        assert set(gaps) == {0}, f"{walk}: idle cycles between steps {dict(gaps)}"


@cocotb.test()
async def walks_random_latency(dut):
    """Owners and tiles answering after random delays, with a resync busy
    at random: nothing is dropped, repeated or reordered."""
    bench = Bench(dut, "walks_random_latency", latencies=(0, 1, 2, 5))
    bench.resync_rate = 0.02
    await bench.start()
    await run_passes(bench, 2, 20 * pass_steps())
    bench.finish(2)
    assert bench.counters["slot_req"] > 0


@cocotb.test()
async def interval_idle_cycles(dut):
    """A programmed interval leaves exactly that many idle cycles after every
    step of a walk."""
    bench = Bench(dut, "interval_idle_cycles", latencies=(0, 2))
    bench.interval = 3
    await bench.start()
    for _ in range(600):
        await bench.step()
    bench.finish(0)
    for walk in OWNERS:
        gaps = set(bench.owners[walk].gaps)
        assert gaps == {3}, f"{walk}: idle cycles {sorted(gaps)}"


@cocotb.test()
async def enable_pauses(dut):
    """Clearing the enable stops every walk after its current step, and
    setting it again continues the pass where it stopped."""
    bench = Bench(dut, "enable_pauses", latencies=(0, 1, 4))
    await bench.start()
    for _ in range(10):
        for _ in range(bench.rng.randint(50, 400)):
            await bench.step()
        bench.enable = 0
        for _ in range(10):
            await bench.step()
        held = {walk: len(bench.owners[walk].steps) for walk in OWNERS}
        for _ in range(bench.rng.randint(20, 100)):
            await bench.step()
        for walk in OWNERS:
            assert len(bench.owners[walk].steps) == held[walk], f"{walk} moved while disabled"
        bench.enable = 1
    await run_passes(bench, 1, 10 * pass_steps())
    bench.finish(1)

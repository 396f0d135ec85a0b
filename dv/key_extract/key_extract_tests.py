# ============================================================================
# key_extract_tests.py : cocotb tests of dacl_key_extract
# ============================================================================

import os
import random
import zlib
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env.headers import (
    L3_IPV4,
    L3_NONE,
    HdrFields,
    HeaderSlice,
    dissect,
    random_header,
    tag_bits,
    tag_unpack,
)
from extract_cases import CASE_NAMES, build

# ============================================================================
# Settings
# ============================================================================

CLOCK_NS = 2
STAGES = 4
RESET_CYCLES = 5
REPORT_LIMIT = 12

RANDOM_SEEDS = {
    "extract_random_a": 4000,
    "extract_random_b": 4000,
    "extract_random_stalls": 1000,
    "extract_random_back_to_back": 1500,
}


def seed_of(name):
    return zlib.crc32(name.encode())


def _selected_cases():
    """Directed cases, filtered by KEY_EXTRACT_ONLY or KEY_EXTRACT_EXCLUDE."""
    only = [name for name in os.environ.get("KEY_EXTRACT_ONLY", "").split(",") if name]
    excluded = set(os.environ.get("KEY_EXTRACT_EXCLUDE", "").split(","))
    names = only or CASE_NAMES
    unknown = [name for name in names if name not in CASE_NAMES]
    assert not unknown, f"unknown directed cases {unknown}"
    return [name for name in names if name not in excluded]


def _random_enabled():
    return not os.environ.get("KEY_EXTRACT_ONLY")


# ============================================================================
# Slot and reference pipeline
# ============================================================================

@dataclass
class Slot:
    hdr_valid: int = 0
    maint_valid: int = 0
    epoch: int = 0
    frame_len: int = 0
    header: HeaderSlice = None
    expected: HdrFields = None
    label: str = ""
    known: bool = True
    l3_in: int = L3_NONE

    @property
    def beat(self):
        if self.header is None:
            return 0
        return self.header.beat_bits()

    @property
    def tag_in(self):
        return tag_bits(self.hdr_valid, self.maint_valid, self.epoch, self.l3_in,
                        self.frame_len)


def header_slot(header, epoch, label, l3_in=L3_NONE):
    expected = dissect(header.data, header.n, header.in_port)
    return Slot(1, 0, epoch, header.frame_len, header, expected, label, l3_in=l3_in)


def maint_slot(rng, epoch):
    junk = HeaderSlice(bytes(rng.getrandbits(8) for _ in range(128)), rng.randint(0, 128),
                       rng.randrange(32), rng.randrange(65536), "maintenance")
    return Slot(0, 1, epoch, junk.frame_len, junk, None, "maintenance",
                l3_in=rng.randrange(3))


def bubble_slot(rng=None):
    if rng is None:
        return Slot()
    junk = HeaderSlice(bytes(rng.getrandbits(8) for _ in range(128)), rng.randint(0, 128),
                       rng.randrange(32), rng.randrange(65536), "bubble")
    return Slot(0, 0, rng.randrange(256), junk.frame_len, junk, None, "bubble")


class Scoreboard:
    """Reference four-stage pipeline and per-cycle checks of every output."""

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.stages = deque([Slot(known=False) for _ in range(STAGES)], maxlen=STAGES)
        self.errors = []
        self.checked = Counter()
        self.pulses = Counter()

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= REPORT_LIMIT:
            self.log.error(text)

    def check(self, pipe_en):
        """Compare outputs against the slot in p4. Call in ReadOnly."""
        dut = self.dut
        slot = self.stages[-1]
        tag = tag_unpack(int(dut.extract_range_tag_p4.value))
        trunc = int(dut.extract_regs_trunc.value)
        nonip = int(dut.extract_regs_nonip.value)

        leaving = pipe_en and slot.hdr_valid == 1
        want_trunc = int(leaving and slot.expected.truncated)
        want_nonip = int(leaving and slot.expected.non_ip)
        if not slot.known:
            want_trunc = want_nonip = 0
        if trunc != want_trunc or nonip != want_nonip:
            self.error(f"statistics for {slot.label}: trunc {trunc} nonip {nonip}, "
                       f"expected trunc {want_trunc} nonip {want_nonip} "
                       f"(pipe_en {pipe_en}, hdr_valid {slot.hdr_valid}, "
                       f"maint_valid {slot.maint_valid})")
        self.pulses["trunc"] += trunc
        self.pulses["nonip"] += nonip

        if tag["hdr_valid"] != slot.hdr_valid or tag["maint_valid"] != slot.maint_valid:
            self.error(f"tag valid bits for {slot.label}: hdr {tag['hdr_valid']} maint "
                       f"{tag['maint_valid']}, expected hdr {slot.hdr_valid} maint "
                       f"{slot.maint_valid}")
            return
        if not slot.known or not (slot.hdr_valid or slot.maint_valid):
            return
        if tag["epoch"] != slot.epoch or tag["frame_len"] != slot.frame_len:
            self.error(f"tag for {slot.label}: epoch {tag['epoch']} frame_len "
                       f"{tag['frame_len']}, expected epoch {slot.epoch} frame_len "
                       f"{slot.frame_len}")
        if not slot.hdr_valid:
            self.checked["maintenance"] += int(pipe_en)
            return

        observed = HdrFields.unpack(int(dut.extract_range_fields_p4.value))
        expected = slot.expected
        if tag["l3"] != expected.l3:
            self.error(f"tag l3 for {slot.label}: {tag['l3']}, expected {expected.l3}")
        if observed != expected:
            header = slot.header
            self.error(f"fields for {slot.label} (n {header.n}, in_port {header.in_port}, "
                       f"bytes {header.data[:header.n].hex()})\n"
                       f"  expected {expected.describe()}\n"
                       f"  observed {observed.describe()}")
        self.checked["header" if pipe_en else "held"] += 1

    def advance(self, slot):
        """Clock edge with pipe_en high."""
        self.stages.appendleft(slot)


# ============================================================================
# Driver
# ============================================================================

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.board = Scoreboard(dut, dut._log)
        self.cycle = 0
        self.expected_pulses = Counter()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.pipe_en.value = 0
        dut.ingress_extract_beat_p0.value = 0
        dut.ingress_extract_tag_p0.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        # Valid bits and statistics must be clear straight out of reset
        await ReadOnly()
        tag = tag_unpack(int(dut.extract_range_tag_p4.value))
        assert tag["hdr_valid"] == 0 and tag["maint_valid"] == 0, "p4 tag valid after reset"
        assert int(dut.extract_regs_trunc.value) == 0, "trunc set after reset"
        assert int(dut.extract_regs_nonip.value) == 0, "nonip set after reset"
        for stage in self.board.stages:
            stage.known = True

    async def step(self, slot, pipe_en, in_reset=False):
        """Present one slot for one cycle, check the outputs, then clock."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = int(not in_reset)
        dut.pipe_en.value = int(pipe_en)
        dut.ingress_extract_beat_p0.value = slot.beat
        dut.ingress_extract_tag_p0.value = slot.tag_in
        if in_reset:
            self.board.stages.extend(Slot() for _ in range(STAGES))
        await ReadOnly()
        self.board.check(pipe_en)
        if in_reset:
            self.cycle += 1
            return
        if pipe_en:
            leaving = self.board.stages[-1]
            if leaving.hdr_valid:
                self.expected_pulses["trunc"] += int(leaving.expected.truncated)
                self.expected_pulses["nonip"] += int(leaving.expected.non_ip)
            self.board.advance(slot)
        self.cycle += 1

    async def drain(self):
        for _ in range(STAGES + 1):
            await self.step(bubble_slot(), True)

    def finish(self, headers):
        board = self.board
        self.dut._log.info(f"checked {dict(board.checked)}, pulses {dict(board.pulses)}, "
                           f"cycles {self.cycle}")
        assert not board.errors, f"{len(board.errors)} mismatches, first: {board.errors[0]}"
        assert board.pulses == self.expected_pulses, \
            f"statistic pulses {dict(board.pulses)}, expected {dict(self.expected_pulses)}"
        assert board.checked["header"] == headers, \
            f"{board.checked['header']} headers left p4, expected {headers}"


# ============================================================================
# Directed cases
# ============================================================================

async def _directed_run(dut, case):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(seed_of(case))
    headers = build(case)
    count = 0

    # Alone, with zero tail
    for index, header in enumerate(headers):
        await bench.step(header_slot(header, index, f"{case}/{header.name}"), True)
        count += 1
        for _ in range(STAGES):
            await bench.step(bubble_slot(), True)

    # Back to back, with junk past the valid bytes
    for index, header in enumerate(headers):
        junk = header.with_garbage(rng)
        await bench.step(header_slot(junk, 100 + index, f"{case}/{header.name}/junk"), True)
        count += 1
    await bench.drain()
    bench.finish(count)


def _directed_test(case):
    async def run(dut):
        await _directed_run(dut, case)
    run.__name__ = run.__qualname__ = f"directed_{case}"
    run.__doc__ = f"Case {case}: each header alone, then back to back with junk tails"
    return cocotb.test(run)


for _case in _selected_cases():
    globals()[f"directed_{_case}"] = _directed_test(_case)


# ============================================================================
# Pipeline behaviour
# ============================================================================

def _sample_headers():
    return [header for name in ("vlan_ctag", "transport_beyond_valid", "non_ip")
            for header in build(name)]


@cocotb.test()
async def latency_four_stages(dut):
    """A lone header reaches p4 after exactly four enabled clocks."""
    bench = Bench(dut)
    await bench.start()
    header = build("vlan_none")[0]
    await bench.step(header_slot(header, 7, "lone"), True)
    for clocks in range(1, 8):
        await bench.step(bubble_slot(), True)
        valid = tag_unpack(int(dut.extract_range_tag_p4.value))["hdr_valid"]
        assert valid == int(clocks == STAGES), \
            f"p4 hdr_valid {valid} after {clocks} enabled clocks"
    bench.finish(1)


@cocotb.test()
async def stall_holds_everything(dut):
    """With pipe_en low the pipeline holds and stalled inputs are ignored."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(seed_of("extract_stall_hold"))
    headers = _sample_headers()
    for index, header in enumerate(headers):
        await bench.step(header_slot(header, index, f"stall/{header.name}"), True)

        # Inputs that change during a stall must never be captured
        for _ in range(rng.randint(1, 6)):
            decoy = random_header(rng)
            await bench.step(header_slot(decoy, 200, "decoy"), False)
    for _ in range(STAGES):
        for _ in range(3):
            await bench.step(bubble_slot(rng), False)
        await bench.step(bubble_slot(), True)
    bench.finish(len(headers))


@cocotb.test()
async def maintenance_slots(dut):
    """Maintenance slots pass with their tag and never pulse a statistic."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(seed_of("extract_maintenance"))
    headers = _sample_headers()
    for index, header in enumerate(headers):
        await bench.step(maint_slot(rng, index), True)
        await bench.step(header_slot(header, index, f"between/{header.name}"), True)
        await bench.step(maint_slot(rng, index + 64), rng.random() < 0.5)
    for _ in range(20):
        await bench.step(maint_slot(rng, rng.randrange(256)), True)
    await bench.drain()
    assert bench.board.checked["maintenance"] >= 20, "maintenance slots not seen at p4"
    bench.finish(len(headers))


@cocotb.test()
async def reset_mid_stream(dut):
    """An asynchronous reset empties the pipeline and drops pending statistics."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(seed_of("extract_reset_mid_stream"))
    headers = build("transport_beyond_valid") + build("non_ip")
    sent = 0
    for round_index in range(4):
        for _ in range(STAGES + round_index):
            header = headers[sent % len(headers)]
            await bench.step(header_slot(header, sent, f"reset/{header.name}"), True)
            sent += 1
        for _ in range(2):
            await bench.step(header_slot(headers[0], 255, "during_reset"),
                             rng.random() < 0.5, in_reset=True)
    await bench.drain()
    bench.finish(sent - 4 * STAGES)


# ============================================================================
# Random headers
# ============================================================================

def _outcome(expected):
    if expected.non_ip:
        return "non_ip"
    family = "ipv4" if expected.l3 == L3_IPV4 else "ipv6"
    if expected.truncated:
        return f"{family}_truncated"
    if expected.fragment:
        return f"{family}_fragment"
    return family


async def _random_run(dut, seed_name, headers, stall_rate, maint_rate, bubble_rate):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(seed_of(seed_name))
    outcomes = Counter()
    sent = 0
    while sent < headers:
        pipe_en = rng.random() >= stall_rate
        roll = rng.random()
        if roll < maint_rate:
            slot = maint_slot(rng, rng.randrange(256))
        elif roll < maint_rate + bubble_rate:
            slot = bubble_slot(rng)
        else:
            header = random_header(rng)
            if rng.random() < 0.5:
                header = header.with_garbage(rng)
            # The extractor overwrites whatever l3 the ingress tag carries
            slot = header_slot(header, rng.randrange(256), f"{seed_name}#{sent}/{header.name}",
                               l3_in=rng.randrange(3))

            # The tag is delayed as is, so its frame length need not match TUSER
            if rng.random() < 0.1:
                slot.frame_len = rng.randrange(65536)
            if pipe_en:
                sent += 1
                outcomes[_outcome(slot.expected)] += 1
        await bench.step(slot, pipe_en)
    await bench.drain()
    dut._log.info(f"{seed_name}: outcomes {dict(outcomes)}")

    # A run that misses a whole class of outcome has not exercised the unit
    for outcome in ("ipv4", "ipv6", "non_ip", "ipv4_truncated", "ipv6_truncated",
                    "ipv4_fragment", "ipv6_fragment"):
        assert outcomes[outcome] > 0, f"{seed_name}: no {outcome} header drawn"
    bench.finish(headers)


def _random_test(seed_name, stall_rate, maint_rate, bubble_rate):
    async def run(dut):
        await _random_run(dut, seed_name, RANDOM_SEEDS[seed_name], stall_rate,
                          maint_rate, bubble_rate)
    run.__name__ = run.__qualname__ = seed_name
    run.__doc__ = f"Random headers on seed {seed_name}"
    return cocotb.test(skip=not _random_enabled())(run)


extract_random_a = _random_test("extract_random_a", 0.2, 0.05, 0.05)
extract_random_b = _random_test("extract_random_b", 0.3, 0.1, 0.1)
extract_random_stalls = _random_test("extract_random_stalls", 0.6, 0.05, 0.05)
extract_random_back_to_back = _random_test("extract_random_back_to_back", 0.0, 0.0, 0.0)

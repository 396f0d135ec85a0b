# ============================================================================
# counters_tests.py : rule counter update, forwarding and read-clear tests
# ============================================================================

import os
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from records import (COUNTER_REQ, COUNTER_RSP, DEFAULT_RULE_ID, ERR_INJECT, ERR_REPORT, PIPE_TAG,
                     TBL_COUNTER, TCAM_RULE_BASE, WINNER, reset, rule_address, seeded)

NUM_TILES = int(os.environ.get("DACL_NUM_TILES", "12"))
TCAM_ENTRIES = int(os.environ.get("DACL_TCAM_ENTRIES", "16"))
COUNTER_WORDS = NUM_TILES * 256 + TCAM_ENTRIES + 1
DEFAULT_ADDR = COUNTER_WORDS - 1
PKT_MAX = (1 << 32) - 1
BYTE_MAX = (1 << 48) - 1
EMPTY = {"kind": "empty"}


def counter_address(rule_id):
    if rule_id == DEFAULT_RULE_ID:
        return DEFAULT_ADDR
    return rule_address(rule_id, NUM_TILES)

# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.counts = {}                # (address, column) -> [packets, bytes]
        self.poisoned = set()
        self.flipped = {}               # (address, column) -> "single" or "double"
        self.expected_reports = []
        self.requests = deque()
        self.responses = deque()
        self.slot = dict(EMPTY)
        self.advance = 0
        self.errors = []
        self.responses_seen = 0
        self.answers = []
        self.hits = 0
        self.stall_rate = 0.0
        self.inject = None
        self.inject_done = 0

    async def start(self, clock=True):
        dut = self.dut
        dut.rst_n.value = 0
        dut.pipe_en.value = 0
        dut.resolve_counter_winner_p19.value = 0
        dut.resolve_counter_tag_p19.value = 0
        dut.action_error_p19.value = 0
        dut.engine_counter_req.value = 0
        dut.regs_unit_inject.value = 0
        dut.preload_en.value = 0
        if clock:
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await reset(dut)
        assert int(dut.counter_top_init_done.value) == 0
        for cycle in range(COUNTER_WORDS + 8):
            await FallingEdge(dut.clk)
            if int(dut.counter_top_init_done.value):
                break
        assert int(dut.counter_top_init_done.value) == 1, "initialization did not finish"
        assert cycle >= COUNTER_WORDS - 1, f"init_done after {cycle} cycles"

    # ------------------------------------------------------------------------
    # Reference counters
    # ------------------------------------------------------------------------

    def column(self, key):
        return self.counts.setdefault(key, [0, 0])

    def read_column(self, key):
        """A read of one stored column, with the fate of injected check bits."""
        fate = self.flipped.pop(key, None)
        if fate == "double" and key not in self.poisoned:
            self.poisoned.add(key)
            self.expected_reports.append(("uncorrectable", key[0]))
        if fate == "single":
            self.expected_reports.append(("correctable", key[0]))

    def hit(self, winner, frame_len, action_error=0):
        if winner["hit"] and not winner["error"] and not action_error:
            key = (counter_address(winner["rule_id"]), winner["counter_gen"])
        else:
            key = (DEFAULT_ADDR, 0)
        self.read_column(key)
        if key not in self.poisoned:
            counts = self.column(key)
            counts[0] = min(counts[0] + 1, PKT_MAX)
            counts[1] = min(counts[1] + frame_len, BYTE_MAX)
        self.hits += 1

    def engine(self, request):
        address = counter_address(request["rule_id"])
        keys = [(address, 0), (address, 1)]
        if request["read_clear"]:
            for key in keys:
                self.read_column(key)
        bad = any(key in self.poisoned for key in keys)
        response = {"valid": 1, "uncorrectable": int(bad)}
        for col, key in enumerate(keys):
            counts = self.column(key)
            response[f"packets{col}"] = None if key in self.poisoned else counts[0]
            response[f"bytes{col}"] = None if key in self.poisoned else counts[1]
        cleared = keys if request["read_clear"] else [keys[request["column"]]]
        for key in cleared:
            self.counts[key] = [0, 0]
            self.poisoned.discard(key)
            self.flipped.pop(key, None)
        self.responses.append(response)

    # ------------------------------------------------------------------------
    # One clock
    # ------------------------------------------------------------------------

    async def cycle(self, source):
        dut = self.dut
        await FallingEdge(dut.clk)
        report = ERR_REPORT.unpack(dut.counter_regs_err.value)
        if report["correctable"] or report["uncorrectable"]:
            self.errors.append(report)
        response = COUNTER_RSP.unpack(dut.counter_engine_rsp.value)
        if response["valid"]:
            assert self.responses, f"unexpected response {response}"
            want = self.responses.popleft()
            got = {k: response[k] for k in want if want[k] is not None}
            want = {k: v for k, v in want.items() if v is not None}
            assert got == want, f"response {self.responses_seen}: {got} != {want}"
            self.answers.append(response)
            self.responses_seen += 1

        if self.advance:
            self.slot = source()
        slot = self.slot
        dut.resolve_counter_winner_p19.value = WINNER.pack(**slot.get("winner", {}))
        dut.resolve_counter_tag_p19.value = PIPE_TAG.pack(**slot.get("tag", {}))
        dut.action_error_p19.value = slot.get("action_error", 0)
        request = self.requests[0] if self.requests else None
        dut.engine_counter_req.value = COUNTER_REQ.pack(valid=1, **request) if request else 0
        dut.regs_unit_inject.value = (ERR_INJECT.pack(armed=1, table_id=TBL_COUNTER,
                                                      flip_mask=self.inject[0])
                                      if self.inject else 0)
        pipe_en = int(self.rng.random() >= self.stall_rate)
        dut.pipe_en.value = pipe_en
        await Timer(1, unit="ps")

        if int(dut.counter_regs_inject_done.value):
            assert self.inject, "inject_done without an armed request"
            self.flipped[self.inject[1]] = self.inject[2]
            self.inject = None
            self.inject_done += 1
        if int(dut.counter_engine_req_take.value):
            assert pipe_en and request
            self.engine(self.requests.popleft())
        if pipe_en and slot["kind"] == "header":
            self.hit(slot["winner"], slot["tag"]["frame_len"], slot.get("action_error", 0))
        self.advance = pipe_en

    async def drain(self):
        saved = self.stall_rate
        self.stall_rate = 0.0
        source = maint_source(0.5)
        for _ in range(400):
            if not self.requests and not self.responses:
                break
            await self.cycle(source)
        for _ in range(8):
            await self.cycle(lambda: dict(EMPTY))
        self.stall_rate = saved
        assert not self.requests and not self.responses, "engine requests never completed"

    async def read_all(self):
        """Read and clear every touched address, checking both columns."""
        for address in sorted({key[0] for key in self.counts}):
            rule = DEFAULT_RULE_ID if address == DEFAULT_ADDR else address_rule(address)
            self.requests.append({"read_clear": 1, "rule_id": rule, "column": 0})
        await self.drain()

# ============================================================================
# Stimulus
# ============================================================================


def address_rule(address):
    if address >= NUM_TILES * 256:
        return TCAM_RULE_BASE + address - NUM_TILES * 256
    return address


def header(rng, rule, hit=1, error=0, gen=None, frame_len=None, action_error=0):
    """A header slot. action_error is the error flag that the action unit
    raises for it at p21, set for a word found uncorrectable there."""
    winner = {"hit": hit, "error": error, "rule_id": rule, "prio": rng.getrandbits(14),
              "action_col": rng.getrandbits(1),
              "counter_gen": rng.getrandbits(1) if gen is None else gen}
    tag = {"hdr_valid": 1, "epoch": rng.getrandbits(8), "l3": 1,
           "frame_len": rng.getrandbits(16) if frame_len is None else frame_len}
    return {"kind": "header", "winner": winner, "tag": tag,
            "action_error": int(bool(action_error or error))}


def maint_slot():
    return {"kind": "maint", "tag": {"maint_valid": 1}}


def maint_source(rate):
    local = seeded("counters_drain")
    return lambda: maint_slot() if local.random() < rate else dict(EMPTY)


def random_source(rng, rules, maint_rate=0.1, empty_rate=0.1):
    def source():
        roll = rng.random()
        if roll < maint_rate:
            return maint_slot()
        if roll < maint_rate + empty_rate:
            return dict(EMPTY)
        kind = rng.random()
        if kind < 0.1:
            return header(rng, rng.choice(rules), hit=0)
        if kind < 0.15:
            return header(rng, rng.choice(rules), error=1)
        return header(rng, rng.choice(rules))
    return source


def random_rules(rng, count):
    rules = []
    for _ in range(count):
        if rng.random() < 0.2:
            rules.append(TCAM_RULE_BASE + rng.randrange(TCAM_ENTRIES))
        else:
            rules.append(rng.randrange(NUM_TILES * 256))
    return rules

# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def back_to_back(dut):
    """Hits on one rule in consecutive slots, and at distances two and three."""
    rng = seeded(f"counters_b2b_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rule_a, rule_b, rule_c = 7, TCAM_RULE_BASE + 2, NUM_TILES * 256 - 1
    patterns = [
        [rule_a] * 40,
        [rule_a, rule_b] * 20,
        [rule_a, rule_b, rule_c] * 15,
        [rule_a, rule_a, rule_b, rule_a, rule_c, rule_c, rule_a] * 6,
    ]
    for stall_rate in (0.0, 0.4):
        bench.stall_rate = stall_rate
        for pattern in patterns:
            order = deque(pattern)
            for gen in (0, 1, None):
                order = deque(pattern)
                source = (lambda o=order, g=gen: header(rng, o.popleft(), gen=g) if o
                          else dict(EMPTY))
                for _ in range(len(pattern) + 10):
                    await bench.cycle(source)
            await bench.read_all()
    assert bench.responses_seen > 0
    assert not bench.errors, bench.errors


@cocotb.test()
async def read_clear_ordering(dut):
    """Read-and-clear and clear slots right between hits on the same rule."""
    rng = seeded(f"counters_order_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = [11, 12, TCAM_RULE_BASE]
    for stall_rate in (0.0, 0.3):
        bench.stall_rate = stall_rate
        for _ in range(40):
            rule = rng.choice(rules)
            bench.requests.append({"read_clear": rng.getrandbits(1), "rule_id": rule,
                                   "column": rng.getrandbits(1)})
            sequence = deque([header(rng, rule) for _ in range(rng.randint(0, 3))] +
                             [maint_slot()] +
                             [header(rng, rule) for _ in range(rng.randint(0, 3))])
            for _ in range(len(sequence) + 6):
                await bench.cycle(lambda s=sequence: s.popleft() if s else dict(EMPTY))
            await bench.drain()
    await bench.read_all()
    assert bench.responses_seen >= 80
    assert not bench.errors, bench.errors


@cocotb.test()
async def random_traffic(dut):
    """Random hits, misses, errors, stalls and engine requests against the model."""
    rng = seeded(f"counters_random_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = random_rules(rng, 12) + [DEFAULT_RULE_ID]
    for stall_rate in (0.0, 0.3, 0.6):
        bench.stall_rate = stall_rate
        for _ in range(1500):
            if rng.random() < 0.04 and len(bench.requests) < 2:
                bench.requests.append({"read_clear": int(rng.random() < 0.7),
                                       "rule_id": rng.choice(rules),
                                       "column": rng.getrandbits(1)})
            await bench.cycle(random_source(rng, [r for r in rules if r != DEFAULT_RULE_ID]))
        await bench.drain()
    await bench.read_all()
    assert bench.hits > 2000 and bench.responses_seen > 100
    assert not bench.errors, bench.errors


@cocotb.test()
async def saturation(dut):
    """Packet and byte counts stop at their maximum."""
    rng = seeded(f"counters_saturation_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rule = 3
    address = counter_address(rule)
    presets = [(0, PKT_MAX - 2, 1000), (1, 5, BYTE_MAX - 70000)]
    for column, packets, byte_count in presets:
        await FallingEdge(dut.clk)
        dut.preload_en.value = 1
        dut.preload_addr.value = address
        dut.preload_column.value = column
        dut.preload_packets.value = packets
        dut.preload_bytes.value = byte_count
        await FallingEdge(dut.clk)
        dut.preload_en.value = 0
        bench.counts[(address, column)] = [packets, byte_count]
    order = deque([header(rng, rule, gen=g, frame_len=0xFFFF) for g in (0, 1) for _ in range(5)])
    for _ in range(20):
        await bench.cycle(lambda: order.popleft() if order else dict(EMPTY))
    assert bench.counts[(address, 0)][0] == PKT_MAX
    assert bench.counts[(address, 1)][1] == BYTE_MAX
    bench.requests.append({"read_clear": 1, "rule_id": rule, "column": 0})
    await bench.drain()
    assert not bench.errors, bench.errors


@cocotb.test()
async def uncorrectable_mark(dut):
    """A double flip poisons the column until read-and-clear, a single flip is corrected."""
    rng = seeded(f"counters_errors_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rule_bad, rule_ok = 21, 22
    bad, ok = (counter_address(rule_bad), 1), (counter_address(rule_ok), 0)

    async def one_hit(rule, gen):
        order = deque([header(rng, rule, gen=gen)])
        for _ in range(8):
            await bench.cycle(lambda: order.popleft() if order else dict(EMPTY))

    await one_hit(rule_bad, 1)
    bench.inject = (0x03, bad, "double")
    await one_hit(rule_bad, 1)
    assert bench.inject_done == 1
    bench.inject = (0x10, ok, "single")
    await one_hit(rule_ok, 0)
    assert bench.inject_done == 2

    # Later hits: the double-flipped column is reported once and frozen
    for _ in range(3):
        await one_hit(rule_bad, 1)
        await one_hit(rule_ok, 0)
    found = sorted((("uncorrectable" if e["uncorrectable"] else "correctable"), e["address"])
                   for e in bench.errors)
    assert found == sorted(bench.expected_reports), f"{found} != {bench.expected_reports}"
    assert bad in bench.poisoned

    # Read-and-clear reports it, clears the mark, and counting restarts from zero
    bench.requests.append({"read_clear": 1, "rule_id": rule_bad, "column": 0})
    await bench.drain()
    await one_hit(rule_bad, 1)
    await bench.read_all()
    assert bad not in bench.poisoned
    assert len(bench.errors) == len(bench.expected_reports) == 2


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with updates in flight clears every counter and reruns initialization."""
    rng = seeded(f"counters_reset_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = random_rules(rng, 6)
    bench.stall_rate = 0.2
    for _ in range(200):
        if rng.random() < 0.05 and len(bench.requests) < 2:
            bench.requests.append({"read_clear": 1, "rule_id": rng.choice(rules), "column": 0})
        await bench.cycle(random_source(rng, rules))
    touched = sorted({key[0] for key in bench.counts})

    # A fresh model starts from zero, and every address touched before reads zero
    bench = Bench(dut, rng)
    await bench.start(clock=False)
    for address in touched:
        bench.counts[(address, 0)] = [0, 0]
    bench.stall_rate = 0.2
    for _ in range(300):
        await bench.cycle(random_source(rng, rules))
    await bench.read_all()
    assert bench.responses_seen >= len(touched)
    assert not bench.errors, bench.errors


# ============================================================================
# Scrub port
# ============================================================================

TBL_COUNTER_SCRUB = 8


async def scrub_driver(dut, requests, answers):
    """Hold each scrub request until the unit answers, record the counts."""
    while True:
        await FallingEdge(dut.clk)
        value = int(dut.counter_scrub_rsp.value)
        if value >> 12 & 1:
            assert requests, "scrub answer without a request"
            answers.append((requests.popleft(), value >> 6 & 0x3F, value & 0x3F))
        dut.scrub_counter_req.value = (1 << 20 | TBL_COUNTER_SCRUB << 16 | requests[0]
                                       if requests else 0)


@cocotb.test()
async def scrub_words(dut):
    """Scrubbed counter words are corrected in place, a newly uncorrectable
    column is marked once and keeps its mark, and a scrub never undoes a hit."""
    rng = seeded(f"counters_scrub_{NUM_TILES}")
    dut.scrub_counter_req.value = 0
    bench = Bench(dut, rng)
    await bench.start()
    requests = deque()
    answers = []
    cocotb.start_soon(scrub_driver(dut, requests, answers))

    rule_single, rule_double = 33, TCAM_RULE_BASE + 3
    single, double = (counter_address(rule_single), 0), (counter_address(rule_double), 1)
    others = [r for r in random_rules(rng, 8) if r not in (rule_single, rule_double)]

    async def hits(order):
        order = deque(order)
        for _ in range(len(order) + 8):
            await bench.cycle(lambda: order.popleft() if order else dict(EMPTY))

    await hits([header(rng, rule_single, gen=0), header(rng, rule_double, gen=1)])
    bench.inject = (0x20, single, "single")
    await hits([header(rng, rule_single, gen=0)])
    bench.inject = (0x09, double, "double")
    await hits([header(rng, rule_double, gen=1)])
    assert bench.inject_done == 2

    # Scrub every word (a sample in large builds) under traffic on other rules
    words = list(range(COUNTER_WORDS)) if COUNTER_WORDS <= 400 else \
        sorted(set(rng.sample(range(COUNTER_WORDS), 300)) | {single[0], double[0]})
    requests.extend(words)
    bench.stall_rate = 0.1
    for _ in range(40 * len(words)):
        if not requests:
            break
        await bench.cycle(random_source(rng, others))
    assert not requests, "scrub requests not answered"
    found = {(address, corrected, uncorrectable) for address, corrected, uncorrectable
             in answers if corrected or uncorrectable}
    assert found == {(single[0], 1, 0), (double[0], 0, 1)}, found
    reported = sorted((e["address"], e["corrected_count"], e["uncorrectable_count"])
                      for e in bench.errors)
    assert reported == [(single[0], 1, 0), (double[0], 0, 1)] if single[0] < double[0] else \
        [(double[0], 0, 1), (single[0], 1, 0)], reported

    # The model learns what the scrub did: fixed, and marked
    bench.flipped.clear()
    bench.poisoned.add(double)

    # Second visit finds nothing new, hits keep counting the fixed word only
    answers.clear()
    bench.errors.clear()
    requests.extend([single[0], double[0]])
    await hits([header(rng, rule_single, gen=0), header(rng, rule_double, gen=1)] * 3)
    for _ in range(40):
        await bench.cycle(lambda: dict(EMPTY))
    assert [(a, c, u) for a, c, u in answers] == [(single[0], 0, 0), (double[0], 0, 0)], answers
    assert not bench.errors, bench.errors

    # Read-and-clear of the marked word reports uncorrectable, counts check out
    await bench.read_all()

    # Hits racing a scrub write-back on the same word keep every count
    bench.errors.clear()
    for trial in range(30):
        rule = rng.choice(others)
        key = (counter_address(rule), rng.getrandbits(1))
        bench.inject = (1 << rng.randrange(8), key, "single")
        await hits([header(rng, rule, gen=key[1])])
        bench.flipped.pop(key, None)
        requests.append(key[0])
        order = [header(rng, rule, gen=key[1]) if rng.random() < 0.6 else dict(EMPTY)
                 for _ in range(rng.randrange(2, 10))]
        await hits(order)
        for _ in range(20):
            if not requests:
                break
            await bench.cycle(lambda: dict(EMPTY))
        assert not requests
    bench.expected_reports.clear()
    await bench.read_all()


class DataFlipInject:
    """ERR_INJECT packing with the data bit set, so the mask flips packet
    count bits instead of check bits."""

    def __init__(self, record):
        self.record = record

    def pack(self, **fields):
        return self.record.pack(data=1, **fields)


@cocotb.test()
async def data_injection(dut):
    """Data-bit flips: one is corrected on the next read, two mark the column."""
    rng = seeded(f"counters_data_{NUM_TILES}")
    dut.scrub_counter_req.value = 0
    bench = Bench(dut, rng)
    await bench.start()
    check_bits = globals()["ERR_INJECT"]
    globals()["ERR_INJECT"] = DataFlipInject(check_bits)
    try:
        rule_single, rule_double = 44, 45
        single, double = (counter_address(rule_single), 1), (counter_address(rule_double), 0)

        async def one_hit(rule, gen):
            order = deque([header(rng, rule, gen=gen)])
            for _ in range(8):
                await bench.cycle(lambda: order.popleft() if order else dict(EMPTY))

        await one_hit(rule_single, 1)
        bench.inject = (0x04, single, "single")
        await one_hit(rule_single, 1)
        bench.inject = (0x30, double, "double")
        await one_hit(rule_double, 0)
        assert bench.inject_done == 2
        for _ in range(3):
            await one_hit(rule_single, 1)
            await one_hit(rule_double, 0)
    finally:
        globals()["ERR_INJECT"] = check_bits
    found = sorted((("uncorrectable" if e["uncorrectable"] else "correctable"), e["address"])
                   for e in bench.errors)
    assert found == sorted(bench.expected_reports), f"{found} != {bench.expected_reports}"
    assert double in bench.poisoned
    await bench.read_all()


async def preload(bench, rule, column, packets, byte_count):
    """Write one counter column directly, with valid check bits."""
    dut = bench.dut
    address = counter_address(rule)
    await FallingEdge(dut.clk)
    dut.preload_en.value = 1
    dut.preload_addr.value = address
    dut.preload_column.value = column
    dut.preload_packets.value = packets
    dut.preload_bytes.value = byte_count
    await FallingEdge(dut.clk)
    dut.preload_en.value = 0
    bench.counts[(address, column)] = [packets, byte_count]


@cocotb.test()
async def saturation_corners(dut):
    """Counts reach their maximum inside the read-modify-write window, with
    stalls, maintenance slots, misses and error results, and restart from
    zero after read-and-clear."""
    rng = seeded(f"counters_saturation_corners_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rule_a, rule_b = 9, TCAM_RULE_BASE + TCAM_ENTRIES - 1
    rules = (rule_a, rule_b, DEFAULT_RULE_ID)
    for stall_rate in (0.0, 0.3):
        bench.stall_rate = stall_rate

        # Packets of one column and bytes of the other run out together
        await preload(bench, rule_a, 0, PKT_MAX - 3, BYTE_MAX - 3 * 0xFFFF + 5)
        await preload(bench, rule_a, 1, 17, BYTE_MAX - 1)
        await preload(bench, rule_b, 1, PKT_MAX - 1, BYTE_MAX - 0x1_0000)
        await preload(bench, DEFAULT_RULE_ID, 0, PKT_MAX - 2, BYTE_MAX - 200)

        order = deque()
        for _ in range(8):
            order.append(header(rng, rule_a, gen=0, frame_len=0xFFFF))
            order.append(header(rng, rule_a, gen=0, frame_len=0xFFFF))
            order.append(header(rng, rule_a, gen=1, frame_len=rng.choice((0, 1, 2))))
            order.append(header(rng, rule_b, gen=1, frame_len=0x8000))
            order.append(maint_slot())
            order.append(header(rng, rule_b, hit=0, frame_len=100))
            order.append(header(rng, rule_a, error=1, frame_len=100))
        while order:
            await bench.cycle(lambda: order.popleft() if order else dict(EMPTY))
        for _ in range(10):
            await bench.cycle(lambda: dict(EMPTY))
        for rule, column, field, limit in ((rule_a, 0, 0, PKT_MAX), (rule_a, 0, 1, BYTE_MAX),
                                           (rule_a, 1, 1, BYTE_MAX), (rule_b, 1, 0, PKT_MAX),
                                           (DEFAULT_RULE_ID, 0, 0, PKT_MAX),
                                           (DEFAULT_RULE_ID, 0, 1, BYTE_MAX)):
            assert bench.counts[(counter_address(rule), column)][field] == limit, \
                f"stimulus did not saturate rule {rule} column {column}"

        # Read-and-clear returns the saturated counts, later hits count from zero
        for rule in rules:
            bench.requests.append({"read_clear": 1, "rule_id": rule, "column": 0})
        await bench.drain()
        order = deque(header(rng, rule_a, gen=g, frame_len=64) for g in (0, 1, 0, 1))
        while order:
            await bench.cycle(lambda: order.popleft() if order else dict(EMPTY))
        for rule in rules:
            bench.requests.append({"read_clear": 1, "rule_id": rule, "column": 0})
        await bench.drain()
    assert bench.responses_seen == 4 * len(rules)
    assert not bench.errors, bench.errors


# ============================================================================
# Error results found at the action word
# ============================================================================


@cocotb.test()
async def action_error_on_default(dut):
    """Hits on a rule whose action word is uncorrectable are error results,
    counted on the default in generation 0 and never on the rule."""
    rng = seeded(f"counters_action_error_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rule = 6
    lengths = [rng.randrange(60, 1519) for _ in range(10)]
    order = deque(header(rng, rule, gen=rng.getrandbits(1), frame_len=length, action_error=1)
                  for length in lengths)
    for _ in range(len(lengths) + 8):
        await bench.cycle(lambda: order.popleft() if order else dict(EMPTY))
    bench.requests.append({"read_clear": 1, "rule_id": DEFAULT_RULE_ID, "column": 0})
    bench.requests.append({"read_clear": 1, "rule_id": rule, "column": 0})
    await bench.drain()
    default, own = bench.answers[-2:]
    assert (default["packets0"], default["bytes0"]) == (10, sum(lengths)), default
    assert (default["packets1"], default["bytes1"]) == (0, 0), default
    assert (own["packets0"], own["bytes0"], own["packets1"], own["bytes1"]) == (0, 0, 0, 0), own
    assert not bench.errors, bench.errors


@cocotb.test()
async def action_error_forwarding(dut):
    """Error results next to hits on the same rule, misses and read-and-clear
    slots, at distances one to three. The redirected count must not reach the
    rule's column, and a default access right behind must see it."""
    rng = seeded(f"counters_action_error_forwarding_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rule, other = 17, TCAM_RULE_BASE + 1
    patterns = [
        "E0 E1", "E1 A1", "E1 A0", "E0 - A0", "E1 - - A1", "A1 E1 A1", "A0 E0 A0",
        "E1 M", "E0 - M", "E1 - - M", "M E1 M", "E1 E0 E1 M M",
        "E1 RD", "E1 - RD", "E1 - - RD", "E1 RA", "E0 - RA", "A1 E1 RA", "E1 RD M E0 RA",
        "E1 CD", "E1 CA1", "M CD E1 M", "A1 B E1 B A1", "E1 A1 E1 A0 E1 M M M",
    ]
    for stall_rate in (0.0, 0.4):
        bench.stall_rate = stall_rate
        for pattern in patterns:
            order = deque()
            for token in pattern.split():
                if token[0] in "AE":
                    order.append(header(rng, rule, gen=int(token[1]),
                                        action_error=int(token[0] == "E")))
                elif token == "M":
                    order.append(header(rng, rule, hit=0))
                elif token == "B":
                    order.append(header(rng, other))
                elif token[0] in "RC":
                    target = DEFAULT_RULE_ID if token[1] == "D" else rule
                    column = int(token[2]) if len(token) > 2 else 0
                    bench.requests.append({"read_clear": int(token[0] == "R"),
                                           "rule_id": target, "column": column})
                    order.append(maint_slot())
                else:
                    order.append(dict(EMPTY))
            for _ in range(len(order) + 8):
                await bench.cycle(lambda o=order: o.popleft() if o else dict(EMPTY))
            await bench.read_all()
    assert bench.responses_seen > 2 * len(patterns)
    assert not bench.errors, bench.errors


@cocotb.test()
async def action_error_random(dut):
    """Random traffic with error results from the action word, stalls and
    engine requests. Slots that count on the default anyway carry a random
    error flag, which must change nothing."""
    rng = seeded(f"counters_action_error_random_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = random_rules(rng, 4) + [DEFAULT_RULE_ID]
    traffic = random_source(rng, [r for r in rules if r != DEFAULT_RULE_ID])

    def source():
        slot = traffic()
        if slot["kind"] == "header" and slot["winner"]["hit"]:
            slot["action_error"] |= int(rng.random() < 0.3)
        else:
            slot["action_error"] = rng.getrandbits(1)
        return slot

    for stall_rate in (0.0, 0.3, 0.6):
        bench.stall_rate = stall_rate
        for _ in range(1500):
            if rng.random() < 0.05 and len(bench.requests) < 2:
                bench.requests.append({"read_clear": int(rng.random() < 0.7),
                                       "rule_id": rng.choice(rules),
                                       "column": rng.getrandbits(1)})
            await bench.cycle(source)
        await bench.drain()
    await bench.read_all()
    assert bench.hits > 2000 and bench.responses_seen > 100
    assert not bench.errors, bench.errors

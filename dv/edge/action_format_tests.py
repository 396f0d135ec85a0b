# ============================================================================
# action_format_tests.py : action RAM, result record and output queue tests
# ============================================================================

import os
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from records import (ACTION_WR, DEFAULT_RULE_ID, ERR_INJECT, ERR_REPORT, PIPE_TAG, RESULT,
                     TBL_ACTION, TCAM_RULE_BASE, WINNER, reset, rule_address, seeded)

NUM_TILES = int(os.environ.get("DACL_NUM_TILES", "12"))
TCAM_ENTRIES = int(os.environ.get("DACL_TCAM_ENTRIES", "16"))
ACTION_WORDS = NUM_TILES * 256 + TCAM_ENTRIES
EMPTY = {"kind": "empty"}
TBL_DEFAULT = 13


def scrub_request(table, address):
    return 1 << 20 | table << 16 | address


def scrub_response(value):
    value = int(value)
    return value >> 12 & 1, value >> 6 & 0x3F, value & 0x3F

# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.ram = {}                   # (column, address) -> action
        self.default = [0, 0]
        self.shadow = 1
        self.expected = deque()
        self.slot = dict(EMPTY)
        self.requests = deque()         # engine action writes waiting for a slot
        self.errors = []
        self.lookup_errors = 0
        self.error_results = 0
        self.results = 0
        self.retires = 0
        self.stall_cycles = 0
        self.cycle_count = 0
        self.tready_rate = 1.0
        self.poisoned_default = set()
        self.issued = deque()            # cycle in which each expected result left p19
        self.latencies = []
        self.scrubs = deque()            # (table, address) requests to send in order
        self.scrub_answers = []          # (table, address, corrected, uncorrectable)
        self.scrub_wait = 0
        self.counter_flags = [None, None]   # flag due at p20 and p21 for a header that hit
        self.counter_flag_counts = [0, 0]   # flags checked low and high

    async def start(self, clock=True):
        dut = self.dut
        dut.rst_n.value = 0
        dut.resolve_action_winner_p19.value = 0
        dut.resolve_action_tag_p19.value = 0
        dut.m_axis_res_tready.value = 0
        dut.engine_action_wr.value = 0
        dut.engine_action_default_wr.value = 0
        dut.engine_action_default.value = 0
        dut.epoch_unit_resync.value = 0
        dut.epoch_unit_shadow_bank.value = self.shadow
        dut.regs_unit_inject.value = 0
        dut.scrub_action_req.value = 0
        if clock:
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await reset(dut)
        assert int(dut.action_top_init_done.value) == 0
        assert int(dut.m_axis_res_tvalid.value) == 0
        for cycle in range(ACTION_WORDS + 8):
            await FallingEdge(dut.clk)
            if int(dut.action_top_init_done.value):
                break
        assert int(dut.action_top_init_done.value) == 1, "initialization did not finish"
        assert cycle >= ACTION_WORDS - 1, f"init_done after {cycle} cycles"

    def set_shadow(self, bank):
        """Takes effect from the next cycle that is driven."""
        self.shadow = bank

    # ------------------------------------------------------------------------
    # Reference result
    # ------------------------------------------------------------------------

    def result_of(self, winner, tag):
        bank = tag["epoch"] & 1
        result = {"reserved": 0, "epoch": tag["epoch"], "reserved_flags": 0}
        if winner["hit"] and not winner["error"]:
            key = (winner["action_col"], rule_address(winner["rule_id"], NUM_TILES))
            action = self.ram.get(key, 0)
            if isinstance(action, tuple):
                # Word written with an injected flip: (action, uncorrectable)
                action, bad = action
                if bad:
                    return dict(result, hit=0, error=1, rule_id=DEFAULT_RULE_ID,
                                action=self.default[bank])
            return dict(result, hit=1, error=0, rule_id=winner["rule_id"], action=action)
        error = int(winner["error"] or bank in self.poisoned_default)
        return dict(result, hit=0, error=error, rule_id=DEFAULT_RULE_ID,
                    action=self.default[bank])

    # ------------------------------------------------------------------------
    # One clock
    # ------------------------------------------------------------------------

    async def cycle(self, source, inject=None, default_write=None, resync=False,
                    inject_data=False, inject_table=TBL_ACTION):
        """Drive one cycle. source() gives the next p19 slot when the last one moved."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle_count += 1
        report = ERR_REPORT.unpack(dut.action_regs_err.value)
        if report["correctable"] or report["uncorrectable"]:
            self.errors.append(report)
        self.lookup_errors += int(dut.action_regs_lookup_error.value)

        slot = self.slot
        dut.resolve_action_winner_p19.value = WINNER.pack(**slot.get("winner", {}))
        dut.resolve_action_tag_p19.value = PIPE_TAG.pack(**slot.get("tag", {}))
        request = self.requests[0] if self.requests else None
        dut.engine_action_wr.value = ACTION_WR.pack(valid=1, **request[0]) if request else 0
        dut.regs_unit_inject.value = (ERR_INJECT.pack(armed=1, table_id=inject_table,
                                                      flip_mask=inject, data=int(inject_data))
                                      if inject else 0)
        dut.scrub_action_req.value = scrub_request(*self.scrubs[0]) if self.scrubs else 0
        dut.engine_action_default_wr.value = int(default_write is not None)
        dut.engine_action_default.value = default_write or 0
        dut.epoch_unit_resync.value = int(resync)
        dut.epoch_unit_shadow_bank.value = self.shadow
        tready = int(self.rng.random() < self.tready_rate)
        dut.m_axis_res_tready.value = tready
        await Timer(1, unit="ps")

        # Output handshake
        tvalid = int(dut.m_axis_res_tvalid.value)
        retire = int(dut.action_epoch_retire.value)
        assert retire == (tvalid and tready), "retire is not the output handshake"
        if tvalid and tready:
            got = RESULT.unpack(dut.m_axis_res_tdata.value)
            assert self.expected, f"unexpected result {got}"
            want = self.expected.popleft()
            self.latencies.append(self.cycle_count - self.issued.popleft())
            assert got == want, f"result {self.results}: {got} != {want}"
            assert int(dut.action_epoch_retire_bank.value) == want["epoch"] & 1
            self.results += 1
            self.retires += 1

        # Error flag to the counters, for a header that hit a rule
        flag = int(dut.action_counter_error_p21.value)
        if self.counter_flags[1] is not None:
            assert flag == self.counter_flags[1], \
                f"counter error flag {flag}, result error {self.counter_flags[1]}"
            self.counter_flag_counts[flag] += 1

        # Scrub answer, held request until then
        done, corrected, uncorrectable = scrub_response(dut.action_scrub_rsp.value)
        if done:
            assert self.scrubs, "scrub answer without a request"
            self.scrub_answers.append(self.scrubs.popleft() + (corrected, uncorrectable))
            self.scrub_wait = 0
        elif self.scrubs:
            self.scrub_wait += 1
            assert self.scrub_wait < 400, f"scrub of {self.scrubs[0]} not answered"

        # Engine write and injection
        take = int(dut.action_engine_wr_take.value)
        done = int(dut.action_regs_inject_done.value)
        pipe_en = int(dut.pipe_en.value)
        if not pipe_en:
            self.stall_cycles += 1
        assert take == int(bool(pipe_en and request and slot["kind"] == "maint"))
        if take:
            fields, bad = request
            address = rule_address(fields["rule_id"], NUM_TILES)
            self.ram[(fields["column"], address)] = (fields["action"], bad) if bad is not None \
                else fields["action"]
            self.requests.popleft()
        if default_write is not None:
            self.default[self.shadow] = default_write
        if resync:
            self.default[self.shadow] = self.default[1 - self.shadow]

        # Slot advance
        if pipe_en:
            flag_due = None
            if slot["kind"] == "header":
                result = self.result_of(slot["winner"], slot["tag"])
                self.error_results += result["error"]
                self.expected.append(result)
                self.issued.append(self.cycle_count)
                if slot["winner"]["hit"]:
                    flag_due = result["error"]
            self.counter_flags = [flag_due, self.counter_flags[0]]
            self.slot = source()
        return done

    async def drain(self, limit=200):
        for _ in range(limit):
            if not self.expected and not self.requests:
                break
            await self.cycle(lambda: dict(EMPTY))
        self.tready_rate = 1.0
        for _ in range(6):
            await self.cycle(lambda: dict(EMPTY))
        assert not self.expected, f"{len(self.expected)} results never left"

# ============================================================================
# Stimulus
# ============================================================================


def random_rule(rng):
    if rng.random() < 0.2:
        return TCAM_RULE_BASE + rng.randrange(TCAM_ENTRIES)
    return rng.randrange(NUM_TILES * 256)


def header_slot(rng, rules, bank=None, error_rate=0.05):
    rule = rng.choice(rules) if rules and rng.random() < 0.8 else random_rule(rng)
    hit = int(rng.random() < 0.8)
    bank = rng.getrandbits(1) if bank is None else bank
    winner = {"hit": hit, "error": int(rng.random() < error_rate), "rule_id": rule,
              "prio": rng.getrandbits(14), "action_col": rng.getrandbits(1),
              "counter_gen": rng.getrandbits(1)}
    tag = {"hdr_valid": 1, "maint_valid": 0, "epoch": (rng.getrandbits(7) << 1) | bank,
           "l3": rng.choice([1, 2]), "frame_len": rng.getrandbits(16)}
    return {"kind": "header", "winner": winner, "tag": tag}


def maint_slot():
    return {"kind": "maint", "tag": {"maint_valid": 1}}


def mixed_source(rng, rules, maint_rate=0.1, empty_rate=0.1, bank=None):
    def source():
        roll = rng.random()
        if roll < maint_rate:
            return maint_slot()
        if roll < maint_rate + empty_rate:
            return dict(EMPTY)
        return header_slot(rng, rules, bank)
    return source


async def program(bench, rng, count):
    """Queue random action writes and run maintenance slots until they land."""
    rules = []
    for _ in range(count):
        rule = random_rule(rng)
        rules.append(rule)
        bench.requests.append(({"rule_id": rule, "column": rng.getrandbits(1),
                                "action": rng.getrandbits(32)}, None))
    while bench.requests:
        await bench.cycle(maint_slot)
    return rules

# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def latency_and_rate(dut):
    """One result per cycle, three cycles after p19, with the output always ready."""
    rng = seeded(f"action_latency_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = await program(bench, rng, 32)
    for _ in range(300):
        await bench.cycle(lambda: header_slot(rng, rules, error_rate=0.0))
    assert bench.stall_cycles == 0, f"{bench.stall_cycles} stalls with the output ready"
    assert bench.results >= 290
    assert set(bench.latencies) == {3}, f"latencies {sorted(set(bench.latencies))}"
    await bench.drain()


@cocotb.test()
async def random_traffic(dut):
    """Hits, misses and errors with random stalls and engine writes in between."""
    rng = seeded(f"action_traffic_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = await program(bench, rng, 64)
    await bench.cycle(lambda: dict(EMPTY), default_write=0x1234_0001)
    bench.set_shadow(0)
    await bench.cycle(lambda: dict(EMPTY), default_write=0x0000_00F1)
    bench.set_shadow(1)

    for rate in (0.5, 0.2, 0.9, 0.05):
        bench.tready_rate = rate
        for _ in range(800):
            if rng.random() < 0.03:
                rule = rng.choice(rules)
                bench.requests.append(({"rule_id": rule, "column": rng.getrandbits(1),
                                        "action": rng.getrandbits(32)}, None))
            await bench.cycle(mixed_source(rng, rules))
    await bench.drain()
    assert bench.results > 1000, f"only {bench.results} results"
    assert bench.stall_cycles > 100, "output backpressure never stalled the pipeline"
    assert bench.lookup_errors == bench.error_results, \
        f"lookup_error pulses {bench.lookup_errors} != error results {bench.error_results}"
    assert bench.error_results > 20
    assert not bench.errors, bench.errors


@cocotb.test()
async def defaults_and_resync(dut):
    """Shadow default writes stay hidden from the active bank until a resync copies back."""
    rng = seeded(f"action_default_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_shadow(1)
    await bench.cycle(lambda: dict(EMPTY), default_write=0xAAAA_0001)
    bench.set_shadow(0)
    await bench.cycle(lambda: dict(EMPTY), default_write=0x5555_0002)
    bench.tready_rate = 0.7
    for _ in range(200):
        await bench.cycle(mixed_source(rng, [], bank=None))
    await bench.drain()

    # Shadow 0: edits under active-bank traffic, then a resync copies bank 1 into 0
    for _ in range(100):
        write = rng.getrandbits(32) if rng.random() < 0.1 else None
        await bench.cycle(mixed_source(rng, [], bank=1), default_write=write)
    await bench.drain()
    await bench.cycle(lambda: dict(EMPTY), resync=True)
    assert bench.default[0] == bench.default[1] == 0xAAAA_0001
    for _ in range(200):
        await bench.cycle(mixed_source(rng, [], bank=None))
    await bench.drain()
    assert not bench.errors, bench.errors


ACTION_W, ACTION_CHECK_W = 32, 7


def stored_default(dut, bank):
    word = int(dut.u_action_format.default_q.value) >> (bank * (ACTION_W + ACTION_CHECK_W))
    return word & ((1 << ACTION_W) - 1), word >> ACTION_W & ((1 << ACTION_CHECK_W) - 1)


@cocotb.test()
async def default_restore_from_other_bank(dut):
    """A resync takes an armed injection for the default table, which leaves
    an uncorrectable word not written since the resync. The scrub step of
    its bank restores it from the other bank. A resync while the active word
    is uncorrectable keeps the clean shadow word."""
    rng = seeded(f"action_default_restore_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_shadow(0)
    await bench.cycle(lambda: dict(EMPTY), default_write=0x1234_5678)
    bench.set_shadow(1)
    await bench.cycle(lambda: dict(EMPTY), resync=True)
    await bench.drain()
    assert bench.default == [0x1234_5678, 0x1234_5678]
    clean = stored_default(dut, 0)
    assert stored_default(dut, 1) == clean

    for bank in (1, 0):
        bench.errors.clear()
        bench.scrub_answers.clear()
        bench.set_shadow(bank)
        done = await bench.cycle(lambda: dict(EMPTY), resync=True, inject=0x03,
                                 inject_table=TBL_DEFAULT)
        assert done == 1
        await bench.cycle(lambda: dict(EMPTY))
        assert stored_default(dut, bank) == (clean[0], clean[1] ^ 0x03)
        bench.poisoned_default.add(bank)
        def source(bank=bank):
            return header_slot(rng, [], bank=bank, error_rate=0.0)

        errors_before = bench.error_results
        for _ in range(40):
            await bench.cycle(source)
        await bench.drain()
        assert bench.error_results > errors_before
        uncorrectable = [e for e in bench.errors if e["uncorrectable"]]
        assert len(uncorrectable) == 1 and uncorrectable[0]["table_id"] == TBL_DEFAULT, \
            bench.errors

        if bank == 0:
            bench.set_shadow(1)
            await bench.cycle(lambda: dict(EMPTY), resync=True)
            await bench.cycle(lambda: dict(EMPTY))
            assert stored_default(dut, 0) == (clean[0], clean[1] ^ 0x03)
            assert stored_default(dut, 1) == clean

        bench.scrubs.append((TBL_DEFAULT, bank << 12 | DEFAULT_RULE_ID))
        while bench.scrubs:
            await bench.cycle(lambda: dict(EMPTY))
        await bench.drain()
        assert bench.scrub_answers == [(TBL_DEFAULT, bank << 12 | DEFAULT_RULE_ID, 0, 1)], \
            bench.scrub_answers
        assert stored_default(dut, bank) == clean
        bench.poisoned_default.discard(bank)
        errors_before = bench.error_results
        for _ in range(40):
            await bench.cycle(source)
        await bench.drain()
        assert bench.error_results == errors_before
        assert len(bench.errors) == 1, bench.errors
    assert bench.lookup_errors == bench.error_results


@cocotb.test()
async def error_injection(dut):
    """Flipped check bits in action words and defaults."""
    rng = seeded(f"action_errors_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    await program(bench, rng, 8)

    # Single flip on a word: corrected on read and reported
    single_rule, double_rule = 5, TCAM_RULE_BASE + 1
    bench.requests.append(({"rule_id": single_rule, "column": 1, "action": 0xCAFE_0001}, False))
    done = 0
    while bench.requests:
        done |= await bench.cycle(maint_slot, inject=0x01)
    assert done == 1, "inject_done did not pulse"
    # Double flip on another word: reads turn into error results
    bench.requests.append(({"rule_id": double_rule, "column": 0, "action": 0xCAFE_0002}, True))
    done = 0
    while bench.requests:
        done |= await bench.cycle(maint_slot, inject=0x41)
    bench.tready_rate = 0.6
    assert done == 1

    def source():
        slot = header_slot(rng, [], error_rate=0.0)
        slot["winner"]["hit"] = 1
        choice = rng.random()
        if choice < 0.4:
            slot["winner"].update(rule_id=single_rule, action_col=1)
        elif choice < 0.8:
            slot["winner"].update(rule_id=double_rule, action_col=0)
        return slot

    bench.tready_rate = 0.6
    for _ in range(300):
        await bench.cycle(source)
    await bench.drain()
    address_single = (1 << 12) | rule_address(single_rule, NUM_TILES)
    address_double = rule_address(double_rule, NUM_TILES)
    assert {e["address"] for e in bench.errors if e["correctable"]} == {address_single}
    assert {e["address"] for e in bench.errors if e["uncorrectable"]} == {address_double}
    assert bench.lookup_errors == bench.error_results > 0

    # Single flip on the shadow default: repaired by the sweep and reported once
    bench.errors.clear()
    bench.set_shadow(0)
    await bench.cycle(lambda: dict(EMPTY), default_write=0x0600_0D06, inject=0x04)
    for _ in range(8):
        await bench.cycle(lambda: dict(EMPTY))
    assert [(e["correctable"], e["address"]) for e in bench.errors] == \
        [(1, DEFAULT_RULE_ID)], bench.errors
    for _ in range(60):
        await bench.cycle(mixed_source(rng, [], bank=0))
    await bench.drain()
    assert len(bench.errors) == 1, bench.errors

    # Double flip on the shadow default: found by the sweep, misses of that bank flag errors
    bench.errors.clear()
    bench.set_shadow(1)
    await bench.cycle(lambda: dict(EMPTY), default_write=0x0BAD_0BAD, inject=0x03)
    for _ in range(8):
        await bench.cycle(lambda: dict(EMPTY))
    assert [e for e in bench.errors if e["uncorrectable"]], bench.errors
    bench.poisoned_default.add(1)
    errors_before = bench.lookup_errors
    for _ in range(60):
        await bench.cycle(mixed_source(rng, [], bank=1))
    await bench.drain()
    assert bench.lookup_errors > errors_before
    assert bench.lookup_errors == bench.error_results

    # A fresh default write clears the mark
    await bench.cycle(lambda: dict(EMPTY), default_write=0x0000_0C0D)
    bench.poisoned_default.discard(1)
    for _ in range(60):
        await bench.cycle(mixed_source(rng, [], bank=1, maint_rate=0.0))
    await bench.drain()
    assert bench.lookup_errors == bench.error_results


@cocotb.test()
async def counter_error_flag(dut):
    """The flag to the counters is raised at p21 for every header that hit a
    rule and got an error result, whether from its winner or from an
    uncorrectable action word, and for no other hit."""
    rng = seeded(f"action_counter_flag_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = await program(bench, rng, 8)
    bad_rule = TCAM_RULE_BASE + 3
    bench.requests.append(({"rule_id": bad_rule, "column": 1, "action": 0x0BAD_0001}, True))
    while bench.requests:
        await bench.cycle(maint_slot, inject=0x06)

    def source():
        slot = mixed_source(rng, rules, maint_rate=0.1, empty_rate=0.1)()
        if slot["kind"] == "header" and rng.random() < 0.4:
            slot["winner"].update(hit=1, rule_id=bad_rule, action_col=1)
        return slot

    for rate in (1.0, 0.5):
        bench.tready_rate = rate
        for _ in range(400):
            await bench.cycle(source)
    await bench.drain()
    assert bench.stall_cycles > 20
    assert min(bench.counter_flag_counts) > 50, bench.counter_flag_counts
    assert bench.lookup_errors == bench.error_results


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with results queued and stalled empties the queue and reruns initialization."""
    rng = seeded(f"action_reset_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = await program(bench, rng, 16)
    bench.tready_rate = 0.1
    for _ in range(100):
        await bench.cycle(mixed_source(rng, rules))
    assert bench.expected, "no result was waiting at the reset"

    # The RAM is zeroed again, so the old actions are gone
    bench = Bench(dut, rng)
    await bench.start(clock=False)
    bench.tready_rate = 0.7
    for _ in range(300):
        await bench.cycle(mixed_source(rng, rules))
    await bench.drain()
    assert bench.results > 100


@cocotb.test()
async def scrub_words(dut):
    """Scrub requests correct single errors in the RAM, report double errors
    each time they are found, and never undo a later engine write."""
    rng = seeded(f"action_scrub_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    rules = await program(bench, rng, 12)

    # A check-bit flip, two check-bit flips and a data-bit flip
    check_rule, double_rule, data_rule = 7, TCAM_RULE_BASE + 2, 40
    for rule, column, flip, data, bad in [(check_rule, 1, 0x08, False, False),
                                          (double_rule, 0, 0x21, False, True),
                                          (data_rule, 0, 0x04, True, False)]:
        bench.requests.append(({"rule_id": rule, "column": column,
                                "action": rng.getrandbits(32)}, bad))
        while bench.requests:
            await bench.cycle(maint_slot, inject=flip, inject_data=data)
    addresses = {
        (TBL_ACTION, 1 << 12 | rule_address(check_rule, NUM_TILES)): (1, 0),
        (TBL_ACTION, rule_address(double_rule, NUM_TILES)): (0, 1),
        (TBL_ACTION, rule_address(data_rule, NUM_TILES)): (1, 0),
    }

    # Scrub every word of both columns (a sample of them in large builds)
    # and both defaults, under traffic that reads other words
    words = range(ACTION_WORDS) if ACTION_WORDS <= 400 else \
        sorted(set(rng.sample(range(ACTION_WORDS), 300)))
    bench.scrubs.extend((TBL_ACTION, column << 12 | word) for column in (0, 1) for word in words)
    bench.scrubs.extend(addresses)
    bench.scrubs.extend([(TBL_DEFAULT, DEFAULT_RULE_ID), (TBL_DEFAULT, 1 << 12 | DEFAULT_RULE_ID)])
    others = [r for r in rules if r not in (check_rule, double_rule, data_rule)]
    def other_source():
        slot = mixed_source(rng, others, maint_rate=0.0)()
        if slot["kind"] == "header":
            slot["winner"]["rule_id"] = rng.choice(others)
        return slot

    bench.tready_rate = 0.8
    while bench.scrubs:
        await bench.cycle(other_source)
    await bench.drain()
    found = {}
    for table, address, corrected, uncorrectable in bench.scrub_answers:
        key = (table, address)
        counts = found.get(key, (0, 0))
        found[key] = (counts[0] + corrected, counts[1] + uncorrectable)
    swept = {c << 12 | w for c in (0, 1) for w in words}
    for key, counts in found.items():
        want = addresses.get(key, (0, 0))
        if key in addresses and key[1] in swept:
            # Visited twice: the first visit corrects, a double error stays
            want = (want[0], 2 * want[1])
        assert counts == want, f"scrub of {key}: {counts}, expected {want}"
    reported = [(e["table_id"], e["address"], e["corrected_count"], e["uncorrectable_count"])
                for e in bench.errors]
    assert sorted(r for r in reported if r[2]) == sorted(
        (TBL_ACTION, k[1], 1, 0) for k, v in addresses.items() if v[0]), reported
    assert len([r for r in reported if r[3]]) == found[(TBL_ACTION,
                                                        rule_address(double_rule, NUM_TILES))][1]

    # Corrected words read clean, the double error still gives error results
    for key in list(bench.ram):
        value = bench.ram[key]
        if isinstance(value, tuple) and not value[1]:
            bench.ram[key] = value[0]
    bench.errors.clear()

    def source():
        slot = header_slot(rng, [], error_rate=0.0)
        slot["winner"]["hit"] = 1
        rule, column = rng.choice([(check_rule, 1), (data_rule, 0), (double_rule, 0)])
        slot["winner"].update(rule_id=rule, action_col=column)
        return slot

    for _ in range(200):
        await bench.cycle(source)
    await bench.drain()
    assert all(e["uncorrectable"] and not e["correctable"] for e in bench.errors), bench.errors
    assert bench.lookup_errors == bench.error_results > 0

    # A word written by the engine while its scrub is in flight keeps the
    # engine's value, whichever comes first
    for trial in range(20):
        rule = rng.choice(others)
        column = rng.getrandbits(1)
        address = column << 12 | rule_address(rule, NUM_TILES)
        bench.requests.append(({"rule_id": rule, "column": column,
                                "action": rng.getrandbits(32)}, False))
        while bench.requests:
            await bench.cycle(maint_slot, inject=1 << rng.randrange(7))
        bench.scrubs.append((TBL_ACTION, address))
        bench.requests.append(({"rule_id": rule, "column": column,
                                "action": rng.getrandbits(32)}, None))
        delay = rng.randrange(6)
        while bench.scrubs or bench.requests:
            await bench.cycle(lambda: maint_slot() if delay == 0 else dict(EMPTY))
            delay = max(0, delay - 1)
        for _ in range(4):
            await bench.cycle(lambda: dict(EMPTY))

        def check_source(rule=rule, column=column):
            slot = header_slot(rng, [], error_rate=0.0)
            slot["winner"].update(hit=1, rule_id=rule, action_col=column)
            return slot

        bench.errors.clear()
        for _ in range(8):
            await bench.cycle(check_source)
        await bench.drain()
        assert not bench.errors, f"trial {trial}: {bench.errors}"


@cocotb.test()
async def default_data_flips(dut):
    """Data-bit flips in the default action: every use decodes it, so a single
    flip never reaches a result and a double flip flags every miss at once."""
    rng = seeded(f"action_default_flips_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_shadow(0)
    source = mixed_source(rng, [], maint_rate=0.0, empty_rate=0.0, bank=0)
    for _ in range(10):
        await bench.cycle(source)
    await bench.cycle(source, default_write=0x0F0F_0F01, inject=0x01, inject_data=True,
                      inject_table=TBL_DEFAULT)
    for _ in range(40):
        await bench.cycle(source)
    await bench.drain()
    assert bench.lookup_errors == bench.error_results
    corrected = [(e["table_id"], e["address"]) for e in bench.errors if e["correctable"]]
    assert corrected == [(TBL_DEFAULT, DEFAULT_RULE_ID)], bench.errors

    # Two flipped data bits: misses of that bank are errors from the first
    # use, and carry the stored word as it is
    bench.errors.clear()
    await bench.cycle(lambda: dict(EMPTY))
    bench.poisoned_default.add(0)
    await bench.cycle(lambda: dict(EMPTY), default_write=0x0BAD_F00D, inject=0x30,
                      inject_data=True, inject_table=TBL_DEFAULT)
    bench.default[0] = 0x0BAD_F00D ^ 0x30
    for _ in range(40):
        await bench.cycle(source)
    await bench.drain()
    assert bench.lookup_errors == bench.error_results > 0
    assert [e for e in bench.errors if e["uncorrectable"]], bench.errors

# ============================================================================
# Edited flag tests
# ============================================================================

# Value of each copy of the default's edited flag after an edit
FLAG_COPIES = {"default_edited_q": 1, "default_unedited_q": 0}


async def flag_upset(dut, copy):
    """An upset clears one copy of the edited flag after an uncorrectable
    default write to the shadow bank. The scrub step of that bank then keeps
    the word poisoned rather than restoring the older word of the other
    bank, and the resync copies it as it is rather than keeping the older
    shadow word."""
    rng = seeded(f"action_default_flag_{copy}_{NUM_TILES}")
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_shadow(0)
    await bench.cycle(lambda: dict(EMPTY), default_write=0x1234_5678)
    bench.set_shadow(1)
    await bench.cycle(lambda: dict(EMPTY), resync=True)
    await bench.drain()
    older = stored_default(dut, 0)
    assert stored_default(dut, 1) == older

    # Edit with two flipped check bits, then the upset of one flag copy
    await bench.cycle(lambda: dict(EMPTY), default_write=0x0BAD_F00D, inject=0x03,
                      inject_table=TBL_DEFAULT)
    bench.poisoned_default.add(1)
    await bench.cycle(lambda: dict(EMPTY))
    edited = stored_default(dut, 1)
    assert edited[0] == 0x0BAD_F00D
    handle = getattr(dut.u_action_format, copy)
    assert int(handle.value) == FLAG_COPIES[copy]
    handle.value = 1 - FLAG_COPIES[copy]
    await bench.cycle(lambda: dict(EMPTY))

    # Scrub step of the edited bank
    bench.errors.clear()
    bench.scrub_answers.clear()
    bench.scrubs.append((TBL_DEFAULT, 1 << 12 | DEFAULT_RULE_ID))
    while bench.scrubs:
        await bench.cycle(lambda: dict(EMPTY))
    await bench.drain()
    assert bench.scrub_answers == [(TBL_DEFAULT, 1 << 12 | DEFAULT_RULE_ID, 0, 1)], \
        f"{copy}: {bench.scrub_answers}"
    assert stored_default(dut, 1) == edited, f"{copy}: older default restored"

    # Misses of the edited bank take the default
    def source():
        slot = header_slot(rng, [], bank=1, error_rate=0.0)
        slot["winner"]["hit"] = 0
        return slot

    errors_before = bench.error_results
    for _ in range(20):
        await bench.cycle(source)
    await bench.drain()
    assert bench.error_results > errors_before

    # Commit and resync: the uncorrectable word is copied as it is
    bench.set_shadow(0)
    await bench.cycle(lambda: dict(EMPTY), resync=True)
    bench.poisoned_default.add(0)
    await bench.cycle(lambda: dict(EMPTY))
    assert stored_default(dut, 0) == edited, f"{copy}: older shadow default kept"
    assert bench.lookup_errors == bench.error_results


@cocotb.test()
async def edited_flag_upset(dut):
    """Upset of the edited copy of the flag"""
    await flag_upset(dut, "default_edited_q")


@cocotb.test()
async def unedited_flag_upset(dut):
    """Upset of the inverted copy of the flag"""
    await flag_upset(dut, "default_unedited_q")

# ============================================================================
# port_range_tests.py : boundary list and interval encoder tests
# ============================================================================

import bisect

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from records import (BOUND_INSERT, BOUND_PROBE, BOUND_REMOVE, BOUND_REQ, BOUND_RSP,
                     BOUND_TRANSLATE, BOUNDARIES, ERR_INJECT, ERR_REPORT, FIELD_DST, FIELD_SRC,
                     HDR_FIELDS, PIPE_TAG, PORT_MAX, TBL_BOUNDARY, lookup_key, random_fields,
                     reset, seeded)

LATENCY = 2
SWEEP_CYCLES = 2 * 2 * 128 + 8

# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lists = [[[], []], [[], []]]   # [bank][field]
        self.shadow = 1
        self.errors = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.pipe_en.value = 0
        dut.extract_range_fields_p4.value = 0
        dut.extract_range_tag_p4.value = 0
        dut.engine_range_req.value = 0
        dut.epoch_unit_resync.value = 0
        dut.epoch_unit_shadow_bank.value = self.shadow
        dut.regs_unit_inject.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await reset(dut)
        await FallingEdge(dut.clk)

    async def tick(self):
        """One clock, sampling the error report after the edge."""
        await FallingEdge(self.dut.clk)
        report = ERR_REPORT.unpack(self.dut.range_regs_err.value)
        if report["correctable"] or report["uncorrectable"]:
            self.errors.append(report)

    def set_shadow(self, bank):
        self.shadow = bank
        self.dut.epoch_unit_shadow_bank.value = bank

    # ------------------------------------------------------------------------
    # Engine port
    # ------------------------------------------------------------------------

    def expect(self, op, field, value, value_hi):
        bounds = self.lists[self.shadow][field]
        present = value in bounds
        hi_next = value_hi + 1
        return {
            "valid": 1,
            "on_boundaries": int((value == 0 or present) and
                                 (value_hi == PORT_MAX or hi_next in bounds)),
            "lo_index": bisect.bisect_right(bounds, value),
            "hi_index": bisect.bisect_right(bounds, value_hi),
            "present": int(present),
            "full": int(len(bounds) == BOUNDARIES),
            "position": bisect.bisect_left(bounds, value),
            "uncorrectable": 0,
        }

    def apply(self, op, field, value):
        bounds = self.lists[self.shadow][field]
        if op == BOUND_INSERT and value not in bounds and len(bounds) < BOUNDARIES and value:
            bisect.insort(bounds, value)
        if op == BOUND_REMOVE and value in bounds:
            bounds.remove(value)

    async def request(self, op, field, value, value_hi=0, check=True, inject=None):
        dut = self.dut
        dut.engine_range_req.value = BOUND_REQ.pack(valid=1, op=op, field=field, value=value,
                                                    value_hi=value_hi)
        expected = self.expect(op, field, value, value_hi)
        done = None
        if inject is not None:
            dut.regs_unit_inject.value = ERR_INJECT.pack(armed=1, table_id=TBL_BOUNDARY,
                                                         flip_mask=inject)
            await Timer(1, unit="ps")
            done = int(dut.range_regs_inject_done.value)
        await self.tick()
        dut.engine_range_req.value = 0
        dut.regs_unit_inject.value = 0
        response = BOUND_RSP.unpack(dut.range_engine_rsp.value)
        if check:
            if op == BOUND_TRANSLATE:
                keys = ("valid", "on_boundaries", "lo_index", "hi_index", "uncorrectable")
            else:
                keys = ("valid", "present", "full", "position", "uncorrectable")
            got = {k: response[k] for k in keys}
            want = {k: expected[k] for k in keys}
            assert got == want, f"op {op} field {field} value {value} hi {value_hi}: {got} != {want}"
            self.apply(op, field, value)
        await self.tick()
        assert BOUND_RSP.unpack(dut.range_engine_rsp.value)["valid"] == 0
        return response, done

    async def resync(self):
        self.dut.epoch_unit_resync.value = 1
        await self.tick()
        self.dut.epoch_unit_resync.value = 0
        active = 1 - self.shadow
        self.lists[self.shadow] = [list(b) for b in self.lists[active]]

    # ------------------------------------------------------------------------
    # Lookup stream
    # ------------------------------------------------------------------------

    def interval(self, bank, field, port):
        return bisect.bisect_right(self.lists[bank][field], port)

    async def stream(self, rng, count, stall_rate=0.3, banks=(0, 1), port_pool=None,
                     side_edits=False):
        """Drive count headers with random stalls and check every key. With
        side_edits, the engine edits the shadow bank in the same cycles."""
        dut = self.dut
        stages = [None] * LATENCY
        edit = None
        pending = None
        pipe_en = 0
        sent = 0
        checked = 0
        while checked < count:
            await self.tick()
            if pipe_en:
                stages = [pending] + stages[:-1]
            slot = stages[-1]
            if slot is not None:
                tag = PIPE_TAG.unpack(dut.range_tile_tag_p6.value)
                assert tag == slot["tag"], f"tag {tag} != {slot['tag']}"
                if slot["tag"]["hdr_valid"]:
                    key = int(dut.range_tile_key_p6.value)
                    assert key == slot["key"], (
                        f"header {slot['index']} bank {slot['bank']} ports "
                        f"{slot['fields']['src_port']}/{slot['fields']['dst_port']}: key mismatch "
                        f"{key:x} != {slot['key']:x}")
                    checked += 1
            if edit is not None:
                response = BOUND_RSP.unpack(dut.range_engine_rsp.value)
                keys = ("valid", "present", "full", "position", "uncorrectable")
                assert {k: response[k] for k in keys} == {k: edit[3][k] for k in keys}, \
                    f"edit {edit[:3]}: {response} != {edit[3]}"
                self.apply(*edit[:3])
                edit = None
                dut.engine_range_req.value = 0
            elif side_edits and rng.random() < 0.5:
                op = rng.choice([BOUND_INSERT, BOUND_REMOVE])
                field = rng.choice([FIELD_SRC, FIELD_DST])
                bounds = self.lists[self.shadow][field]
                value = rng.choice(bounds) if bounds and op == BOUND_REMOVE \
                    else rng.randint(1, PORT_MAX)
                edit = (op, field, value, self.expect(op, field, value, 0))
                dut.engine_range_req.value = BOUND_REQ.pack(valid=1, op=op, field=field,
                                                            value=value)
            pipe_en = int(rng.random() >= stall_rate)
            if sent < count and rng.random() < 0.85:
                fields = random_fields(rng)
                bank = rng.choice(banks)
                if port_pool and rng.random() < 0.5:
                    fields["src_port"] = rng.choice(port_pool)
                    fields["dst_port"] = rng.choice(port_pool)
                tag = {"error": 0, "hdr_valid": 1, "maint_valid": 0,
                       "epoch": (rng.getrandbits(7) << 1) | bank,
                       "l3": fields["l3"], "frame_len": rng.getrandbits(16)}
                src = self.interval(bank, FIELD_SRC, fields["src_port"])
                dst = self.interval(bank, FIELD_DST, fields["dst_port"])
                pending = {"tag": tag, "fields": fields, "bank": bank, "index": sent,
                           "key": lookup_key(fields, src, dst)}
                if pipe_en:
                    sent += 1
            else:
                tag = {"error": 0, "hdr_valid": 0, "maint_valid": rng.getrandbits(1), "epoch": 0,
                       "l3": 0, "frame_len": 0}
                pending = {"tag": tag}
            dut.extract_range_fields_p4.value = HDR_FIELDS.pack(**pending.get("fields", {}))
            dut.extract_range_tag_p4.value = PIPE_TAG.pack(**pending["tag"])
            dut.pipe_en.value = pipe_en
        dut.pipe_en.value = 0


async def build_random(bench, rng, count, field=None):
    """Insert count random boundaries into the shadow bank through the engine port."""
    for _ in range(count):
        f = field if field is not None else rng.choice([FIELD_SRC, FIELD_DST])
        await bench.request(BOUND_INSERT, f, rng.randint(1, PORT_MAX))

# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def edit_operations(dut):
    """Insert, remove, probe and translate against a sorted-list model."""
    rng = seeded("port_range_edit")
    bench = Bench(dut)
    await bench.start()

    # Corner values
    for field in (FIELD_SRC, FIELD_DST):
        await bench.request(BOUND_INSERT, field, 0)
        await bench.request(BOUND_INSERT, field, PORT_MAX)
        await bench.request(BOUND_INSERT, field, 1)
        await bench.request(BOUND_INSERT, field, 1)
        await bench.request(BOUND_REMOVE, field, 2)
        await bench.request(BOUND_TRANSLATE, field, 0, PORT_MAX)
        await bench.request(BOUND_TRANSLATE, field, 1, PORT_MAX - 1)
        await bench.request(BOUND_TRANSLATE, field, 0, 0)

    # Random operations, biased to values already present
    for _ in range(600):
        field = rng.choice([FIELD_SRC, FIELD_DST])
        op = rng.choice([BOUND_INSERT, BOUND_INSERT, BOUND_REMOVE, BOUND_PROBE, BOUND_TRANSLATE])
        bounds = bench.lists[bench.shadow][field]
        if bounds and rng.random() < 0.4:
            value = rng.choice(bounds)
        else:
            value = rng.randint(0, PORT_MAX)
        if op == BOUND_TRANSLATE:
            if bounds and rng.random() < 0.5:
                low = rng.choice(bounds + [0])
                high_choice = rng.choice(bounds + [PORT_MAX + 1])
                value, value_hi = sorted((low, max(high_choice - 1, 0)))
            else:
                value_hi = rng.randint(value, PORT_MAX)
            await bench.request(op, field, value, value_hi)
        else:
            await bench.request(op, field, value)

    # Fill one list to the limit and check the refusal when full
    field = FIELD_DST
    while len(bench.lists[bench.shadow][field]) < BOUNDARIES:
        await bench.request(BOUND_INSERT, field, rng.randint(1, PORT_MAX))
    response, _ = await bench.request(BOUND_INSERT, field, 12345 if 12345 not in
                                      bench.lists[bench.shadow][field] else 12346)
    assert response["full"] == 1
    await bench.request(BOUND_PROBE, field, rng.randint(0, PORT_MAX))
    while bench.lists[bench.shadow][field]:
        await bench.request(BOUND_REMOVE, field, rng.choice(bench.lists[bench.shadow][field]))
    assert not bench.errors, bench.errors


@cocotb.test()
async def lookup_random(dut):
    """Random ports against bisect on both banks, with random stalls."""
    rng = seeded("port_range_lookup")
    bench = Bench(dut)
    await bench.start()

    bench.set_shadow(1)
    await build_random(bench, rng, 120)
    for _ in range(BOUNDARIES):
        await bench.request(BOUND_INSERT, FIELD_SRC, rng.randint(1, PORT_MAX), check=True)
    bench.set_shadow(0)
    await build_random(bench, rng, 60)

    pool = [0, 1, PORT_MAX, PORT_MAX - 1]
    for bank in (0, 1):
        for field in (FIELD_SRC, FIELD_DST):
            for b in bench.lists[bank][field]:
                pool += [b, b - 1, min(b + 1, PORT_MAX)]
    await bench.stream(rng, 1500, stall_rate=0.3, port_pool=pool)
    await bench.stream(rng, 300, stall_rate=0.0, port_pool=pool)
    assert not bench.errors, bench.errors


@cocotb.test()
async def resync_copies_active(dut):
    """A resync copies the active lists into the shadow bank."""
    rng = seeded("port_range_resync")
    bench = Bench(dut)
    await bench.start()

    bench.set_shadow(1)
    await build_random(bench, rng, 40)
    bench.set_shadow(0)
    await build_random(bench, rng, 30)
    await bench.resync()
    assert bench.lists[0] == bench.lists[1]
    await bench.stream(rng, 400, stall_rate=0.2)

    # The copy is a real copy: edits to the shadow leave the active bank alone,
    # also when they land in the same cycles as lookups of the active bank
    await build_random(bench, rng, 10)
    await bench.stream(rng, 300, stall_rate=0.2)
    await bench.stream(rng, 600, stall_rate=0.2, banks=(1,), side_edits=True)
    await bench.stream(rng, 300, stall_rate=0.2)
    assert not bench.errors, bench.errors


@cocotb.test()
async def error_injection(dut):
    """Injected check-bit flips are found by the sweep, corrected or poisoned."""
    rng = seeded("port_range_errors")
    bench = Bench(dut)
    await bench.start()
    bench.set_shadow(1)
    await build_random(bench, rng, 20, field=FIELD_SRC)

    # Single flip on an inserted word: corrected and reported once
    value = 40000 if 40000 not in bench.lists[1][FIELD_SRC] else 40001
    _, done = await bench.request(BOUND_INSERT, FIELD_SRC, value, inject=0x01)
    assert done == 1, "inject_done did not pulse with the write"
    for _ in range(SWEEP_CYCLES):
        await bench.tick()
    correctable = [e for e in bench.errors if e["correctable"]]
    assert len(correctable) == 1, bench.errors
    assert correctable[0]["table_id"] == TBL_BOUNDARY
    index = bench.lists[1][FIELD_SRC].index(value)
    assert correctable[0]["address"] == (1 << 8) | (FIELD_SRC << 7) | index
    bench.errors.clear()
    for _ in range(SWEEP_CYCLES):
        await bench.tick()
    assert not bench.errors, f"repaired word reported again: {bench.errors}"

    # No injection without an armed request
    response, _ = await bench.request(BOUND_PROBE, FIELD_SRC, value)
    assert response["uncorrectable"] == 0

    # Double flip: poisoned, reported once, edits refused
    value2 = 50000 if 50000 not in bench.lists[1][FIELD_SRC] else 50001
    _, done = await bench.request(BOUND_INSERT, FIELD_SRC, value2, inject=0x03)
    assert done == 1
    for _ in range(SWEEP_CYCLES):
        await bench.tick()
    uncorrectable = [e for e in bench.errors if e["uncorrectable"]]
    assert len(uncorrectable) == 1, bench.errors
    response, _ = await bench.request(BOUND_PROBE, FIELD_SRC, value2, check=False)
    assert response["uncorrectable"] == 1
    before = list(bench.lists[1][FIELD_SRC])
    response, _ = await bench.request(BOUND_INSERT, FIELD_SRC, 7, check=False)
    assert response["uncorrectable"] == 1
    response, _ = await bench.request(BOUND_PROBE, FIELD_SRC, 7, check=False)
    assert response["present"] == 0, "an edit was applied to a poisoned list"
    assert bench.lists[1][FIELD_SRC] == before

    # The other field is unaffected, and a resync from the clean bank clears it
    response, _ = await bench.request(BOUND_PROBE, FIELD_DST, 7)
    assert response["uncorrectable"] == 0
    await bench.resync()
    response, _ = await bench.request(BOUND_PROBE, FIELD_SRC, 7)
    assert response["uncorrectable"] == 0

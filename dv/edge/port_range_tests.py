# ============================================================================
# port_range_tests.py : boundary list and interval encoder tests
# ============================================================================

import bisect
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from records import (BOUND_INSERT, BOUND_PROBE, BOUND_REMOVE, BOUND_REQ, BOUND_RESTORE, BOUND_RSP,
                     BOUND_TRANSLATE, BOUNDARIES, ERR_INJECT, ERR_REPORT, FIELD_DST, FIELD_SRC,
                     HDR_FIELDS, L3_IPV4, L3_IPV6, L3_NONE, PIPE_TAG, PORT_MAX, TBL_BOUNDARY,
                     lookup_key, random_fields, reset, secded_check, secded_decode,
                     seeded)

# A list of a layout run holds fewer boundaries than the package gives
FULL_BOUNDARIES = BOUNDARIES
BOUNDARIES = int(os.environ.get("DACL_LIST_BOUNDARIES", str(FULL_BOUNDARIES)))

LATENCY = 2
RECORDS = BOUNDARIES + 1
COUNT_RECORD = BOUNDARIES
VALUE_W, VALUE_CHECK_W = 16, 6
COUNT_W, COUNT_CHECK_W = 7, 5

# Figures of the specification: a single-bit upset that appears in cycle t
# is corrected by the start of cycle t + REPAIR_WINDOW, and the sweep decodes
# every record once per SWEEP_PERIOD cycles with no bad record in the table.
# A flip written into the flops appears in the cycle of the write, whose
# header is the first to be compared against it. The sweep reads one record
# a cycle, so shorter lists give a shorter period.
REPAIR_WINDOW = 4
SWEEP_PERIOD = 512 * RECORDS // 128
SWEEP_REPORT = SWEEP_PERIOD + 3

# A request on a list that holds a record with odd parity and no mark waits
# for the repair port, which takes one record every REPAIR_SLOT cycles. With
# k such records in the encoder it is answered at most REPAIR_SLOT * k + 4
# cycles after the later of the request and the end of a resync, where a
# clean list answers in the next cycle.
REPAIR_SLOT = 4


EDITS = (BOUND_INSERT, BOUND_REMOVE)


def response_keys(op, expected):
    """Fields of a response that the model predicts. A refused edit is
    checked for its status alone, because the rest of its answer is not
    defined."""
    if op in EDITS and expected["uncorrectable"]:
        return ("valid", "uncorrectable")
    if op == BOUND_TRANSLATE:
        return ("valid", "on_boundaries", "lo_index", "hi_index", "uncorrectable")
    return ("valid", "present", "full", "position", "uncorrectable")


def wait_bound(records):
    """Cycles a response may come later than from a clean list."""
    return REPAIR_SLOT * records + 3


def pick_record(record, stand_in):
    """A record named by a directed case, or its stand-in in a shorter list."""
    return record if BOUNDARIES == FULL_BOUNDARIES else stand_in

# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lists = [[[], []], [[], []]]   # [bank][field]
        self.shadow = 1
        self.errors = []
        self.cycle = 0
        self.deposits = {}
        self.waited = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.pipe_en.value = 0
        dut.extract_range_fields_p4.value = 0
        dut.extract_range_tag_p4.value = 0
        dut.engine_range_req.value = 0
        dut.epoch_unit_resync.value = 0
        dut.epoch_unit_resync_busy.value = 0
        dut.epoch_unit_shadow_bank.value = self.shadow
        dut.regs_unit_inject.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await reset(dut)
        await FallingEdge(dut.clk)

    async def tick(self):
        """One clock, sampling the error report after the edge."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.deposits = {}
        report = ERR_REPORT.unpack(self.dut.range_regs_err.value)
        if report["correctable"] or report["uncorrectable"]:
            report["cycle"] = self.cycle
            self.errors.append(report)

    def set_shadow(self, bank):
        self.shadow = bank
        self.dut.epoch_unit_shadow_bank.value = bank

    # ------------------------------------------------------------------------
    # Engine port
    # ------------------------------------------------------------------------

    def position(self, field, value):
        return bisect.bisect_left(self.lists[self.shadow][field], value)

    def upper_value(self, op, field, value, value_hi):
        """An edit carries the position of its probe in value_hi."""
        if value_hi is not None:
            return value_hi
        return self.position(field, value) if op in EDITS else 0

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
            "position": self.position(field, value),
            "uncorrectable": int(op in EDITS and value_hi != self.position(field, value)),
        }

    def apply(self, op, field, value, expected):
        bounds = self.lists[self.shadow][field]
        if expected["uncorrectable"]:
            return
        if op == BOUND_INSERT and value not in bounds and len(bounds) < BOUNDARIES and value:
            bisect.insort(bounds, value)
        if op == BOUND_REMOVE and value in bounds:
            bounds.remove(value)

    async def request(self, op, field, value, value_hi=None, check=True, inject=None,
                      inject_data=0, wait_limit=0):
        """One engine request. The response may come up to wait_limit cycles
        later than from a clean list, and self.waited holds how much later
        it came. An edit without value_hi carries the model's position."""
        dut = self.dut
        value_hi = self.upper_value(op, field, value, value_hi)
        dut.engine_range_req.value = BOUND_REQ.pack(valid=1, op=op, field=field, value=value,
                                                    value_hi=value_hi)
        expected = self.expect(op, field, value, value_hi)
        done = None
        if inject is not None:
            dut.regs_unit_inject.value = ERR_INJECT.pack(data=inject_data, armed=1,
                                                         table_id=TBL_BOUNDARY,
                                                         flip_mask=inject)
            await Timer(1, unit="ps")
            assert int(dut.range_regs_inject_done.value) == 0
        await self.tick()
        dut.engine_range_req.value = 0
        self.waited = 0
        while not BOUND_RSP.unpack(dut.range_engine_rsp.value)["valid"]:
            assert self.waited < wait_limit, \
                f"op {op} field {field} value {value}: no response after {wait_limit + 1} cycles"
            await self.tick()
            self.waited += 1
        if inject is not None:
            done = int(dut.range_regs_inject_done.value)
        dut.regs_unit_inject.value = 0
        response = BOUND_RSP.unpack(dut.range_engine_rsp.value)
        if check:
            keys = response_keys(op, expected)
            got = {k: response[k] for k in keys}
            want = {k: expected[k] for k in keys}
            assert got == want, f"op {op} field {field} value {value} hi {value_hi}: {got} != {want}"
            self.apply(op, field, value, expected)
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
    # Upsets, written straight into the record flops
    # ------------------------------------------------------------------------

    def record_handles(self, bank, field, record):
        block = self.dut.u_port_bounds.g_bank[bank].g_field[field]
        if record == COUNT_RECORD:
            return block.count_word_q, block.count_word_check_q, None
        return block.value_q, block.check_q, record

    def flip(self, bank, field, record, bits):
        """Invert codeword bits of one record: data bits first, then check bits."""
        data_h, check_h, index = self.record_handles(bank, field, record)
        data_w = COUNT_W if index is None else VALUE_W
        check_w = COUNT_CHECK_W if index is None else VALUE_CHECK_W
        data_mask = check_mask = 0
        for bit in bits:
            if bit < data_w:
                data_mask |= 1 << bit
            else:
                check_mask |= 1 << (bit - data_w)
        shift_d = 0 if index is None else index * data_w
        shift_c = 0 if index is None else index * check_w
        self.deposit(data_h, data_mask << shift_d)
        self.deposit(check_h, check_mask << shift_c)

    def deposit(self, handle, mask):
        """XOR mask into a flop. Writes land at the next edge, so flips of one
        handle in one cycle are gathered here."""
        if not mask:
            return
        name = handle._path
        value = self.deposits.get(name, int(handle.value)) ^ mask
        self.deposits[name] = value
        handle.value = value

    def record_word(self, bank, field, record):
        data_h, check_h, index = self.record_handles(bank, field, record)
        if index is None:
            return int(data_h.value), int(check_h.value)
        return ((int(data_h.value) >> (index * VALUE_W)) & 0xFFFF,
                (int(check_h.value) >> (index * VALUE_CHECK_W)) & 0x3F)

    def model_word(self, bank, field, record):
        """Codeword the model expects in a record."""
        bounds = self.lists[bank][field]
        if record == COUNT_RECORD:
            return len(bounds), secded_check(len(bounds), COUNT_W)
        value = bounds[record] if record < len(bounds) else 0
        return value, secded_check(value, VALUE_W)

    def check_tables(self):
        for bank in (0, 1):
            for field in (FIELD_SRC, FIELD_DST):
                for record in range(RECORDS):
                    got = self.record_word(bank, field, record)
                    want = self.model_word(bank, field, record)
                    assert got == want, f"bank {bank} field {field} record {record}: {got} != {want}"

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

        def finish_edit():
            response = BOUND_RSP.unpack(dut.range_engine_rsp.value)
            keys = response_keys(edit[0], edit[3])
            assert {k: response[k] for k in keys} == {k: edit[3][k] for k in keys}, \
                f"edit {edit[:3]}: {response} != {edit[3]}"
            self.apply(*edit)
            dut.engine_range_req.value = 0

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
                finish_edit()
                edit = None
            elif side_edits and rng.random() < 0.5:
                op = rng.choice([BOUND_INSERT, BOUND_REMOVE])
                field = rng.choice([FIELD_SRC, FIELD_DST])
                bounds = self.lists[self.shadow][field]
                value = rng.choice(bounds) if bounds and op == BOUND_REMOVE \
                    else rng.randint(1, PORT_MAX)
                position = self.position(field, value)
                edit = (op, field, value, self.expect(op, field, value, position))
                dut.engine_range_req.value = BOUND_REQ.pack(valid=1, op=op, field=field,
                                                            value=value, value_hi=position)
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

        # An edit sent in the last cycle is answered after the last header
        if edit is not None:
            await self.tick()
            finish_edit()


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


# ============================================================================
# Record checks
# ============================================================================


def record_address(bank, field, record):
    return (bank << 8) | (field << 7) | record


def sweep_position(address):
    """Place of a record in the sweep order, its address with full lists."""
    return (address >> 7) * RECORDS + (address & 0x7F)


async def watch(bench, rng, cycles, events=None, banks=(0, 1)):
    """Drive one header per cycle with no stall for cycles cycles. events maps
    a cycle offset to a function called before that cycle's header is driven.
    Returns, per header, the cycle of its compare, its bank and family, the
    error bit and whether the key matched the model."""
    dut = bench.dut
    events = events or {}
    sent = {}
    seen = []
    dut.pipe_en.value = 1
    for step in range(cycles + LATENCY):
        now = bench.cycle
        if step in events:
            events[step](now)
        header = sent.pop(now - LATENCY, None)
        if header is not None:
            tag = PIPE_TAG.unpack(dut.range_tile_tag_p6.value)
            error = tag.pop("error")
            want_tag = dict(header["tag"])
            want_tag.pop("error")
            assert tag == want_tag, f"tag {tag} != {want_tag}"
            seen.append({"cycle": now - LATENCY, "bank": header["bank"], "l3": header["l3"],
                         "error": error,
                         "key_ok": int(dut.range_tile_key_p6.value) == header["key"]})
        if step < cycles:
            fields = random_fields(rng, rng.choice([L3_IPV4, L3_IPV6, L3_IPV4, L3_NONE]))
            bank = rng.choice(banks)
            tag = {"error": 0, "hdr_valid": 1, "maint_valid": 0,
                   "epoch": (rng.getrandbits(7) << 1) | bank, "l3": fields["l3"],
                   "frame_len": rng.getrandbits(16)}
            key = lookup_key(fields, bench.interval(bank, FIELD_SRC, fields["src_port"]),
                             bench.interval(bank, FIELD_DST, fields["dst_port"]))
            sent[now] = {"tag": tag, "bank": bank, "l3": fields["l3"], "key": key}
            dut.extract_range_fields_p4.value = HDR_FIELDS.pack(**fields)
            dut.extract_range_tag_p4.value = PIPE_TAG.pack(**tag)
        else:
            dut.extract_range_tag_p4.value = 0
        await bench.tick()
    dut.pipe_en.value = 0
    return seen


def check_errors(seen, bad_spans):
    """bad_spans maps a bank to (first, last) cycles in which one of its
    records was bad. An IP header of that bank compared in such a cycle must
    carry the error bit, every other header must not, and must carry the
    model's key."""
    for header in seen:
        spans = bad_spans.get(header["bank"], [])
        during = any(a <= header["cycle"] <= b for a, b in spans)
        bad = header["l3"] != L3_NONE and during
        assert header["error"] == int(bad), f"header {header}, bad spans {bad_spans}"
        if not during:
            assert header["key_ok"], f"wrong key outside the error window: {header}"


def reports_for(bench, address, kind):
    return [e for e in bench.errors if e["address"] == address and e[kind]]


async def build_both_banks(bench, rng, count):
    for bank in (1, 0):
        bench.set_shadow(bank)
        for field in (FIELD_SRC, FIELD_DST):
            await build_random(bench, rng, count, field=field)
    bench.set_shadow(1)

# ============================================================================
# Record check tests
# ============================================================================


@cocotb.test()
async def upset_every_record(dut):
    """A single-bit upset in each record, 512 with full lists: error results for the
    headers of its bank while it is bad, one corrected report, repair within
    the window, under a header every cycle."""
    rng = seeded("port_range_upset_every")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, 100)

    windows = []
    for bank in (0, 1):
        for field in (FIELD_SRC, FIELD_DST):
            for record in range(RECORDS):
                data_w = COUNT_W if record == COUNT_RECORD else VALUE_W
                check_w = COUNT_CHECK_W if record == COUNT_RECORD else VALUE_CHECK_W
                bit = rng.randrange(data_w + check_w)
                upset = {}
                bench.errors.clear()

                def hit(now, bank=bank, field=field, record=record, bit=bit):
                    upset["cycle"] = now
                    bench.flip(bank, field, record, [bit])

                seen = await watch(bench, rng, 12, events={2: hit})
                address = record_address(bank, field, record)
                fixed = reports_for(bench, address, "correctable")
                assert len(fixed) == 1 and len(bench.errors) == 1, \
                    f"record {address:#x} bit {bit}: reports {bench.errors}"
                assert fixed[0]["corrected_count"] == 1 and fixed[0]["uncorrectable_count"] == 0
                window = fixed[0]["cycle"] - upset["cycle"]
                assert 0 < window <= REPAIR_WINDOW, f"record {address:#x} repaired after {window}"
                windows.append(window)
                check_errors(seen, {bank: [(upset["cycle"], fixed[0]["cycle"] - 1)]})
    bench.check_tables()
    dut._log.info(f"single-bit upsets of {len(windows)} records corrected by the start of "
                  f"cycle t + {min(windows)} to t + {max(windows)}, limit t + {REPAIR_WINDOW}")


@cocotb.test()
async def poisoned_until_rewrite(dut):
    """An even-weight upset in a record edited since the resync is found by
    the sweep, poisons its record, and the record keeps giving error results
    and refusing edits until a resync rewrites it. A three-bit upset in an
    edited record is poisoned by the repair port."""
    rng = seeded("port_range_poison")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, min(60, BOUNDARIES - 2))

    # Two flips in an active record, bank 0 field SRC
    record = pick_record(17, 5)
    upset = {}

    def hit(now):
        upset["cycle"] = now
        bench.flip(0, FIELD_SRC, record, [3, 19])

    address = record_address(0, FIELD_SRC, record)
    seen = await watch(bench, rng, SWEEP_REPORT + 4, events={1: hit})
    found = reports_for(bench, address, "uncorrectable")
    assert len(found) == 1 and len(bench.errors) == 1, bench.errors
    assert found[0]["uncorrectable_count"] == 1
    delay = found[0]["cycle"] - upset["cycle"]
    assert delay <= SWEEP_REPORT, f"found after {delay} cycles"
    dut._log.info(f"even-weight upset found after {delay} cycles")

    # From the poison mark on, every IP header of bank 0 gets the error result
    marked = found[0]["cycle"]
    after = [h for h in seen if h["cycle"] >= marked]
    check_errors(after, {0: [(marked, 10**9)]})
    for _ in range(1500):
        await bench.tick()
    seen = await watch(bench, rng, 200)
    check_errors(seen, {0: [(0, 10**9)]})
    assert len(bench.errors) == 1, f"poisoned record reported again: {bench.errors}"

    # The engine sees the poisoned list as uncorrectable and cannot edit it
    bench.set_shadow(0)
    response, _ = await bench.request(BOUND_PROBE, FIELD_SRC, 1, check=False)
    assert response["uncorrectable"] == 1
    response, _ = await bench.request(BOUND_INSERT, FIELD_SRC, 7, check=False)
    assert response["uncorrectable"] == 1
    response, _ = await bench.request(BOUND_PROBE, FIELD_DST, 1)
    assert response["uncorrectable"] == 0

    # A resync from the clean bank rewrites it
    await bench.resync()
    seen = await watch(bench, rng, 100)
    check_errors(seen, {})
    bench.check_tables()
    assert len(bench.errors) == 1

    # Three flips that the code reports as uncorrectable: odd parity, so the
    # repair port finds them at once. An edit first, so that the count
    # cannot be restored from the other bank.
    bench.set_shadow(1)
    await build_random(bench, rng, 1, field=FIELD_DST)
    bench.errors.clear()
    record = COUNT_RECORD
    count, check = bench.model_word(1, FIELD_DST, record)
    while True:
        bits = rng.sample(range(COUNT_W + COUNT_CHECK_W), 3)
        data_flip = sum(1 << b for b in bits if b < COUNT_W)
        check_flip = sum(1 << (b - COUNT_W) for b in bits if b >= COUNT_W)
        if secded_decode(count ^ data_flip, check ^ check_flip, COUNT_W)[2]:
            break
    upset = {}

    def hit3(now):
        upset["cycle"] = now
        bench.flip(1, FIELD_DST, record, bits)

    seen = await watch(bench, rng, 40, events={1: hit3})
    address = record_address(1, FIELD_DST, record)
    found = reports_for(bench, address, "uncorrectable")
    assert len(found) == 1 and len(bench.errors) == 1, bench.errors
    assert found[0]["cycle"] - upset["cycle"] <= REPAIR_WINDOW
    check_errors(seen, {1: [(upset["cycle"], 10**9)]})


def uncorrectable_triple(rng, bench, bank, field, record):
    """Three bit positions of a record that the code reports as uncorrectable."""
    data_w = COUNT_W if record == COUNT_RECORD else VALUE_W
    check_w = COUNT_CHECK_W if record == COUNT_RECORD else VALUE_CHECK_W
    value, check = bench.model_word(bank, field, record)
    while True:
        bits = rng.sample(range(data_w + check_w), 3)
        data_flip = sum(1 << b for b in bits if b < data_w)
        check_flip = sum(1 << (b - data_w) for b in bits if b >= data_w)
        if secded_decode(value ^ data_flip, check ^ check_flip, data_w)[2]:
            return bits


async def restore_request(bench, field, position, value, wait_limit=0):
    response, _ = await bench.request(BOUND_RESTORE, field, value, value_hi=position,
                                      check=False, wait_limit=wait_limit)
    return response


def restore_outcome(response):
    if response["present"]:
        return "present"
    if response["uncorrectable"]:
        return "uncorrectable"
    if not response["on_boundaries"]:
        return "out of order"
    return "done"


async def wait_poisoned(bench, address):
    for _ in range(SWEEP_REPORT + 2):
        await bench.tick()
    found = reports_for(bench, address, "uncorrectable")
    assert len(found) == 1, f"record {address:#x}: {bench.errors}"


@cocotb.test()
async def restore_from_other_bank(dut):
    """Records unwritten since the resync are restored from the other bank:
    even-weight upsets found by the sweep in either bank, and a three-bit
    upset found by the repair port. A resync leaves an unwritten shadow
    record alone, so an active record poisoned while the repair waits is
    restored from it afterwards."""
    rng = seeded("port_range_restore_other")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, 50)
    bench.set_shadow(1)
    await bench.resync()
    bench.errors.clear()

    # Two flips in each of two records, one per bank
    targets = [(0, FIELD_SRC, pick_record(11, 5), [2, 9]), (1, FIELD_DST, COUNT_RECORD, [0, 8])]
    for bank, field, record, bits in targets:
        bench.flip(bank, field, record, bits)
    for _ in range(SWEEP_REPORT + 2):
        await bench.tick()
    for bank, field, record, _ in targets:
        address = record_address(bank, field, record)
        fixed = reports_for(bench, address, "correctable")
        assert len(fixed) == 1, f"record {address:#x}: {bench.errors}"
    assert len(bench.errors) == len(targets), bench.errors
    bench.check_tables()
    seen = await watch(bench, rng, 100)
    check_errors(seen, {})

    # Three flips with odd parity, restored within the repair window
    bench.errors.clear()
    record = pick_record(30, 8)
    bits = uncorrectable_triple(rng, bench, 1, FIELD_SRC, record)
    upset = {}

    def hit(now):
        upset["cycle"] = now
        bench.flip(1, FIELD_SRC, record, bits)

    seen = await watch(bench, rng, 20, events={1: hit})
    address = record_address(1, FIELD_SRC, record)
    fixed = reports_for(bench, address, "correctable")
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    assert 0 < fixed[0]["cycle"] - upset["cycle"] <= REPAIR_WINDOW
    check_errors(seen, {1: [(upset["cycle"], fixed[0]["cycle"] - 1)]})
    bench.check_tables()

    # A resync while the active record is bad keeps the clean shadow record
    bench.errors.clear()
    dut.epoch_unit_resync_busy.value = 1
    bench.flip(0, FIELD_DST, 4, uncorrectable_triple(rng, bench, 0, FIELD_DST, 4))
    for _ in range(10):
        await bench.tick()
    await bench.resync()
    assert bench.record_word(1, FIELD_DST, 4) == bench.model_word(1, FIELD_DST, 4)
    for _ in range(10):
        await bench.tick()
    assert not bench.errors, bench.errors
    dut.epoch_unit_resync_busy.value = 0
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    fixed = reports_for(bench, record_address(0, FIELD_DST, 4), "correctable")
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    bench.check_tables()


@cocotb.test()
async def restore_command(dut):
    """A record poisoned after its edit is marked, and a later single-bit
    upset in the same list is still repaired within the window. The restore
    request answers present for a record without a mark, refuses a value
    out of order, waits for an unmarked neighbour with odd parity, and
    otherwise writes the one record and clears its mark. The same holds for
    the count."""
    rng = seeded("port_range_restore_command")
    bench = Bench(dut)
    await bench.start()
    bench.set_shadow(1)
    await build_random(bench, rng, min(40, BOUNDARIES - 3), field=FIELD_SRC)
    bounds = bench.lists[1][FIELD_SRC]

    # An insert with two data bits flipped, poisoned by the sweep
    index = pick_record(12, 2)
    value = (bounds[index - 1] + bounds[index]) // 2
    assert value not in bounds
    await bench.request(BOUND_INSERT, FIELD_SRC, value, inject=0x30, inject_data=1)
    assert bounds.index(value) == index
    address = record_address(1, FIELD_SRC, index)
    await wait_poisoned(bench, address)

    # A single-bit upset in another record is repaired past the mark
    bench.errors.clear()
    other = index + 5
    upset = {}

    def hit(now):
        upset["cycle"] = now
        bench.flip(1, FIELD_SRC, other, [6])

    seen = await watch(bench, rng, 12, events={1: hit}, banks=(0,))
    fixed = reports_for(bench, record_address(1, FIELD_SRC, other), "correctable")
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    assert 0 < fixed[0]["cycle"] - upset["cycle"] <= REPAIR_WINDOW

    # Refusals leave the record poisoned
    assert restore_outcome(await restore_request(bench, FIELD_SRC, index + 1,
                                                 bounds[index + 1])) == "present"
    for wrong in (bounds[index - 1], bounds[index + 1], 0, bounds[index + 1] + 1):
        response = await restore_request(bench, FIELD_SRC, index, wrong)
        assert restore_outcome(response) == "out of order", (wrong, response)
    seen = await watch(bench, rng, 20, banks=(1,))
    check_errors(seen, {1: [(0, 10**9)]})

    # A neighbour upset in the cycle of the request holds the restore until
    # its repair, and the right value then ends the error results
    bench.errors.clear()
    bench.flip(1, FIELD_SRC, index + 1, [2])
    response = await restore_request(bench, FIELD_SRC, index, value, wait_limit=wait_bound(1))
    assert restore_outcome(response) == "done", response
    assert bench.waited > 0
    fixed = reports_for(bench, record_address(1, FIELD_SRC, index + 1), "correctable")
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    bench.check_tables()
    seen = await watch(bench, rng, 100)
    check_errors(seen, {})
    response, _ = await bench.request(BOUND_PROBE, FIELD_SRC, value)
    assert response["present"] == 1
    assert restore_outcome(await restore_request(bench, FIELD_SRC, index, value)) == "present"

    # A count with two data bits flipped by a removal
    victim = bounds[3]
    await bench.request(BOUND_REMOVE, FIELD_SRC, victim, inject=0x03, inject_data=1)
    await wait_poisoned(bench, record_address(1, FIELD_SRC, COUNT_RECORD))
    count = len(bounds)
    for wrong in (count - 1, count + 1, 0, BOUNDARIES):
        response = await restore_request(bench, FIELD_SRC, COUNT_RECORD, wrong)
        assert restore_outcome(response) == "out of order", (wrong, response)

    # A count needs every boundary record, so an upset boundary holds it
    bench.errors.clear()
    bench.flip(1, FIELD_SRC, 0, [11])
    response = await restore_request(bench, FIELD_SRC, COUNT_RECORD, count,
                                     wait_limit=wait_bound(1))
    assert restore_outcome(response) == "done", response
    assert bench.waited > 0
    fixed = reports_for(bench, record_address(1, FIELD_SRC, 0), "correctable")
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    bench.check_tables()
    seen = await watch(bench, rng, 100)
    check_errors(seen, {})

    # The last boundary of a list may be restored to zero only when unused.
    # An add and a remove first, so that the record counts as written.
    await bench.request(BOUND_INSERT, FIELD_DST, 100)
    await bench.request(BOUND_REMOVE, FIELD_DST, 100)
    bench.errors.clear()
    top = BOUNDARIES - 1
    bench.flip(1, FIELD_DST, top, uncorrectable_triple(rng, bench, 1, FIELD_DST, top))
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    assert len(reports_for(bench, record_address(1, FIELD_DST, top), "uncorrectable")) == 1, \
        bench.errors
    assert restore_outcome(await restore_request(bench, FIELD_DST, top, 5)) == "out of order"
    assert restore_outcome(await restore_request(bench, FIELD_DST, top, 0)) == "done"
    bench.check_tables()


def table_words(bench):
    return {(bank, field, record): bench.record_word(bank, field, record)
            for bank in (0, 1) for field in (FIELD_SRC, FIELD_DST) for record in range(RECORDS)}


@cocotb.test()
async def restore_past_list(dut):
    """A restore of a poisoned count with a count past the end of the list is
    refused as uncorrectable, and a restore at a position past the count
    record answers present. Both leave every record as it was, the count
    marked and its bank giving error results. A full list has no such count
    or position, so there the largest count the field carries is refused as
    out of order."""
    rng = seeded("port_range_restore_past_list")
    bench = Bench(dut)
    await bench.start()
    bench.set_shadow(1)
    await build_random(bench, rng, min(20, BOUNDARIES - 3), field=FIELD_DST)
    bounds = bench.lists[1][FIELD_DST]

    # A count with two data bits flipped by a removal
    await bench.request(BOUND_REMOVE, FIELD_DST, bounds[1], inject=0x05, inject_data=1)
    count = len(bounds)
    address = record_address(1, FIELD_DST, COUNT_RECORD)
    await wait_poisoned(bench, address)
    assert record_marked(bench, 1, FIELD_DST, COUNT_RECORD) == 1
    bench.errors.clear()
    before = table_words(bench)

    # Counts past the list, among them 15 and 16, which a 4-bit record
    # index would read outside the list or wrap to 0
    count_max = (1 << COUNT_W) - 1
    past_counts = sorted(n for n in {BOUNDARIES + 1, 15, 16, 64, count_max}
                         if BOUNDARIES < n <= count_max)
    for wrong in past_counts:
        response = await restore_request(bench, FIELD_DST, COUNT_RECORD, wrong)
        assert restore_outcome(response) == "uncorrectable", (wrong, response)
    past_positions = sorted(p for p in {COUNT_RECORD + 1, 15, 16, count_max}
                            if COUNT_RECORD < p <= count_max)
    for position in past_positions:
        response = await restore_request(bench, FIELD_DST, position, count)
        assert restore_outcome(response) == "present", (position, response)
    if not past_counts:
        response = await restore_request(bench, FIELD_DST, COUNT_RECORD, count_max)
        assert restore_outcome(response) == "out of order", response
    dut._log.info(f"counts past the list {past_counts}, positions past it {past_positions}")

    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    assert table_words(bench) == before
    assert record_marked(bench, 1, FIELD_DST, COUNT_RECORD) == 1
    assert not bench.errors, bench.errors
    seen = await watch(bench, rng, 40, banks=(1,))
    check_errors(seen, {1: [(0, 10**9)]})

    # The right count ends the error results
    assert restore_outcome(await restore_request(bench, FIELD_DST, COUNT_RECORD, count)) == "done"
    bench.check_tables()
    seen = await watch(bench, rng, 100)
    check_errors(seen, {})


@cocotb.test()
async def resync_injection(dut):
    """An injection armed at a resync flips the source-port count written
    into the shadow bank. The count is unwritten after the resync, so the
    sweep finds the two flipped bits and restores it from the active bank."""
    rng = seeded("port_range_resync_inject")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, 20)
    bench.set_shadow(1)
    bench.errors.clear()

    dut.regs_unit_inject.value = ERR_INJECT.pack(data=0, armed=1, table_id=TBL_BOUNDARY,
                                                 flip_mask=0x03)
    await bench.resync()
    done = int(dut.range_regs_inject_done.value)
    dut.regs_unit_inject.value = 0
    assert done == 1
    count, check = bench.model_word(1, FIELD_SRC, COUNT_RECORD)
    assert bench.record_word(1, FIELD_SRC, COUNT_RECORD) == (count, check ^ 0x03)
    assert bench.record_word(1, FIELD_DST, COUNT_RECORD) == \
        bench.model_word(1, FIELD_DST, COUNT_RECORD)

    for _ in range(SWEEP_REPORT + 2):
        await bench.tick()
    fixed = reports_for(bench, record_address(1, FIELD_SRC, COUNT_RECORD), "correctable")
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    bench.check_tables()


@cocotb.test()
async def sweep_period(dut):
    """Even-weight upsets in every record at once, under a header every
    cycle. Each is found within the sweep period in the sweep order, and
    the headers of a bank get the error result from its first find on. The
    sweep reads one record a cycle, so the records cover every phase of the
    upset against the sweep, and the latest find is the worst case."""
    rng = seeded("port_range_sweep")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, 30)

    targets = []
    for bank in (0, 1):
        for field in (FIELD_SRC, FIELD_DST):
            for record in range(RECORDS):
                data_w = COUNT_W if record == COUNT_RECORD else VALUE_W
                check_w = COUNT_CHECK_W if record == COUNT_RECORD else VALUE_CHECK_W
                bits = rng.sample(range(data_w + check_w), 2)
                targets.append((bank, field, record, bits))
    for _ in range(rng.randrange(SWEEP_PERIOD)):
        await bench.tick()
    assert not bench.errors, bench.errors
    upset = {}

    def hit(now):
        upset["cycle"] = now
        for bank, field, record, bits in targets:
            bench.flip(bank, field, record, bits)

    seen = await watch(bench, rng, SWEEP_REPORT + 2, events={0: hit})
    start = upset["cycle"]

    # One find per record, one record a cycle in the sweep order
    delays = {}
    for bank, field, record, _ in targets:
        address = record_address(bank, field, record)
        found = reports_for(bench, address, "uncorrectable")
        assert len(found) == 1 and found[0]["uncorrectable_count"] == 1, \
            f"record {address:#x}: {found}"
        delays[address] = found[0]["cycle"] - start
    assert len(bench.errors) == len(targets), bench.errors
    phases = {(delay - sweep_position(address)) % SWEEP_PERIOD
              for address, delay in delays.items()}
    assert len(phases) == 1, f"finds out of the sweep order: {sorted(delays.items())}"

    # No error result before the first find of a bank, and one for every IP
    # header of the bank from that cycle on
    first = {bank: start + min(delay for address, delay in delays.items()
                               if address >> 8 == bank) for bank in (0, 1)}
    for header in seen:
        poisoned = header["l3"] != L3_NONE and header["cycle"] >= first[header["bank"]]
        assert header["error"] == int(poisoned), f"header {header}, first finds {first}"

    worst = max(delays.values())
    dut._log.info(f"even-weight upsets of {len(delays)} records found after "
                  f"{min(delays.values())} to {worst} cycles, limit {SWEEP_REPORT}")
    assert worst <= SWEEP_REPORT, f"even-weight upset found after {worst} cycles"


@cocotb.test()
async def no_repair_while_resync_busy(dut):
    """While a resync is running the record stays bad and unreported, and it
    is repaired within the window once the resync ends."""
    rng = seeded("port_range_busy")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, 40)

    marks = {}

    def begin(now):
        dut.epoch_unit_resync_busy.value = 1
        marks["upset"] = now
        bench.flip(0, FIELD_DST, 5, [20])

    def end(now):
        dut.epoch_unit_resync_busy.value = 0
        marks["end"] = now

    seen = await watch(bench, rng, 80, events={1: begin, 60: end})
    address = record_address(0, FIELD_DST, 5)
    fixed = reports_for(bench, address, "correctable")
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    assert fixed[0]["cycle"] > marks["end"]
    assert fixed[0]["cycle"] - marks["end"] <= REPAIR_WINDOW
    check_errors(seen, {0: [(marks["upset"], fixed[0]["cycle"] - 1)]})
    bench.check_tables()


@cocotb.test()
async def dropped_write_back(dut):
    """A resync that writes the record between the repair read and the
    write-back drops the write-back, so the copy survives."""
    rng = seeded("port_range_dropped")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, 50)

    for delay in (2, 3):
        # Make the shadow record differ from the active one
        field, record = FIELD_SRC, 9
        assert bench.lists[0][field][record] != bench.lists[1][field][record]
        bench.errors.clear()

        def upset(now):
            bench.flip(1, field, record, [4])

        def resync_on(now):
            dut.epoch_unit_resync.value = 1

        def resync_off(now):
            dut.epoch_unit_resync.value = 0

        await watch(bench, rng, 20, events={1: upset, 1 + delay: resync_on,
                                            2 + delay: resync_off})
        bench.lists[1] = [list(b) for b in bench.lists[0]]
        assert not bench.errors, f"delay {delay}: {bench.errors}"
        bench.check_tables()

        # Give the shadow bank its own lists again for the next case. A short
        # list is full by now, so its upper half is removed first.
        bounds = bench.lists[1][FIELD_SRC]
        while len(bounds) > BOUNDARIES - min(20, BOUNDARIES // 2):
            await bench.request(BOUND_REMOVE, FIELD_SRC, bounds[-1])
        await build_random(bench, rng, 20, field=FIELD_SRC)


@cocotb.test()
async def data_bit_injection(dut):
    """ERR_INJECT with the data bit flips the low data bits of the written
    record: the boundary value on an insert, the count on a removal."""
    rng = seeded("port_range_data_inject")
    bench = Bench(dut)
    await bench.start()
    bench.set_shadow(1)
    await build_random(bench, rng, min(20, BOUNDARIES - 3), field=FIELD_SRC)

    # Insert with bit 0 of the value flipped, then repaired to the model value
    value = 40000 if 40000 not in bench.lists[1][FIELD_SRC] else 40002
    stored = {}

    def probe_value():
        index = bench.lists[1][FIELD_SRC].index(value)
        stored["word"] = bench.record_word(1, FIELD_SRC, index)

    _, done = await bench.request(BOUND_INSERT, FIELD_SRC, value, inject=0x01, inject_data=1)
    assert done == 1
    probe_value()
    assert stored["word"] == (value ^ 1, secded_check(value, VALUE_W)), stored
    for _ in range(SWEEP_PERIOD):
        await bench.tick()
    index = bench.lists[1][FIELD_SRC].index(value)
    fixed = [e for e in bench.errors if e["correctable"]]
    assert [e["address"] for e in fixed] == [record_address(1, FIELD_SRC, index)], bench.errors
    bench.check_tables()

    # Removal with bit 1 of the new count flipped
    bench.errors.clear()
    victim = bench.lists[1][FIELD_SRC][3]
    _, done = await bench.request(BOUND_REMOVE, FIELD_SRC, victim, inject=0x02, inject_data=1)
    assert done == 1
    count = len(bench.lists[1][FIELD_SRC])
    assert bench.record_word(1, FIELD_SRC, COUNT_RECORD) == (count ^ 2,
                                                            secded_check(count, COUNT_W))
    for _ in range(20):
        await bench.tick()
    fixed = [e for e in bench.errors if e["correctable"]]
    assert [e["address"] for e in fixed] == [record_address(1, FIELD_SRC, COUNT_RECORD)]
    bench.check_tables()

    # Two data bits: even weight, poisoned by the sweep
    bench.errors.clear()
    value = 50001 if 50001 not in bench.lists[1][FIELD_SRC] else 50003
    await bench.request(BOUND_INSERT, FIELD_SRC, value, inject=0x30, inject_data=1)
    index = bench.lists[1][FIELD_SRC].index(value)
    assert bench.record_word(1, FIELD_SRC, index)[0] == value ^ 0x30
    for _ in range(SWEEP_REPORT + 2):
        await bench.tick()
    assert [e["address"] for e in bench.errors if e["uncorrectable"]] == \
        [record_address(1, FIELD_SRC, index)], bench.errors
    response, _ = await bench.request(BOUND_PROBE, FIELD_SRC, value, check=False)
    assert response["uncorrectable"] == 1

    # Check-bit injection still works with the data bit clear
    response, done = await bench.request(BOUND_INSERT, FIELD_DST, 1234, inject=0x01)
    assert done == 1
    assert bench.record_word(1, FIELD_DST, 0) == (1234, secded_check(1234, VALUE_W) ^ 1)

# ============================================================================
# Requests on a list under repair
# ============================================================================


def request_case(bench, rng, op, field):
    """A value and upper value that make op do its work on the shadow list:
    an absent value to insert, a present one to remove or probe, and a range
    on boundaries to translate. An edit is left to carry the model's
    position."""
    bounds = bench.lists[bench.shadow][field]
    if op == BOUND_INSERT:
        while True:
            value = rng.randint(1, PORT_MAX)
            if value not in bounds:
                return value, None
    if op == BOUND_TRANSLATE:
        low = rng.choice(bounds)
        high = rng.choice([b for b in bounds if b > low] + [PORT_MAX + 1])
        return low, high - 1
    return rng.choice(bounds), None


def flip_one(bench, rng, bank, field, record):
    width = (COUNT_W + COUNT_CHECK_W) if record == COUNT_RECORD else (VALUE_W + VALUE_CHECK_W)
    bench.flip(bank, field, record, [rng.randrange(width)])


@cocotb.test()
async def request_waits_for_repair(dut):
    """A single-bit upset of a shadow record, in the cycle of the request or
    before it, holds every kind of request on its list until the repair,
    which answers it from the corrected list with no uncorrectable status.
    A request on another list is answered at once, and a marked record still
    refuses the request after the wait."""
    rng = seeded("port_range_request_wait")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, min(40, BOUNDARIES - 4))
    bench.errors.clear()
    waits = {}

    for op in (BOUND_PROBE, BOUND_TRANSLATE, BOUND_REMOVE, BOUND_INSERT):
        for field in (FIELD_SRC, FIELD_DST):
            for record in (rng.randrange(len(bench.lists[1][field])), COUNT_RECORD):
                for lead in (0, 1, 3):
                    value, value_hi = request_case(bench, rng, op, field)
                    flip_one(bench, rng, 1, field, record)
                    for _ in range(lead):
                        await bench.tick()
                    await bench.request(op, field, value, value_hi, wait_limit=wait_bound(1))
                    waits.setdefault(lead, set()).add(bench.waited)
                    for _ in range(REPAIR_WINDOW):
                        await bench.tick()
                    address = record_address(1, field, record)
                    assert [e["address"] for e in bench.errors] == [address], \
                        f"op {op} record {address:#x} lead {lead}: {bench.errors}"
                    assert not any(e["uncorrectable"] for e in bench.errors), bench.errors
                    bench.errors.clear()
                    bench.check_tables()
    dut._log.info("single upset, cycles of the request after the upset against cycles "
                  f"waited: {sorted((k, sorted(v)) for k, v in waits.items())}, "
                  f"bound {wait_bound(1)}")
    assert waits[0] and min(waits[0]) > 0, waits

    # Upsets in three records of the list and in one record of each other
    # list wait for all four of the encoder in the worst case
    for op in (BOUND_PROBE, BOUND_INSERT):
        value, _ = request_case(bench, rng, op, FIELD_DST)
        records = rng.sample(range(len(bench.lists[1][FIELD_DST])), 2) + [COUNT_RECORD]
        for record in records:
            flip_one(bench, rng, 1, FIELD_DST, record)
        others = [(0, FIELD_SRC), (0, FIELD_DST), (1, FIELD_SRC)]
        for bank, field in others:
            flip_one(bench, rng, bank, field, rng.randrange(RECORDS))
        upsets = len(records) + len(others)
        await bench.request(op, FIELD_DST, value, wait_limit=wait_bound(upsets))
        dut._log.info(f"{upsets} upsets in the encoder, {len(records)} of them in the list: "
                      f"waited {bench.waited} cycles, bound {wait_bound(upsets)}")
        for _ in range(REPAIR_SLOT * upsets + REPAIR_WINDOW):
            await bench.tick()
        assert len(bench.errors) == upsets, bench.errors
        assert not any(e["uncorrectable"] for e in bench.errors), bench.errors
        bench.errors.clear()
        bench.check_tables()

    # An upset in the other field does not hold the request
    for field in (FIELD_SRC, FIELD_DST):
        flip_one(bench, rng, 1, 1 - field, COUNT_RECORD)
        value, _ = request_case(bench, rng, BOUND_REMOVE, field)
        await bench.request(BOUND_REMOVE, field, value)
        for _ in range(2 * REPAIR_SLOT + REPAIR_WINDOW):
            await bench.tick()
        assert [e["address"] for e in bench.errors] == \
            [record_address(1, 1 - field, COUNT_RECORD)], bench.errors
        bench.errors.clear()
        bench.check_tables()

    # A marked record refuses the request once the upset beside it is repaired
    record = pick_record(20, 4)
    bench.flip(1, FIELD_SRC, record, [1, 9])
    await wait_poisoned(bench, record_address(1, FIELD_SRC, record))
    bench.errors.clear()
    flip_one(bench, rng, 1, FIELD_SRC, record + 1)
    response, _ = await bench.request(BOUND_PROBE, FIELD_SRC, 1, check=False,
                                      wait_limit=wait_bound(1))
    assert response["uncorrectable"] == 1 and bench.waited > 0, (response, bench.waited)
    response, _ = await bench.request(BOUND_INSERT, FIELD_SRC, 2, check=False)
    assert response["uncorrectable"] == 1
    assert [e["address"] for e in bench.errors] == [record_address(1, FIELD_SRC, record + 1)]


@cocotb.test()
async def request_after_resync(dut):
    """The repair waits for the end of a resync, so a record that the resync
    leaves with a single-bit error, by an injection or by an upset while it
    runs, holds a request made in the first cycle after it until the
    repair. The request is answered from the corrected list."""
    rng = seeded("port_range_request_resync")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, min(30, BOUNDARIES - 4))

    cases = [(BOUND_REMOVE, FIELD_SRC, COUNT_RECORD, True),
             (BOUND_TRANSLATE, FIELD_SRC, COUNT_RECORD, True),
             (BOUND_INSERT, FIELD_DST, pick_record(7, 2), False),
             (BOUND_PROBE, FIELD_DST, COUNT_RECORD, False)]
    for op, field, record, inject in cases:
        bench.set_shadow(1 - bench.shadow)
        bench.errors.clear()
        dut.epoch_unit_resync_busy.value = 1
        if inject:
            dut.regs_unit_inject.value = ERR_INJECT.pack(data=0, armed=1, table_id=TBL_BOUNDARY,
                                                         flip_mask=0x04)
        await bench.resync()
        dut.regs_unit_inject.value = 0
        if not inject:
            flip_one(bench, rng, bench.shadow, field, record)
        for _ in range(20):
            await bench.tick()
        dut.epoch_unit_resync_busy.value = 0
        value, value_hi = request_case(bench, rng, op, field)
        await bench.request(op, field, value, value_hi, wait_limit=wait_bound(1))
        dut._log.info(f"op {op} after the resync: waited {bench.waited} cycles, "
                      f"bound {wait_bound(1)}")
        assert bench.waited > 0
        for _ in range(REPAIR_WINDOW):
            await bench.tick()
        assert [e["address"] for e in bench.errors] == \
            [record_address(bench.shadow, field, record)], bench.errors
        assert bench.errors[0]["correctable"] and not bench.errors[0]["uncorrectable"]
        bench.check_tables()

# ============================================================================
# Requests on a list with even-weight upsets
# ============================================================================

# Limit on the wait for even-weight upsets in the functional cases, past
# which a request counts as hung. The sweep finds every such upset within
# SWEEP_REPORT cycles. even_upset_wait checks the waits against the bound of
# the interface specification, which wait_bound gives.
EVEN_WAIT_WATCHDOG = SWEEP_REPORT

UPSET_KINDS = ("boundary", "count", "unused")


class CaseLog:
    """Runs the cases of a test in turn, and fails the test at the end with
    every case that failed. Each case starts from a resync, but a resync
    copies only written records, so a failed case is followed by a sweep
    pass to clear the upsets it left."""

    def __init__(self, bench):
        self.bench = bench
        self.failed = []
        self.count = 0

    async def run(self, name, body):
        self.count += 1
        try:
            return await body()
        except AssertionError as error:
            self.failed.append(f"{name}: {error}")
            dut = self.bench.dut
            dut.engine_range_req.value = 0
            dut.regs_unit_inject.value = 0
            for _ in range(SWEEP_REPORT + REPAIR_WINDOW + 4):
                await self.bench.tick()
            return None

    def check(self):
        self.bench.dut._log.info(f"{self.count - len(self.failed)} of {self.count} cases passed")
        assert not self.failed, \
            f"{len(self.failed)} of {self.count} cases failed:\n" + "\n".join(self.failed)


def upset_record(bench, rng, field, kind):
    count = len(bench.lists[bench.shadow][field])
    if kind == "boundary":
        return rng.randrange(count)
    if kind == "count":
        return COUNT_RECORD
    return rng.randrange(count, BOUNDARIES)


def even_pair(rng, record):
    """Two bits of a record, the first a data bit so that the raw value
    differs from the stored one."""
    data_w = COUNT_W if record == COUNT_RECORD else VALUE_W
    check_w = COUNT_CHECK_W if record == COUNT_RECORD else VALUE_CHECK_W
    first = rng.randrange(data_w)
    second = rng.choice([bit for bit in range(data_w + check_w) if bit != first])
    return [first, second]


def gap_value(bounds, index):
    """A value between the boundaries below and at index, or None."""
    low = bounds[index - 1] if index else 0
    if index >= len(bounds) or bounds[index] - low < 2:
        return None
    return (low + bounds[index]) // 2


def upset_request(bench, rng, op, field, record):
    """Value and upper value of a request whose answer depends on the upset
    record where it can, else a case of request_case. A restore names the
    record itself with its model value."""
    bounds = bench.lists[bench.shadow][field]
    if op == BOUND_RESTORE:
        if record == COUNT_RECORD:
            return len(bounds), record
        return (bounds[record] if record < len(bounds) else 0), record
    if record < len(bounds):
        if op == BOUND_TRANSLATE:
            above = bounds[record + 1] - 1 if record + 1 < len(bounds) else PORT_MAX
            return bounds[record], above
        if op != BOUND_INSERT:
            return bounds[record], None
        if gap_value(bounds, record) is not None:
            return gap_value(bounds, record), None
    return request_case(bench, rng, op, field)


def restore_expect(bench, field, position, value, marks):
    """Outcome of a restore on the model's shadow list, with marks the
    marked records of that list."""
    bounds = bench.lists[bench.shadow][field]
    words = bounds + [0] * (BOUNDARIES - len(bounds))
    if position == COUNT_RECORD:
        if value > BOUNDARIES:
            return "uncorrectable"
        if position not in marks:
            return "present"
        in_order = (not marks - {COUNT_RECORD}
                    and (value == 0 or words[value - 1] != 0)
                    and (value == BOUNDARIES or words[value] == 0))
        return "done" if in_order else "out of order"
    if position not in marks:
        return "present"
    above = None
    if position + 1 < BOUNDARIES and position + 1 not in marks:
        above = words[position + 1]
    below = words[position - 1] if position and position - 1 not in marks else None
    if value == 0:
        in_order = above in (None, 0)
    else:
        in_order = ((below is None or (below != 0 and value > below))
                    and (above in (None, 0) or value < above))
    return "done" if in_order else "out of order"


def report_list(bench):
    return [(e["address"], e["correctable"], e["uncorrectable"]) for e in bench.errors]


def changed_records(bench, before):
    after = table_words(bench)
    return {key: (before[key], after[key]) for key in before if before[key] != after[key]}


async def upset_request_case(bench, op, field, value, value_hi, marks):
    """Drive one request on a list with upsets and check the answer against
    the model, with marks the records marked by the time it is answered.
    Returns the cycles waited."""
    if op == BOUND_RESTORE:
        want = restore_expect(bench, field, value_hi, value, marks)
        response = await restore_request(bench, field, value_hi, value,
                                         wait_limit=EVEN_WAIT_WATCHDOG)
        got = restore_outcome(response)
        assert got == want, f"restore {value} at {value_hi}: {got} != {want}, {response}"
        return bench.waited
    await bench.request(op, field, value, value_hi, wait_limit=EVEN_WAIT_WATCHDOG)
    return bench.waited


async def fresh_shadow(bench):
    await bench.resync()
    bench.check_tables()
    bench.errors.clear()

# ============================================================================
# Even-weight upset tests
# ============================================================================


async def unwritten_upset(bench, rng, op, field, kind, lead):
    await fresh_shadow(bench)
    record = upset_record(bench, rng, field, kind)
    value, value_hi = upset_request(bench, rng, op, field, record)
    bits = even_pair(rng, record)
    bench.flip(bench.shadow, field, record, bits)
    for _ in range(lead):
        await bench.tick()
    case = f"record {record} bits {bits}"
    waited = await upset_request_case(bench, op, field, value, value_hi, set())
    for _ in range(REPAIR_WINDOW):
        await bench.tick()
    assert waited > 0, f"{case}: answered without a wait"
    address = record_address(bench.shadow, field, record)
    assert report_list(bench) == [(address, 1, 0)], f"{case}: reports {bench.errors}"
    bench.check_tables()
    return waited


async def restore_beside_unwritten_upset(bench, rng, field):
    """A restore of a marked record whose unwritten neighbour below is
    upset. The neighbour's raw value is placed above the restored value
    where two data bits allow it, so that the raw list would refuse the
    restore."""
    await fresh_shadow(bench)
    bounds = bench.lists[bench.shadow][field]
    index = next(i for i in range(pick_record(10, 3), len(bounds))
                 if gap_value(bounds, i) is not None)
    value = gap_value(bounds, index)
    await bench.request(BOUND_INSERT, field, value, inject=0x30, inject_data=1)
    assert bounds.index(value) == index
    await wait_poisoned(bench, record_address(bench.shadow, field, index))
    bench.errors.clear()

    below = bounds[index - 1]
    pairs = [[a, b] for a in range(VALUE_W) for b in range(a + 1, VALUE_W)
             if below ^ (1 << a) ^ (1 << b) >= value]
    bits = rng.choice(pairs) if pairs else even_pair(rng, index - 1)
    bench.flip(bench.shadow, field, index - 1, bits)
    waited = await upset_request_case(bench, BOUND_RESTORE, field, value, index, {index})
    for _ in range(REPAIR_WINDOW):
        await bench.tick()
    assert waited > 0, f"record {index - 1} bits {bits}: answered without a wait"
    assert report_list(bench) == [(record_address(bench.shadow, field, index - 1), 1, 0)], \
        f"record {index - 1} bits {bits}: reports {bench.errors}"
    assert record_marked(bench, bench.shadow, field, index) == 0
    bench.check_tables()
    return waited


async def resync_count_upset(bench, op):
    """The source count written by a resync with data bits 1:0 inverted, so
    that a list of three boundaries reads zero with the check bits of three,
    then an add of a boundary above the list or a translation of every
    port."""
    dut = bench.dut
    bench.set_shadow(1 - bench.shadow)
    while bench.lists[bench.shadow][FIELD_SRC]:
        await bench.request(BOUND_REMOVE, FIELD_SRC, bench.lists[bench.shadow][FIELD_SRC][-1])
    for value in (1000, 2000, 3000):
        await bench.request(BOUND_INSERT, FIELD_SRC, value)
    bench.set_shadow(1 - bench.shadow)
    bench.errors.clear()
    dut.regs_unit_inject.value = ERR_INJECT.pack(data=1, armed=1, table_id=TBL_BOUNDARY,
                                                 flip_mask=0x03)
    await bench.resync()
    done = int(dut.range_regs_inject_done.value)
    dut.regs_unit_inject.value = 0
    assert done == 1, "resync took no injection"
    assert bench.record_word(bench.shadow, FIELD_SRC, COUNT_RECORD) == (0, secded_check(3, COUNT_W))

    if op == BOUND_INSERT:
        waited = await upset_request_case(bench, op, FIELD_SRC, 3500, None, set())
        assert bench.lists[bench.shadow][FIELD_SRC] == [1000, 2000, 3000, 3500]
    else:
        waited = await upset_request_case(bench, op, FIELD_SRC, 0, PORT_MAX, set())
    for _ in range(REPAIR_WINDOW):
        await bench.tick()
    assert waited > 0, "answered without a wait"
    assert report_list(bench) == [(record_address(bench.shadow, FIELD_SRC, COUNT_RECORD), 1, 0)], \
        f"reports {bench.errors}"
    bench.check_tables()
    return waited


@cocotb.test()
async def request_restores_unwritten_upset(dut):
    """An even-weight upset of a shadow record not written since the resync
    holds every kind of request on its list until the repair port restores
    the record from the other bank. The restore is reported as corrected,
    and the request is answered from the restored list. A boundary, the
    count and an unused record are upset in turn."""
    rng = seeded("port_range_unwritten_upset")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, min(30, BOUNDARIES - 4))
    cases = CaseLog(bench)
    waits = {}

    for op in (BOUND_PROBE, BOUND_TRANSLATE, BOUND_INSERT, BOUND_REMOVE, BOUND_RESTORE):
        for field in (FIELD_SRC, FIELD_DST):
            for kind in UPSET_KINDS:
                for lead in (0, 1):
                    waited = await cases.run(
                        f"op {op} field {field} {kind} record lead {lead}",
                        lambda: unwritten_upset(bench, rng, op, field, kind, lead))
                    waits.setdefault(kind, set()).add(waited)
    for field in (FIELD_SRC, FIELD_DST):
        waited = await cases.run(f"restore beside an upset record, field {field}",
                                 lambda: restore_beside_unwritten_upset(bench, rng, field))
        waits.setdefault("beside a restore", set()).add(waited)
    for op in (BOUND_INSERT, BOUND_TRANSLATE):
        waited = await cases.run(f"op {op} after a resync that upsets the count",
                                 lambda: resync_count_upset(bench, op))
        waits.setdefault("count upset by a resync", set()).add(waited)

    dut._log.info("one unwritten even-weight upset, cycles waited per record kind: "
                  f"{sorted((k, sorted(v, key=str)) for k, v in waits.items())}")
    cases.check()


async def write_upset_record(bench, rng, field, kind):
    """Write a record of the shadow list through an edit and leave it with
    an even-weight upset. A boundary and the count take a two-bit data
    injection from their edit, and the record above the list after a
    removal is upset in the flops. Returns the record index."""
    bounds = bench.lists[bench.shadow][field]
    if kind == "boundary":
        start = rng.randrange(1, len(bounds))
        index = next(i for i in list(range(start, len(bounds))) + list(range(1, start))
                     if gap_value(bounds, i) is not None)
        value = gap_value(bounds, index)
        mask = sum(1 << bit for bit in rng.sample(range(8), 2))
        _, done = await bench.request(BOUND_INSERT, field, value, inject=mask, inject_data=1)
        assert done == 1
        return bounds.index(value)
    victim = rng.choice(bounds)
    if kind == "count":
        mask = sum(1 << bit for bit in rng.sample(range(COUNT_W), 2))
        _, done = await bench.request(BOUND_REMOVE, field, victim, inject=mask, inject_data=1)
        assert done == 1
        return COUNT_RECORD

    # A flip lands at the next edge, so the record is read after it
    await bench.request(BOUND_REMOVE, field, victim)
    record = len(bounds)
    bench.flip(bench.shadow, field, record, even_pair(rng, record))
    await bench.tick()
    return record


async def written_upset(bench, rng, op, field, kind):
    await fresh_shadow(bench)
    record = await write_upset_record(bench, rng, field, kind)
    address = record_address(bench.shadow, field, record)
    value, value_hi = upset_request(bench, rng, op, field, record)
    case = f"record {record}"
    before = table_words(bench)
    if op == BOUND_RESTORE:
        waited = await upset_request_case(bench, op, field, value, value_hi, {record})
    else:
        response, _ = await bench.request(op, field, value, value_hi, check=False,
                                          wait_limit=EVEN_WAIT_WATCHDOG)
        waited = bench.waited
        assert response["uncorrectable"] == 1, f"{case}: {response}"
    for _ in range(REPAIR_WINDOW):
        await bench.tick()
    assert waited > 0, f"{case}: answered without a wait"
    assert report_list(bench) == [(address, 0, 1)], f"{case}: reports {bench.errors}"

    # A restore rewrites the record just marked, anything else leaves it
    if op == BOUND_RESTORE:
        assert record_marked(bench, bench.shadow, field, record) == 0, f"{case}: still marked"
        bench.check_tables()
    else:
        assert record_marked(bench, bench.shadow, field, record) == 1, f"{case}: not marked"
        changed = changed_records(bench, before)
        assert not changed, f"{case}: records changed {changed}"
    return waited


async def count_restore_beside_written_upset(bench, rng, field):
    """A count restore needs every boundary record without a mark, so a
    written upset boundary refuses it once the wait has marked it."""
    await fresh_shadow(bench)
    bounds = bench.lists[bench.shadow][field]
    position = rng.randrange(len(bounds) // 2)
    await bench.request(BOUND_REMOVE, field, bounds[position], inject=0x06, inject_data=1)
    await wait_poisoned(bench, record_address(bench.shadow, field, COUNT_RECORD))
    bench.errors.clear()

    record = rng.randrange(position, len(bounds))
    bits = even_pair(rng, record)
    bench.flip(bench.shadow, field, record, bits)
    await bench.tick()
    before = table_words(bench)
    waited = await upset_request_case(bench, BOUND_RESTORE, field, len(bounds), COUNT_RECORD,
                                      {COUNT_RECORD, record})
    for _ in range(REPAIR_WINDOW):
        await bench.tick()
    case = f"record {record} bits {bits}"
    assert waited > 0, f"{case}: answered without a wait"
    assert report_list(bench) == [(record_address(bench.shadow, field, record), 0, 1)], \
        f"{case}: reports {bench.errors}"
    changed = changed_records(bench, before)
    assert not changed, f"{case}: records changed {changed}"
    assert record_marked(bench, bench.shadow, field, COUNT_RECORD) == 1
    return waited


@cocotb.test()
async def request_marks_written_upset(dut):
    """An even-weight upset of a shadow record written since the resync
    holds a request on its list until the repair port marks the record.
    The mark is reported as uncorrectable, a probe, translation or edit is
    answered uncorrectable and changes nothing, and a restore is judged
    with the record marked."""
    rng = seeded("port_range_written_upset")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, min(30, BOUNDARIES - 4))
    cases = CaseLog(bench)
    waits = {}

    for op in (BOUND_PROBE, BOUND_TRANSLATE, BOUND_INSERT, BOUND_REMOVE, BOUND_RESTORE):
        for field in (FIELD_SRC, FIELD_DST):
            for kind in UPSET_KINDS:
                waited = await cases.run(f"op {op} field {field} {kind} record",
                                         lambda: written_upset(bench, rng, op, field, kind))
                waits.setdefault(kind, set()).add(waited)
    for field in (FIELD_SRC, FIELD_DST):
        waited = await cases.run(f"count restore beside an upset record, field {field}",
                                 lambda: count_restore_beside_written_upset(bench, rng, field))
        waits.setdefault("beside a count restore", set()).add(waited)

    dut._log.info("one written even-weight upset, cycles waited per record kind: "
                  f"{sorted((k, sorted(v, key=str)) for k, v in waits.items())}")
    cases.check()


async def wrong_position(bench, rng, op, field, offset):
    await fresh_shadow(bench)
    dut = bench.dut
    bounds = bench.lists[bench.shadow][field]
    value, _ = request_case(bench, rng, op, field)
    position = bench.position(field, value)
    if offset is None:
        wrong = rng.choice([p for p in range(RECORDS) if p != position])
    else:
        wrong = position + offset if position + offset >= 0 else position + 1
    data = rng.getrandbits(1)
    if data:
        mask = 1 << rng.randrange(8 if op == BOUND_INSERT else COUNT_W)
    else:
        mask = 1 << rng.randrange(COUNT_CHECK_W)
    case = f"value {value} position {position} sent {wrong}"
    before = table_words(bench)
    _, done = await bench.request(op, field, value, wrong, inject=mask, inject_data=data)
    assert done == 0, f"{case}: injection taken"

    # Still armed, and not taken without an edit
    dut.regs_unit_inject.value = ERR_INJECT.pack(data=data, armed=1, table_id=TBL_BOUNDARY,
                                                 flip_mask=mask)
    for _ in range(4):
        await bench.tick()
        assert int(dut.range_regs_inject_done.value) == 0, f"{case}: injection taken"
    dut.regs_unit_inject.value = 0
    changed = changed_records(bench, before)
    assert not changed, f"{case}: records changed {changed}"
    assert not bench.errors, f"{case}: reports {bench.errors}"

    # The same edit with its position takes the injection
    _, done = await bench.request(op, field, value, inject=mask, inject_data=data)
    assert done == 1, f"{case}: injection not taken by the retry"
    record = bounds.index(value) if op == BOUND_INSERT else COUNT_RECORD
    stored, check = bench.model_word(bench.shadow, field, record)
    want = (stored ^ mask, check) if data else (stored, check ^ mask)
    assert bench.record_word(bench.shadow, field, record) == want, case
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    address = record_address(bench.shadow, field, record)
    assert report_list(bench) == [(address, 1, 0)], f"{case}: reports {bench.errors}"
    bench.check_tables()


@cocotb.test()
async def edit_position_mismatch(dut):
    """An insert or removal whose value_hi names another position than its
    list gives is answered uncorrectable and changes nothing. An injection
    armed with it stays armed and is taken by the next edit."""
    rng = seeded("port_range_position_mismatch")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, min(30, BOUNDARIES - 4))
    cases = CaseLog(bench)

    for op in EDITS:
        for field in (FIELD_SRC, FIELD_DST):
            for offset in (-1, 1, None):
                await cases.run(f"op {op} field {field} offset {offset}",
                                lambda: wrong_position(bench, rng, op, field, offset))
    cases.check()


async def even_upsets_wait(bench, rng, op, field, count, others):
    """count even-weight upsets in the request's list and single-bit upsets
    in others of the other three lists."""
    await fresh_shadow(bench)
    value, value_hi = request_case(bench, rng, op, field)
    for record in rng.sample(range(RECORDS), count):
        bench.flip(bench.shadow, field, record, even_pair(rng, record))
    odd = [(bank, other) for bank in (0, 1) for other in (FIELD_SRC, FIELD_DST)
           if (bank, other) != (bench.shadow, field)][:others]
    for bank, other in odd:
        flip_one(bench, rng, bank, other, rng.randrange(RECORDS))
    await bench.request(op, field, value, value_hi, wait_limit=wait_bound(count + others))
    waited = bench.waited
    for _ in range(REPAIR_SLOT * (count + others) + REPAIR_WINDOW):
        await bench.tick()
    assert waited > 0, "answered without a wait"
    assert len(bench.errors) == count + others, f"reports {bench.errors}"
    assert all(e["correctable"] and not e["uncorrectable"] for e in bench.errors), bench.errors
    bench.check_tables()
    return waited


async def even_upset_near_sweep(bench, rng, field, offset):
    """One even-weight upset that the sweep reads about offset cycles after
    the request. The sweep phase is taken from the find of an upset in the
    active bank, whose report comes about two cycles after the sweep reads
    it."""
    await fresh_shadow(bench)
    calibration = (1 - bench.shadow, FIELD_DST, pick_record(5, 2))
    target = pick_record(20, 6)
    bench.flip(*calibration, [0, 1])
    for _ in range(SWEEP_REPORT + 2):
        if bench.errors:
            break
        await bench.tick()
    assert bench.errors, "calibration upset not found"
    read = bench.errors[0]["cycle"] - 2
    distance = (sweep_position(record_address(bench.shadow, field, target))
                - sweep_position(record_address(*calibration))) % SWEEP_PERIOD
    while bench.cycle < read + distance + offset - 1:
        await bench.tick()
    bench.errors.clear()

    value, _ = request_case(bench, rng, BOUND_PROBE, field)
    bench.flip(bench.shadow, field, target, even_pair(rng, target))
    await bench.request(BOUND_PROBE, field, value, wait_limit=wait_bound(1))
    waited = bench.waited
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    assert waited > 0, "answered without a wait"
    assert report_list(bench) == [(record_address(bench.shadow, field, target), 1, 0)], \
        f"reports {bench.errors}"
    bench.check_tables()
    return waited


@cocotb.test()
async def even_upset_wait(dut):
    """Cycles from a request to its answer with k unwritten even-weight
    upsets in its list, with and without single-bit upsets in the other
    lists, and with one upset that the sweep reaches near the request."""
    rng = seeded("port_range_even_wait")
    bench = Bench(dut)
    await bench.start()
    await build_both_banks(bench, rng, min(30, BOUNDARIES - 4))
    cases = CaseLog(bench)
    field = FIELD_SRC
    waits = {}

    for others in (0, 3):
        for count in [k for k in (1, 2, 3, 4, 6, 8) if k <= RECORDS // 2]:
            for op in (BOUND_PROBE, BOUND_TRANSLATE, BOUND_INSERT, BOUND_REMOVE):
                waited = await cases.run(
                    f"op {op}, {count} upsets in the list and {others} beside it",
                    lambda: even_upsets_wait(bench, rng, op, field, count, others))
                if waited is not None:
                    waits.setdefault((others, count), []).append(waited + 1)
    for (others, count), cycles in sorted(waits.items()):
        dut._log.info(f"{count} even-weight upsets in the list, {others} single-bit upsets in "
                      f"other lists: answered {min(cycles)} to {max(cycles)} cycles after "
                      f"the request")

    phases = {}
    for offset in range(-3, 4):
        waited = await cases.run(f"upset read by the sweep {offset} cycles after the request",
                                 lambda: even_upset_near_sweep(bench, rng, field, offset))
        if waited is not None:
            phases[offset] = waited + 1
    dut._log.info("one even-weight upset read by the sweep near the request, offset of "
                  f"the sweep read against cycles after the request: {sorted(phases.items())}")
    cases.check()


# ============================================================================
# Written flag tests
# ============================================================================

# Value of each copy of a written flag for a record edited since the resync
FLAG_COPIES = {"written_q": 1, "unwritten_q": 0}


def upset_flag(bench, copy, field, record):
    """Flip one copy of a record's written flag to say unwritten."""
    handle = getattr(bench.dut.u_port_bounds, copy)
    bit = field * RECORDS + record
    assert (int(handle.value) >> bit) & 1 == FLAG_COPIES[copy], f"{copy} {field} {record}"
    bench.deposit(handle, 1 << bit)


def record_marked(bench, bank, field, record):
    marks = int(bench.dut.u_port_bounds.record_poisoned_q.value)
    return (marks >> ((bank * 2 + field) * RECORDS + record)) & 1


async def insert_between(bench, field, start):
    """Insert a new value between two boundaries of the shadow list, at or
    after position start, and return its position."""
    bounds = bench.lists[bench.shadow][field]
    index = next(i for i in range(start, len(bounds)) if bounds[i] - bounds[i - 1] > 1)
    value = (bounds[index - 1] + bounds[index]) // 2
    await bench.request(BOUND_INSERT, field, value)
    return bench.lists[bench.shadow][field].index(value)


async def flag_upset(dut, copy):
    """An upset clears one copy of the written flag of an edited record in
    each list. The repair then poisons an uncorrectable edited record rather
    than restoring the older value of the other bank, and the resync still
    copies the edited record, so that a repair after it restores the new
    value."""
    rng = seeded(f"port_range_flag_{copy}")
    bench = Bench(dut)
    await bench.start()
    bench.set_shadow(1)
    for field in (FIELD_SRC, FIELD_DST):
        await build_random(bench, rng, min(30, BOUNDARIES - 3), field=field)
    bench.set_shadow(0)
    await bench.resync()
    bench.check_tables()

    # Edit both lists of bank 0, then upset one copy of each new record's flag
    positions = {}
    for field in (FIELD_SRC, FIELD_DST):
        positions[field] = await insert_between(bench, field, pick_record(10, 3))
    for field in (FIELD_SRC, FIELD_DST):
        upset_flag(bench, copy, field, positions[field])
    await bench.tick()
    bench.errors.clear()

    # Uncorrectable edited record, which the other bank holds older
    record = positions[FIELD_SRC]
    older = bench.model_word(1, FIELD_SRC, record)
    assert older != bench.model_word(0, FIELD_SRC, record)
    bench.flip(0, FIELD_SRC, record, uncorrectable_triple(rng, bench, 0, FIELD_SRC, record))
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    address = record_address(0, FIELD_SRC, record)
    assert len(reports_for(bench, address, "uncorrectable")) == 1 and \
        len(bench.errors) == 1, f"{copy}: {bench.errors}"
    assert bench.record_word(0, FIELD_SRC, record) != older
    assert record_marked(bench, 0, FIELD_SRC, record) == 1

    # Commit and resync: every edited record of the other list is copied
    bench.set_shadow(1)
    await bench.resync()
    for index in range(RECORDS):
        assert bench.record_word(1, FIELD_DST, index) == bench.model_word(1, FIELD_DST, index), \
            f"{copy}: record {index} of the destination list not copied"

    # An uncorrectable record after the resync is restored with the new value
    bench.errors.clear()
    record = positions[FIELD_DST]
    bench.flip(1, FIELD_DST, record, uncorrectable_triple(rng, bench, 1, FIELD_DST, record))
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    fixed = reports_for(bench, record_address(1, FIELD_DST, record), "correctable")
    assert len(fixed) == 1 and len(bench.errors) == 1, f"{copy}: {bench.errors}"
    assert bench.record_word(1, FIELD_DST, record) == bench.model_word(1, FIELD_DST, record)


@cocotb.test()
async def written_flag_upset(dut):
    """Upset of the written copy of the flags"""
    await flag_upset(dut, "written_q")


@cocotb.test()
async def unwritten_flag_upset(dut):
    """Upset of the inverted copy of the flags"""
    await flag_upset(dut, "unwritten_q")

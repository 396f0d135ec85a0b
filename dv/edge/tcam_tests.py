# ============================================================================
# tcam_tests.py : overflow TCAM match, minimum and engine port tests
# ============================================================================

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from records import (ERR_INJECT, ERR_REPORT, HDR_FIELDS, L3_IPV4, L3_IPV6, L3_NONE, PIPE_TAG,
                     TBL_TCAM, TCAM_BANK_BITS, TCAM_CONTENT, TCAM_RSP, TCAM_RULE_BASE, TCAM_WR,
                     WINNER, random_fields, reset, secded_check, secded_decode, seeded, tcam_key)

ENTRIES = int(os.environ.get("DACL_TCAM_ENTRIES", "64"))
LATENCY = 12
KEY_W = 312
PRIO_MAX = (1 << 14) - 1
CONTENT_W, CONTENT_CHECK_W = 640, 11
BITS_W, BITS_CHECK_W = 3, 4
VALID_BIT = 2

# Figures of the specification: a single-bit upset that appears in cycle t
# is corrected by the start of cycle t + REPAIR_WINDOW, and the sweep decodes
# every entry once per SWEEP_PERIOD cycles with no bad entry in the table. A
# flip written into the flops appears in the cycle of the write, whose header
# is the first to be matched against it.
REPAIR_WINDOW = 8
SWEEP_PERIOD = 4 * ENTRIES
SWEEP_REPORT = SWEEP_PERIOD + 4

# An engine read of bits that decode as uncorrectable without a mark is
# answered at most READ_WAIT cycles later than a clean read, with no resync
# running
READ_WAIT = 8

# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.content = [{"l3": 0, "prio": 0, "value": 0, "mask": 0} for _ in range(ENTRIES)]
        self.bits = [[{"valid": 0, "action_col": 0, "counter_gen": 0} for _ in range(2)]
                     for _ in range(ENTRIES)]
        self.shadow = 1
        self.errors = []
        self.pipe_en = 0
        self.cycle = 0
        self.deposits = {}

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.pipe_en.value = 0
        dut.extract_tcam_fields_p4.value = 0
        dut.extract_tcam_tag_p4.value = 0
        dut.engine_tcam_wr.value = 0
        dut.engine_tcam_rd_en.value = 0
        dut.engine_tcam_rd_entry.value = 0
        dut.epoch_unit_resync.value = 0
        dut.epoch_unit_resync_busy.value = 0
        dut.epoch_unit_shadow_bank.value = self.shadow
        dut.regs_unit_inject.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await reset(dut)
        await FallingEdge(dut.clk)

    async def tick(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.deposits = {}
        report = ERR_REPORT.unpack(self.dut.tcam_regs_err.value)
        if report["correctable"] or report["uncorrectable"]:
            report["cycle"] = self.cycle
            self.errors.append(report)

    def set_shadow(self, bank):
        self.shadow = bank
        self.dut.epoch_unit_shadow_bank.value = bank

    # ------------------------------------------------------------------------
    # Engine port
    # ------------------------------------------------------------------------

    def drive_write(self, entry, content=None, bits=None, inject=None, inject_data=0):
        """Present one engine write for the coming edge and update the model."""
        dut = self.dut
        dut.engine_tcam_wr.value = TCAM_WR.pack(
            content_wr=int(content is not None), bank_wr=int(bits is not None), entry=entry,
            content=TCAM_CONTENT.pack(**content) if content else 0,
            bank_bits=TCAM_BANK_BITS.pack(**bits) if bits else 0)
        if inject is not None:
            dut.regs_unit_inject.value = ERR_INJECT.pack(data=inject_data, armed=1,
                                                         table_id=TBL_TCAM, flip_mask=inject)
        if content is not None:
            self.content[entry] = dict(content)
        if bits is not None:
            self.bits[entry][self.shadow] = dict(bits)

    async def write(self, entry, content=None, bits=None, inject=None, inject_data=0):
        self.drive_write(entry, content, bits, inject, inject_data)
        done = None
        if inject is not None:
            await Timer(1, unit="ps")
            done = int(self.dut.tcam_regs_inject_done.value)
        await self.tick()
        self.dut.engine_tcam_wr.value = 0
        self.dut.regs_unit_inject.value = 0
        return done

    async def replace(self, entry, content, bits=None, inject=None, inject_data=0):
        """Invalidate an entry in both banks, then rewrite its content."""
        shadow = self.shadow
        for bank in (1 - shadow, shadow):
            self.set_shadow(bank)
            await self.write(entry, bits={"valid": 0, "action_col": 0, "counter_gen": 0})
        return await self.write(entry, content=content, bits=bits, inject=inject,
                                inject_data=inject_data)

    async def read(self, entry, wait_max=0):
        """One engine read, answered in the next cycle or up to wait_max
        cycles later. The response carries the cycles it waited and the
        cycle in which it was seen."""
        dut = self.dut
        dut.engine_tcam_rd_en.value = 1
        dut.engine_tcam_rd_entry.value = entry
        await self.tick()
        dut.engine_tcam_rd_en.value = 0
        waited = 0
        response = TCAM_RSP.unpack(dut.tcam_engine_rsp.value)
        while not response["valid"]:
            assert waited < wait_max, f"read of entry {entry} not answered after {waited} " \
                f"cycles of wait"
            await self.tick()
            waited += 1
            response = TCAM_RSP.unpack(dut.tcam_engine_rsp.value)
        response["waited"] = waited
        response["cycle"] = self.cycle
        await self.tick()
        assert TCAM_RSP.unpack(dut.tcam_engine_rsp.value)["valid"] == 0
        return response

    async def resync(self):
        self.dut.epoch_unit_resync.value = 1
        await self.tick()
        self.dut.epoch_unit_resync.value = 0
        active = 1 - self.shadow
        for entry in range(ENTRIES):
            self.bits[entry][self.shadow] = dict(self.bits[entry][active])

    # ------------------------------------------------------------------------
    # Upsets, written straight into the entry flops
    # ------------------------------------------------------------------------

    def part(self, entry, bank):
        """Data and check handles, widths and offsets of the content record
        (bank None) or of one bank's bits."""
        dut = self.dut
        if bank is None:
            return (dut.content_q, CONTENT_W, entry * CONTENT_W,
                    dut.content_check_q, CONTENT_CHECK_W, entry * CONTENT_CHECK_W)
        slot = entry * 2 + bank
        return (dut.bank_bits_q, BITS_W, slot * BITS_W,
                dut.bank_check_q, BITS_CHECK_W, slot * BITS_CHECK_W)

    def flip(self, entry, bank, bits):
        """Invert codeword bits of one record, data bits first, then check bits."""
        data_h, data_w, data_at, check_h, check_w, check_at = self.part(entry, bank)
        data_mask = sum(1 << b for b in bits if b < data_w)
        check_mask = sum(1 << (b - data_w) for b in bits if b >= data_w)
        self.deposit(data_h, data_mask << data_at)
        self.deposit(check_h, check_mask << check_at)

    def deposit(self, handle, mask):
        """XOR mask into a flop. Writes land at the next edge, so flips of one
        handle in one cycle are gathered here."""
        if not mask:
            return
        name = handle._path
        value = self.deposits.get(name, int(handle.value)) ^ mask
        self.deposits[name] = value
        handle.value = value

    def stored(self, entry, bank):
        data_h, data_w, data_at, check_h, check_w, check_at = self.part(entry, bank)
        return ((int(data_h.value) >> data_at) & ((1 << data_w) - 1),
                (int(check_h.value) >> check_at) & ((1 << check_w) - 1))

    def expected(self, entry, bank):
        if bank is None:
            data = TCAM_CONTENT.pack(**self.content[entry])
            return data, secded_check(data, CONTENT_W)
        data = TCAM_BANK_BITS.pack(**self.bits[entry][bank])
        return data, secded_check(data, BITS_W)

    def check_tables(self):
        for entry in range(ENTRIES):
            for bank in (None, 0, 1):
                assert self.stored(entry, bank) == self.expected(entry, bank), \
                    f"entry {entry} part {bank}"

    # ------------------------------------------------------------------------
    # Reference search
    # ------------------------------------------------------------------------

    def winner(self, fields, bank, bad_banks=()):
        """Linear search. A header of a bank in bad_banks gets the error bit."""
        key = tcam_key(fields)
        best = None
        error = int(fields["l3"] != L3_NONE and bank in bad_banks)
        for entry in range(ENTRIES):
            content = self.content[entry]
            if fields["l3"] == L3_NONE or content["l3"] != fields["l3"]:
                continue
            if (key & content["mask"]) != (content["value"] & content["mask"]):
                continue
            if not self.bits[entry][bank]["valid"]:
                continue
            if best is None or content["prio"] < self.content[best]["prio"]:
                best = entry
        if best is None:
            return {"hit": 0, "error": error}
        bits = self.bits[best][bank]
        return {"hit": 1, "error": error, "rule_id": TCAM_RULE_BASE + best,
                "prio": self.content[best]["prio"], "action_col": bits["action_col"],
                "counter_gen": bits["counter_gen"]}

    # ------------------------------------------------------------------------
    # Lookup stream
    # ------------------------------------------------------------------------

    async def stream(self, rng, count, make_fields, stall_rate=0.3, banks=(0, 1), bad_banks=(),
                     side_writes=None):
        """Drive count headers through the 12 stages and check every winner."""
        dut = self.dut
        stages = [None] * LATENCY
        pending = None
        pipe_en = 0
        sent = checked = hits = 0
        while checked < count:
            await self.tick()
            dut.engine_tcam_wr.value = 0
            if pipe_en:
                stages = [pending] + stages[:-1]
            slot = stages[-1]
            if slot is not None:
                got = WINNER.unpack(dut.tcam_resolve_winner_p16.value)
                want = slot["winner"]
                got = {k: got[k] for k in want}
                assert got == want, f"header {slot['index']}: winner {got} != {want}"
                if slot["header"]:
                    checked += 1
                    hits += want["hit"]
            if side_writes is not None:
                side_writes()
            pipe_en = int(rng.random() >= stall_rate)
            if sent < count and rng.random() < 0.9:
                fields = make_fields(rng)
                bank = rng.choice(banks)
                tag = {"hdr_valid": 1, "epoch": (rng.getrandbits(7) << 1) | bank,
                       "l3": fields["l3"]}
                pending = {"header": 1, "index": sent, "fields": fields, "tag": tag,
                           "winner": self.winner(fields, bank, bad_banks)}
                if pipe_en:
                    sent += 1
            else:
                fields = make_fields(rng)
                pending = {"header": 0, "index": None, "fields": fields,
                           "tag": {"maint_valid": rng.getrandbits(1)},
                           "winner": {"hit": 0, "error": 0}}
            dut.extract_tcam_fields_p4.value = HDR_FIELDS.pack(**pending["fields"])
            dut.extract_tcam_tag_p4.value = PIPE_TAG.pack(**pending["tag"])
            dut.pipe_en.value = pipe_en
        dut.pipe_en.value = 0
        return hits

# ============================================================================
# Rule and header generators
# ============================================================================


def random_entry(rng, family=None, prio_pool=None):
    """Entry cut from a random header, with a sparse random care mask."""
    fields = random_fields(rng, family)
    care = rng.choice([0.02, 0.05, 0.1, 0.3])
    mask = 0
    for bit in range(KEY_W):
        if rng.random() < care:
            mask |= 1 << bit
    if fields["l3"] == L3_IPV4:
        # IPv4 keys keep the upper address bits zero, so an entry may care about them
        mask |= rng.getrandbits(1) << 100
    prio = rng.choice(prio_pool) if prio_pool else rng.randint(0, PRIO_MAX)
    value = tcam_key(fields) & mask if rng.random() < 0.8 else rng.getrandbits(KEY_W)
    return {"l3": fields["l3"], "prio": prio, "value": value, "mask": mask}


def header_near(bench, rng):
    """A header that matches a random entry's care bits most of the time."""
    fields = random_fields(rng)
    if rng.random() < 0.7:
        content = bench.content[rng.randrange(ENTRIES)]
        if content["l3"] != L3_NONE:
            fields["l3"] = content["l3"]
            key = tcam_key(fields)
            key = (key & ~content["mask"]) | (content["value"] & content["mask"])
            if fields["l3"] == L3_IPV4:
                key &= ~(((1 << 96) - 1) << 32) & ~(((1 << 96) - 1) << 160)
            fields = split_key(key, fields["l3"])
    if rng.random() < 0.05:
        fields["l3"] = L3_NONE
    return fields


def split_key(key, family):
    return {
        "l3": family,
        "src_addr": key & ((1 << 128) - 1),
        "dst_addr": (key >> 128) & ((1 << 128) - 1),
        "src_port": (key >> 256) & 0xFFFF,
        "dst_port": (key >> 272) & 0xFFFF,
        "protocol": (key >> 288) & 0xFF,
        "meta": (key >> 296) & 0xFFFF,
    }


async def load_random(bench, rng, prio_pool=None):
    """Fill every entry with content and random bits in both banks."""
    for shadow in (1, 0):
        bench.set_shadow(shadow)
        for entry in range(ENTRIES):
            content = random_entry(rng, prio_pool=prio_pool) if shadow == 1 else None
            bits = {"valid": int(rng.random() < 0.75), "action_col": rng.getrandbits(1),
                    "counter_gen": rng.getrandbits(1)}
            await bench.write(entry, content=content, bits=bits)

# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def random_match(dut):
    """Random entries and headers against a linear search, both banks, stalls."""
    rng = seeded(f"tcam_match_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    hits = await bench.stream(rng, 1500, lambda r: header_near(bench, r), stall_rate=0.3)
    assert hits > 300, f"only {hits} hits, the stimulus is too weak"
    hits = await bench.stream(rng, 300, lambda r: header_near(bench, r), stall_rate=0.0)
    assert not bench.errors, bench.errors


@cocotb.test()
async def priority_ties(dut):
    """Few distinct priorities, so that ties go to the lower entry."""
    rng = seeded(f"tcam_ties_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng, prio_pool=[5, 5, 6, 0, PRIO_MAX])
    # Several catch-all entries of each family at one priority
    bench.set_shadow(1)
    for entry in (ENTRIES - 1, ENTRIES // 2, 3):
        for family in (L3_IPV4,):
            await bench.replace(entry, {"l3": family, "prio": 5, "value": 0, "mask": 0},
                                bits={"valid": 1, "action_col": 1, "counter_gen": 0})
    hits = await bench.stream(rng, 800, lambda r: header_near(bench, r), stall_rate=0.2,
                              banks=(1,))
    assert hits > 200


@cocotb.test()
async def engine_port(dut):
    """Reads return both banks, resync copies the active bank, shadow writes stay hidden."""
    rng = seeded(f"tcam_engine_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    for entry in rng.sample(range(ENTRIES), min(ENTRIES, 20)):
        response = await bench.read(entry)
        assert response["uncorrectable"] == 0
        for bank in (0, 1):
            assert TCAM_BANK_BITS.unpack(response[f"bank{bank}"]) == bench.bits[entry][bank]

    bench.set_shadow(1)
    await bench.resync()
    for entry in range(ENTRIES):
        response = await bench.read(entry)
        assert TCAM_BANK_BITS.unpack(response["bank1"]) == bench.bits[entry][0]

    # Shadow-bank writes under traffic that uses the active bank only
    def side_writes():
        entry = rng.randrange(ENTRIES)
        bits = {"valid": rng.getrandbits(1), "action_col": rng.getrandbits(1),
                "counter_gen": rng.getrandbits(1)}
        if rng.random() < 0.3:
            bench.drive_write(entry, bits=bits)

    await bench.stream(rng, 600, lambda r: header_near(bench, r), banks=(0,),
                       side_writes=side_writes)
    assert not bench.errors, bench.errors


# ============================================================================
# Record checks
# ============================================================================


async def watch(bench, rng, cycles, events=None, banks=(0, 1)):
    """Drive one header per cycle with no stall. events maps a cycle offset
    to a function called before that cycle's header is driven. Returns, per
    header, the cycle of its match, its bank and family, the error bit and
    whether the rest of the winner matched the model."""
    dut = bench.dut
    events = events or {}
    sent = {}
    seen = []
    dut.pipe_en.value = 1
    for step in range(cycles + LATENCY):
        now = bench.cycle
        header = sent.pop(now - LATENCY, None)
        if header is not None:
            got = WINNER.unpack(dut.tcam_resolve_winner_p16.value)
            error = got.pop("error")
            want = header["winner"]
            seen.append({"cycle": now - LATENCY, "bank": header["bank"], "l3": header["l3"],
                         "error": error,
                         "winner_ok": {k: got[k] for k in want if k != "error"} ==
                         {k: v for k, v in want.items() if k != "error"}})
        if step < cycles:
            fields = header_near(bench, rng)
            bank = rng.choice(banks)
            tag = {"hdr_valid": 1, "epoch": (rng.getrandbits(7) << 1) | bank,
                   "l3": fields["l3"]}
            sent[now] = {"bank": bank, "l3": fields["l3"], "winner": bench.winner(fields, bank)}
            dut.extract_tcam_fields_p4.value = HDR_FIELDS.pack(**fields)
            dut.extract_tcam_tag_p4.value = PIPE_TAG.pack(**tag)
        else:
            dut.extract_tcam_tag_p4.value = 0
        # Engine writes land at the coming edge, after this header's match
        if step in events:
            events[step](now)
        await bench.tick()
    dut.pipe_en.value = 0
    return seen


def check_errors(seen, bad_spans):
    """bad_spans maps a bank to (first, last) cycles in which a record its
    headers depend on was bad. An IP header of that bank matched in such a
    cycle must carry the error bit, every other header must not, and must
    carry the model's winner."""
    for header in seen:
        spans = bad_spans.get(header["bank"], [])
        during = any(a <= header["cycle"] <= b for a, b in spans)
        bad = header["l3"] != L3_NONE and during
        assert header["error"] == int(bad), f"header {header}, bad spans {bad_spans}"
        if not during:
            assert header["winner_ok"], f"wrong winner outside the error window: {header}"


def odd_flips(rng, data_w, check_w, count):
    return rng.sample(range(data_w + check_w), count)


def uncorrectable_triple(rng, bench, entry, bank, data_w, check_w):
    """Three bit positions that the code reports as uncorrectable."""
    data, check = bench.expected(entry, bank)
    while True:
        bits = rng.sample(range(data_w + check_w), 3)
        data_flip = sum(1 << b for b in bits if b < data_w)
        check_flip = sum(1 << (b - data_w) for b in bits if b >= data_w)
        if secded_decode(data ^ data_flip, check ^ check_flip, data_w)[2]:
            return bits

# ============================================================================
# Record check tests
# ============================================================================


def valid_banks(bench, entry):
    return tuple(b for b in (0, 1) if bench.bits[entry][b]["valid"])


@cocotb.test()
async def upset_every_entry(dut):
    """A single-bit upset in the content or in one bank's bits of every
    entry, valid or not: error results for the headers that depend on it
    while it is bad, one corrected report, repair within the window. The
    content counts only for the banks in which the entry is valid."""
    rng = seeded(f"tcam_upset_every_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    # Some entries invalid in both banks
    for entry in rng.sample(range(ENTRIES), ENTRIES // 4):
        await bench.replace(entry, random_entry(rng))

    windows = {}
    for entry in range(ENTRIES):
        for bank in (None, 0, 1):
            width = CONTENT_W + CONTENT_CHECK_W if bank is None else BITS_W + BITS_CHECK_W
            bit = rng.randrange(width)
            upset = {}
            bench.errors.clear()

            def hit(now, entry=entry, bank=bank, bit=bit):
                upset["cycle"] = now
                bench.flip(entry, bank, [bit])

            seen = await watch(bench, rng, REPAIR_WINDOW + 4, events={rng.randrange(4): hit})
            fixed = [e for e in bench.errors if e["correctable"]]
            assert len(bench.errors) == 1 and len(fixed) == 1, \
                f"entry {entry} part {bank} bit {bit}: {bench.errors}"
            assert fixed[0]["address"] == entry and fixed[0]["corrected_count"] == 1
            window = fixed[0]["cycle"] - upset["cycle"]
            assert 0 < window <= REPAIR_WINDOW, f"entry {entry} repaired after {window}"
            windows[window] = windows.get(window, 0) + 1
            span = (upset["cycle"], fixed[0]["cycle"] - 1)
            banks = valid_banks(bench, entry) if bank is None else (bank,)
            check_errors(seen, {b: [span] for b in banks})
    bench.check_tables()
    dut._log.info(f"single-bit upsets of {sum(windows.values())} records corrected by the "
                  f"start of cycle t + {min(windows)} to t + {max(windows)}, limit "
                  f"t + {REPAIR_WINDOW}; upsets by cycles to correction "
                  f"{dict(sorted(windows.items()))}")


@cocotb.test()
async def poisoned_until_rewrite(dut):
    """An even-weight content upset is found by the sweep and poisons the
    entry until the engine rewrites its content, with error results in the
    banks where the entry is valid. Poisoned bank bits written since the
    resync are reported to the engine and cleared by a resync from the clean
    bank."""
    rng = seeded(f"tcam_poison_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)

    entry = ENTRIES - 2
    upset = {}

    def hit(now):
        upset["cycle"] = now
        bench.flip(entry, None, odd_flips(rng, CONTENT_W, CONTENT_CHECK_W, 2))

    seen = await watch(bench, rng, SWEEP_REPORT + 2, events={1: hit})
    found = [e for e in bench.errors if e["uncorrectable"]]
    assert len(found) == 1 and len(bench.errors) == 1, bench.errors
    assert found[0]["address"] == entry and found[0]["uncorrectable_count"] == 1
    delay = found[0]["cycle"] - upset["cycle"]
    assert delay <= SWEEP_REPORT
    dut._log.info(f"even-weight upset found after {delay} cycles")
    marked = found[0]["cycle"]
    banks = valid_banks(bench, entry)
    check_errors([h for h in seen if h["cycle"] >= marked], {b: [(marked, 10**9)] for b in banks})
    for _ in range(3 * SWEEP_PERIOD):
        await bench.tick()
    seen = await watch(bench, rng, 100)
    check_errors(seen, {b: [(0, 10**9)] for b in banks})
    assert len(bench.errors) == 1, f"poisoned entry reported again: {bench.errors}"

    # Content poison is not a bank-bit error, so the engine can rewrite it
    response = await bench.read(entry)
    assert response["uncorrectable"] == 0
    await bench.replace(entry, random_entry(rng, L3_IPV4))
    seen = await watch(bench, rng, 200)
    check_errors(seen, {})

    # A three-bit upset in the shadow bank bits: poisoned by the repair port,
    # refused to the engine, cleared by the resync
    bench.errors.clear()
    bench.set_shadow(1)
    entry = 3
    bits = uncorrectable_triple(rng, bench, entry, 1, BITS_W, BITS_CHECK_W)
    upset = {}

    def hit3(now):
        upset["cycle"] = now
        bench.flip(entry, 1, bits)

    seen = await watch(bench, rng, 40, events={1: hit3})
    found = [e for e in bench.errors if e["uncorrectable"]]
    assert len(found) == 1 and found[0]["address"] == entry, bench.errors
    assert found[0]["cycle"] - upset["cycle"] <= REPAIR_WINDOW
    check_errors(seen, {1: [(upset["cycle"], 10**9)]})
    response = await bench.read(entry)
    assert response["uncorrectable"] == 0b10
    await bench.resync()
    response = await bench.read(entry)
    assert response["uncorrectable"] == 0
    seen = await watch(bench, rng, 100)
    check_errors(seen, {})
    bench.check_tables()


@cocotb.test()
async def restore_from_other_bank(dut):
    """Bank bits unwritten since the resync are restored from the other
    bank: a three-bit upset found by the repair port and an even-weight
    upset found by the sweep. A resync leaves an unwritten shadow record
    alone, so an active record poisoned while the repair waits is restored
    from it afterwards."""
    rng = seeded(f"tcam_restore_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    bench.set_shadow(1)
    await bench.resync()
    assert not bench.errors, bench.errors

    # Three flips that the code reports as uncorrectable, in the shadow bank
    entry = 5 % ENTRIES
    bits = uncorrectable_triple(rng, bench, entry, 1, BITS_W, BITS_CHECK_W)
    upset = {}

    def hit(now):
        upset["cycle"] = now
        bench.flip(entry, 1, bits)

    seen = await watch(bench, rng, 40, events={1: hit})
    fixed = [e for e in bench.errors if e["correctable"]]
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    assert fixed[0]["address"] == entry
    assert 0 < fixed[0]["cycle"] - upset["cycle"] <= REPAIR_WINDOW
    check_errors(seen, {1: [(upset["cycle"], fixed[0]["cycle"] - 1)]})
    response = await bench.read(entry)
    assert response["uncorrectable"] == 0
    bench.check_tables()

    # Two flips in the active bank, found by the sweep
    bench.errors.clear()
    entry = ENTRIES - 3
    bench.flip(entry, 0, odd_flips(rng, BITS_W, BITS_CHECK_W, 2))
    for _ in range(SWEEP_REPORT + 2):
        await bench.tick()
    fixed = [e for e in bench.errors if e["correctable"]]
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    assert fixed[0]["address"] == entry
    bench.check_tables()

    # A resync while the active record is bad keeps the clean shadow record
    bench.errors.clear()
    entry = 7 % ENTRIES
    dut.epoch_unit_resync_busy.value = 1
    bench.flip(entry, 0, uncorrectable_triple(rng, bench, entry, 0, BITS_W, BITS_CHECK_W))
    for _ in range(10):
        await bench.tick()
    await bench.resync()
    assert bench.stored(entry, 1) == bench.expected(entry, 1)
    for _ in range(10):
        await bench.tick()
    assert not bench.errors, bench.errors
    dut.epoch_unit_resync_busy.value = 0
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    fixed = [e for e in bench.errors if e["correctable"]]
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    assert fixed[0]["address"] == entry
    bench.check_tables()


async def read_at_phase(bench, entry, bank, flips, phase):
    """Flip bits of one bank in the cycle of an engine read that starts
    when the repair port is in the given phase."""
    while int(bench.dut.phase_q.value) != phase:
        await bench.tick()
    bench.flip(entry, bank, flips)
    return await bench.read(entry, wait_max=READ_WAIT)


@cocotb.test()
async def read_waits_for_repair(dut):
    """An engine read of bank bits that decode as uncorrectable and carry no
    mark waits for the repair port, from every phase of the port. Bits
    unwritten since the resync are restored from the other bank and
    answered clean after one corrected error. Bits written since are marked
    and counted, then answered uncorrectable in their bank only. A single-bit
    error is answered corrected in the next cycle."""
    rng = seeded(f"tcam_read_wait_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    bench.set_shadow(1)
    await bench.resync()
    assert not bench.errors, bench.errors
    waits = []

    # Two flips, restored from the other bank
    for phase in range(4):
        for bank in (0, 1):
            bench.errors.clear()
            entry = rng.randrange(ENTRIES)
            flips = odd_flips(rng, BITS_W, BITS_CHECK_W, 2)
            response = await read_at_phase(bench, entry, bank, flips, phase)
            what = f"entry {entry} bank {bank} phase {phase}"
            assert response["uncorrectable"] == 0, f"{what}: {response}"
            for other in (0, 1):
                assert TCAM_BANK_BITS.unpack(response[f"bank{other}"]) == \
                    bench.bits[entry][other], f"{what}: {response}"
            fixed = [e for e in bench.errors if e["correctable"]]
            assert len(fixed) == 1 and len(bench.errors) == 1, f"{what}: {bench.errors}"
            assert fixed[0]["address"] == entry and fixed[0]["cycle"] < response["cycle"]
            waits.append(response["waited"])
            bench.check_tables()

    # Two flips in bits written since the resync, marked
    for phase in range(4):
        for bank in (0, 1):
            entry = rng.randrange(ENTRIES)
            new_bits = dict(bench.bits[entry][1])
            new_bits["counter_gen"] ^= 1
            await bench.write(entry, bits=new_bits)
            bench.errors.clear()
            flips = odd_flips(rng, BITS_W, BITS_CHECK_W, 2)
            response = await read_at_phase(bench, entry, bank, flips, phase)
            what = f"written entry {entry} bank {bank} phase {phase}"
            assert response["uncorrectable"] == 1 << bank, f"{what}: {response}"
            found = [e for e in bench.errors if e["uncorrectable"]]
            assert len(found) == 1 and len(bench.errors) == 1, f"{what}: {bench.errors}"
            assert found[0]["address"] == entry and found[0]["uncorrectable_count"] == 1
            assert found[0]["cycle"] < response["cycle"]
            waits.append(response["waited"])

            # The resync copies the clean active bits over marked shadow bits,
            # and a poisoned active bank keeps its mark until written
            await bench.resync()
            if bank == 0:
                bench.set_shadow(0)
                await bench.write(entry, bits=bench.bits[entry][1])
                bench.set_shadow(1)
                await bench.resync()
            response = await bench.read(entry)
            assert response["uncorrectable"] == 0, f"{what}, rewritten: {response}"
            bench.check_tables()
    assert max(waits) > 0, "no read waited"

    # One flip, answered corrected at once
    for phase in range(4):
        for bank in (0, 1):
            bench.errors.clear()
            entry = rng.randrange(ENTRIES)
            flips = [rng.randrange(BITS_W + BITS_CHECK_W)]
            response = await read_at_phase(bench, entry, bank, flips, phase)
            what = f"single flip, entry {entry} bank {bank} phase {phase}"
            assert response["waited"] == 0 and response["uncorrectable"] == 0, \
                f"{what}: {response}"
            for other in (0, 1):
                assert TCAM_BANK_BITS.unpack(response[f"bank{other}"]) == \
                    bench.bits[entry][other], f"{what}: {response}"
            for _ in range(REPAIR_WINDOW):
                await bench.tick()
            assert [e["correctable"] for e in bench.errors] == [1], f"{what}: {bench.errors}"
            bench.check_tables()
    dut._log.info(f"reads of uncorrectable bits without a mark answered after "
                  f"{min(waits)} to {max(waits)} cycles of wait, limit {READ_WAIT}; "
                  f"reads by wait {dict(sorted((w, waits.count(w)) for w in set(waits)))}")


@cocotb.test()
async def sweep_period(dut):
    """Even-weight upsets in several entries at once: each is found within
    the sweep period, spaced by the sweep order. The finds give the cycle in
    which the sweep would report each other entry, and fresh entries are
    then upset 0 to 7 cycles before it. The small offsets miss the sweep
    and wait a whole pass, which is the worst case."""
    rng = seeded(f"tcam_sweep_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    for _ in range(rng.randrange(SWEEP_PERIOD)):
        await bench.tick()

    targets = sorted(rng.sample(range(ENTRIES), 4))
    assert not bench.errors, bench.errors
    start = bench.cycle
    for entry in targets:
        bench.flip(entry, rng.choice([None, 0, 1]),
                   odd_flips(rng, BITS_W, BITS_CHECK_W, 2))
    for _ in range(SWEEP_REPORT + 2):
        await bench.tick()
    finds = []
    for entry in targets:
        found = [e for e in bench.errors if e["address"] == entry and e["uncorrectable"]]
        assert len(found) == 1, f"entry {entry}: {bench.errors}"
        assert found[0]["cycle"] - start <= SWEEP_REPORT
        finds.append((entry, found[0]["cycle"]))
    assert len(bench.errors) == len(targets)
    for entry, cycle in finds[1:]:
        spacing = (cycle - finds[0][1]) % SWEEP_PERIOD
        assert spacing == 4 * ((entry - finds[0][0]) % ENTRIES), finds
    dut._log.info(f"finds {[(e, c - start) for e, c in finds]}")
    delays = [c - start for _, c in finds]

    # Report cycle of any entry, from the first find and the sweep order
    anchor_entry, anchor_cycle = finds[0]

    def report_cycle(entry, earliest):
        cycle = anchor_cycle + 4 * ((entry - anchor_entry) % ENTRIES)
        return cycle - ((cycle - earliest) // SWEEP_PERIOD) * SWEEP_PERIOD

    # Offsets 0 to 7 in each part of an entry, as far as the fresh entries go
    parts = (None, 0, 1)
    pairs = [(i % 8, parts[(i // 8 + i) % 3]) for i in range(24)]
    fresh = [entry for entry in range(ENTRIES) if entry not in targets]
    rng.shuffle(fresh)
    plan = []
    earliest = bench.cycle + 1
    for entry, (offset, part) in zip(fresh, pairs):
        plan.append({"entry": entry, "offset": offset, "part": part,
                     "at": report_cycle(entry, earliest + offset) - offset,
                     "bits": odd_flips(rng, BITS_W, BITS_CHECK_W, 2)})
    bench.errors.clear()
    last = max(upset["at"] for upset in plan)
    while bench.cycle <= last + SWEEP_REPORT + 2:
        for upset in plan:
            if upset["at"] == bench.cycle:
                bench.flip(upset["entry"], upset["part"], upset["bits"])
        await bench.tick()

    for upset in plan:
        found = [e for e in bench.errors if e["address"] == upset["entry"] and e["uncorrectable"]]
        assert len(found) == 1, f"upset {upset}: {bench.errors}"
        upset["delay"] = found[0]["cycle"] - upset["at"]
        assert upset["delay"] in (upset["offset"], upset["offset"] + SWEEP_PERIOD), \
            f"upset {upset} found off the sweep order"
    assert len(bench.errors) == len(plan), bench.errors

    # The sweep catches every upset from one offset on, in every part
    missed = [upset["offset"] for upset in plan if upset["delay"] > upset["offset"]]
    caught = [upset["offset"] for upset in plan if upset["delay"] == upset["offset"]]
    assert missed and caught and max(missed) < min(caught), \
        f"offsets missed {sorted(missed)}, caught {sorted(caught)}"
    delays += [upset["delay"] for upset in plan]
    worst = max(delays)
    dut._log.info(f"upsets up to {max(missed)} cycles before the sweep's report missed it, "
                  f"from {min(caught)} on caught; worst {worst} cycles over "
                  f"{len(delays)} upsets, limit {SWEEP_REPORT}")
    assert worst <= SWEEP_REPORT, f"even-weight upset found after {worst} cycles"


@cocotb.test()
async def no_repair_while_resync_busy(dut):
    """While a resync runs the entry stays bad and unreported, and it is
    repaired within the window once the resync ends."""
    rng = seeded(f"tcam_busy_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    marks = {}
    entry = ENTRIES // 2

    def begin(now):
        dut.epoch_unit_resync_busy.value = 1
        marks["upset"] = now
        bench.flip(entry, 0, [1])

    def end(now):
        dut.epoch_unit_resync_busy.value = 0
        marks["end"] = now

    seen = await watch(bench, rng, 80, events={1: begin, 60: end})
    fixed = [e for e in bench.errors if e["correctable"]]
    assert len(fixed) == 1 and len(bench.errors) == 1, bench.errors
    assert fixed[0]["address"] == entry
    assert marks["end"] < fixed[0]["cycle"] <= marks["end"] + REPAIR_WINDOW
    check_errors(seen, {0: [(marks["upset"], fixed[0]["cycle"] - 1)]})
    bench.check_tables()


@cocotb.test()
async def dropped_write_back(dut):
    """An engine write of the entry between the repair read and the
    write-back drops the write-back, so the engine's word survives."""
    rng = seeded(f"tcam_dropped_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    bench.set_shadow(1)

    drops = 0
    for delay in range(1, REPAIR_WINDOW):
        entry = rng.randrange(ENTRIES)
        bench.errors.clear()
        new_bits = dict(bench.bits[entry][1])
        new_bits["action_col"] ^= 1
        state = {}

        def upset(now, entry=entry):
            state["upset"] = now
            bench.flip(entry, 1, [0])

        def engine(now, entry=entry, new_bits=new_bits):
            bench.drive_write(entry, bits=new_bits)

        def quiet(now):
            dut.engine_tcam_wr.value = 0

        await watch(bench, rng, 2 * REPAIR_WINDOW, events={1: upset, 1 + delay: engine,
                                                            2 + delay: quiet})
        # Either the repair landed first (one report) or it was dropped
        # (none). Both leave the engine's word.
        assert len(bench.errors) <= 1, bench.errors
        drops += not bench.errors
        bench.check_tables()
    assert drops > 0, "no engine write fell between a repair read and its write-back"


@cocotb.test()
async def coincident_errors(dut):
    """Errors found in one entry in the same cycle are all counted."""
    rng = seeded(f"tcam_coincident_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)

    # Three single-bit upsets in one entry
    entry = 1
    bench.flip(entry, None, [rng.randrange(CONTENT_W + CONTENT_CHECK_W)])
    bench.flip(entry, 0, [rng.randrange(BITS_W + BITS_CHECK_W)])
    bench.flip(entry, 1, [rng.randrange(BITS_W + BITS_CHECK_W)])
    for _ in range(2 * REPAIR_WINDOW):
        await bench.tick()
    assert len(bench.errors) == 1, bench.errors
    report = bench.errors[0]
    assert report["correctable"] and report["corrected_count"] == 3
    assert not report["uncorrectable"] and report["uncorrectable_count"] == 0
    bench.check_tables()

    # A single content upset and a two-bit upset of bank bits, found together
    bench.errors.clear()
    entry = ENTRIES - 1
    bench.flip(entry, None, [5])
    bench.flip(entry, 1, odd_flips(rng, BITS_W, BITS_CHECK_W, 2))
    for _ in range(2 * REPAIR_WINDOW):
        await bench.tick()
    assert len(bench.errors) == 1, bench.errors
    report = bench.errors[0]
    assert report["correctable"] and report["corrected_count"] == 1
    assert report["uncorrectable"] and report["uncorrectable_count"] == 1
    assert report["address"] == entry


@cocotb.test()
async def data_bit_injection(dut):
    """ERR_INJECT with the data bit: a flip of the valid bit of a deny entry's
    bank bits gives error results until the repair, then the hit."""
    rng = seeded(f"tcam_data_inject_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)

    # A catch-all IPv4 entry at the best priority, valid in both banks
    entry = ENTRIES // 3
    bench.set_shadow(0)
    await bench.replace(entry, {"l3": L3_IPV4, "prio": 0, "value": 0, "mask": 0},
                        bits={"valid": 1, "action_col": 1, "counter_gen": 0})
    bench.set_shadow(1)
    await bench.resync()
    bench.set_shadow(0)
    bench.errors.clear()

    # Rewrite bank 0's bits with the valid bit flipped on the way in
    bits = {"valid": 1, "action_col": 1, "counter_gen": 0}
    state = {}

    def inject(now):
        state["write"] = now
        bench.drive_write(entry, bits=bits, inject=1 << VALID_BIT, inject_data=1)

    def quiet(now):
        state["done"] = int(dut.tcam_regs_inject_done.value)
        dut.engine_tcam_wr.value = 0
        dut.regs_unit_inject.value = 0

    seen = await watch(bench, rng, 30, events={1: inject, 2: quiet}, banks=(0,))
    fixed = [e for e in bench.errors if e["correctable"]]
    assert len(fixed) == 1 and fixed[0]["address"] == entry, bench.errors
    assert fixed[0]["cycle"] - (state["write"] + 1) <= REPAIR_WINDOW
    check_errors(seen, {0: [(state["write"] + 1, fixed[0]["cycle"] - 1)]})
    bench.check_tables()

    # Content data flip: bit 0 of the mask field
    bench.errors.clear()
    entry = 5
    content = random_entry(rng, L3_IPV6)
    await bench.replace(entry, content, inject=0x01, inject_data=1)
    data, check = bench.stored(entry, None)
    assert data == TCAM_CONTENT.pack(**content) ^ 1
    assert check == secded_check(TCAM_CONTENT.pack(**content), CONTENT_W)
    for _ in range(2 * REPAIR_WINDOW):
        await bench.tick()
    assert [e["address"] for e in bench.errors if e["correctable"]] == [entry], bench.errors
    bench.check_tables()

# ============================================================================
# Written flag tests
# ============================================================================

# Value of each copy of a written flag for an entry written since the resync
FLAG_COPIES = {"written_q": 1, "unwritten_q": 0}


def upset_flag(bench, copy, entry):
    """Flip one copy of an entry's written flag to say unwritten."""
    handle = getattr(bench.dut, copy)
    assert (int(handle.value) >> entry) & 1 == FLAG_COPIES[copy], f"{copy} {entry}"
    bench.deposit(handle, 1 << entry)


def bits_marked(bench, entry, bank):
    return (int(bench.dut.bits_poisoned_q.value) >> (entry * 2 + bank)) & 1


async def flag_upset(dut, copy):
    """An upset clears one copy of the written flag of two entries after
    their shadow bits are written. The repair then poisons uncorrectable
    bits of one of them rather than restoring the older bits of the other
    bank, and the resync still copies the other one, so that a repair after
    it restores the new bits."""
    rng = seeded(f"tcam_flag_{copy}_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    bench.set_shadow(1)
    await bench.resync()
    bench.check_tables()

    # New bits for two entries of bank 1, then an upset of one flag copy each
    poisoned, copied = 3 % ENTRIES, ENTRIES - 2
    for entry in (poisoned, copied):
        old = bench.bits[entry][1]
        await bench.write(entry, bits={"valid": old["valid"], "action_col": 1 - old["action_col"],
                                       "counter_gen": 1 - old["counter_gen"]})
    for entry in (poisoned, copied):
        upset_flag(bench, copy, entry)
    await bench.tick()
    bench.errors.clear()

    # Uncorrectable new bits, which bank 0 holds older
    older = bench.expected(poisoned, 0)
    bench.flip(poisoned, 1, uncorrectable_triple(rng, bench, poisoned, 1, BITS_W, BITS_CHECK_W))
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    found = [e for e in bench.errors if e["uncorrectable"] and e["address"] == poisoned]
    assert len(found) == 1 and len(bench.errors) == 1, f"{copy}: {bench.errors}"
    assert bench.stored(poisoned, 1) != older
    assert bits_marked(bench, poisoned, 1) == 1

    # Commit and resync: the other entry's bits are copied
    bench.set_shadow(0)
    await bench.resync()
    assert bench.stored(copied, 0) == bench.expected(copied, 0), f"{copy}: bits not copied"

    # Uncorrectable bits after the resync are restored with the new value
    bench.errors.clear()
    bench.flip(copied, 0, uncorrectable_triple(rng, bench, copied, 0, BITS_W, BITS_CHECK_W))
    for _ in range(REPAIR_WINDOW + 4):
        await bench.tick()
    fixed = [e for e in bench.errors if e["correctable"] and e["address"] == copied]
    assert len(fixed) == 1 and len(bench.errors) == 1, f"{copy}: {bench.errors}"
    assert bench.stored(copied, 0) == bench.expected(copied, 0)


@cocotb.test()
async def written_flag_upset(dut):
    """Upset of the written copy of the flags"""
    await flag_upset(dut, "written_q")


@cocotb.test()
async def unwritten_flag_upset(dut):
    """Upset of the inverted copy of the flags"""
    await flag_upset(dut, "unwritten_q")

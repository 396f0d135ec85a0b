# ============================================================================
# tcam_tests.py : overflow TCAM match, minimum and engine port tests
# ============================================================================

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from records import (ERR_INJECT, ERR_REPORT, HDR_FIELDS, L3_IPV4, L3_IPV6, L3_NONE, PIPE_TAG,
                     TBL_TCAM, TCAM_BANK_BITS, TCAM_CONTENT, TCAM_RSP, TCAM_RULE_BASE, TCAM_WR,
                     WINNER, random_fields, reset, seeded, tcam_key)

ENTRIES = int(os.environ.get("DACL_TCAM_ENTRIES", "64"))
LATENCY = 12
KEY_W = 312
PRIO_MAX = (1 << 14) - 1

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
        dut.epoch_unit_shadow_bank.value = self.shadow
        dut.regs_unit_inject.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await reset(dut)
        await FallingEdge(dut.clk)

    async def tick(self):
        await FallingEdge(self.dut.clk)
        report = ERR_REPORT.unpack(self.dut.tcam_regs_err.value)
        if report["correctable"] or report["uncorrectable"]:
            self.errors.append(report)

    def set_shadow(self, bank):
        self.shadow = bank
        self.dut.epoch_unit_shadow_bank.value = bank

    # ------------------------------------------------------------------------
    # Engine port
    # ------------------------------------------------------------------------

    def drive_write(self, entry, content=None, bits=None, inject=None):
        """Present one engine write for the coming edge and update the model."""
        dut = self.dut
        dut.engine_tcam_wr.value = TCAM_WR.pack(
            content_wr=int(content is not None), bank_wr=int(bits is not None), entry=entry,
            content=TCAM_CONTENT.pack(**content) if content else 0,
            bank_bits=TCAM_BANK_BITS.pack(**bits) if bits else 0)
        if inject is not None:
            dut.regs_unit_inject.value = ERR_INJECT.pack(armed=1, table_id=TBL_TCAM,
                                                         flip_mask=inject)
        if content is not None:
            self.content[entry] = dict(content)
        if bits is not None:
            self.bits[entry][self.shadow] = dict(bits)

    async def write(self, entry, content=None, bits=None, inject=None):
        self.drive_write(entry, content, bits, inject)
        done = None
        if inject is not None:
            await Timer(1, unit="ps")
            done = int(self.dut.tcam_regs_inject_done.value)
        await self.tick()
        self.dut.engine_tcam_wr.value = 0
        self.dut.regs_unit_inject.value = 0
        return done

    async def replace(self, entry, content, bits=None, inject=None):
        """Invalidate an entry in both banks, then rewrite its content."""
        shadow = self.shadow
        for bank in (1 - shadow, shadow):
            self.set_shadow(bank)
            await self.write(entry, bits={"valid": 0, "action_col": 0, "counter_gen": 0})
        return await self.write(entry, content=content, bits=bits, inject=inject)

    async def read(self, entry):
        dut = self.dut
        dut.engine_tcam_rd_en.value = 1
        dut.engine_tcam_rd_entry.value = entry
        await self.tick()
        dut.engine_tcam_rd_en.value = 0
        response = TCAM_RSP.unpack(dut.tcam_engine_rsp.value)
        assert response["valid"] == 1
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
    # Reference search
    # ------------------------------------------------------------------------

    def winner(self, fields, bank, poisoned=()):
        key = tcam_key(fields)
        best = None
        error = 0
        for entry in range(ENTRIES):
            content = self.content[entry]
            if fields["l3"] == L3_NONE or content["l3"] != fields["l3"]:
                continue
            if (key & content["mask"]) != (content["value"] & content["mask"]):
                continue
            if entry in poisoned:
                error = 1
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

    async def stream(self, rng, count, make_fields, stall_rate=0.3, banks=(0, 1), poisoned=(),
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
                           "winner": self.winner(fields, bank, poisoned)}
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


@cocotb.test()
async def error_injection(dut):
    """Check-bit flips: single corrected by the sweep, double poisons the entry."""
    rng = seeded(f"tcam_errors_{ENTRIES}")
    bench = Bench(dut)
    await bench.start()
    await load_random(bench, rng)
    sweep = 2 * ENTRIES + 8

    entry = 1
    content = dict(bench.content[entry])
    done = await bench.replace(entry, content, inject=0x01)
    assert done == 1
    for _ in range(sweep):
        await bench.tick()
    assert [e["address"] for e in bench.errors if e["correctable"]] == [entry], bench.errors
    assert not [e for e in bench.errors if e["uncorrectable"]]
    bench.errors.clear()
    for _ in range(sweep):
        await bench.tick()
    assert not bench.errors, f"repaired entry reported again: {bench.errors}"

    # Bank-bit flip through a bank write
    entry = 2
    done = await bench.write(entry, bits=dict(bench.bits[entry][bench.shadow]), inject=0x02)
    assert done == 1
    for _ in range(sweep):
        await bench.tick()
    assert [e["address"] for e in bench.errors if e["correctable"]] == [entry], bench.errors
    bench.errors.clear()

    # Double flip poisons: read reports it, a matching header gets the error flag
    entry = ENTRIES - 2
    content = {"l3": L3_IPV6, "prio": 1, "value": 0, "mask": 0}
    await bench.replace(entry, content, bits={"valid": 1, "action_col": 0, "counter_gen": 1},
                        inject=0x03)
    for _ in range(sweep):
        await bench.tick()
    assert [e["address"] for e in bench.errors if e["uncorrectable"]] == [entry], bench.errors
    response = await bench.read(entry)
    assert response["uncorrectable"] == 1
    await bench.stream(rng, 200, lambda r: random_fields(r), poisoned=(entry,), stall_rate=0.2)

    # A fresh content write clears the mark
    await bench.replace(entry, random_entry(rng, L3_IPV4))
    response = await bench.read(entry)
    assert response["uncorrectable"] == 0
    await bench.stream(rng, 200, lambda r: header_near(bench, r), stall_rate=0.2)

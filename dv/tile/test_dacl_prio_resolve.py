# ============================================================================
# test_dacl_prio_resolve.py : priority resolver against a linear search
# ============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from dacl_structs import (DEFAULT_RULE_ID, ERR_INJECT, ERR_REPORT, L3_IPV4, L3_IPV6, L3_NONE,
                          PIPE_TAG, PROFILE_DISABLED, PROFILE_IPV4, PROFILE_IPV6, RECORD_RD,
                          RECORD_RSP, RECORD_WR, SLOT_RECORD, SLOTS, TBL_SLOT_RECORD,
                          TCAM_RULE_BASE, WINNER)

NUM_TILES = int(os.environ.get("DACL_NUM_TILES", "6"))
STAGES = 9          # p11 input, then p12 to p19
TCAM_STAGE = 5      # p16
GANG = 3


# ==========================================================================
# Reference model
# ==========================================================================

def expected_winner(records, profile, slot):
    """Linear search over every tile slot and the TCAM winner."""
    bank = slot["epoch"] & 1
    l3 = slot["l3"]
    vectors = slot["vectors"]
    best = None
    error = False
    feeds = [False] * NUM_TILES
    for tile in range(NUM_TILES):
        kind = profile[bank][tile]
        match = 0
        if kind == PROFILE_IPV4 and l3 == L3_IPV4:
            match = vectors[tile]
            feeds[tile] = True
        elif (tile % GANG == 0 and tile + GANG <= NUM_TILES and kind == PROFILE_IPV6
              and l3 == L3_IPV6):
            match = vectors[tile] & vectors[tile + 1] & vectors[tile + 2]
            feeds[tile] = feeds[tile + 1] = feeds[tile + 2] = True
        for s in range(SLOTS):
            if not (match >> s) & 1:
                continue
            record = records[bank][tile][s]
            if not record["valid"]:
                continue
            key = (record["prio"], tile * SLOTS + s)
            if best is None or key < best[0]:
                best = (key, record["action_col"], record["counter_gen"])
    for tile in range(NUM_TILES):
        if feeds[tile] and slot["errors"][tile]:
            error = True
    tcam = slot["tcam"]
    if tcam["error"]:
        error = True
    if tcam["hit"]:
        key = (tcam["prio"], tcam["rule_id"])
        if best is None or key < best[0]:
            best = (key, tcam["action_col"], tcam["counter_gen"])
    if error:
        return {"hit": 0, "error": 1, "rule_id": DEFAULT_RULE_ID, "prio": 0, "action_col": 0,
                "counter_gen": 0}
    if best is None:
        return {"hit": 0, "error": 0, "rule_id": DEFAULT_RULE_ID, "prio": 0, "action_col": 0,
                "counter_gen": 0}
    (prio, rule_id), action_col, counter_gen = best
    return {"hit": 1, "error": 0, "rule_id": rule_id, "prio": prio, "action_col": action_col,
            "counter_gen": counter_gen}


# ==========================================================================
# Bench
# ==========================================================================

class ResolveBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.records = [[[SLOT_RECORD.unpack(0) for _ in range(SLOTS)] for _ in range(NUM_TILES)]
                        for _ in range(2)]
        self.profile = [[PROFILE_IPV4] * NUM_TILES for _ in range(2)]
        self.stages = [self.empty_slot() for _ in range(STAGES)]
        self.failures = []
        self.reports = []
        self.inject_done = 0
        self.read_expect = None
        self.headers_checked = 0
        self.hits = {"tile": 0, "tcam": 0, "miss": 0, "error": 0}
        self.cycle_count = 0

        self.active_bank = 0
        self.header_prob = 0.0
        self.stall_prob = 0.0
        self.write_prob = 0.0
        self.read_prob = 0.0
        self.resync_prob = 0.0
        self.prio_limit = 16
        self.error_prob = 0.0
        self.inject = 0
        self.write_override = None

    @staticmethod
    def empty_slot():
        return {"kind": "empty", "tag": 0, "epoch": 0, "l3": L3_NONE, "vectors": [0] * NUM_TILES,
                "errors": [0] * NUM_TILES, "tcam": WINNER.unpack(0), "expect": None}

    def fail(self, message):
        if len(self.failures) < 20:
            self.dut._log.error(message)
        self.failures.append(message)

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.pipe_en.value = 0
        dut.tile_resolve_vector_p11.value = 0
        dut.tile_resolve_error_p11.value = 0
        dut.tile_resolve_tag_p11.value = 0
        dut.engine_unit_profile.value = 0
        dut.tcam_resolve_winner_p16.value = 0
        dut.engine_resolve_record_wr.value = 0
        dut.engine_resolve_record_rd.value = 0
        dut.epoch_unit_resync.value = 0
        dut.epoch_unit_shadow_bank.value = 1
        dut.regs_unit_inject.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # ----------------------------------------------------------------------
    # Stimulus
    # ----------------------------------------------------------------------

    def random_record(self):
        rng = self.rng
        prio = rng.randrange(self.prio_limit) if rng.random() < 0.9 else rng.randrange(1 << 14)
        return {"valid": int(rng.random() < 0.7), "stale": rng.randrange(2), "prio": prio,
                "action_col": rng.randrange(2), "counter_gen": rng.randrange(2)}

    def random_vector(self):
        density = self.rng.choice([0.0, 0.01, 0.05, 0.3, 0.7, 1.0])
        if density in (0.0, 1.0):
            return (1 << SLOTS) - 1 if density else 0
        value = 0
        for s in range(SLOTS):
            if self.rng.random() < density:
                value |= 1 << s
        return value

    def new_slot(self):
        rng = self.rng
        if rng.random() >= self.header_prob:
            slot = self.empty_slot()
            if rng.random() < 0.3:
                slot["kind"] = "maint"
                slot["tag"] = PIPE_TAG.pack(maint_valid=1, epoch=self.active_bank)
            return slot
        epoch = (rng.randrange(128) << 1) | self.active_bank
        l3 = rng.choice([L3_NONE, L3_IPV4, L3_IPV4, L3_IPV6, L3_IPV6])
        tcam_hit = int(rng.random() < 0.4)
        tcam = {"hit": tcam_hit, "error": int(rng.random() < self.error_prob),
                "rule_id": TCAM_RULE_BASE + rng.randrange(64),
                "prio": rng.randrange(self.prio_limit) if rng.random() < 0.9 else rng.randrange(1 << 14),
                "action_col": rng.randrange(2), "counter_gen": rng.randrange(2)}
        slot = {"kind": "hdr", "epoch": epoch, "l3": l3,
                "tag": PIPE_TAG.pack(hdr_valid=1, epoch=epoch, l3=l3,
                                     frame_len=rng.randrange(1 << 16)),
                "vectors": [self.random_vector() for _ in range(NUM_TILES)],
                "errors": [int(rng.random() < self.error_prob) for _ in range(NUM_TILES)],
                "tcam": tcam}
        slot["expect"] = expected_winner(self.records, self.profile, slot)
        return slot

    def drive_profile(self):
        value = 0
        for bank in range(2):
            for tile in range(NUM_TILES):
                value |= self.profile[bank][tile] << (2 * (bank * NUM_TILES + tile))
        self.dut.engine_unit_profile.value = value

    def drive_slot(self, slot):
        dut = self.dut
        vectors = 0
        errors = 0
        for tile in range(NUM_TILES):
            vectors |= slot["vectors"][tile] << (tile * SLOTS)
            errors |= slot["errors"][tile] << tile
        dut.tile_resolve_vector_p11.value = vectors
        dut.tile_resolve_error_p11.value = errors
        dut.tile_resolve_tag_p11.value = slot["tag"]

    # ----------------------------------------------------------------------
    # One clock cycle
    # ----------------------------------------------------------------------

    def check_outputs(self):
        dut = self.dut
        slot = self.stages[STAGES - 1]
        tag = int(dut.resolve_action_tag_p19.value)
        if tag != slot["tag"]:
            self.fail(f"p19 tag {PIPE_TAG.unpack(tag)} expected {PIPE_TAG.unpack(slot['tag'])}")
        if slot["kind"] == "hdr" and not slot.get("checked"):
            winner = WINNER.unpack(dut.resolve_action_winner_p19.value)
            if winner != slot["expect"]:
                self.fail(f"winner {winner} expected {slot['expect']}")
            slot["checked"] = True
            self.headers_checked += 1
            expect = slot["expect"]
            if expect["error"]:
                self.hits["error"] += 1
            elif not expect["hit"]:
                self.hits["miss"] += 1
            elif expect["rule_id"] >= TCAM_RULE_BASE:
                self.hits["tcam"] += 1
            else:
                self.hits["tile"] += 1

        rsp = RECORD_RSP.unpack(dut.resolve_engine_record_rsp.value)
        if self.read_expect is None:
            if rsp["valid"]:
                self.fail("record response without a read")
        else:
            tile, slot_index, bank0, bank1, uncorrectable, corrupt = self.read_expect
            if not rsp["valid"]:
                self.fail("no record response")
            elif rsp["uncorrectable"] != uncorrectable:
                self.fail(f"record {tile}/{slot_index}: uncorrectable {rsp['uncorrectable']}")
            else:
                got = [SLOT_RECORD.unpack(rsp["bank0"]), SLOT_RECORD.unpack(rsp["bank1"])]
                for bank, want in ((0, bank0), (1, bank1)):
                    if bank in corrupt:
                        continue
                    if got[bank] != want:
                        self.fail(f"record {tile}/{slot_index} bank {bank}: {got[bank]} "
                                  f"expected {want}")

        report = ERR_REPORT.unpack(dut.resolve_regs_err.value)
        if report["correctable"] or report["uncorrectable"]:
            self.reports.append(report)
        if int(dut.resolve_regs_inject_done.value):
            self.inject_done += 1

    async def cycle(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle_count += 1
        self.check_outputs()

        pipe_en = int(rng.random() >= self.stall_prob)
        dut.pipe_en.value = pipe_en
        self.drive_slot(self.stages[0])
        tcam = self.stages[TCAM_STAGE]["tcam"]
        dut.tcam_resolve_winner_p16.value = WINNER.pack(**tcam)

        # Engine read sees the records before this cycle's write or resync
        shadow = 1 - self.active_bank
        self.read_expect = None
        read = {}
        if rng.random() < self.read_prob:
            tile = rng.randrange(NUM_TILES)
            slot_index = rng.randrange(SLOTS)
            read = {"rd_en": 1, "tile": tile, "slot": slot_index}
            self.read_expect = (tile, slot_index, dict(self.records[0][tile][slot_index]),
                                dict(self.records[1][tile][slot_index]), 0, ())
        dut.engine_resolve_record_rd.value = RECORD_RD.pack(**read)

        resync = int(rng.random() < self.resync_prob)
        write = {}
        if self.write_override is not None:
            write = self.write_override
            self.write_override = None
        elif not resync and rng.random() < self.write_prob:
            write = {"wr_en": 1, "tile": rng.randrange(NUM_TILES), "slot": rng.randrange(SLOTS),
                     "record": SLOT_RECORD.pack(**self.random_record())}
        dut.engine_resolve_record_wr.value = RECORD_WR.pack(**write)
        dut.epoch_unit_resync.value = resync
        dut.epoch_unit_shadow_bank.value = shadow
        dut.regs_unit_inject.value = self.inject

        if resync:
            self.records[shadow] = [[dict(r) for r in tile_records]
                                    for tile_records in self.records[self.active_bank]]
        if write:
            self.records[shadow][write["tile"]][write["slot"]] = SLOT_RECORD.unpack(write["record"])

        if pipe_en:
            self.stages = [self.new_slot()] + self.stages[:-1]

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def drain(self):
        header_prob, self.header_prob = self.header_prob, 0.0
        stall_prob, self.stall_prob = self.stall_prob, 0.0
        await self.run(STAGES + 4)
        self.header_prob, self.stall_prob = header_prob, stall_prob

    def random_profiles(self):
        choices = [PROFILE_IPV4, PROFILE_IPV6, PROFILE_DISABLED]
        for bank in range(2):
            for gang in range(0, NUM_TILES, GANG):
                members = range(gang, min(gang + GANG, NUM_TILES))
                if self.rng.random() < 0.5:
                    for tile in members:
                        self.profile[bank][tile] = PROFILE_IPV6
                else:
                    for tile in members:
                        self.profile[bank][tile] = self.rng.choice(choices)

    def finish(self, name):
        self.dut._log.info(f"{name}: {self.cycle_count} cycles, {self.headers_checked} headers,"
                           f" outcomes {self.hits}")
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())


# ==========================================================================
# Tests
# ==========================================================================

@cocotb.test()
async def random_lookups_against_linear_search(dut):
    """Random vectors, records, profiles, l3 and TCAM winners with stalls."""
    await start(dut)
    bench = ResolveBench(dut, seed=0x9E5)
    await bench.reset()
    bench.drive_profile()

    # Fill both banks through the shadow write port
    bench.write_prob = 1.0
    await bench.run(NUM_TILES * SLOTS)
    bench.active_bank = 1
    await bench.run(NUM_TILES * SLOTS)
    bench.active_bank = 0

    for phase in range(8):
        bench.random_profiles()
        bench.drive_profile()
        bench.prio_limit = [4, 64, 1 << 14, 16][phase % 4]
        bench.header_prob = [0.9, 0.5][phase % 2]
        bench.stall_prob = [0.0, 0.3, 0.5][phase % 3]
        bench.write_prob = 0.4
        bench.read_prob = 0.3
        bench.resync_prob = 0.01
        bench.error_prob = 0.0 if phase < 4 else 0.02
        await bench.run(800)
        await bench.drain()
        bench.active_bank ^= 1

    if bench.reports:
        bench.fail(f"unexpected error reports {bench.reports[:4]}")
    for outcome, count in bench.hits.items():
        if count < 50:
            bench.fail(f"only {count} results of kind {outcome}")
    bench.finish("random_lookups_against_linear_search")


@cocotb.test()
async def record_injection(dut):
    """Check-bit flips on record writes: corrected and flagged engine reads."""
    await start(dut)
    bench = ResolveBench(dut, seed=0x1A7)
    await bench.reset()
    bench.drive_profile()
    shadow = 1 - bench.active_bank
    cases = [(0x01, 0, "correctable"), (0x06, 0, "uncorrectable"), (0x20, 0, "correctable")]
    for index, (mask, _, kind) in enumerate(cases):
        tile = (2 * index + 1) % NUM_TILES
        slot_index = 17 + 40 * index
        record = {"valid": 1, "stale": 0, "prio": 100 + index, "action_col": 1, "counter_gen": 0}
        bench.inject = ERR_INJECT.pack(armed=1, table_id=TBL_SLOT_RECORD, flip_mask=mask)
        bench.write_override = {"wr_en": 1, "tile": tile, "slot": slot_index,
                                "record": SLOT_RECORD.pack(**record)}
        done_before = bench.inject_done
        await bench.run(3)
        bench.inject = 0
        await bench.run(3)
        if bench.inject_done != done_before + 1:
            bench.fail(f"mask {mask:#x}: inject_done pulses {bench.inject_done - done_before}")

        # A write after the disarm gets clean check bits
        clean_slot = slot_index + 1
        bench.write_override = {"wr_en": 1, "tile": tile, "slot": clean_slot,
                                "record": SLOT_RECORD.pack(**record)}
        await bench.run(2)

        bench.reports = []
        for target, flagged in ((slot_index, kind), (clean_slot, None)):
            await FallingEdge(dut.clk)
            bench.check_outputs()
            dut.pipe_en.value = 0
            dut.engine_resolve_record_rd.value = RECORD_RD.pack(rd_en=1, tile=tile, slot=target)
            bench.read_expect = None
            await FallingEdge(dut.clk)
            dut.engine_resolve_record_rd.value = 0
            rsp = RECORD_RSP.unpack(dut.resolve_engine_record_rsp.value)
            got = SLOT_RECORD.unpack(rsp[f"bank{shadow}"])
            if not rsp["valid"]:
                bench.fail(f"slot {target}: no response")
            if flagged == "uncorrectable":
                if not rsp["uncorrectable"]:
                    bench.fail(f"slot {target}: uncorrectable not flagged")
            else:
                if rsp["uncorrectable"]:
                    bench.fail(f"slot {target}: flagged uncorrectable")
                if got != record:
                    bench.fail(f"slot {target}: read {got} expected {record}")
            await FallingEdge(dut.clk)
            report = ERR_REPORT.unpack(dut.resolve_regs_err.value)
            want = {"correctable": int(flagged == "correctable"),
                    "uncorrectable": int(flagged == "uncorrectable")}
            if (report["correctable"], report["uncorrectable"]) != (want["correctable"],
                                                                      want["uncorrectable"]):
                bench.fail(f"slot {target}: report {report} expected {want}")
            if flagged and report["address"] != (tile << 8) | target:
                bench.fail(f"slot {target}: report address {report['address']:#x}")
            if flagged and report["table_id"] != TBL_SLOT_RECORD:
                bench.fail(f"slot {target}: report table {report['table_id']}")
    bench.finish("record_injection")

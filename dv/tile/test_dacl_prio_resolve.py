# ============================================================================
# test_dacl_prio_resolve.py : priority resolver and slot record copies
# ============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from dacl_structs import (DEFAULT_RULE_ID, ERR_INJECT, ERR_REPORT, L3_IPV4, L3_IPV6, L3_NONE,
                          PIPE_TAG, PROFILE_DISABLED, PROFILE_IPV4, PROFILE_IPV6, RECORD_RD,
                          RECORD_RSP, RECORD_WR, SLOT_RECORD, SLOTS as TILE_SLOTS,
                          TBL_SLOT_RECORD, TCAM_RULE_BASE, WINNER, Struct, unpack_array)

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
import secded_model  # noqa: E402

NUM_TILES = int(os.environ.get("DACL_NUM_TILES", "6"))

# A slice can hold fewer slots than a tile, while rule IDs keep the tile stride
SLOTS = int(os.environ.get("DACL_SLICE_SLOTS", str(TILE_SLOTS)))

STAGES = 9          # p11 input, then p12 to p19
TCAM_STAGE = 5      # p16
SELECT_STAGE = 5    # p16, where the winner's rule bits are selected
SLOT_TRAVEL = 12    # enabled cycles from a slot grant at p0 to p11
SLOT_SPACING = 4    # at most one slot in any four cycles while a header waits
GANG = 3
TBL_SLOT_LOOKUP = 12

# Storage layout of one tile
RECORD_W = 18
CHECK_W = secded_model.check_width(RECORD_W)
CODE_W = RECORD_W + CHECK_W
WORD_SLOTS = 4
LOOKUP = Struct(("parity", 1), ("valid", 1), ("prio", 14), ("action_col", 1), ("counter_gen", 1))
LOOKUP_W = LOOKUP.width

# Sweep order of the records of a tile, {bank, slot}
RECORDS = 2 * SLOTS
SWEEP_LEAD = 3

# Limits the tests hold the design to. A lookup record upset in cycle t is
# rewritten by the start of cycle t + REPAIR_DELAY, and a flip written into
# the flops in a cycle counts as an upset in that cycle. REPAIR_WINDOW bounds
# a repair held off by a resync, which has no figure of its own.
REPAIR_DELAY = 5
REPAIR_WINDOW = 8
SWEEP_LIMIT = 2 * SLOTS
INIT_LIMIT = 80
REBUILD_BOUND = 32


# ==========================================================================
# Reference model
# ==========================================================================

def lookup_word(record):
    """Lookup copy of a slot record, with its parity bit."""
    fields = {name: record[name] for name in ("valid", "prio", "action_col", "counter_gen")}
    ones = bin(LOOKUP.pack(**fields)).count("1")
    return LOOKUP.pack(parity=ones & 1, **fields)


def resolver_report(value):
    """The resolver's two reports, corrected errors in the first, as one record."""
    corrected, uncorrectable = (ERR_REPORT.unpack(word)
                                for word in unpack_array(ERR_REPORT.width, 2, value))
    report = {"corrected_count": corrected["corrected_count"],
              "correctable": corrected["correctable"],
              "corrected_table_id": corrected["table_id"],
              "corrected_address": corrected["address"],
              "uncorrectable_count": uncorrectable["uncorrectable_count"],
              "uncorrectable": uncorrectable["uncorrectable"],
              "uncorrectable_table_id": uncorrectable["table_id"],
              "uncorrectable_address": uncorrectable["address"]}
    problems = []
    if corrected["uncorrectable"] or corrected["uncorrectable_count"]:
        problems.append("corrected report carries uncorrectable errors")
    if uncorrectable["correctable"] or uncorrectable["corrected_count"]:
        problems.append("uncorrectable report carries corrected errors")
    if corrected["correctable"] != int(corrected["corrected_count"] != 0):
        problems.append("corrected flag and count differ")
    if uncorrectable["uncorrectable"] != int(uncorrectable["uncorrectable_count"] != 0):
        problems.append("uncorrectable flag and count differ")
    return report, problems


def record_address(tile, bank, slot):
    """Log address of a slot record: bank, tile and slot."""
    return (bank << 12) | (tile << 8) | slot


def expected_winner(records, profile, slot, bad=frozenset(), profile_bad=(0, 0)):
    """Linear search over every tile slot and the TCAM winner."""
    bank = slot["epoch"] & 1
    l3 = slot["l3"]
    vectors = slot["vectors"]
    best = None
    error = bool(slot["tag_error"]) or bool(profile_bad[bank])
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
            if (bank, tile, s) in bad:
                error = True
            record = records[bank][tile][s]
            if not record["valid"]:
                continue
            key = (record["prio"], tile * TILE_SLOTS + s)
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
        self.read_override = None
        self.hold = 0
        self.epoch_busy = True
        self.resync_wait = 0
        self.bad = set()
        self.profile_bad = [0, 0]
        self.fixed_vectors = None
        self.rewrites = {}

        # Ingress model for the resolver's slot requests
        self.grant_slots = True
        self.slot_travel = []
        self.since_grant = SLOT_SPACING
        self.grants = 0
        self.enabled_cycles = 0
        self.stall_plan = []
        self.next_slot = None
        self.on_cycle = None

    @staticmethod
    def empty_slot():
        return {"kind": "empty", "tag": 0, "epoch": 0, "l3": L3_NONE, "vectors": [0] * NUM_TILES,
                "errors": [0] * NUM_TILES, "tag_error": 0, "tcam": WINNER.unpack(0),
                "expect": None}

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
        dut.engine_resolve_profile_bad.value = 0
        dut.tcam_resolve_winner_p16.value = 0
        dut.engine_resolve_record_wr.value = 0
        dut.engine_resolve_record_rd.value = 0
        dut.epoch_unit_resync.value = 0
        dut.epoch_unit_resync_busy.value = 0
        dut.epoch_unit_shadow_bank.value = 1
        dut.regs_unit_inject.value = 0
        dut.ingress_resolve_slot_grant.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for cycle in range(INIT_LIMIT):
            await FallingEdge(dut.clk)
            if int(dut.resolve_top_init_done.value):
                self.init_cycles = cycle + 1
                return
        raise AssertionError(f"initialization not done within {INIT_LIMIT} cycles")

    # ----------------------------------------------------------------------
    # Storage access, for upsets and checks
    # ----------------------------------------------------------------------

    def tile_records(self, tile):
        return self.dut.g_slice[tile].u_slice.u_records

    def lookup_get(self, tile, bank, slot):
        word = int(self.tile_records(tile).lookup_q.value)
        return (word >> ((bank * SLOTS + slot) * LOOKUP_W)) & ((1 << LOOKUP_W) - 1)

    def lookup_flip(self, tile, bank, slot, mask):
        signal = self.tile_records(tile).lookup_q
        signal.value = int(signal.value) ^ (mask << ((bank * SLOTS + slot) * LOOKUP_W))

    def sweep_writes(self, tile, bank, slot):
        """A sweep job writes the lookup record at the next clock edge."""
        records = self.tile_records(tile)
        repair_bit = (SLOTS.bit_length() - 1) + 2
        return (int(records.repair_wr_en.value) == 1 and
                not (int(records.job_c_q.value) >> repair_bit) & 1 and
                int(records.repair_wr_slot.value) == slot and
                int(records.repair_wr_bank.value) == bank)

    def master_flip(self, tile, bank, slot, mask):
        """Flip bits of a master code, mask over {check, data}."""
        word = self.tile_records(tile).u_master.g_flops.mem[slot // WORD_SLOTS]
        lane = (slot % WORD_SLOTS) * 2 + bank
        word.value = int(word.value) ^ (mask << (lane * CODE_W))

    def master_get(self, tile, bank, slot):
        """Master code of one record, {check, data}."""
        word = self.tile_records(tile).u_master.g_flops.mem[slot // WORD_SLOTS]
        lane = (slot % WORD_SLOTS) * 2 + bank
        return (int(word.value) >> (lane * CODE_W)) & ((1 << CODE_W) - 1)

    def sweep_record(self, tile, ahead):
        """Bank and slot of the record that the sweep reads `ahead` records on."""
        index = (int(self.tile_records(tile).sweep_index_q.value) + ahead) % RECORDS
        return index // SLOTS, index % SLOTS

    def master_double(self, tile, bank, slot):
        mask = 0b11 << self.rng.randrange(CODE_W - 1)
        self.master_flip(tile, bank, slot, mask)
        return mask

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
        if self.fixed_vectors is not None:
            l3 = L3_IPV4
        tcam_hit = int(rng.random() < 0.4)
        tcam = {"hit": tcam_hit, "error": int(rng.random() < self.error_prob),
                "rule_id": TCAM_RULE_BASE + rng.randrange(64),
                "prio": rng.randrange(self.prio_limit) if rng.random() < 0.9 else rng.randrange(1 << 14),
                "action_col": rng.randrange(2), "counter_gen": rng.randrange(2)}
        tag_error = int(rng.random() < self.error_prob)
        vectors = (list(self.fixed_vectors) if self.fixed_vectors is not None
                   else [self.random_vector() for _ in range(NUM_TILES)])
        slot = {"kind": "hdr", "epoch": epoch, "l3": l3,
                "tag": PIPE_TAG.pack(error=tag_error, hdr_valid=1, epoch=epoch, l3=l3,
                                     frame_len=rng.randrange(1 << 16)),
                "vectors": vectors,
                "errors": [int(rng.random() < self.error_prob) for _ in range(NUM_TILES)],
                "tag_error": tag_error,
                "profile_bad": tuple(self.profile_bad),
                "tcam": tcam}
        slot["expect"] = expected_winner(self.records, self.profile, slot, frozenset(self.bad),
                                         tuple(self.profile_bad))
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
                self.fail(f"cycle {self.cycle_count}: winner {winner} expected {slot['expect']}")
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
            tile, slot_index, bank0, bank1 = self.read_expect
            if not rsp["valid"]:
                self.fail("no record response")
            elif rsp["uncorrectable"]:
                self.fail(f"record {tile}/{slot_index}: uncorrectable")
            else:
                got = [SLOT_RECORD.unpack(rsp["bank0"]), SLOT_RECORD.unpack(rsp["bank1"])]
                for bank, want in ((0, bank0), (1, bank1)):
                    if got[bank] != want:
                        self.fail(f"record {tile}/{slot_index} bank {bank}: {got[bank]} "
                                  f"expected {want}")

        report, problems = resolver_report(dut.resolve_regs_err.value)
        for problem in problems:
            self.fail(f"cycle {self.cycle_count}: {problem}: {report}")
        if report["correctable"] or report["uncorrectable"]:
            report["cycle"] = self.cycle_count
            self.reports.append(report)
        if int(dut.resolve_regs_inject_done.value):
            self.inject_done += 1

    async def cycle(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle_count += 1
        self.check_outputs()
        if self.on_cycle is not None:
            self.on_cycle(self)

        if self.stall_plan:
            pipe_en = self.stall_plan.pop(0)
        else:
            pipe_en = int(rng.random() >= self.stall_prob)
        dut.pipe_en.value = pipe_en

        # The ingress grants a slot request at the spacing of a waiting
        # header, and the slot reaches p11 with no header
        grant = int(self.grant_slots and pipe_en and self.since_grant >= SLOT_SPACING and
                    int(dut.resolve_ingress_slot_req.value))
        dut.ingress_resolve_slot_grant.value = grant
        if pipe_en:
            self.since_grant = 0 if grant else self.since_grant + 1
        if grant:
            self.grants += 1
            self.slot_travel.append(SLOT_TRAVEL)
        self.drive_slot(self.stages[0])
        tcam = self.stages[TCAM_STAGE]["tcam"]
        dut.tcam_resolve_winner_p16.value = WINNER.pack(**tcam)
        profile_bad = self.stages[0].get("profile_bad", (0, 0))
        dut.engine_resolve_profile_bad.value = profile_bad[0] | (profile_bad[1] << 1)

        # The epoch controller holds its busy flag until the master resync ends
        resolver_busy = int(dut.resolve_epoch_resync_busy.value)
        if self.resync_wait and not resolver_busy:
            self.resync_wait -= 1
        quiet = self.resync_wait > 0 or resolver_busy
        dut.epoch_unit_resync_busy.value = int(bool(self.hold or (quiet and self.epoch_busy)))

        # Engine read sees the records before this cycle's write or resync
        shadow = 1 - self.active_bank
        self.read_expect = None
        read = {}
        if self.read_override is not None:
            read = self.read_override
            self.read_override = None
        elif not quiet and rng.random() < self.read_prob:
            read = {"rd_en": 1, "tile": rng.randrange(NUM_TILES), "slot": rng.randrange(SLOTS)}
        if read:
            self.read_expect = (read["tile"], read["slot"],
                                dict(self.records[0][read["tile"]][read["slot"]]),
                                dict(self.records[1][read["tile"]][read["slot"]]))
        dut.engine_resolve_record_rd.value = RECORD_RD.pack(**read)

        resync = int(not quiet and not read and rng.random() < self.resync_prob)
        write = {}
        if self.write_override is not None:
            write = self.write_override
            self.write_override = None
        elif not resync and not quiet and rng.random() < self.write_prob:
            write = {"wr_en": 1, "tile": rng.randrange(NUM_TILES), "slot": rng.randrange(SLOTS),
                     "record": SLOT_RECORD.pack(**self.random_record())}
        dut.engine_resolve_record_wr.value = RECORD_WR.pack(**write)
        dut.epoch_unit_resync.value = resync
        dut.epoch_unit_shadow_bank.value = shadow
        dut.regs_unit_inject.value = self.inject

        if resync:
            self.resync_wait = 2
            for tile in range(NUM_TILES):
                for s in range(SLOTS):
                    key = (shadow, tile, s)
                    self.rewrites[key] = self.rewrites.get(key, 0) + 1
            self.records[shadow] = [[dict(r) for r in tile_records]
                                    for tile_records in self.records[self.active_bank]]
            self.bad = {(b, t, s) for (b, t, s) in self.bad if b != shadow} | \
                       {(shadow, t, s) for (b, t, s) in self.bad if b == self.active_bank}
        if write:
            key = (shadow, write["tile"], write["slot"])
            self.rewrites[key] = self.rewrites.get(key, 0) + 1
            self.records[shadow][write["tile"]][write["slot"]] = SLOT_RECORD.unpack(write["record"])
            self.bad.discard((shadow, write["tile"], write["slot"]))

        if pipe_en:
            self.enabled_cycles += 1
            self.slot_travel = [left - 1 for left in self.slot_travel]
            if 0 in self.slot_travel:
                self.slot_travel.remove(0)
                slot = self.empty_slot()
                slot["kind"] = "maint"
                slot["tag"] = PIPE_TAG.pack(maint_valid=1, epoch=self.active_bank)
            elif self.next_slot is not None:
                slot, self.next_slot = self.next_slot, None
            else:
                slot = self.new_slot()
            self.stages = [slot] + self.stages[:-1]

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def drain(self):
        header_prob, self.header_prob = self.header_prob, 0.0
        stall_prob, self.stall_prob = self.stall_prob, 0.0
        await self.run(STAGES + 4)
        self.header_prob, self.stall_prob = header_prob, stall_prob

    async def write(self, tile, slot, record, inject=0):
        """One engine write to the shadow bank, the rest of the bench idle."""
        self.inject = inject
        self.write_override = {"wr_en": 1, "tile": tile, "slot": slot,
                               "record": SLOT_RECORD.pack(**record)}
        await self.run(1)
        self.inject = 0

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

    def check_lookup_copies(self, banks=(0, 1)):
        """Every lookup record against the model."""
        mismatches = 0
        for tile in range(NUM_TILES):
            word = int(self.tile_records(tile).lookup_q.value)
            for bank in banks:
                for s in range(SLOTS):
                    got = (word >> ((bank * SLOTS + s) * LOOKUP_W)) & ((1 << LOOKUP_W) - 1)
                    want = lookup_word(self.records[bank][tile][s])
                    if got != want:
                        mismatches += 1
                        if mismatches <= 4:
                            self.fail(f"lookup copy {tile}/{bank}/{s}: {LOOKUP.unpack(got)} "
                                      f"expected {LOOKUP.unpack(want)}")
        return mismatches

    def finish(self, name):
        self.dut._log.info(f"{name}: {self.cycle_count} cycles, {self.headers_checked} headers,"
                           f" outcomes {self.hits}")
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())


async def filled_bench(dut, seed, prio_limit=16):
    """Bench with random records in both banks."""
    await start(dut)
    bench = ResolveBench(dut, seed=seed)
    await bench.reset()
    bench.drive_profile()
    bench.prio_limit = prio_limit
    for bank in (1, 0):
        bench.active_bank = 1 - bank
        for tile in range(NUM_TILES):
            for s in range(SLOTS):
                bench.write_override = {"wr_en": 1, "tile": tile, "slot": s,
                                        "record": SLOT_RECORD.pack(**bench.random_record())}
                await bench.run(1)
    bench.active_bank = 0
    await bench.run(2)
    return bench


# ==========================================================================
# Tests
# ==========================================================================

@cocotb.test()
async def random_lookups_against_linear_search(dut):
    """Random vectors, records, profiles, l3, tag errors and TCAM winners with stalls."""
    bench = await filled_bench(dut, seed=0x9E5)
    if bench.check_lookup_copies():
        bench.fail("lookup copies differ from the model after the fill")

    for phase in range(8):
        bench.random_profiles()
        bench.drive_profile()
        bench.prio_limit = [4, 64, 1 << 14, 16][phase % 4]
        bench.header_prob = [0.9, 0.5][phase % 2]
        bench.stall_prob = [0.0, 0.3, 0.5][phase % 3]
        bench.write_prob = 0.4
        bench.read_prob = 0.3
        bench.resync_prob = 0.005
        bench.error_prob = 0.0 if phase < 4 else 0.02
        bench.profile_bad = [0, 0] if phase != 6 else [bench.active_bank ^ 1, bench.active_bank]
        await bench.run(800)
        bench.profile_bad = [0, 0]
        await bench.drain()
        bench.active_bank ^= 1

    bench.write_prob = bench.read_prob = bench.resync_prob = 0.0
    await bench.run(4)
    if bench.reports:
        bench.fail(f"unexpected error reports {bench.reports[:4]}")
    if bench.check_lookup_copies():
        bench.fail("lookup copies differ from the model at the end")
    for outcome, count in bench.hits.items():
        if count < 50:
            bench.fail(f"only {count} results of kind {outcome}")
    bench.finish("random_lookups_against_linear_search")


@cocotb.test()
async def rule_bits_on_ties(dut):
    """Action column and counter generation of the winner on equal priorities."""
    await start(dut)
    bench = ResolveBench(dut, seed=0x71E)
    await bench.reset()
    bench.drive_profile()
    rng = bench.rng
    bench.active_bank = 1
    slots = [3, 4, SLOTS // 2 + 2, SLOTS - 1]
    for trial in range(24):
        # Equal priorities in two slots of one tile and in the same slots of
        # other tiles, with rule bits that differ everywhere
        prio = rng.randrange(1 << 14)
        for tile in range(NUM_TILES):
            for s in slots:
                record = {"valid": 1, "stale": 0, "prio": prio,
                          "action_col": rng.randrange(2), "counter_gen": rng.randrange(2)}
                await bench.write(tile, s, record)
        bench.active_bank = 0
        tiles = rng.sample(range(NUM_TILES), rng.randrange(1, NUM_TILES + 1))
        chosen = rng.sample(slots, rng.randrange(1, len(slots) + 1))
        vector = sum(1 << s for s in chosen)
        bench.fixed_vectors = [vector if tile in tiles else 0 for tile in range(NUM_TILES)]
        bench.header_prob = 1.0
        bench.error_prob = 0.0
        await bench.run(6)
        bench.header_prob = 0.0
        await bench.drain()
        bench.active_bank = 1
    bench.fixed_vectors = None
    if bench.hits["tile"] + bench.hits["tcam"] < 100:
        bench.fail(f"too few hits {bench.hits}")
    bench.finish("rule_bits_on_ties")


@cocotb.test()
async def record_injection(dut):
    """Master check-bit and data-bit flips: corrected and flagged engine reads."""
    await start(dut)
    bench = ResolveBench(dut, seed=0x1A7)
    await bench.reset()
    bench.drive_profile()
    bench.hold = 1
    shadow = 1 - bench.active_bank
    cases = [(0x01, 0, "correctable"), (0x06, 0, "uncorrectable"), (0x20, 0, "correctable"),
             (0x04, 1, "correctable"), (0x81, 1, "uncorrectable")]
    for index, (mask, data, kind) in enumerate(cases):
        tile = (2 * index + 1) % NUM_TILES
        slot_index = (17 + 40 * index) % SLOTS
        record = {"valid": 1, "stale": 0, "prio": 100 + index, "action_col": 1, "counter_gen": 0}

        # An armed injection for another tile leaves this write alone
        other = (tile + 1) % max(NUM_TILES, 2)
        bench.inject = ERR_INJECT.pack(armed=1, data=data, table_id=TBL_SLOT_RECORD, tile=other,
                                       flip_mask=mask)
        done_before = bench.inject_done
        await bench.write(tile, slot_index - 1, record, inject=bench.inject)
        await bench.run(2)
        if bench.inject_done != done_before:
            bench.fail(f"mask {mask:#x}: injection applied to tile {tile}, armed for {other}")

        inject = ERR_INJECT.pack(armed=1, data=data, table_id=TBL_SLOT_RECORD, tile=tile,
                                 flip_mask=mask)
        done_before = bench.inject_done
        bench.inject = inject
        bench.write_override = {"wr_en": 1, "tile": tile, "slot": slot_index,
                                "record": SLOT_RECORD.pack(**record)}
        await bench.run(3)
        bench.inject = 0
        await bench.run(3)
        if bench.inject_done != done_before + 1:
            bench.fail(f"mask {mask:#x}: inject_done pulses {bench.inject_done - done_before}")

        # A write after the disarm gets clean check bits
        clean_slot = slot_index + 1
        await bench.write(tile, clean_slot, record)
        await bench.run(2)

        bench.reports = []
        for target, flagged in ((slot_index, kind), (clean_slot, None), (slot_index - 1, None)):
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
            report, problems = resolver_report(dut.resolve_regs_err.value)
            for problem in problems:
                bench.fail(f"slot {target}: {problem}: {report}")
            want = (int(flagged == "correctable"), int(flagged == "uncorrectable"))
            if (report["correctable"], report["uncorrectable"]) != want:
                bench.fail(f"slot {target}: report {report} expected {want}")
            if (report["corrected_count"], report["uncorrectable_count"]) != want:
                bench.fail(f"slot {target}: report counts {report} expected {want}")
            kind = "corrected" if flagged == "correctable" else "uncorrectable"
            if flagged and report[f"{kind}_address"] != (shadow << 12) | (tile << 8) | target:
                bench.fail(f"slot {target}: report address {report[f'{kind}_address']:#x}")
            if flagged and report[f"{kind}_table_id"] != TBL_SLOT_RECORD:
                bench.fail(f"slot {target}: report table {report[f'{kind}_table_id']}")
    bench.finish("record_injection")


@cocotb.test()
async def lookup_parity_error_and_repair(dut):
    """A bad lookup record gives error results to dependent headers until the repair."""
    bench = await filled_bench(dut, seed=0x3B1)
    rng = bench.rng
    bench.active_bank = 1
    shadow = 0
    windows = []
    for trial in range(6):
        tile = rng.randrange(NUM_TILES)
        target = rng.randrange(SLOTS)
        record = {"valid": int(trial % 3 != 2), "stale": 0, "prio": rng.randrange(16),
                  "action_col": rng.randrange(2), "counter_gen": rng.randrange(2)}
        data = trial % 2
        mask = (1 << rng.randrange(8)) if data else 1

        # Repair held off while the injected record is looked up
        bench.hold = 1
        await bench.run(2)
        bench.reports = []
        await bench.write(tile, target, record,
                          inject=ERR_INJECT.pack(armed=1, data=data, table_id=TBL_SLOT_LOOKUP,
                                                 tile=tile, flip_mask=mask))
        bench.bad.add((shadow, tile, target))
        await bench.run(2)
        if bench.lookup_get(tile, shadow, target) != lookup_word(record) ^ (mask if data else 1 << 17):
            bench.fail(f"trial {trial}: injected lookup record "
                       f"{LOOKUP.unpack(bench.lookup_get(tile, shadow, target))}")

        # Headers of the shadow bank, half of them on the bad slot
        bench.active_bank = shadow
        bench.header_prob = 1.0
        for _ in range(40):
            vectors = [0] * NUM_TILES
            vectors[tile] = rng.choice([1 << target, (1 << SLOTS) - 1, rng.getrandbits(SLOTS),
                                        ((1 << SLOTS) - 1) ^ (1 << target)])
            for other in range(NUM_TILES):
                if other != tile and rng.random() < 0.3:
                    vectors[other] = rng.getrandbits(SLOTS)
            bench.fixed_vectors = vectors
            await bench.run(1)
        bench.header_prob = 0.0
        await bench.drain()
        if bench.hits["error"] == 0:
            bench.fail(f"trial {trial}: no error result")
        if bench.reports:
            bench.fail(f"trial {trial}: report while the repair was held {bench.reports[0]}")

        # Repair once released
        bench.hold = 0
        release = bench.cycle_count
        repaired = None
        for _ in range(40):
            await bench.run(1)
            if repaired is None and bench.lookup_get(tile, shadow, target) == lookup_word(record):
                repaired = bench.cycle_count - release
        bench.bad.discard((shadow, tile, target))
        lookup_reports = [r for r in bench.reports
                          if r["correctable"] and r["corrected_table_id"] == TBL_SLOT_LOOKUP]
        if repaired is None or repaired > REPAIR_WINDOW:
            bench.fail(f"trial {trial}: repaired after {repaired} cycles")
        else:
            windows.append(repaired)
        if len(lookup_reports) != 1 or lookup_reports[0]["corrected_count"] != 1 or \
                lookup_reports[0]["corrected_address"] != (shadow << 12) | (tile << 8) | target:
            bench.fail(f"trial {trial}: reports {bench.reports}")
        bench.header_prob = 1.0
        await bench.run(20)
        bench.header_prob = 0.0
        await bench.drain()
        bench.active_bank = 1
    bench.fixed_vectors = None
    dut._log.info(f"repair after release: {windows} cycles")
    bench.finish("lookup_parity_error_and_repair")


@cocotb.test()
async def upset_repair_window(dut):
    """Single-bit upsets in either copy: a lookup record rewritten within the
    repair delay, a master word written back by the sweep."""
    bench = await filled_bench(dut, seed=0x5E7)
    rng = bench.rng
    windows = []
    for trial in range(12):
        tile = rng.randrange(NUM_TILES)
        bank = rng.randrange(2)
        target = rng.randrange(SLOTS)
        await bench.run(3)
        bench.reports = []
        bench.lookup_flip(tile, bank, target, 1 << rng.randrange(LOOKUP_W))
        rewrites = bench.rewrites.get((bank, tile, target), 0)
        swept = False
        start_cycle = bench.cycle_count
        repaired = None
        for _ in range(30):
            swept = swept or (repaired is None and bench.sweep_writes(tile, bank, target))
            await bench.run(1)
            want = lookup_word(bench.records[bank][tile][target])
            if repaired is None and bench.lookup_get(tile, bank, target) == want:
                repaired = bench.cycle_count - start_cycle
        if repaired is None or repaired > REPAIR_DELAY:
            bench.fail(f"trial {trial}: lookup upset repaired after {repaired} cycles, "
                       f"limit {REPAIR_DELAY}")
        else:
            windows.append(repaired)

        # An engine write or a resync that replaces the record before the
        # repair leaves nothing to report. So does a sweep rewrite from the
        # master copy, which is accepted only in a reduced slice, where the
        # sweep pass is short enough to meet the repair (a listed weakness).
        replaced = bench.rewrites.get((bank, tile, target), 0) != rewrites
        replaced = replaced or (swept and SLOTS < TILE_SLOTS)
        corrected = sum(r["corrected_count"] for r in bench.reports)
        if replaced and not bench.reports:
            dut._log.info(f"trial {trial}: record {tile}/{bank}/{target} rewritten before its "
                          f"repair, swept {swept}")
        elif corrected != 1 or bench.reports[0]["corrected_table_id"] != TBL_SLOT_LOOKUP:
            bench.fail(f"trial {trial}: reports {bench.reports}")

    # Single-bit master upsets are found by the sweep and written back
    for trial in range(4):
        tile = rng.randrange(NUM_TILES)
        bank = rng.randrange(2)
        target = rng.randrange(SLOTS)
        await bench.run(1)
        bench.master_flip(tile, bank, target, 1 << rng.randrange(CODE_W))
        bench.reports = []
        await bench.run(SWEEP_LIMIT)
        master = [r for r in bench.reports
                  if r["correctable"] and r["corrected_table_id"] == TBL_SLOT_RECORD]
        if sum(r["corrected_count"] for r in master) != 1:
            bench.fail(f"master trial {trial}: reports {bench.reports}")
        bench.read_override = {"rd_en": 1, "tile": tile, "slot": target}
        bench.reports = []
        await bench.run(3)
        if bench.reports:
            bench.fail(f"master trial {trial}: master word not written back {bench.reports}")
    dut._log.info(f"lookup upset in cycle t rewritten by the start of cycle t + n, n = "
                  f"{windows}, limit {REPAIR_DELAY}")
    bench.finish("upset_repair_window")


@cocotb.test()
async def sweep_period(dut):
    """Even-weight lookup upsets, invisible to the parity, are rewritten by the sweep."""
    bench = await filled_bench(dut, seed=0x5A3)
    rng = bench.rng
    periods = []
    for trial in range(6):
        upsets = []
        await bench.run(1)
        for _ in range(4):
            tile = rng.randrange(NUM_TILES)
            bank = rng.randrange(2)
            target = rng.randrange(SLOTS)
            if any((tile, bank, target) == u[:3] for u in upsets):
                continue
            first, second = rng.sample(range(LOOKUP_W), 2)
            bench.lookup_flip(tile, bank, target, (1 << first) | (1 << second))
            upsets.append((tile, bank, target, lookup_word(bench.records[bank][tile][target])))
        start_cycle = bench.cycle_count
        pending = list(upsets)
        while pending and bench.cycle_count - start_cycle <= 2 * SWEEP_LIMIT:
            await bench.run(1)
            for upset in list(pending):
                tile, bank, target, want = upset
                if bench.lookup_get(tile, bank, target) == want:
                    periods.append(bench.cycle_count - start_cycle)
                    pending.remove(upset)
        if pending:
            bench.fail(f"trial {trial}: not rewritten {pending}")
    worst = max(periods) if periods else None
    dut._log.info(f"sweep rewrote even-weight upsets after at most {worst} cycles: {periods}")
    if worst is None or worst > SWEEP_LIMIT:
        bench.fail(f"sweep period {worst} cycles")
    if bench.reports:
        bench.fail(f"reports for silent upsets {bench.reports[:4]}")
    bench.finish("sweep_period")


@cocotb.test()
async def record_bad_in_both_copies(dut):
    """A record bad in both copies stays poisoned until the engine rewrites it."""
    bench = await filled_bench(dut, seed=0x90B)
    rng = bench.rng
    tile = rng.randrange(NUM_TILES)
    bank = 1
    target = rng.randrange(SLOTS)
    bench.hold = 1
    await bench.run(2)
    bench.master_flip(tile, bank, target, 0b11 << rng.randrange(CODE_W - 1))
    bench.lookup_flip(tile, bank, target, 1 << 17)
    bench.bad.add((bank, tile, target))
    bench.reports = []
    bench.hold = 0
    await bench.run(60)
    uncorrectable = sum(r["uncorrectable_count"] for r in bench.reports)
    if uncorrectable != 2 or any(r["corrected_count"] for r in bench.reports):
        bench.fail(f"reports {bench.reports}")
    bench.reports = []

    # Dependent headers get error results, others are unaffected
    bench.active_bank = bank
    bench.header_prob = 1.0
    for _ in range(60):
        vectors = [0] * NUM_TILES
        vectors[tile] = rng.choice([1 << target, rng.getrandbits(SLOTS),
                                    ((1 << SLOTS) - 1) ^ (1 << target)])
        bench.fixed_vectors = vectors
        await bench.run(1)
    bench.header_prob = 0.0
    await bench.drain()
    if bench.hits["error"] == 0:
        bench.fail("no error result from the poisoned record")
    await bench.run(2 * SWEEP_LIMIT)
    if sum(r["uncorrectable_count"] for r in bench.reports) > 2:
        bench.fail(f"poisoned record reported again and again: {len(bench.reports)} reports")

    # An engine write clears it
    bench.active_bank = 1 - bank
    record = {"valid": 1, "stale": 0, "prio": 5, "action_col": 1, "counter_gen": 1}
    await bench.write(tile, target, record)
    bench.bad.discard((bank, tile, target))
    bench.reports = []
    await bench.run(20)
    if bench.reports:
        bench.fail(f"reports after the rewrite {bench.reports}")
    if bench.lookup_get(tile, bank, target) != lookup_word(record):
        bench.fail("lookup record not rewritten")
    bench.active_bank = bank
    bench.header_prob = 1.0
    await bench.run(40)
    bench.header_prob = 0.0
    await bench.drain()
    bench.fixed_vectors = None
    bench.finish("record_bad_in_both_copies")


@cocotb.test()
async def write_back_dropped_after_newer_write(dut):
    """A repair whose record the engine rewrites after the master read writes nothing."""
    bench = await filled_bench(dut, seed=0xD40)
    rng = bench.rng
    shadow = 1 - bench.active_bank
    for offset in range(8):
        for trial in range(3):
            tile = rng.randrange(NUM_TILES)
            target = rng.randrange(SLOTS)
            await bench.run(4)
            bench.lookup_flip(tile, shadow, target, 1 << rng.randrange(LOOKUP_W))
            if offset:
                await bench.run(offset)
            record = {"valid": 1, "stale": rng.randrange(2), "prio": rng.randrange(1 << 14),
                      "action_col": rng.randrange(2), "counter_gen": rng.randrange(2)}
            await bench.write(tile, target, record)
            await bench.run(12)
            if bench.lookup_get(tile, shadow, target) != lookup_word(record):
                bench.fail(f"offset {offset}: lookup {tile}/{target} holds "
                           f"{LOOKUP.unpack(bench.lookup_get(tile, shadow, target))} after the "
                           f"write of {record}")
            bench.read_override = {"rd_en": 1, "tile": tile, "slot": target}
            await bench.run(2)
    bench.finish("write_back_dropped_after_newer_write")


@cocotb.test()
async def resync_under_sweep_and_repair(dut):
    """Rules of the last batch survive a resync with the sweep and repair running."""
    bench = await filled_bench(dut, seed=0x2C9)
    rng = bench.rng

    # The epoch busy flag stays low, so the resolver's own hold is tested
    bench.epoch_busy = False
    for commit in range(4):
        # A batch into the shadow bank, then the commit flips and resyncs
        shadow = 1 - bench.active_bank
        batch = []
        for _ in range(24):
            tile = rng.randrange(NUM_TILES)
            target = rng.randrange(SLOTS)
            record = bench.random_record()
            await bench.write(tile, target, record)
            batch.append((tile, target))
        bench.active_bank = shadow
        new_shadow = 1 - bench.active_bank
        bench.resync_prob = 1.0
        await bench.run(1)
        bench.resync_prob = 0.0

        # Upsets in the new shadow bank while its master copy is resynced
        for tile, target in batch[:6]:
            bench.lookup_flip(tile, new_shadow, target, 1 << rng.randrange(LOOKUP_W))
            bench.bad.add((new_shadow, tile, target))
            await bench.run(3)
        while int(dut.resolve_epoch_resync_busy.value):
            await bench.run(1)
        for tile, target in batch[:6]:
            bench.bad.discard((new_shadow, tile, target))
        await bench.run(40)
        bench.check_lookup_copies()
        for tile, target in batch:
            bench.read_override = {"rd_en": 1, "tile": tile, "slot": target}
            await bench.run(1)
    if bench.reports and any(r["uncorrectable_count"] for r in bench.reports):
        bench.fail(f"uncorrectable reports {bench.reports[:4]}")
    bench.finish("resync_under_sweep_and_repair")


@cocotb.test()
async def master_rebuilt_from_lookup_copy(dut):
    """An uncorrectable master record is rebuilt from a good lookup record."""
    bench = await filled_bench(dut, seed=0x4DB)
    rng = bench.rng
    bench.header_prob = 0.8
    for trial in range(6):
        tile = rng.randrange(NUM_TILES)
        bank = rng.randrange(2)
        target = rng.randrange(SLOTS)
        record = dict(bench.records[bank][tile][target])
        first = rng.randrange(CODE_W - 1)
        await bench.run(1)
        bench.master_flip(tile, bank, target, (1 << first) | (1 << rng.randrange(first + 1, CODE_W)))
        bench.reports = []
        await bench.run(SWEEP_LIMIT + 100)
        corrected = [r for r in bench.reports if r["corrected_count"]]
        if (len(corrected) != 1 or corrected[0]["corrected_table_id"] != TBL_SLOT_RECORD or
                corrected[0]["corrected_address"] != (bank << 12) | (tile << 8) | target or
                any(r["uncorrectable_count"] for r in bench.reports)):
            bench.fail(f"trial {trial}: reports {bench.reports}")

        # The lookup copy has no stale bit. A valid record is never stale, and
        # an invalid one comes back stale.
        record["stale"] = 1 - record["valid"]
        bench.records[bank][tile][target] = record
        bench.read_override = {"rd_en": 1, "tile": tile, "slot": target}
        await bench.run(2)

    # A rebuild waiting for a free tree slot is dropped by a newer write
    tile = rng.randrange(NUM_TILES)
    bank = 1 - bench.active_bank
    target = rng.randrange(SLOTS)
    bench.fixed_vectors = [(1 << SLOTS) - 1] * NUM_TILES
    bench.header_prob = 1.0
    bench.grant_slots = False
    await bench.run(1)
    bench.master_flip(tile, bank, target, 0b101)
    bench.reports = []
    await bench.run(SWEEP_LIMIT)
    if int(bench.tile_records(tile).rebuild_state_q.value) != 1:
        bench.fail("no rebuild waiting for a tree slot")
    new_record = {"valid": 1, "stale": 0, "prio": 7, "action_col": 1, "counter_gen": 0}
    await bench.write(tile, target, new_record)
    bench.fixed_vectors = None
    bench.grant_slots = True
    bench.header_prob = 0.5
    await bench.run(40)
    if any(r["corrected_count"] for r in bench.reports):
        bench.fail(f"rebuild written after a newer write: {bench.reports}")
    bench.read_override = {"rd_en": 1, "tile": tile, "slot": target}
    await bench.run(2)
    bench.header_prob = 0.0
    await bench.drain()
    bench.finish("master_rebuilt_from_lookup_copy")


@cocotb.test()
async def upset_in_selection_cycle(dut):
    """An upset in the winner's rule bits in the cycle of its selection gives an error result."""
    bench = await filled_bench(dut, seed=0x5C1)
    rng = bench.rng
    errors_seen = 0
    for trial in range(18):
        bank = bench.active_bank
        tile = rng.randrange(NUM_TILES)
        target = rng.choice([s for s in range(SLOTS) if bench.records[bank][tile][s]["valid"]])
        record = bench.records[bank][tile][target]
        field = ["action_col", "counter_gen", "action_col"][trial % 3]
        stall = 10 if trial % 3 == 2 else 0

        # One header whose only match is the target, with no TCAM hit
        vectors = [0] * NUM_TILES
        vectors[tile] = 1 << target
        bench.fixed_vectors = vectors
        bench.header_prob = 1.0
        slot = bench.new_slot()
        bench.header_prob = 0.0
        bench.fixed_vectors = None
        slot["tcam"] = WINNER.unpack(0)
        slot["tag"] = PIPE_TAG.pack(hdr_valid=1, epoch=slot["epoch"], l3=L3_IPV4)
        slot["tag_error"] = 0
        slot["errors"] = [0] * NUM_TILES
        clean = expected_winner(bench.records, bench.profile, slot)
        if not clean["hit"] or clean["rule_id"] != tile * TILE_SLOTS + target:
            bench.fail(f"trial {trial}: directed header does not hit its target {clean}")
        slot["expect"] = {"hit": 0, "error": 1, "rule_id": DEFAULT_RULE_ID, "prio": 0,
                          "action_col": 0, "counter_gen": 0}

        # The flip lands while the winner is at p16, and an optional stall
        # then holds p17 while the repair clears the record
        def flip_at_selection(b, slot=slot, tile=tile, target=target, field=field, stall=stall):
            if b.stages[SELECT_STAGE] is slot and not slot.get("flipped"):
                b.lookup_flip(tile, bank, target, LOOKUP.pack(**{field: 1}))
                b.stall_plan = [1] + [0] * stall
                slot["flipped"] = True

        bench.on_cycle = flip_at_selection
        bench.stall_prob = 0.0
        bench.next_slot = slot
        await bench.run(STAGES + stall + 4)
        bench.on_cycle = None
        await bench.run(REPAIR_WINDOW + 4)
        if not slot.get("flipped") or not slot.get("checked"):
            bench.fail(f"trial {trial}: header never reached the selection stage")
        else:
            errors_seen += 1
        if bench.lookup_get(tile, bank, target) != lookup_word(record):
            bench.fail(f"trial {trial}: record not repaired after the upset")
        bench.reports = []
    if errors_seen != 18:
        bench.fail(f"only {errors_seen} of 18 directed headers checked")
    bench.finish("upset_in_selection_cycle")


@cocotb.test()
async def rebuild_under_matching_traffic(dut):
    """A master rebuild ends within its bound when every header matches in
    every tile. The bound counts the enabled cycles from the first cycle of
    the rebuild to the edge that writes the master word."""
    bench = await filled_bench(dut, seed=0x3B7)
    rng = bench.rng
    bench.fixed_vectors = [(1 << SLOTS) - 1] * NUM_TILES
    bench.header_prob = 1.0
    bench.stall_prob = 0.2
    spans = []
    report_lags = []
    for trial in range(5):
        tile = rng.randrange(NUM_TILES)
        bank = rng.randrange(2)
        target = rng.randrange(SLOTS)
        record = dict(bench.records[bank][tile][target])
        record["stale"] = 1 - record["valid"]
        address = (bank << 12) | (tile << 8) | target
        await bench.run(1)
        first = rng.randrange(CODE_W - 1)
        mask = (1 << first) | (1 << rng.randrange(first + 1, CODE_W))
        corrupt = bench.master_get(tile, bank, target) ^ mask
        bench.master_flip(tile, bank, target, mask)
        bench.reports = []

        # The sweep finds the word and hands it to the rebuild, whose first
        # cycle is the first one in state 1. The enabled count is taken
        # before each cycle, so that this cycle is counted.
        state = bench.tile_records(tile).rebuild_state_q
        start = None
        for _ in range(2 * SWEEP_LIMIT):
            enabled = bench.enabled_cycles
            await bench.run(1)
            if int(state.value) == 1:
                start = enabled
                break
        if start is None:
            bench.fail(f"trial {trial}: rebuild of {tile}/{bank}/{target} never started")
            continue

        # The master write, then its report
        start_grants = bench.grants
        span = written = reported = None
        for _ in range(8 * REBUILD_BOUND):
            enabled = bench.enabled_cycles
            await bench.run(1)
            if written is None and bench.master_get(tile, bank, target) != corrupt:
                span = enabled - start
                written = bench.cycle_count
            if reported is None and any(r["corrected_count"] and r["corrected_address"] == address
                                        for r in bench.reports):
                reported = bench.cycle_count
            if written is not None and reported is not None:
                break
        if span is None or span > REBUILD_BOUND:
            bench.fail(f"trial {trial}: master word written after {span} enabled cycles of "
                       f"the rebuild, limit {REBUILD_BOUND}")
        else:
            spans.append(span)
        if reported is None:
            bench.fail(f"trial {trial}: no corrected report of the rebuild {bench.reports}")
        elif written is not None:
            report_lags.append(reported - written)
        code = bench.master_get(tile, bank, target)
        data, check = code & ((1 << RECORD_W) - 1), code >> RECORD_W
        decoded, single, double = secded_model.decode(data, check, RECORD_W)
        if single or double or decoded != SLOT_RECORD.pack(**record):
            bench.fail(f"trial {trial}: master code {code:#x} is not the rebuilt {record}")
        if bench.grants == start_grants:
            bench.fail(f"trial {trial}: rebuild ended without a maintenance slot")
        if any(r["uncorrectable_count"] for r in bench.reports):
            bench.fail(f"trial {trial}: reports {bench.reports}")

        # The rebuilt word reads back, stale when the record is invalid
        bench.records[bank][tile][target] = record
        bench.read_override = {"rd_en": 1, "tile": tile, "slot": target}
        await bench.run(2)
    bench.header_prob = 0.0
    bench.fixed_vectors = None
    await bench.drain()
    dut._log.info(f"rebuild under matching traffic: master word written after {spans} enabled "
                  f"cycles of the rebuild, limit {REBUILD_BOUND}; reported {report_lags} "
                  f"cycles after the write; {bench.grants} slots")
    bench.finish("rebuild_under_matching_traffic")


# ==========================================================================
# Reports that meet in one cycle
# ==========================================================================

async def report_delays(bench, tile):
    """Cycles from a master upset SWEEP_LEAD records ahead of the sweep to its
    report: a single-bit upset corrected by the sweep, and a double-bit upset
    rebuilt from the lookup copy. They place the stimulus of the cases below."""
    delays = []
    for kind in ("single", "double"):
        bank, slot = bench.sweep_record(tile, SWEEP_LEAD)
        start_cycle = bench.cycle_count
        if kind == "single":
            bench.master_flip(tile, bank, slot, 1 << bench.rng.randrange(CODE_W))
        else:
            bench.master_double(tile, bank, slot)
        bench.reports = []
        await bench.run(SWEEP_LEAD + 4 * REBUILD_BOUND)
        found = [r["cycle"] - start_cycle for r in bench.reports
                 if r["correctable"]
                 and r["corrected_address"] == record_address(tile, bank, slot)]
        if len(found) != 1 or any(r["uncorrectable"] for r in bench.reports):
            bench.fail(f"{kind}-bit master upset of {tile}/{bank}/{slot}: reports {bench.reports}")
            return None
        if kind == "double":
            record = bench.records[bank][tile][slot]
            record["stale"] = 1 - record["valid"]
        delays.append(found[0])
        await bench.run(4)
    return delays


def expect_report(bench, report, kind, count, table, address, case):
    """One kind of the resolver report against the documents."""
    if report[f"{kind}_count"] != count:
        bench.fail(f"{case}: {kind} count {report[f'{kind}_count']}, expected {count}: {report}")
    elif count and (report[f"{kind}_table_id"], report[f"{kind}_address"]) != (table, address):
        bench.fail(f"{case}: {kind} log table {report[f'{kind}_table_id']} address "
                   f"{report[f'{kind}_address']:#06x}, expected table {table} address "
                   f"{address:#06x}")


async def read_back(bench, tile, bank, slot):
    """Engine read of a rebuilt record, which comes back stale when invalid."""
    record = bench.records[bank][tile][slot]
    record["stale"] = 1 - record["valid"]
    bench.read_override = {"rd_en": 1, "tile": tile, "slot": slot}
    await bench.run(3)


async def second_record_rebuilt(bench, tile, bank, slot, case):
    """A record left by the sweep while another was rebuilt is rebuilt on a
    later pass, as one corrected error."""
    address = record_address(tile, bank, slot)
    bench.reports = []
    for _ in range(2 * RECORDS + 4 * REBUILD_BOUND):
        await bench.run(1)
        if any(r["correctable"] and r["corrected_address"] == address for r in bench.reports):
            break
    await bench.run(4)
    corrected = sum(r["corrected_count"] for r in bench.reports)
    uncorrectable = sum(r["uncorrectable_count"] for r in bench.reports)
    if (corrected, uncorrectable) != (1, 0) or bench.reports[0]["corrected_address"] != address \
            or bench.reports[0]["corrected_table_id"] != TBL_SLOT_RECORD:
        bench.fail(f"{case}: rebuild of {tile}/{bank}/{slot} on a later pass, reports "
                   f"{bench.reports}")
    await read_back(bench, tile, bank, slot)


@cocotb.test()
async def sweep_and_rebuild_reports_in_one_cycle(dut):
    """A sweep report of one record in the cycle of the rebuild report of another, one tile."""
    bench = await filled_bench(dut, seed=0x7C2)
    rng = bench.rng
    tile = rng.randrange(NUM_TILES)
    delays = await report_delays(bench, tile)
    if delays is None:
        bench.finish("sweep_and_rebuild_reports_in_one_cycle")
        return
    sweep_delay, rebuild_delay = delays
    gap = rebuild_delay - sweep_delay
    dut._log.info(f"sweep report after {sweep_delay} cycles, rebuild report after "
                  f"{rebuild_delay}, second record {gap} records after the first")
    if gap < 1:
        bench.fail(f"the rebuild reports before the sweep reaches a later record, gap {gap}")
        bench.finish("sweep_and_rebuild_reports_in_one_cycle")
        return

    for trial in range(3):
        # Two double-bit master upsets: the first is rebuilt, and the sweep
        # reaches the second while the rebuild of the first is pending
        first = bench.sweep_record(tile, SWEEP_LEAD)
        second = bench.sweep_record(tile, SWEEP_LEAD + gap)
        bench.master_double(tile, *first)
        bench.master_double(tile, *second)
        bench.reports = []
        await bench.run(rebuild_delay + 8)
        case = f"trial {trial}"
        met = [r for r in bench.reports if r["correctable"] and r["uncorrectable"]]
        if len(met) != 1 or len(bench.reports) != 1:
            bench.fail(f"{case}: reports did not meet in one cycle {bench.reports}")
            break

        # The rebuilt record is a corrected error of table 4, and the record
        # the sweep finds uncorrectable meanwhile an uncorrectable one
        report = met[0]
        expect_report(bench, report, "corrected", 1, TBL_SLOT_RECORD,
                      record_address(tile, *first), case)
        expect_report(bench, report, "uncorrectable", 1, TBL_SLOT_RECORD,
                      record_address(tile, *second), case)
        await read_back(bench, tile, *first)
        await second_record_rebuilt(bench, tile, *second, case)
    bench.finish("sweep_and_rebuild_reports_in_one_cycle")


@cocotb.test()
async def repair_and_rebuild_reports_in_one_cycle(dut):
    """A lookup repair of one record in the cycle of the rebuild of another:
    both corrected, and the log names the repair."""
    bench = await filled_bench(dut, seed=0x61D)
    rng = bench.rng
    tile = rng.randrange(NUM_TILES)
    delays = await report_delays(bench, tile)
    if delays is None:
        bench.finish("repair_and_rebuild_reports_in_one_cycle")
        return
    rebuild_delay = delays[1]

    # Cycles from a lookup upset to the report of its repair
    bank, slot = bench.sweep_record(tile, RECORDS // 2)
    start_cycle = bench.cycle_count
    bench.lookup_flip(tile, bank, slot, 1 << rng.randrange(LOOKUP_W))
    bench.reports = []
    await bench.run(2 * REPAIR_WINDOW)
    if len(bench.reports) != 1 or bench.reports[0]["corrected_address"] != \
            record_address(tile, bank, slot):
        bench.fail(f"lookup upset of {tile}/{bank}/{slot}: reports {bench.reports}")
        bench.finish("repair_and_rebuild_reports_in_one_cycle")
        return
    repair_delay = bench.reports[0]["cycle"] - start_cycle
    lead = rebuild_delay - repair_delay
    dut._log.info(f"repair report after {repair_delay} cycles, rebuild report after "
                  f"{rebuild_delay}")
    if lead < 0:
        bench.fail(f"the repair reports after the rebuild, {lead} cycles")
        bench.finish("repair_and_rebuild_reports_in_one_cycle")
        return

    for trial in range(3):
        case = f"trial {trial}"
        rebuilt = bench.sweep_record(tile, SWEEP_LEAD)
        repaired = bench.sweep_record(tile, RECORDS // 2)
        bench.master_double(tile, *rebuilt)
        bench.reports = []
        await bench.run(lead)
        bench.lookup_flip(tile, *repaired, 1 << rng.randrange(LOOKUP_W))
        await bench.run(repair_delay + 8)
        if len(bench.reports) != 1:
            bench.fail(f"{case}: reports did not meet in one cycle {bench.reports}")
            break

        # Two corrected errors, and the repair comes before the rebuild
        report = bench.reports[0]
        expect_report(bench, report, "corrected", 2, TBL_SLOT_LOOKUP,
                      record_address(tile, *repaired), case)
        expect_report(bench, report, "uncorrectable", 0, None, None, case)
        if bench.lookup_get(tile, *repaired) != \
                lookup_word(bench.records[repaired[0]][tile][repaired[1]]):
            bench.fail(f"{case}: lookup record {tile}/{repaired} not repaired")
        await read_back(bench, tile, *rebuilt)
    bench.finish("repair_and_rebuild_reports_in_one_cycle")


@cocotb.test(skip=NUM_TILES < 3)
async def reports_of_tiles_and_engine_read_in_one_cycle(dut):
    """Rebuilds in two tiles, a sweep report in the higher one and an engine
    read of a third tile, all in one cycle."""
    bench = await filled_bench(dut, seed=0x3E8)
    rng = bench.rng
    low, high = sorted(rng.sample(range(NUM_TILES), 2))
    reader = rng.choice([tile for tile in range(NUM_TILES) if tile not in (low, high)])
    delays = await report_delays(bench, high)
    if delays is None:
        bench.finish("reports_of_tiles_and_engine_read_in_one_cycle")
        return
    sweep_delay, rebuild_delay = delays
    gap = rebuild_delay - sweep_delay

    # Cycles from an engine read to its report, measured on a single-bit upset
    read_bank, read_slot = bench.sweep_record(reader, RECORDS - 4)
    read_mask = 1 << rng.randrange(CODE_W)
    bench.master_flip(reader, read_bank, read_slot, read_mask)
    bench.reports = []
    start_cycle = bench.cycle_count
    bench.read_override = {"rd_en": 1, "tile": reader, "slot": read_slot}
    await bench.run(2)
    bench.master_flip(reader, read_bank, read_slot, read_mask)
    await bench.run(4)
    if len(bench.reports) != 1 or bench.reports[0]["corrected_address"] != \
            record_address(reader, read_bank, read_slot):
        bench.fail(f"engine read of a single-bit upset: reports {bench.reports}")
        bench.finish("reports_of_tiles_and_engine_read_in_one_cycle")
        return
    read_delay = bench.reports[0]["cycle"] - start_cycle
    dut._log.info(f"tiles {low} and {high}, engine read of tile {reader}: sweep report after "
                  f"{sweep_delay} cycles, rebuild {rebuild_delay}, engine read {read_delay}")

    for trial in range(3):
        case = f"trial {trial}"
        rebuilt_low = bench.sweep_record(low, SWEEP_LEAD)
        rebuilt_high = bench.sweep_record(high, SWEEP_LEAD)
        second = bench.sweep_record(high, SWEEP_LEAD + gap)
        bench.master_double(low, *rebuilt_low)
        bench.master_double(high, *rebuilt_high)
        bench.master_double(high, *second)
        bench.reports = []

        # A single-bit master upset in the third tile, read by the engine so
        # that its report lands in the same cycle. The record is one the
        # sweep has just passed, and the flip is undone after the read.
        read_bank, read_slot = bench.sweep_record(reader, RECORDS - 4)
        read_mask = 1 << rng.randrange(CODE_W)
        bench.master_flip(reader, read_bank, read_slot, read_mask)
        await bench.run(rebuild_delay - read_delay)
        bench.read_override = {"rd_en": 1, "tile": reader, "slot": read_slot}
        await bench.run(2)
        bench.master_flip(reader, read_bank, read_slot, read_mask)
        await bench.run(read_delay + 6)

        # Every error is counted. The engine read comes first in the
        # corrected log, and the uncorrectable log names the only tile that
        # found one, above the lowest reporting tile.
        met = [r for r in bench.reports if r["correctable"] and r["uncorrectable"]]
        if len(met) != 1 or len(bench.reports) != 1:
            bench.fail(f"{case}: reports did not meet in one cycle {bench.reports}")
            break
        report = met[0]
        expect_report(bench, report, "corrected", 3, TBL_SLOT_RECORD,
                      record_address(reader, read_bank, read_slot), case)
        expect_report(bench, report, "uncorrectable", 1, TBL_SLOT_RECORD,
                      record_address(high, *second), case)
        await read_back(bench, low, *rebuilt_low)
        await read_back(bench, high, *rebuilt_high)
        await second_record_rebuilt(bench, high, *second, case)

    # Without the engine read the corrected log names the lower tile
    rebuilt_low = bench.sweep_record(low, SWEEP_LEAD)
    rebuilt_high = bench.sweep_record(high, SWEEP_LEAD)
    second = bench.sweep_record(high, SWEEP_LEAD + gap)
    bench.master_double(low, *rebuilt_low)
    bench.master_double(high, *rebuilt_high)
    bench.master_double(high, *second)
    bench.reports = []
    await bench.run(rebuild_delay + 8)
    if len(bench.reports) != 1:
        bench.fail(f"two tiles: reports did not meet in one cycle {bench.reports}")
    else:
        report = bench.reports[0]
        expect_report(bench, report, "corrected", 2, TBL_SLOT_RECORD,
                      record_address(low, *rebuilt_low), "two tiles")
        expect_report(bench, report, "uncorrectable", 1, TBL_SLOT_RECORD,
                      record_address(high, *second), "two tiles")
        await read_back(bench, low, *rebuilt_low)
        await read_back(bench, high, *rebuilt_high)
        await second_record_rebuilt(bench, high, *second, "two tiles")
    bench.finish("reports_of_tiles_and_engine_read_in_one_cycle")

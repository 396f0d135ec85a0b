# ============================================================================
# test_dacl_tile.py : tile lookups, stalls and engine ports against a model
# ============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from dacl_structs import (CHUNK_REQ, CHUNK_RSP, ERR_INJECT, GANG_CHUNKS,
                          L3_IPV4, L3_IPV6, L3_NONE, PIPE_TAG, PROFILE_DISABLED,
                          PROFILE_IPV4, PROFILE_IPV6, SCRUB_REQ, SLOTS, TILE_ERR_REPORT,
                          TILE_SCRUB_RSP,
                          TBL_CHUNK_BOTH, TBL_CHUNK_E, TBL_CHUNK_L,
                          TBL_VECTOR, TILE_CHUNKS as KEY_CHUNKS, VEC_COMPARE, VEC_NOP,
                          VEC_READ_SET, VEC_REQ, VEC_RSP, VEC_WRITE, pack_array, pack_chunk_word,
                          pack_lookup_key, unpack_array, unpack_chunk_word)

TILE_INDEX = int(os.environ.get("DACL_TILE_INDEX", "1"))

# A tile of a layout run holds the first chunks of its key only
TILE_CHUNKS = int(os.environ.get("DACL_VECTOR_CHUNKS", str(KEY_CHUNKS)))

WORDS = 128
STAGES = 6
INIT_LIMIT = 400
DRAIN_CYCLES = 40
NOP_STEP = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS


def pick_chunk(chunk, stand_in):
    """A chunk named by a directed case, or its stand-in on a tile with fewer chunks."""
    return chunk if chunk < TILE_CHUNKS else stand_in


# ==========================================================================
# Reference model
# ==========================================================================

class TileModel:
    """Chunk tables, vector memories and candidates of one tile."""

    def __init__(self):
        self.ids = [[[[0, 0], [0, 0]] for _ in range(WORDS)] for _ in range(TILE_CHUNKS)]
        self.vectors = [[0] * 64 for _ in range(TILE_CHUNKS)]
        self.candidate = [0] * TILE_CHUNKS
        self.loaded = [False] * TILE_CHUNKS

    def chunk_values(self, profile, v6_chunks, v4_chunks):
        if profile == PROFILE_IPV6:
            base = KEY_CHUNKS * (TILE_INDEX % 3)
            return [v6_chunks[base + c] for c in range(TILE_CHUNKS)]
        return list(v4_chunks)

    def lookup(self, values, bank):
        result = (1 << SLOTS) - 1
        for c, value in enumerate(values):
            vec_id = self.ids[c][value & 0x7F][value >> 7][bank]
            result &= self.vectors[c][vec_id]
        return result

    def referenced(self, chunk, bank):
        return {self.ids[chunk][word][entry][bank] for word in range(WORDS) for entry in range(2)}

    def execute(self, chunk, op, vec_id, bit_value, slot):
        """Apply one vector-port operation and return its response fields."""
        stored = self.vectors[chunk][vec_id]
        if op == VEC_READ_SET:
            changed = ((stored >> slot) & 1) != bit_value
            equal = self.loaded[chunk] and stored == self.candidate[chunk]
            self.candidate[chunk] = (stored & ~(1 << slot)) | (bit_value << slot)
            self.loaded[chunk] = True
            return {"valid": 1, "equal": int(equal), "changed": int(changed), "uncorrectable": 0}
        if op == VEC_COMPARE:
            return {"valid": 1, "equal": int(stored == self.candidate[chunk]), "changed": 0,
                    "uncorrectable": 0}
        if op == VEC_WRITE:
            self.vectors[chunk][vec_id] = self.candidate[chunk]
            return {"valid": 1, "equal": 0, "changed": 0, "uncorrectable": 0}
        return None


# ==========================================================================
# Bench
# ==========================================================================

class TileBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TileModel()
        self.failures = []
        self.reports = []
        self.inject_done = 0
        self.headers_checked = 0
        self.vec_steps_done = 0
        self.chunk_reads_checked = 0
        self.cycle_count = 0
        self.pending = {}

        # Slots in p6..p11 as seen by the model, p6 first
        self.pipe = [{"kind": "empty", "tag": 0} for _ in range(STAGES)]
        self.advanced = False
        self.chunk_read_expect = [None] * TILE_CHUNKS
        self.vec_program = []
        self.vec_state = "idle"
        self.vec_step = NOP_STEP
        self.profile = [PROFILE_IPV4, PROFILE_IPV4]

        # Traffic policy
        self.active_bank = 0
        self.header_prob = 0.0
        self.maint_prob = 1.0
        self.stall_prob = 0.0
        self.chunk_read_prob = 0.0
        self.chunk_write_prob = 0.0
        self.chunk_write_banks = (0, 1)
        self.chunk_id_limit = 12
        self.known_vector_errors = {}
        self.busy_trace = []
        self.last_responses = []
        self.back_to_back = False
        self.candidate_waits = 0
        self.expected_counts = [0, 0]

    def fail(self, message):
        if len(self.failures) < 20:
            self.dut._log.error(message)
        self.failures.append(message)

    # ----------------------------------------------------------------------
    # Reset and idle inputs
    # ----------------------------------------------------------------------

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.stall.value = 1
        dut.slot_key.value = 0
        dut.slot_tag.value = 0
        dut.engine_tile_profile.value = 0
        dut.engine_tile_chunk_req.value = 0
        dut.engine_tile_vec_req.value = 0
        dut.regs_unit_inject.value = 0
        dut.scrub_tile_req.value = 0
        dut.epoch_unit_resync_busy.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.set_profile(PROFILE_IPV4, PROFILE_IPV4)
        self.apply_pending()
        for _ in range(INIT_LIMIT):
            await FallingEdge(dut.clk)
            if int(dut.tile_top_init_done.value):
                return
        raise AssertionError("tile_top_init_done did not rise")

    def set_profile(self, bank0, bank1):
        self.profile = [bank0, bank1]
        self.later("engine_tile_profile", (bank1 << 2) | bank0)

    def later(self, name, value):
        """Drive an input at the next falling edge, outside the read-only phase."""
        self.pending[name] = value

    def apply_pending(self):
        for name, value in self.pending.items():
            if callable(value):
                value()
            else:
                getattr(self.dut, name).value = value
        self.pending = {}

    # ----------------------------------------------------------------------
    # One clock cycle
    # ----------------------------------------------------------------------

    def check_outputs(self, pipe_en):
        dut = self.dut

        # Engine copy reads issued last cycle
        responses = [CHUNK_RSP.unpack(word) for word in
                     unpack_array(CHUNK_RSP.width, TILE_CHUNKS, dut.tile_engine_chunk_rsp.value)]
        self.busy_trace.append(sum(rsp["repair_busy"] << c for c, rsp in enumerate(responses)))
        self.last_responses = responses
        for c, rsp in enumerate(responses):
            expect = self.chunk_read_expect[c]
            if expect is None:
                if rsp["rd_valid"]:
                    self.fail(f"chunk {c}: rd_valid without a read")
                continue
            addr, ids, uncorrectable = expect
            got = unpack_chunk_word(rsp["rd_data"])
            if not rsp["rd_valid"]:
                self.fail(f"chunk {c}: no rd_valid after read of word {addr}")
            elif rsp["rd_uncorrectable"] != uncorrectable:
                self.fail(f"chunk {c} word {addr}: uncorrectable {rsp['rd_uncorrectable']:04b}"
                          f" expected {uncorrectable:04b}")
            else:
                for entry in range(2):
                    for bank in range(2):
                        bad = (uncorrectable >> (2 * entry + bank)) & 1
                        if not bad and got[entry][bank] != ids[entry][bank]:
                            self.fail(f"chunk {c} word {addr}: E read {got} expected {ids}")
            self.chunk_reads_checked += 1

        # Vector responses, due in the cycle after the slot entered p11
        vec_responses = [VEC_RSP.unpack(word) for word in
                         unpack_array(VEC_RSP.width, TILE_CHUNKS, dut.tile_engine_vec_rsp.value)]
        due = self.pipe[STAGES - 1].get("vec") if self.advanced else None
        for c, rsp in enumerate(vec_responses):
            expect = due[c] if due is not None else None
            if expect is None:
                if rsp["valid"]:
                    self.fail(f"chunk {c}: vector response without an operation")
                continue
            if rsp != expect:
                self.fail(f"chunk {c}: vector response {rsp} expected {expect}")
        if due is not None:
            if self.vec_state == "wait_rsp":
                self.vec_state = "idle"
            self.vec_steps_done += 1

        # Slot leaving p11 on this edge
        if pipe_en:
            slot = self.pipe[STAGES - 1]
            tag = int(dut.tile_resolve_tag_p11.value)
            if tag != slot["tag"]:
                self.fail(f"p11 tag {PIPE_TAG.unpack(tag)} expected {PIPE_TAG.unpack(slot['tag'])}")
            if slot["kind"] == "hdr":
                vector = int(dut.tile_resolve_vector_p11.value)
                error = int(dut.tile_resolve_error_p11.value)
                if error != slot["error"]:
                    self.fail(f"header {slot['serial']}: error {error} expected {slot['error']}")
                if not slot["error"] and vector != slot["vector"]:
                    self.fail(f"header {slot['serial']}: vector {vector:064x} expected "
                              f"{slot['vector']:064x}")
                self.headers_checked += 1

        # Error reports and injection
        # A tile report names one error of each kind, kept here as one record
        # per kind
        report = TILE_ERR_REPORT.unpack(dut.tile_regs_err.value)
        if report["correctable"]:
            self.reports.append({"table_id": report["corrected_table_id"],
                                 "address": report["corrected_address"],
                                 "correctable": 1, "uncorrectable": 0,
                                 "corrected_count": report["corrected_count"],
                                 "uncorrectable_count": 0, "cycle": self.cycle_count})
        if report["uncorrectable"]:
            self.reports.append({"table_id": report["uncorrectable_table_id"],
                                 "address": report["uncorrectable_address"],
                                 "correctable": 0, "uncorrectable": 1,
                                 "corrected_count": 0,
                                 "uncorrectable_count": report["uncorrectable_count"],
                                 "cycle": self.cycle_count})
        if int(dut.tile_regs_inject_done.value):
            self.inject_done += 1

    def make_slot(self):
        rng = self.rng
        draw = rng.random()
        if draw < self.header_prob:
            bank = self.active_bank
            epoch = (rng.randrange(128) << 1) | bank
            l3 = rng.choice([L3_NONE, L3_IPV4, L3_IPV6])
            v6_chunks = [rng.randrange(256) for _ in range(GANG_CHUNKS)]
            v4_chunks = [rng.randrange(256) for _ in range(TILE_CHUNKS)]
            values = self.model.chunk_values(self.profile[bank], v6_chunks, v4_chunks)
            tag = PIPE_TAG.pack(hdr_valid=1, epoch=epoch, l3=l3, frame_len=rng.randrange(65536))
            slot = {"kind": "hdr", "tag": tag, "serial": self.cycle_count,
                    "key": pack_lookup_key(l3, v6_chunks, v4_chunks),
                    "vector": self.model.lookup(values, bank),
                    "error": int(self.header_error(values, bank))}
            self.count_header_errors(values, bank)
            return slot
        if draw < self.header_prob + self.maint_prob * (1 - self.header_prob):
            tag = PIPE_TAG.pack(maint_valid=1, epoch=self.active_bank)
            return {"kind": "maint", "tag": tag, "key": 0}
        return {"kind": "empty", "tag": 0, "key": 0}

    def header_error(self, values, bank):
        for c, value in enumerate(values):
            vec_id = self.model.ids[c][value & 0x7F][value >> 7][bank]
            if self.known_vector_errors.get((c, vec_id)) == "double":
                return True
            if self.known_chunk_errors.get((c, value, bank)) == "double":
                return True
        return False

    known_chunk_errors = {}

    def count_header_errors(self, values, bank):
        """Errors a header will report, singles and doubles, from the known lists."""
        kinds = {"single": 0, "double": 1}
        for c, value in enumerate(values):
            chunk_kind = self.known_chunk_errors.get((c, value, bank))
            if chunk_kind in kinds:
                self.expected_counts[kinds[chunk_kind]] += 1
            vec_id = self.model.ids[c][value & 0x7F][value >> 7][bank]
            vector_kind = self.known_vector_errors.get((c, vec_id))
            if vector_kind in kinds:
                self.expected_counts[kinds[vector_kind]] += 1

    def make_chunk_requests(self):
        rng = self.rng
        words = []
        for c in range(TILE_CHUNKS):
            fields = {}
            self.chunk_read_expect[c] = None
            if rng.random() < self.chunk_read_prob:
                addr = rng.randrange(WORDS)
                ids = [row[:] for row in self.model.ids[c][addr]]
                fields.update(rd_en=1, rd_addr=addr)
                self.chunk_read_expect[c] = (addr, ids, 0)
            if rng.random() < self.chunk_write_prob:
                addr = rng.randrange(WORDS)
                mask = 0
                ids = [[0, 0], [0, 0]]
                for entry in range(2):
                    for bank in self.chunk_write_banks:
                        ids[entry][bank] = rng.randrange(self.chunk_id_limit)
                        if rng.random() < 0.6:
                            mask |= 1 << (2 * entry + bank)
                            self.model.ids[c][addr][entry][bank] = ids[entry][bank]
                fields.update(wr_en=1, wr_addr=addr, wr_mask=mask, wr_data=pack_chunk_word(ids))
            words.append(CHUNK_REQ.pack(**fields))
        self.dut.engine_tile_chunk_req.value = pack_array(CHUNK_REQ.width, words)

    async def cycle(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.apply_pending()
        self.cycle_count += 1
        pipe_en = int(dut.pipe_en.value)
        self.check_outputs(pipe_en)

        # New slot, captured only on an enabled edge
        new_slot = self.make_slot() if pipe_en else None
        if new_slot is not None:
            dut.slot_key.value = new_slot["key"]
            dut.slot_tag.value = new_slot["tag"]
        dut.stall.value = int(self.rng.random() < self.stall_prob)
        self.make_chunk_requests()

        # Vector request, held until taken
        if self.vec_state == "idle" and self.vec_program:
            self.vec_step = self.vec_program.pop(0)
            self.vec_state = "wait_take"
        step = self.vec_step if self.vec_state == "wait_take" else NOP_STEP
        dut.engine_tile_vec_req.value = pack_array(
            VEC_REQ.width,
            [VEC_REQ.pack(op=op, id=vec_id, bit_value=bit, slot=slot)
             for op, vec_id, bit, slot in step])

        # The harness decides the take as the engine does, from the tile's
        # slot and busy flags, which must follow the slots sent
        slot = int(dut.tile_engine_vec_slot.value)
        busy = int(dut.tile_engine_vec_busy.value)
        expect_busy = self.candidate_busy()
        if slot != int(self.pipe[2]["kind"] == "maint"):
            self.fail(f"vector slot {slot} for a {self.pipe[2]['kind']} slot at p8")
        if busy != expect_busy:
            self.fail(f"vector busy {busy:#x} expected {expect_busy:#x}")

        await ReadOnly()
        take = int(dut.engine_tile_vec_go.value) and pipe_en
        pending = any(op != VEC_NOP for op, _, _, _ in step)
        waits = self.candidate_wait(step)
        expect_take = bool(pipe_en and self.pipe[2]["kind"] == "maint" and pending and not waits)
        if pipe_en and self.pipe[2]["kind"] == "maint" and pending and waits:
            self.candidate_waits += 1
        if take != expect_take:
            self.fail(f"take {take} expected {int(expect_take)}")
        if take and expect_take:
            self.pipe[2] = dict(self.pipe[2])
            self.pipe[2]["ops"] = [op for op, _, _, _ in step]
            self.pipe[2]["vec"] = [self.model.execute(c, *step[c]) for c in range(TILE_CHUNKS)]
            self.vec_state = "idle" if self.back_to_back else "wait_rsp"

        if pipe_en:
            self.pipe = [new_slot] + self.pipe[:-1]
        self.advanced = bool(pipe_en)

    def candidate_busy(self):
        """Chunks with a READ_SET at p9 or p10, one bit each."""
        busy = 0
        for c in range(TILE_CHUNKS):
            for stage in (3, 4):
                ops = self.pipe[stage].get("ops")
                if ops and ops[c] == VEC_READ_SET:
                    busy |= 1 << c
        return busy

    def candidate_wait(self, step):
        """A compare or write waits while a READ_SET of its chunk is at p9 or p10."""
        for c, (op, _, _, _) in enumerate(step):
            if op not in (VEC_WRITE, VEC_COMPARE):
                continue
            for stage in (3, 4):
                ops = self.pipe[stage].get("ops")
                if ops and ops[c] == VEC_READ_SET:
                    return True
        return False

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def run_program(self, limit):
        for _ in range(limit):
            if not self.vec_program and self.vec_state == "idle":
                return
            await self.cycle()
        raise AssertionError(f"vector program did not finish: {len(self.vec_program)} steps"
                             f" left, {self.vec_state} on {self.vec_step}")

    async def drain(self):
        header_prob, self.header_prob = self.header_prob, 0.0
        read_prob, self.chunk_read_prob = self.chunk_read_prob, 0.0
        write_prob, self.chunk_write_prob = self.chunk_write_prob, 0.0
        stall_prob, self.stall_prob = self.stall_prob, 0.0
        await self.run_program(20000)
        await self.run(DRAIN_CYCLES)
        self.header_prob, self.chunk_read_prob = header_prob, read_prob
        self.chunk_write_prob, self.stall_prob = write_prob, stall_prob

    # ----------------------------------------------------------------------
    # Vector programs
    # ----------------------------------------------------------------------

    def build_program(self, targets, pool):
        """Steps that build, in every chunk, the target IDs from pool bits."""
        per_chunk = []
        for c in range(TILE_CHUNKS):
            ops = []
            for vec_id in targets[c]:
                bits = [s for s in pool if self.rng.random() < 0.93]
                bits += [self.rng.randrange(SLOTS) for _ in range(2)]
                self.rng.shuffle(bits)
                ops.append((VEC_READ_SET, 0, 1, bits[0]))
                ops.append((VEC_WRITE, vec_id, 0, 0))
                for slot in bits[1:]:
                    ops.append((VEC_READ_SET, vec_id, 1, slot))
                    ops.append((VEC_WRITE, vec_id, 0, 0))
                ops.append((VEC_COMPARE, vec_id, 0, 0))
                ops.append((VEC_COMPARE, self.rng.randrange(16), 0, 0))
            per_chunk.append(ops)
        return self.lockstep(per_chunk)

    def random_program(self, steps, free_ids):
        per_chunk = []
        for c in range(TILE_CHUNKS):
            ops = []
            while len(ops) < steps:
                source = self.rng.randrange(16)
                slot = self.rng.randrange(SLOTS)
                ops.append((VEC_READ_SET, source, self.rng.randrange(2), slot))
                kind = self.rng.random()
                if kind < 0.5 and free_ids[c]:
                    ops.append((VEC_WRITE, self.rng.choice(sorted(free_ids[c])), 0, 0))
                elif kind < 0.8:
                    ops.append((VEC_COMPARE, self.rng.choice([source, self.rng.randrange(16)]), 0, 0))
                else:
                    ops.append((VEC_NOP, 0, 0, 0))
            per_chunk.append(ops)
        return self.lockstep(per_chunk)

    # A step with no operation in any chunk is dropped. The harness, like
    # the engine, takes a step only when a chunk holds an operation, so the
    # bench would wait for it forever. Such steps are common in the random
    # programs of a tile with few chunks.
    @staticmethod
    def lockstep(per_chunk):
        length = max(len(ops) for ops in per_chunk)
        steps = [[ops[i] if i < len(ops) else (VEC_NOP, 0, 0, 0) for ops in per_chunk]
                 for i in range(length)]
        return [step for step in steps if any(op != VEC_NOP for op, _, _, _ in step)]

    def free_ids(self):
        return [set(range(1, 16)) - self.model.referenced(c, self.active_bank)
                for c in range(TILE_CHUNKS)]

    # ----------------------------------------------------------------------
    # Setup
    # ----------------------------------------------------------------------

    async def fill_tables(self):
        """Write every word of every chunk table, both banks."""
        dut = self.dut
        for addr in range(WORDS):
            await FallingEdge(dut.clk)
            self.apply_pending()
            self.check_outputs(int(dut.pipe_en.value))
            words = []
            for c in range(TILE_CHUNKS):
                ids = [[self.rng.randrange(self.chunk_id_limit) for _ in range(2)] for _ in range(2)]
                self.model.ids[c][addr] = ids
                words.append(CHUNK_REQ.pack(wr_en=1, wr_addr=addr, wr_mask=0xF,
                                            wr_data=pack_chunk_word(ids)))
            self.chunk_read_expect = [None] * TILE_CHUNKS
            dut.engine_tile_chunk_req.value = pack_array(CHUNK_REQ.width, words)
            if int(dut.pipe_en.value):
                self.pipe = [{"kind": "empty", "tag": 0}] + self.pipe[:-1]
                dut.slot_tag.value = 0
            self.advanced = bool(int(dut.pipe_en.value))
            dut.stall.value = 0
        await FallingEdge(dut.clk)
        dut.engine_tile_chunk_req.value = 0
        self.check_outputs(int(dut.pipe_en.value))
        if int(dut.pipe_en.value):
            self.pipe = [{"kind": "empty", "tag": 0}] + self.pipe[:-1]
        self.advanced = bool(int(dut.pipe_en.value))

    async def chunk_port_cycle(self, words, expect=None):
        """One cycle of directed engine chunk requests with no new slot."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.apply_pending()
        pipe_en = int(dut.pipe_en.value)
        self.check_outputs(pipe_en)
        dut.engine_tile_chunk_req.value = pack_array(CHUNK_REQ.width, words)
        dut.stall.value = 0
        self.chunk_read_expect = list(expect) if expect else [None] * TILE_CHUNKS
        if pipe_en:
            self.pipe = [{"kind": "empty", "tag": 0}] + self.pipe[:-1]
            dut.slot_tag.value = 0
        self.advanced = bool(pipe_en)

    def directed_lookup(self, values, bank):
        tag = PIPE_TAG.pack(hdr_valid=1, epoch=bank, l3=L3_IPV4)
        return {"kind": "hdr", "tag": tag, "serial": self.cycle_count,
                "key": pack_lookup_key(L3_IPV4, [0] * GANG_CHUNKS, values),
                "vector": self.model.lookup(values, bank),
                "error": int(self.header_error(values, bank))}

    async def setup(self):
        await self.reset()
        await self.fill_tables()
        pool = self.rng.sample(range(SLOTS), 24)
        targets = [list(range(1, self.chunk_id_limit)) for _ in range(TILE_CHUNKS)]
        self.vec_program = self.build_program(targets, pool)
        self.maint_prob = 1.0
        await self.run_program(40000)
        await self.run(DRAIN_CYCLES)

    def finish(self, name):
        self.dut._log.info(f"{name}: {self.cycle_count} cycles, {self.headers_checked} headers,"
                           f" {self.vec_steps_done} vector steps,"
                           f" {self.chunk_reads_checked} engine reads checked")
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())


# ==========================================================================
# Tests
# ==========================================================================

@cocotb.test()
async def lookups_with_stalls_and_updates(dut):
    """Random lookups under stalls while the engine edits the shadow bank."""
    await start(dut)
    bench = TileBench(dut, seed=0x71E)
    await bench.setup()

    profiles = [PROFILE_IPV4, PROFILE_IPV6, PROFILE_DISABLED]
    for phase in range(6):
        bench.set_profile(bench.rng.choice(profiles), bench.rng.choice(profiles))
        bench.header_prob = [0.9, 0.6, 0.3][phase % 3]
        bench.maint_prob = 0.5
        bench.stall_prob = [0.0, 0.3, 0.6][(phase + 1) % 3]
        bench.chunk_read_prob = 0.3
        bench.chunk_write_prob = 0.2
        bench.chunk_write_banks = (1 - bench.active_bank,)
        bench.chunk_id_limit = 16
        bench.vec_program = bench.random_program(40, bench.free_ids())
        await bench.run(1500)
        await bench.drain()
        bench.active_bank ^= 1

    if any(bench.reports):
        bench.fail(f"unexpected error reports: {bench.reports[:4]}")
    if bench.headers_checked < 3000:
        bench.fail(f"only {bench.headers_checked} headers checked")
    bench.finish("lookups_with_stalls_and_updates")


@cocotb.test()
async def injected_errors(dut):
    """Check-bit flips in L, E and a vector: correction, flags and reports."""
    await start(dut)
    bench = TileBench(dut, seed=0xE44)
    bench.chunk_id_limit = 8
    await bench.setup()
    bench.set_profile(PROFILE_IPV4, PROFILE_IPV4)
    bank = bench.active_bank

    async def inject(table, mask, writes):
        """Arm an injection, issue the given engine writes one per cycle."""
        bench.later("regs_unit_inject", ERR_INJECT.pack(armed=1, table_id=table, tile=TILE_INDEX,
                                                        flip_mask=mask))
        done_before = bench.inject_done
        await writes()
        for _ in range(10):
            await bench.cycle()
            if bench.inject_done > done_before:
                break
        bench.later("regs_unit_inject", 0)
        if bench.inject_done != done_before + 1:
            bench.fail(f"table {table}: inject_done pulses {bench.inject_done - done_before}")
        await bench.run(4)

    async def write_half(chunk, addr, entry, vec_id):
        await FallingEdge(dut.clk)
        bench.apply_pending()
        bench.check_outputs(int(dut.pipe_en.value))
        bench.model.ids[chunk][addr][entry][bank] = vec_id
        words = [0] * TILE_CHUNKS
        ids = [[0, 0], [0, 0]]
        ids[entry][bank] = vec_id
        words[chunk] = CHUNK_REQ.pack(wr_en=1, wr_addr=addr, wr_mask=1 << (2 * entry + bank),
                                      wr_data=pack_chunk_word(ids))
        dut.engine_tile_chunk_req.value = pack_array(CHUNK_REQ.width, words)
        bench.chunk_read_expect = [None] * TILE_CHUNKS
        if int(dut.pipe_en.value):
            bench.pipe = [{"kind": "empty", "tag": 0}] + bench.pipe[:-1]
            dut.slot_tag.value = 0
        bench.advanced = bool(int(dut.pipe_en.value))

    async def lookups(count):
        bench.header_prob, bench.maint_prob, bench.stall_prob = 0.7, 0.0, 0.2
        await bench.run(count)
        bench.header_prob, bench.stall_prob = 0.0, 0.0
        await bench.run(DRAIN_CYCLES)

    def take_reports():
        reports, bench.reports = bench.reports, []
        return reports

    # Single flip in the lookup copy: corrected, reported as correctable
    value_single = 0x85
    chunk_single = pick_chunk(3, 0)
    await inject(TBL_CHUNK_L, 0x01, lambda: write_half(chunk_single, value_single & 0x7F,
                                                       value_single >> 7, 5))
    # Double flip in the lookup copy of another chunk: error flag
    value_double = 0x21
    chunk_double = pick_chunk(7, 1)
    bench.known_chunk_errors = {(chunk_double, value_double, bank): "double"}
    await inject(TBL_CHUNK_L, 0x03, lambda: write_half(chunk_double, value_double & 0x7F,
                                                       value_double >> 7, 6))

    # Headers that hit the flipped halves, and others that do not
    base_v4 = [bench.rng.randrange(256) for _ in range(TILE_CHUNKS)]

    def directed_slot(values):
        tag = PIPE_TAG.pack(hdr_valid=1, epoch=bank, l3=L3_IPV4)
        return {"kind": "hdr", "tag": tag, "serial": bench.cycle_count,
                "key": pack_lookup_key(L3_IPV4, [0] * GANG_CHUNKS, values),
                "vector": bench.model.lookup(values, bank),
                "error": int(bench.header_error(values, bank))}

    hit_single = list(base_v4)
    hit_single[chunk_single] = value_single
    hit_single[chunk_double] = (value_double + 1) & 0xFF
    hit_double = list(base_v4)
    hit_double[chunk_double] = value_double
    hit_double[chunk_single] = (value_single + 1) & 0xFF
    directed = [hit_single, hit_double, hit_single]
    make_slot = bench.make_slot
    bench.make_slot = lambda: directed_slot(directed.pop(0)) if directed else make_slot()
    bench.header_prob = 0.0
    await bench.run(8)
    bench.make_slot = make_slot
    await bench.run(DRAIN_CYCLES)
    await lookups(300)

    reports = take_reports()
    single_address = (TILE_INDEX << 12) | (chunk_single << 8) | value_single
    double_address = (TILE_INDEX << 12) | (chunk_double << 8) | value_double
    kinds = {(r["table_id"], r["address"], r["correctable"], r["uncorrectable"]) for r in reports}
    if (TBL_CHUNK_L, single_address, 1, 0) not in kinds:
        bench.fail(f"no correctable report for L chunk {chunk_single}: {kinds}")
    if (TBL_CHUNK_L, double_address, 0, 1) not in kinds:
        bench.fail(f"no uncorrectable report for L chunk {chunk_double}: {kinds}")
    if kinds - {(TBL_CHUNK_L, single_address, 1, 0), (TBL_CHUNK_L, double_address, 0, 1)}:
        bench.fail(f"unexpected reports {kinds}")

    # Double flip in the engine copy: the E read flags it, L is clean
    addr_engine = 0x11
    chunk_engine = pick_chunk(9, 1)
    await inject(TBL_CHUNK_E, 0x06, lambda: write_half(chunk_engine, addr_engine, 1, 4))
    await FallingEdge(dut.clk)
    bench.apply_pending()
    bench.check_outputs(int(dut.pipe_en.value))
    words = [0] * TILE_CHUNKS
    words[chunk_engine] = CHUNK_REQ.pack(rd_en=1, rd_addr=addr_engine)
    dut.engine_tile_chunk_req.value = pack_array(CHUNK_REQ.width, words)
    bench.chunk_read_expect = [None] * TILE_CHUNKS
    bench.chunk_read_expect[chunk_engine] = (addr_engine,
                                             [row[:] for row in bench.model.ids[chunk_engine][addr_engine]],
                                             1 << (2 + bank))
    if int(dut.pipe_en.value):
        bench.pipe = [{"kind": "empty", "tag": 0}] + bench.pipe[:-1]
        dut.slot_tag.value = 0
    bench.advanced = bool(int(dut.pipe_en.value))
    await bench.run(4)
    reports = take_reports()
    engine_address = (TILE_INDEX << 12) | (chunk_engine << 8) | addr_engine
    kinds = {(r["table_id"], r["address"], r["correctable"], r["uncorrectable"]) for r in reports}
    if kinds != {(TBL_CHUNK_E, engine_address, 0, 1)}:
        bench.fail(f"engine copy reports {kinds}")

    # Vector writes with flipped check bits: one single, one double
    bench.maint_prob = 1.0
    referenced = [bench.model.referenced(c, bank) for c in range(TILE_CHUNKS)]
    vec_single, vec_double = 2, 3
    if vec_single not in referenced[0] or vec_double not in referenced[1]:
        bench.fail("directed vectors are not referenced by the tables")
    for chunk, vec_id, mask in ((0, vec_single, 0x10), (1, vec_double, 0x81)):
        step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
        step[chunk] = (VEC_READ_SET, vec_id, 0, 200)
        bench.vec_program = [step]
        await bench.run_program(100)
        step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
        step[chunk] = (VEC_WRITE, vec_id, 0, 0)
        bench.vec_program = [step]

        async def run_write():
            await bench.run_program(100)
        await inject(TBL_VECTOR, mask, run_write)
    bench.known_vector_errors = {(1, vec_double): "double"}
    bench.maint_prob = 0.0

    # READ_SET of the double-error vector reports uncorrectable
    step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
    step[1] = (VEC_READ_SET, vec_double, 0, 7)
    bench.vec_program = [step]
    bench.maint_prob = 1.0
    execute = bench.model.execute

    # Only check bits were flipped, so the data and the changed bit are exact
    def execute_flagged(chunk, op, vec_id, bit_value, slot):
        result = execute(chunk, op, vec_id, bit_value, slot)
        if result is not None and chunk == 1 and vec_id == vec_double and op != VEC_WRITE:
            result["uncorrectable"] = 1
        return result
    bench.model.execute = execute_flagged
    await bench.run_program(100)
    bench.model.execute = execute
    bench.maint_prob = 0.0
    take_reports()

    await lookups(400)
    reports = take_reports()
    kinds = {(r["table_id"], r["correctable"], r["uncorrectable"]) for r in reports}
    vector_single_address = (TILE_INDEX << 12) | (0 << 8) | vec_single
    vector_double_address = (TILE_INDEX << 12) | (1 << 8) | vec_double
    addresses = {(r["table_id"], r["address"]) for r in reports}
    if (TBL_VECTOR, vector_single_address) not in addresses:
        bench.fail(f"no report for the corrected vector: {addresses}")
    if (TBL_VECTOR, vector_double_address) not in addresses:
        bench.fail(f"no report for the uncorrectable vector: {addresses}")
    bench.dut._log.info(f"report kinds after vector injection: {sorted(kinds)}")
    bench.finish("injected_errors")


@cocotb.test()
async def tables_clear_after_init(dut):
    """Every word of both chunk-table copies holds ID 0 after initialization."""
    await start(dut)
    bench = TileBench(dut, seed=0x1417)
    await bench.reset()
    bench.set_profile(PROFILE_IPV4, PROFILE_IPV4)
    bench.maint_prob = 0.0
    await bench.run(4)

    # Engine copy, one word of every chunk per cycle
    clear = [[0, 0], [0, 0]]
    for addr in range(WORDS):
        await bench.chunk_port_cycle([CHUNK_REQ.pack(rd_en=1, rd_addr=addr)] * TILE_CHUNKS,
                                     [(addr, clear, 0)] * TILE_CHUNKS)
    await bench.chunk_port_cycle([0] * TILE_CHUNKS)
    await bench.run(4)
    if bench.chunk_reads_checked != WORDS * TILE_CHUNKS:
        bench.fail(f"{bench.chunk_reads_checked} engine reads checked")

    # Lookup copy, every chunk value in both banks
    directed = [([(value + c) % 256 for c in range(TILE_CHUNKS)], bank)
                for bank in range(2) for value in range(256)]
    make_slot = bench.make_slot
    bench.make_slot = lambda: bench.directed_lookup(*directed.pop(0)) if directed else make_slot()
    await bench.run(len(directed) + DRAIN_CYCLES)
    bench.make_slot = make_slot
    if directed or bench.headers_checked != 2 * 256:
        bench.fail(f"{bench.headers_checked} lookups checked, {len(directed)} not issued")

    if bench.reports:
        bench.fail(f"error reports after initialization: {bench.reports[:4]}")
    bench.finish("tables_clear_after_init")


@cocotb.test()
async def injection_takes_one_write(dut):
    """An injection held armed over several writes flips the first word only."""
    await start(dut)
    bench = TileBench(dut, seed=0x1F1)
    await bench.reset()
    bench.maint_prob = 0.0
    await bench.run(4)
    chunk = pick_chunk(5, 1)
    addresses = [0x20 + step for step in range(4)]

    # Back-to-back writes to the engine copy with a double flip armed
    bench.later("regs_unit_inject", ERR_INJECT.pack(armed=1, table_id=TBL_CHUNK_E,
                                                    tile=TILE_INDEX, flip_mask=0x03))
    for addr in addresses:
        ids = [[bench.rng.randrange(1, 16) for _ in range(2)] for _ in range(2)]
        bench.model.ids[chunk][addr] = ids
        words = [0] * TILE_CHUNKS
        words[chunk] = CHUNK_REQ.pack(wr_en=1, wr_addr=addr, wr_mask=0xF,
                                      wr_data=pack_chunk_word(ids))
        await bench.chunk_port_cycle(words)
    await bench.chunk_port_cycle([0] * TILE_CHUNKS)

    # The request stays armed for a while, as it does until the block disarms it
    await bench.run(8)
    bench.later("regs_unit_inject", 0)
    await bench.run(4)
    if bench.inject_done != 1:
        bench.fail(f"inject_done pulses {bench.inject_done}, expected 1")

    # Only the first word carries the flipped check bits
    for index, addr in enumerate(addresses):
        words = [0] * TILE_CHUNKS
        words[chunk] = CHUNK_REQ.pack(rd_en=1, rd_addr=addr)
        expect = [None] * TILE_CHUNKS
        expect[chunk] = (addr, [row[:] for row in bench.model.ids[chunk][addr]],
                         0xF if index == 0 else 0)
        await bench.chunk_port_cycle(words, expect)
    await bench.chunk_port_cycle([0] * TILE_CHUNKS)
    await bench.run(4)

    flagged = (TILE_INDEX << 12) | (chunk << 8) | addresses[0]
    kinds = {(r["table_id"], r["address"], r["correctable"], r["uncorrectable"])
             for r in bench.reports}
    if kinds != {(TBL_CHUNK_E, flagged, 0, 1)}:
        bench.fail(f"reports after one injection: {kinds}")
    bench.finish("injection_takes_one_write")


@cocotb.test()
async def injection_skips_empty_writes(dut):
    """Engine writes with no half enabled write no word, so an armed
    injection waits for the first write that changes a half."""
    await start(dut)
    bench = TileBench(dut, seed=0x1F2)
    await bench.reset()
    bench.maint_prob = 0.0
    await bench.run(4)
    chunk = pick_chunk(2, 1)

    for table, copy_bit in ((TBL_CHUNK_L, 0), (TBL_CHUNK_E, 1)):
        empty_addresses = [0x30 + step for step in range(3)]
        written = 0x40 + copy_bit
        done_before = bench.inject_done
        bench.later("regs_unit_inject", ERR_INJECT.pack(armed=1, table_id=table,
                                                        tile=TILE_INDEX, flip_mask=0x03))

        # A lane sweep writes every word, most of them with an empty mask
        for addr in empty_addresses:
            words = [0] * TILE_CHUNKS
            words[chunk] = CHUNK_REQ.pack(wr_en=1, wr_addr=addr, wr_mask=0,
                                          wr_data=pack_chunk_word([[9, 9], [9, 9]]))
            await bench.chunk_port_cycle(words)
        await bench.chunk_port_cycle([0] * TILE_CHUNKS)
        await bench.run(4)
        if bench.inject_done != done_before:
            bench.fail(f"table {table}: injection taken by a write with an empty mask")

        ids = [[bench.rng.randrange(1, 16) for _ in range(2)] for _ in range(2)]
        bench.model.ids[chunk][written] = ids
        words = [0] * TILE_CHUNKS
        words[chunk] = CHUNK_REQ.pack(wr_en=1, wr_addr=written, wr_mask=0xF,
                                      wr_data=pack_chunk_word(ids))
        await bench.chunk_port_cycle(words)
        await bench.chunk_port_cycle([0] * TILE_CHUNKS)
        await bench.run(4)
        bench.later("regs_unit_inject", 0)
        await bench.run(4)
        if bench.inject_done != done_before + 1:
            bench.fail(f"table {table}: inject_done pulses {bench.inject_done - done_before}")

        # Both copies were written with the same data, so they differ only
        # in the flipped check bits of the selected copy
        flips = sum(0x3 << (HALF_W * half + ID_BITS) for half in range(4))
        for addr in empty_addresses + [written]:
            lookup = int(chunk_mem(dut, chunk, L_COPY)[addr].value)
            engine = int(chunk_mem(dut, chunk, E_COPY)[addr].value)
            expected = flips if addr == written else 0
            if lookup ^ engine != expected:
                bench.fail(f"table {table} word {addr:#x}: copies differ by "
                           f"{lookup ^ engine:#x}, expected {expected:#x}")

        # The empty writes left their words clean
        for addr in empty_addresses:
            words = [0] * TILE_CHUNKS
            words[chunk] = CHUNK_REQ.pack(rd_en=1, rd_addr=addr)
            expect = [None] * TILE_CHUNKS
            expect[chunk] = (addr, [row[:] for row in bench.model.ids[chunk][addr]], 0)
            await bench.chunk_port_cycle(words, expect)
        await bench.chunk_port_cycle([0] * TILE_CHUNKS)

        # The written word carries the flip in the selected copy only
        words = [0] * TILE_CHUNKS
        words[chunk] = CHUNK_REQ.pack(rd_en=1, rd_addr=written)
        expect = [None] * TILE_CHUNKS
        expect[chunk] = (written, [row[:] for row in bench.model.ids[chunk][written]],
                         0xF if table == TBL_CHUNK_E else 0)
        await bench.chunk_port_cycle(words, expect)
        await bench.chunk_port_cycle([0] * TILE_CHUNKS)
        await bench.run(4)

    flagged = (TILE_INDEX << 12) | (chunk << 8) | 0x41
    kinds = {(r["table_id"], r["address"], r["correctable"], r["uncorrectable"])
             for r in bench.reports}
    if kinds != {(TBL_CHUNK_E, flagged, 0, 1)}:
        bench.fail(f"reports after the injections: {kinds}")
    bench.finish("injection_skips_empty_writes")


# ==========================================================================
# Scrub, repair and injection helpers
# ==========================================================================

HALF_W = 11
ID_BITS = 6
L_COPY, E_COPY = "L", "E"
KIND_BY_FLIPS = {0: None, 1: "single", 2: "double"}
REPAIR_CAPTURE_FIRST = 2
REPAIR_DECIDE_FIRST = 3


class ErrorMap:
    """Known upsets per copy, chunk, word and half, and per vector."""

    def __init__(self, bench):
        self.bench = bench
        self.halves = {}
        self.vectors = {}

    def set_half(self, copy, chunk, word, half, kind):
        key = (copy, chunk, word, half)
        if kind is None:
            self.halves.pop(key, None)
        else:
            self.halves[key] = kind
        self.publish()

    def clear_word(self, copy, chunk, word, mask):
        for half in range(4):
            if (mask >> half) & 1:
                self.halves.pop((copy, chunk, word, half), None)
        self.publish()

    def word_kinds(self, copy, chunk, word):
        return [self.halves.get((copy, chunk, word, half)) for half in range(4)]

    def publish(self):
        """Lookup-visible errors in the form the header model uses."""
        known = {}
        for (copy, chunk, word, half), kind in self.halves.items():
            if copy == L_COPY:
                entry, bank = half // 2, half % 2
                known[(chunk, word | (entry << 7), bank)] = kind
        self.bench.known_chunk_errors = known
        self.bench.known_vector_errors = dict(self.vectors)


def chunk_mem(dut, chunk, copy):
    table = dut.u_tile.g_chunk[chunk].u_chunk_table
    ram = table.u_lookup_copy if copy == L_COPY else table.u_engine_copy
    return ram.g_flops.mem


def flip_stored_check(bench, copy, chunk, word, half, bits):
    """Invert check bits of one stored half at the next falling edge."""
    def poke():
        mem = chunk_mem(bench.dut, chunk, copy)
        mem[word].value = int(mem[word].value) ^ (bits << (HALF_W * half + ID_BITS))
    bench.pending[f"poke_{copy}_{chunk}_{word}_{half}"] = poke


async def idle(bench, cycles):
    header_prob, maint_prob = bench.header_prob, bench.maint_prob
    bench.header_prob, bench.maint_prob = 0.0, 0.0
    await bench.run(cycles)
    bench.header_prob, bench.maint_prob = header_prob, maint_prob


async def engine_write(bench, chunk, word, ids, mask, inject=None, poison=0):
    """One engine write, with an injection armed for it when given. Poisoned
    halves are stored uncorrectable in both copies and take no flip."""
    if inject is not None:
        table, flip, data = inject
        bench.later("regs_unit_inject", ERR_INJECT.pack(armed=1, data=data, table_id=table,
                                                        tile=TILE_INDEX, flip_mask=flip))
    words = [0] * TILE_CHUNKS
    words[chunk] = CHUNK_REQ.pack(wr_en=1, wr_addr=word, wr_mask=mask, wr_poison=poison & mask,
                                  wr_data=pack_chunk_word(ids))
    for half in range(4):
        if (mask >> half) & 1:
            bench.model.ids[chunk][word][half // 2][half % 2] = ids[half // 2][half % 2]
    for copy in (L_COPY, E_COPY):
        bench.errors.clear_word(copy, chunk, word, mask)
        for half in range(4):
            if (mask & poison) >> half & 1:
                bench.errors.set_half(copy, chunk, word, half, "double")
    done_before = bench.inject_done
    await bench.chunk_port_cycle(words)
    await bench.chunk_port_cycle([0] * TILE_CHUNKS)
    if inject is not None:
        table, flip, data = inject
        bench.later("regs_unit_inject", 0)
        await bench.chunk_port_cycle([0] * TILE_CHUNKS)
        await bench.chunk_port_cycle([0] * TILE_CHUNKS)
        if bench.inject_done != done_before + 1:
            bench.fail(f"injection into table {table}: {bench.inject_done - done_before} pulses")
        reach = 0x3F if data else 0x1F
        kind = KIND_BY_FLIPS[bin(flip & reach).count("1")]
        copies = {TBL_CHUNK_L: [L_COPY], TBL_CHUNK_E: [E_COPY],
                  TBL_CHUNK_BOTH: [L_COPY, E_COPY]}[table]
        for copy in copies:
            for half in range(4):
                if (mask & ~poison) >> half & 1:
                    bench.errors.set_half(copy, chunk, word, half, kind)


def random_ids(bench):
    return [[bench.rng.randrange(bench.chunk_id_limit) for _ in range(2)] for _ in range(2)]


async def engine_read(bench, chunk, word, uncorrectable):
    """One engine read of E, checked against the model, and the response."""
    words = [0] * TILE_CHUNKS
    words[chunk] = CHUNK_REQ.pack(rd_en=1, rd_addr=word)
    expect = [None] * TILE_CHUNKS
    expect[chunk] = (word, [row[:] for row in bench.model.ids[chunk][word]], uncorrectable)
    await bench.chunk_port_cycle(words, expect)
    await bench.chunk_port_cycle([0] * TILE_CHUNKS)
    return bench.last_responses[chunk]


async def traffic_cycle(bench, chunk, fields, expect_uncorrectable=None):
    """One ordinary bench cycle, slots included, with one engine request."""
    def one_request():
        words = [0] * TILE_CHUNKS
        words[chunk] = CHUNK_REQ.pack(**fields)
        bench.chunk_read_expect = [None] * TILE_CHUNKS
        if fields.get("rd_en"):
            word = fields["rd_addr"]
            bench.chunk_read_expect[chunk] = (
                word, [row[:] for row in bench.model.ids[chunk][word]], expect_uncorrectable)
        bench.dut.engine_tile_chunk_req.value = pack_array(CHUNK_REQ.width, words)
        del bench.make_chunk_requests
    bench.make_chunk_requests = one_request
    await bench.cycle()
    await bench.cycle()
    return bench.last_responses[chunk]


def expected_uncorrectable(bench, chunk, word):
    kinds = bench.errors.word_kinds(E_COPY, chunk, word)
    return sum(1 << half for half, kind in enumerate(kinds) if kind == "double")


async def scrub(bench, table, address, limit=3000):
    """Hold one scrub request until done and return the response."""
    bench.later("scrub_tile_req", SCRUB_REQ.pack(valid=1, table_id=table, address=address))
    for _ in range(limit):
        await bench.cycle()
        rsp = TILE_SCRUB_RSP.unpack(bench.dut.tile_scrub_rsp.value)
        if rsp["done"]:
            bench.later("scrub_tile_req", 0)
            await bench.cycle()
            if TILE_SCRUB_RSP.unpack(bench.dut.tile_scrub_rsp.value)["done"]:
                bench.fail("scrub done held for two cycles")
            return rsp
    raise AssertionError(f"scrub of table {table} address {address:#x} did not finish")


def expect_scrub(bench, rsp, corrected, uncorrectable, what):
    if (rsp["corrected"], rsp["uncorrectable"]) != (corrected, uncorrectable):
        bench.fail(f"{what}: scrub counts {rsp['corrected']}, {rsp['uncorrectable']}"
                   f" expected {corrected}, {uncorrectable}")


def take_reports(bench):
    reports, bench.reports = bench.reports, []
    return reports


def report_totals(reports):
    return (sum(r["corrected_count"] for r in reports),
            sum(r["uncorrectable_count"] for r in reports))


def scrub_chunk_counts(bench, copy, word):
    """Counts a scrub of one word must give: the copy, then the other copy
    when the first holds an uncorrectable half."""
    other = E_COPY if copy == L_COPY else L_COPY
    corrected = uncorrectable = 0
    for chunk in range(TILE_CHUNKS):
        kinds = bench.errors.word_kinds(copy, chunk, word)
        corrected += kinds.count("single")
        uncorrectable += kinds.count("double")
        if "double" in kinds:
            other_kinds = bench.errors.word_kinds(other, chunk, word)
            corrected += other_kinds.count("single")
            uncorrectable += other_kinds.count("double")
    return corrected, uncorrectable


def apply_scrub_to_model(bench, copy, word, written):
    """A completed write-back leaves the scrubbed copy clean except where both
    copies were uncorrectable."""
    if not written:
        return
    other = E_COPY if copy == L_COPY else L_COPY
    for chunk in range(TILE_CHUNKS):
        kinds = bench.errors.word_kinds(copy, chunk, word)
        other_kinds = bench.errors.word_kinds(other, chunk, word)
        for half in range(4):
            if kinds[half] == "single" or (kinds[half] == "double" and other_kinds[half] != "double"):
                bench.errors.set_half(copy, chunk, word, half, None)


async def directed_headers(bench, values_list, bank):
    """Headers with the given chunk values, one per slot, then a drain."""
    directed = list(values_list)
    make_slot = bench.make_slot

    def next_slot():
        if not directed:
            return make_slot()
        values = directed.pop(0)
        bench.count_header_errors(values, bank)
        return bench.directed_lookup(values, bank)
    bench.make_slot = next_slot
    header_prob = bench.header_prob
    bench.header_prob = 0.0
    await bench.run(len(values_list) + 2)
    bench.make_slot = make_slot
    await bench.run(DRAIN_CYCLES)
    bench.header_prob = header_prob


def header_values(bench, chunk, word, entry):
    values = [bench.rng.randrange(256) for _ in range(TILE_CHUNKS)]
    values[chunk] = word | (entry << 7)
    return values


async def prepared_bench(dut, seed, vectors=False):
    await start(dut)
    bench = TileBench(dut, seed=seed)
    bench.chunk_id_limit = 8
    bench.errors = ErrorMap(bench)
    if vectors:
        await bench.setup()
    else:
        await bench.reset()
        await bench.fill_tables()
    bench.set_profile(PROFILE_IPV4, PROFILE_IPV4)
    bench.header_prob, bench.maint_prob, bench.stall_prob = 0.0, 0.0, 0.0
    await bench.run(4)
    return bench


# ==========================================================================
# Scrub and repair tests
# ==========================================================================

@cocotb.test()
async def scrub_chunk_tables(dut):
    """Scrub of L and E words with single and double errors, write-backs
    checked by a second scrub and by lookups."""
    bench = await prepared_bench(dut, 0x5C2)
    bank = 0

    # Single errors in L, corrected and written back
    await engine_write(bench, pick_chunk(3, 0), 0x10, random_ids(bench), 0xF,
                       (TBL_CHUNK_L, 0x01, 0))
    await engine_write(bench, pick_chunk(8, 1), 0x10, random_ids(bench), 0x5,
                       (TBL_CHUNK_L, 0x04, 0))
    expected = scrub_chunk_counts(bench, L_COPY, 0x10)
    if expected != (6, 0):
        bench.fail(f"model expects {expected} for the first scrub")
    take_reports(bench)
    rsp = await scrub(bench, TBL_CHUNK_L, (TILE_INDEX << 12) | 0x10)
    expect_scrub(bench, rsp, *expected, "L single")
    totals = report_totals(take_reports(bench))
    if totals != expected:
        bench.fail(f"L single: reported {totals} expected {expected}")
    apply_scrub_to_model(bench, L_COPY, 0x10, True)
    rsp = await scrub(bench, TBL_CHUNK_L, 0x10)
    expect_scrub(bench, rsp, 0, 0, "L single, second scrub")

    # Double errors in L, rebuilt from E
    chunk_l, chunk_e = pick_chunk(5, 0), pick_chunk(6, 1)
    await engine_write(bench, chunk_l, 0x22, random_ids(bench), 0xF, (TBL_CHUNK_L, 0x03, 0))
    await engine_write(bench, chunk_e, 0x22, random_ids(bench), 0x2, (TBL_CHUNK_E, 0x01, 0))
    expected = scrub_chunk_counts(bench, L_COPY, 0x22)
    if expected != (0, 4):
        bench.fail(f"model expects {expected} for the L double scrub")
    await directed_headers(bench, [header_values(bench, chunk_l, 0x22, entry)
                                   for entry in (0, 1)], bank)
    take_reports(bench)
    rsp = await scrub(bench, TBL_CHUNK_L, 0x22)
    expect_scrub(bench, rsp, *expected, "L double")
    apply_scrub_to_model(bench, L_COPY, 0x22, True)
    rsp = await scrub(bench, TBL_CHUNK_L, 0x22)
    expect_scrub(bench, rsp, 0, 0, "L double, second scrub")
    await directed_headers(bench, [header_values(bench, chunk_l, 0x22, entry)
                                   for entry in (0, 1)], bank)

    # E of the second chunk still holds its single error, which a scrub of E fixes
    expected = scrub_chunk_counts(bench, E_COPY, 0x22)
    rsp = await scrub(bench, TBL_CHUNK_E, 0x22)
    expect_scrub(bench, rsp, *expected, "E single")
    apply_scrub_to_model(bench, E_COPY, 0x22, True)
    rsp = await scrub(bench, TBL_CHUNK_E, 0x22)
    expect_scrub(bench, rsp, 0, 0, "E single, second scrub")

    # Double errors in E, rebuilt from L, then read clean by the engine
    chunk = pick_chunk(9, 1)
    await engine_write(bench, chunk, 0x31, random_ids(bench), 0xF, (TBL_CHUNK_E, 0x06, 0))
    expected = scrub_chunk_counts(bench, E_COPY, 0x31)
    rsp = await scrub(bench, TBL_CHUNK_E, 0x31)
    expect_scrub(bench, rsp, *expected, "E double")
    apply_scrub_to_model(bench, E_COPY, 0x31, True)
    take_reports(bench)
    await engine_read(bench, chunk, 0x31, 0)
    await idle(bench, 4)
    if take_reports(bench):
        bench.fail("engine read after the E rebuild reported an error")

    # Other tables are answered at once with no errors
    rsp = await scrub(bench, 7, 0x31)
    expect_scrub(bench, rsp, 0, 0, "action table on the tile port")

    bench.finish("scrub_chunk_tables")


@cocotb.test()
async def scrub_write_back_rules(dut):
    """A write-back is dropped after a newer engine write and during a resync."""
    bench = await prepared_bench(dut, 0xD21)
    chunk, word = pick_chunk(2, 1), 0x45

    seen = []

    async def watched_cycle(words):
        await bench.chunk_port_cycle(words)
        rsp = TILE_SCRUB_RSP.unpack(dut.tile_scrub_rsp.value)
        if rsp["done"]:
            bench.later("scrub_tile_req", 0)
            seen.append(rsp)

    async def finish_scrub(what):
        for _ in range(50):
            if seen:
                break
            await watched_cycle([0] * TILE_CHUNKS)
        await watched_cycle([0] * TILE_CHUNKS)
        if len(seen) != 1:
            bench.fail(f"{what}: {len(seen)} done pulses")
            return {"corrected": -1, "uncorrectable": -1}
        rsp = seen.pop()
        return rsp

    # Newer write to half 0 while the write port is busy with other words
    await engine_write(bench, chunk, word, random_ids(bench), 0xF, (TBL_CHUNK_L, 0x01, 0))
    bench.later("scrub_tile_req", SCRUB_REQ.pack(valid=1, table_id=TBL_CHUNK_L, address=word))
    busy_word = CHUNK_REQ.pack(wr_en=1, wr_addr=word + 1, wr_mask=0xF,
                               wr_data=pack_chunk_word(bench.model.ids[chunk][word + 1]))
    for _ in range(12):
        words = [0] * TILE_CHUNKS
        words[chunk] = busy_word
        await watched_cycle(words)
    new_ids = [[(bench.model.ids[chunk][word][0][0] + 1) % 8, 0], [0, 0]]
    words = [0] * TILE_CHUNKS
    words[chunk] = CHUNK_REQ.pack(wr_en=1, wr_addr=word, wr_mask=0x1,
                                  wr_data=pack_chunk_word(new_ids))
    bench.model.ids[chunk][word][0][0] = new_ids[0][0]
    await watched_cycle(words)
    for copy in (L_COPY, E_COPY):
        bench.errors.clear_word(copy, chunk, word, 0x1)
    for _ in range(3):
        words = [0] * TILE_CHUNKS
        words[chunk] = busy_word
        await watched_cycle(words)
    rsp = await finish_scrub("scrub with a newer write")
    expect_scrub(bench, rsp, 4, 0, "scrub read before the newer write")

    # The dropped write-back leaves halves 1 to 3 bad and half 0 new
    await directed_headers(bench, [header_values(bench, chunk, word, 0)], 0)
    rsp = await scrub(bench, TBL_CHUNK_L, word)
    expect_scrub(bench, rsp, 3, 0, "after the dropped write-back")
    apply_scrub_to_model(bench, L_COPY, word, True)

    # Newer write while the read is being checked, with the port free after
    # it, so the drop rests on the remembered write
    word = 0x48
    await engine_write(bench, chunk, word, random_ids(bench), 0xF, (TBL_CHUNK_L, 0x01, 0))
    bench.later("scrub_tile_req", SCRUB_REQ.pack(valid=1, table_id=TBL_CHUNK_L, address=word))
    repair_state = dut.u_tile.g_chunk[chunk].u_chunk_table.repair_state_q
    for _ in range(20):
        await watched_cycle([0] * TILE_CHUNKS)
        if int(repair_state.value) == REPAIR_CAPTURE_FIRST:
            break
    else:
        bench.fail("repair sequence never reached the capture state")
    new_ids = [[0, (bench.model.ids[chunk][word][0][1] + 3) % 8], [0, 0]]
    words = [0] * TILE_CHUNKS
    words[chunk] = CHUNK_REQ.pack(wr_en=1, wr_addr=word, wr_mask=0x2,
                                  wr_data=pack_chunk_word(new_ids))
    bench.model.ids[chunk][word][0][1] = new_ids[0][1]
    await watched_cycle(words)
    if int(repair_state.value) != REPAIR_DECIDE_FIRST:
        bench.fail(f"newer write not in the decide cycle: state {int(repair_state.value)}")
    for copy in (L_COPY, E_COPY):
        bench.errors.clear_word(copy, chunk, word, 0x2)
    rsp = await finish_scrub("scrub with a remembered write")
    expect_scrub(bench, rsp, 4, 0, "scrub checked before the newer write")
    await directed_headers(bench, [header_values(bench, chunk, word, 0)], 1)
    rsp = await scrub(bench, TBL_CHUNK_L, word)
    expect_scrub(bench, rsp, 3, 0, "after the write-back dropped by the remembered write")
    apply_scrub_to_model(bench, L_COPY, word, True)

    # No write-back while a resync runs
    word = 0x52
    await engine_write(bench, pick_chunk(11, 0), word, random_ids(bench), 0xF,
                       (TBL_CHUNK_L, 0x02, 0))
    await engine_write(bench, pick_chunk(12, 1), word, random_ids(bench), 0xF,
                       (TBL_CHUNK_E, 0x0C, 0))
    bench.later("epoch_unit_resync_busy", 1)
    await idle(bench, 2)
    expected_l = scrub_chunk_counts(bench, L_COPY, word)
    rsp = await scrub(bench, TBL_CHUNK_L, word)
    expect_scrub(bench, rsp, *expected_l, "L during resync")
    expected_e = scrub_chunk_counts(bench, E_COPY, word)
    rsp = await scrub(bench, TBL_CHUNK_E, word)
    expect_scrub(bench, rsp, *expected_e, "E during resync")
    bench.later("epoch_unit_resync_busy", 0)
    await idle(bench, 2)
    rsp = await scrub(bench, TBL_CHUNK_L, word)
    expect_scrub(bench, rsp, *expected_l, "L after resync")
    apply_scrub_to_model(bench, L_COPY, word, True)
    rsp = await scrub(bench, TBL_CHUNK_E, word)
    expect_scrub(bench, rsp, *expected_e, "E after resync")
    apply_scrub_to_model(bench, E_COPY, word, True)
    for table in (TBL_CHUNK_L, TBL_CHUNK_E):
        rsp = await scrub(bench, table, word)
        expect_scrub(bench, rsp, 0, 0, f"table {table} after the write-backs")
    bench.finish("scrub_write_back_rules")


@cocotb.test()
async def engine_read_rebuilds_engine_copy(dut):
    """An uncorrectable E read holds repair_busy until E is rebuilt from L
    through a slot without a header, and a word bad in both copies stays
    uncorrectable until the engine rewrites it."""
    bench = await prepared_bench(dut, 0xEB1)
    chunk, word = pick_chunk(9, 1), 0x17

    # Headers in every slot hold the rebuild, an empty slot lets it finish
    await engine_write(bench, chunk, word, random_ids(bench), 0xF, (TBL_CHUNK_E, 0x03, 0))
    take_reports(bench)
    bench.header_prob = 1.0
    await bench.run(8)
    bench.busy_trace = []
    rsp = await traffic_cycle(bench, chunk, {"rd_en": 1, "rd_addr": word}, 0xF)
    if not rsp["repair_busy"]:
        bench.fail("repair_busy low in the uncorrectable response")
    await bench.run(30)
    held = [(mask >> chunk) & 1 for mask in bench.busy_trace[1:]]
    if 0 in held:
        bench.fail(f"repair_busy fell while every slot held a header: {held}")
    bench.header_prob = 0.0
    bench.busy_trace = []
    for _ in range(40):
        await bench.cycle()
        if not (bench.busy_trace[-1] >> chunk) & 1:
            break
    held = [(mask >> chunk) & 1 for mask in bench.busy_trace]
    if held[-1] or len(held) > 16:
        bench.fail(f"repair_busy after the headers stopped: {held}")
    for half in range(4):
        bench.errors.set_half(E_COPY, chunk, word, half, None)
    await idle(bench, DRAIN_CYCLES)
    reports = take_reports(bench)
    if report_totals(reports) != (0, 4):
        bench.fail(f"rebuild reports {report_totals(reports)}, expected (0, 4) from the E read")
    rsp = await engine_read(bench, chunk, word, 0)
    if rsp["repair_busy"]:
        bench.fail("repair_busy high on the clean read")

    # Both copies bad in half 2: poisoned
    word = 0x3A
    flip_stored_check(bench, L_COPY, chunk, word, 2, 0x05)
    flip_stored_check(bench, E_COPY, chunk, word, 2, 0x09)
    await idle(bench, 2)
    bench.errors.set_half(L_COPY, chunk, word, 2, "double")
    bench.errors.set_half(E_COPY, chunk, word, 2, "double")
    rsp = await engine_read(bench, chunk, word, 0x4)
    if not rsp["repair_busy"]:
        bench.fail("no rebuild attempt on the first read of the poisoned word")
    for _ in range(40):
        if not (bench.busy_trace[-1] >> chunk) & 1:
            break
        await idle(bench, 1)
    rsp = await engine_read(bench, chunk, word, 0x4)
    if rsp["repair_busy"]:
        bench.fail("repair_busy on the second read of the poisoned word")
    values = header_values(bench, chunk, word, 1)
    if not bench.header_error(values, 0):
        bench.fail("model does not flag the poisoned entry")
    await directed_headers(bench, [values], 0)
    await engine_write(bench, chunk, word, random_ids(bench), 0x4)
    rsp = await engine_read(bench, chunk, word, 0)
    await directed_headers(bench, [header_values(bench, chunk, word, 1)], 0)

    # A rebuild during a resync reads L and leaves E as it is. The next reads
    # take the halves from L until they are written or the resync ends, and
    # a rebuild after the resync rewrites E.
    word = 0x60
    await engine_write(bench, chunk, word, random_ids(bench), 0x3, (TBL_CHUNK_E, 0x11, 0))
    bench.later("epoch_unit_resync_busy", 1)
    await idle(bench, 2)
    rsp = await engine_read(bench, chunk, word, 0x3)
    if not rsp["repair_busy"]:
        bench.fail("no rebuild during a resync")
    await idle(bench, 16)
    if (bench.busy_trace[-1] >> chunk) & 1:
        bench.fail("repair_busy after the rebuild during a resync")
    rsp = await engine_read(bench, chunk, word, 0)
    if rsp["repair_busy"]:
        bench.fail("repair_busy on the read answered from L")
    stored = int(chunk_mem(dut, chunk, E_COPY)[word].value)
    await engine_write(bench, chunk, word, random_ids(bench), 0x1)
    rsp = await engine_read(bench, chunk, word, 0)
    if rsp["repair_busy"]:
        bench.fail("repair_busy on the half still taken from L")
    after = int(chunk_mem(dut, chunk, E_COPY)[word].value)
    half_mask = ((1 << HALF_W) - 1) << HALF_W
    if (stored ^ after) & half_mask:
        bench.fail("E half rewritten during the resync")
    bench.later("epoch_unit_resync_busy", 0)
    await idle(bench, 2)
    rsp = await engine_read(bench, chunk, word, 0x2)
    if not rsp["repair_busy"]:
        bench.fail("no rebuild after the resync")
    await idle(bench, 16)
    bench.errors.set_half(E_COPY, chunk, word, 1, None)
    await engine_read(bench, chunk, word, 0)

    # A write to the word during the rebuild drops the rewrite
    word = 0x61
    await engine_write(bench, chunk, word, random_ids(bench), 0xF, (TBL_CHUNK_E, 0x03, 0))
    bench.header_prob = 1.0
    await bench.run(8)
    rsp = await traffic_cycle(bench, chunk, {"rd_en": 1, "rd_addr": word}, 0xF)
    if not rsp["repair_busy"]:
        bench.fail("no rebuild for the word written during it")
    new_ids = random_ids(bench)
    bench.model.ids[chunk][word][0][0] = new_ids[0][0]
    await traffic_cycle(bench, chunk, {"wr_en": 1, "wr_addr": word, "wr_mask": 0x1,
                                       "wr_data": pack_chunk_word(new_ids)})
    bench.errors.clear_word(E_COPY, chunk, word, 0x1)
    bench.header_prob = 0.0
    await idle(bench, 20)
    await engine_read(bench, chunk, word, expected_uncorrectable(bench, chunk, word))
    bench.finish("engine_read_rebuilds_engine_copy")


@cocotb.test()
async def poison_write_marks_both_copies(dut):
    """A write with poison flags stores those halves uncorrectable in L and E
    without the injection armed for it, which still reaches the other halves
    written. One rebuild attempt follows, and a clean write of the half ends
    the error."""
    bench = await prepared_bench(dut, 0x9015)
    chunk, word = pick_chunk(6, 1), 0x33

    take_reports(bench)
    await engine_write(bench, chunk, word, random_ids(bench), 0x6, (TBL_CHUNK_E, 0x01, 0),
                       poison=0x4)
    rsp = await engine_read(bench, chunk, word, 0x4)
    if not rsp["repair_busy"]:
        bench.fail("no rebuild attempt on the first read of the poisoned half")
    for _ in range(40):
        if not (bench.busy_trace[-1] >> chunk) & 1:
            break
        await idle(bench, 1)
    bench.errors.set_half(E_COPY, chunk, word, 1, None)
    rsp = await engine_read(bench, chunk, word, 0x4)
    if rsp["repair_busy"]:
        bench.fail("repair_busy on the second read of the poisoned half")
    await idle(bench, DRAIN_CYCLES)
    totals = report_totals(take_reports(bench))
    if totals != (1, 3):
        bench.fail(f"reports {totals}, expected (1, 3): the injected single, E twice and L once")

    values = header_values(bench, chunk, word, 1)
    if not bench.header_error(values, 0):
        bench.fail("model does not flag the poisoned entry")
    await directed_headers(bench, [values], 0)
    await engine_write(bench, chunk, word, random_ids(bench), 0x4)
    await engine_read(bench, chunk, word, 0)
    await directed_headers(bench, [header_values(bench, chunk, word, 1)], 0)
    bench.finish("poison_write_marks_both_copies")


@cocotb.test()
async def both_copies_injection(dut):
    """One injection with the table code for both copies makes the written
    halves bad in L and E, so the word is poisoned until it is rewritten."""
    bench = await prepared_bench(dut, 0xB07)
    chunk, word = pick_chunk(4, 1), 0x2C

    await engine_write(bench, chunk, word, random_ids(bench), 0x5, (TBL_CHUNK_BOTH, 0x03, 0))
    take_reports(bench)
    rsp = await engine_read(bench, chunk, word, 0x5)
    if not rsp["repair_busy"]:
        bench.fail("no rebuild attempt on the first read of the poisoned word")
    for _ in range(40):
        if not (bench.busy_trace[-1] >> chunk) & 1:
            break
        await idle(bench, 1)
    rsp = await engine_read(bench, chunk, word, 0x5)
    if rsp["repair_busy"]:
        bench.fail("repair_busy on the second read of the poisoned word")
    await idle(bench, DRAIN_CYCLES)
    reports = take_reports(bench)
    uncorrectable = {(r["table_id"], r["address"]) for r in reports if r["uncorrectable"]}
    address = (TILE_INDEX << 12) | (chunk << 8) | word
    if (TBL_CHUNK_E, address) not in uncorrectable:
        bench.fail(f"no uncorrectable E report for the poisoned word: {uncorrectable}")
    if any(r["correctable"] for r in reports):
        bench.fail("a half bad in both copies was reported as corrected")

    for entry in range(2):
        values = header_values(bench, chunk, word, entry)
        if not bench.header_error(values, 0):
            bench.fail(f"model does not flag entry {entry} of the poisoned word")
        await directed_headers(bench, [values], 0)
    await engine_write(bench, chunk, word, random_ids(bench), 0x5)
    await engine_read(bench, chunk, word, 0)
    await directed_headers(bench, [header_values(bench, chunk, word, 0)], 0)
    bench.finish("both_copies_injection")


@cocotb.test()
async def scrub_vectors(dut):
    """Scrub of a vector ID: single errors written back, in several chunks
    at once, a double error left in place, no write-back during a resync."""
    bench = await prepared_bench(dut, 0x7EC, vectors=True)
    bench.maint_prob = 0.0

    async def corrupt(chunk, vec_id, mask, data=0):
        step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
        step[chunk] = (VEC_READ_SET, vec_id, (bench.model.vectors[chunk][vec_id] >> 9) & 1, 9)
        bench.maint_prob = 1.0
        bench.vec_program = [step]
        await bench.run_program(200)
        step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
        step[chunk] = (VEC_WRITE, vec_id, 0, 0)
        bench.vec_program = [step]
        bench.later("regs_unit_inject", ERR_INJECT.pack(armed=1, data=data, table_id=TBL_VECTOR,
                                                        tile=TILE_INDEX, flip_mask=mask))
        done_before = bench.inject_done
        await bench.run_program(200)
        await bench.run(4)
        bench.later("regs_unit_inject", 0)
        await bench.run(2)
        bench.maint_prob = 0.0
        if bench.inject_done != done_before + 1:
            bench.fail(f"vector injection into chunk {chunk}: no done pulse")
        kind = KIND_BY_FLIPS[bin(mask).count("1")]
        bench.errors.vectors[(chunk, vec_id)] = kind
        bench.errors.publish()

    # A tile with fewer chunks holds one single beside the double here, and
    # corrects every chunk at once in the resync part below instead
    full_size = TILE_CHUNKS == KEY_CHUNKS
    vec_id = 3
    double_chunk = 7 if full_size else TILE_CHUNKS - 1
    single_chunks = (2, 5, 11) if full_size else tuple(range(TILE_CHUNKS - 1))
    for chunk in single_chunks:
        await corrupt(chunk, vec_id, 0x08)
    await corrupt(double_chunk, vec_id, 0x30)
    await bench.run(DRAIN_CYCLES)
    take_reports(bench)
    rsp = await scrub(bench, TBL_VECTOR, vec_id)
    expect_scrub(bench, rsp, len(single_chunks), 1, "vector singles and one double")
    if report_totals(take_reports(bench)) != (len(single_chunks), 1):
        bench.fail("vector scrub reports do not match its counts")
    for chunk in single_chunks:
        bench.errors.vectors.pop((chunk, vec_id))
    bench.errors.publish()
    rsp = await scrub(bench, TBL_VECTOR, vec_id)
    expect_scrub(bench, rsp, 0, 1, "vector second scrub")

    # Lookups still see the stored data, with the error on the double
    bench.header_prob = 0.8
    await bench.run(300)
    bench.header_prob = 0.0
    await bench.run(DRAIN_CYCLES)

    # Resync holds the write-back
    resync_chunks = (4,) if full_size else tuple(range(TILE_CHUNKS))
    for chunk in resync_chunks:
        await corrupt(chunk, 5, 0x01)
    bench.later("epoch_unit_resync_busy", 1)
    await bench.run(2)
    rsp = await scrub(bench, TBL_VECTOR, 5)
    expect_scrub(bench, rsp, len(resync_chunks), 0, "vector during resync")
    bench.later("epoch_unit_resync_busy", 0)
    await bench.run(2)
    rsp = await scrub(bench, TBL_VECTOR, 5)
    expect_scrub(bench, rsp, len(resync_chunks), 0, "vector after resync")
    for chunk in resync_chunks:
        bench.errors.vectors.pop((chunk, 5))
    bench.errors.publish()
    rsp = await scrub(bench, TBL_VECTOR, 5)
    expect_scrub(bench, rsp, 0, 0, "vector after the write-back")
    bench.finish("scrub_vectors")


@cocotb.test()
async def data_bit_injection(dut):
    """Injection with the data bit flips the low data bits of the written word."""
    bench = await prepared_bench(dut, 0xDA7, vectors=True)
    bench.maint_prob = 0.0
    chunk, word = pick_chunk(4, 0), 0x0B
    ids = random_ids(bench)

    for table, copy in ((TBL_CHUNK_L, L_COPY), (TBL_CHUNK_E, E_COPY)):
        await engine_write(bench, chunk, word, ids, 0xF, (table, 0x21, 1))
        stored = int(chunk_mem(dut, chunk, copy)[word].value)
        for half in range(4):
            data = (stored >> (HALF_W * half)) & 0x3F
            if data != ids[half // 2][half % 2] ^ 0x21:
                bench.fail(f"{copy} half {half}: stored ID {data:#x} expected "
                           f"{ids[half // 2][half % 2] ^ 0x21:#x}")
    # Both copies now hold a double in every half of the word; rewrite clean
    await engine_write(bench, chunk, word, ids, 0xF)

    # Single data flip in L is corrected for lookups and reported
    await engine_write(bench, chunk, word, ids, 0xF, (TBL_CHUNK_L, 0x04, 1))
    take_reports(bench)
    await directed_headers(bench, [header_values(bench, chunk, word, entry) for entry in (0, 1)], 0)
    if report_totals(take_reports(bench)) != (2, 0):
        bench.fail("single data flip in L not reported once per header")

    # Vector data flip
    vec_id = 2
    step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
    step[1] = (VEC_READ_SET, vec_id, (bench.model.vectors[1][vec_id] >> 9) & 1, 9)
    bench.maint_prob = 1.0
    bench.vec_program = [step]
    await bench.run_program(200)
    step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
    step[1] = (VEC_WRITE, vec_id, 0, 0)
    bench.vec_program = [step]
    bench.later("regs_unit_inject", ERR_INJECT.pack(armed=1, data=1, table_id=TBL_VECTOR,
                                                    tile=TILE_INDEX, flip_mask=0x80))
    await bench.run_program(200)
    await bench.run(4)
    bench.later("regs_unit_inject", 0)
    await bench.run(2)
    bench.maint_prob = 0.0
    stored = int(dut.u_tile.u_vectors.g_vector[1].u_vector_mem.g_flops.mem[vec_id].value)
    expect = bench.model.vectors[1][vec_id] ^ 0x80
    if stored & ((1 << SLOTS) - 1) != expect:
        bench.fail(f"vector data after injection {stored & 0xFF:#x}, expected low byte "
                   f"{expect & 0xFF:#x}")
    rsp = await scrub(bench, TBL_VECTOR, vec_id)
    expect_scrub(bench, rsp, 1, 0, "vector data flip")
    stored = int(dut.u_tile.u_vectors.g_vector[1].u_vector_mem.g_flops.mem[vec_id].value)
    if stored & ((1 << SLOTS) - 1) != bench.model.vectors[1][vec_id]:
        bench.fail("vector data not restored by the scrub write-back")
    bench.finish("data_bit_injection")


@cocotb.test()
async def coincident_error_counts(dut):
    """Lookup L, vector and E read errors of the same cycles are all counted."""
    bench = await prepared_bench(dut, 0xC0C, vectors=True)
    bench.maint_prob = 0.0
    words = range(4)

    # On a tile with fewer chunks the sources share chunks, so the double
    # replaces one half of the singles in L and E reads the same chunks
    full_size = TILE_CHUNKS == KEY_CHUNKS
    single_chunks = range(4) if full_size else range(TILE_CHUNKS)
    double_chunk = pick_chunk(6, TILE_CHUNKS - 1)
    engine_chunks = (7, 8) if full_size else tuple(range(TILE_CHUNKS))
    vector_chunk = pick_chunk(10, 0)

    # Single upsets in L on words 0 to 3 and one double
    for chunk in single_chunks:
        for word in words:
            await engine_write(bench, chunk, word, random_ids(bench), 0xF, (TBL_CHUNK_L, 0x02, 0))
    await engine_write(bench, double_chunk, 1, random_ids(bench), 0x1, (TBL_CHUNK_L, 0x18, 0))

    # Single upsets in E
    for chunk in engine_chunks:
        await engine_write(bench, chunk, 0x40, random_ids(bench), 0xF, (TBL_CHUNK_E, 0x01, 0))

    # A single upset in every vector of one chunk
    for vec_id in range(bench.chunk_id_limit):
        step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
        step[vector_chunk] = (VEC_READ_SET, vec_id,
                              (bench.model.vectors[vector_chunk][vec_id] >> 9) & 1, 9)
        bench.maint_prob = 1.0
        bench.vec_program = [step]
        await bench.run_program(200)
        step = [(VEC_NOP, 0, 0, 0)] * TILE_CHUNKS
        step[vector_chunk] = (VEC_WRITE, vec_id, 0, 0)
        bench.vec_program = [step]
        bench.later("regs_unit_inject", ERR_INJECT.pack(armed=1, table_id=TBL_VECTOR,
                                                        tile=TILE_INDEX, flip_mask=0x04))
        await bench.run_program(200)
        await bench.run(4)
        bench.later("regs_unit_inject", 0)
        await bench.run(2)
        bench.errors.vectors[(vector_chunk, vec_id)] = "single"
    bench.maint_prob = 0.0
    bench.errors.publish()
    await bench.run(DRAIN_CYCLES)
    take_reports(bench)
    bench.expected_counts = [0, 0]

    # Every slot a header on the bad words, every cycle an E read
    headers = []
    for _ in range(200):
        values = [bench.rng.randrange(256) for _ in range(TILE_CHUNKS)]
        for chunk in list(single_chunks) + [double_chunk]:
            values[chunk] = bench.rng.choice(list(words)) | (bench.rng.randrange(2) << 7)
        headers.append(values)
    directed = list(headers)
    make_slot = bench.make_slot

    def next_slot():
        if not directed:
            return make_slot()
        values = directed.pop(0)
        bench.count_header_errors(values, 0)
        return bench.directed_lookup(values, 0)
    bench.make_slot = next_slot
    reads_issued = [0]

    def engine_reads():
        words = [0] * TILE_CHUNKS
        bench.chunk_read_expect = [None] * TILE_CHUNKS
        if reads_issued[0] < len(headers):
            for chunk in engine_chunks:
                words[chunk] = CHUNK_REQ.pack(rd_en=1, rd_addr=0x40)
                bench.chunk_read_expect[chunk] = (
                    0x40, [row[:] for row in bench.model.ids[chunk][0x40]], 0)
            reads_issued[0] += 1
        dut.engine_tile_chunk_req.value = pack_array(CHUNK_REQ.width, words)
    bench.make_chunk_requests = engine_reads
    await bench.run(len(headers) + 4)
    e_expected = 4 * len(engine_chunks) * reads_issued[0]
    bench.make_slot = make_slot
    await bench.run(DRAIN_CYCLES)
    reports = take_reports(bench)
    totals = report_totals(reports)
    expected = (bench.expected_counts[0] + e_expected, bench.expected_counts[1])
    if totals != expected:
        bench.fail(f"counted {totals}, expected {expected}")
    busiest = max(r["corrected_count"] for r in reports)
    if busiest < 6:
        bench.fail(f"at most {busiest} corrected errors counted in one cycle")
    bench.dut._log.info(f"coincident errors: {totals}, most in one cycle {busiest}")
    bench.finish("coincident_error_counts")


@cocotb.test()
async def error_counts_above_report_limit(dut):
    """Corrected errors from L lookups in every chunk but one and E reads of
    every chunk in one cycle, 64 at full size and so above the report limit
    of 63, are counted in full, and the same cycle's uncorrectable lookup in
    the remaining chunk is named apart from the corrected one."""
    bench = await prepared_bench(dut, 0xC0D)
    bench.maint_prob = 0.0
    word_l, word_e, double_chunk = 1, 0x40, pick_chunk(6, TILE_CHUNKS - 1)

    for chunk in range(TILE_CHUNKS):
        await engine_write(bench, chunk, word_e, random_ids(bench), 0xF, (TBL_CHUNK_E, 0x01, 0))
        if chunk == double_chunk:
            await engine_write(bench, chunk, word_l, random_ids(bench), 0x1,
                               (TBL_CHUNK_L, 0x18, 0))
        else:
            await engine_write(bench, chunk, word_l, random_ids(bench), 0xF,
                               (TBL_CHUNK_L, 0x02, 0))
    await bench.run(DRAIN_CYCLES)
    take_reports(bench)
    bench.expected_counts = [0, 0]

    # A header on the bad L words in every slot, an E read of every chunk in
    # every cycle
    headers = []
    for _ in range(100):
        values = [word_l | (bench.rng.randrange(2) << 7) for _ in range(TILE_CHUNKS)]
        values[double_chunk] = word_l
        headers.append(values)
    directed = list(headers)
    make_slot = bench.make_slot

    def next_slot():
        if not directed:
            return make_slot()
        values = directed.pop(0)
        bench.count_header_errors(values, 0)
        return bench.directed_lookup(values, 0)
    bench.make_slot = next_slot
    reads_issued = [0]

    def engine_reads():
        words = [0] * TILE_CHUNKS
        bench.chunk_read_expect = [None] * TILE_CHUNKS
        if reads_issued[0] < len(headers):
            for chunk in range(TILE_CHUNKS):
                words[chunk] = CHUNK_REQ.pack(rd_en=1, rd_addr=word_e)
                bench.chunk_read_expect[chunk] = (
                    word_e, [row[:] for row in bench.model.ids[chunk][word_e]], 0)
            reads_issued[0] += 1
        dut.engine_tile_chunk_req.value = pack_array(CHUNK_REQ.width, words)
    bench.make_chunk_requests = engine_reads
    await bench.run(len(headers) + 4)
    bench.make_slot = make_slot
    await bench.run(DRAIN_CYCLES)

    reports = take_reports(bench)
    totals = report_totals(reports)
    expected = (bench.expected_counts[0] + 4 * TILE_CHUNKS * reads_issued[0],
                bench.expected_counts[1])
    if totals != expected:
        bench.fail(f"counted {totals}, expected {expected}")
    # Every source of one cycle counted, 64 at full size
    most = TILE_CHUNKS - 1 + 4 * TILE_CHUNKS
    busiest = max(r["corrected_count"] for r in reports)
    if busiest < most:
        bench.fail(f"at most {busiest} of {most} corrected errors counted in one cycle")

    # Cycles with both kinds name the first source of each kind: the L
    # lookup of chunk 0 and that of the double chunk
    by_cycle = {}
    for r in reports:
        by_cycle.setdefault(r["cycle"], []).append(r)
    both = [rs for rs in by_cycle.values() if len(rs) == 2]
    if not both:
        bench.fail("no cycle with both kinds of error")
    for corrected, uncorrectable in both:
        if (corrected["table_id"], corrected["address"] >> 8, corrected["address"] & 0x7F) != \
                (TBL_CHUNK_L, TILE_INDEX << 4, word_l) or \
                (uncorrectable["table_id"], uncorrectable["address"]) != \
                (TBL_CHUNK_L, (TILE_INDEX << 12) | (double_chunk << 8) | word_l):
            bench.fail(f"logged errors of one cycle: {corrected}, {uncorrectable}")
    bench.dut._log.info(f"counted {totals}, most corrected in one cycle {busiest}, "
                        f"{len(both)} cycles with both kinds")
    bench.finish("error_counts_above_report_limit")


@cocotb.test()
async def candidate_wait_for_read(dut):
    """Back-to-back vector requests: a compare or write is taken only after
    the READ_SET that loads its candidate has answered."""
    bench = await prepared_bench(dut, 0xCA4, vectors=True)
    bench.back_to_back = True
    bench.maint_prob = 1.0
    bench.header_prob = 0.3
    bench.stall_prob = 0.2
    free = bench.free_ids()
    per_chunk = []
    for c in range(TILE_CHUNKS):
        ops = []
        for _ in range(12):
            source = bench.rng.randrange(bench.chunk_id_limit)
            target = bench.rng.choice(sorted(free[c]))
            ops.append((VEC_READ_SET, source, 1, bench.rng.randrange(SLOTS)))
            ops.append((VEC_WRITE, target, 0, 0))
            ops.append((VEC_COMPARE, target, 0, 0))
            ops.append((VEC_READ_SET, target, 0, bench.rng.randrange(SLOTS)))
            ops.append((VEC_COMPARE, source, 0, 0))
        per_chunk.append(ops)
    bench.vec_program = bench.lockstep(per_chunk)
    await bench.run_program(20000)
    bench.back_to_back = False
    await bench.run(DRAIN_CYCLES)
    if bench.candidate_waits == 0:
        bench.fail("no request waited for its candidate")
    bench.dut._log.info(f"requests held for the candidate in {bench.candidate_waits} cycles")
    bench.finish("candidate_wait_for_read")

# ============================================================================
# engine_tb.py : command-level tests of the update engine
# ============================================================================

import ipaddress
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common import secded_model
from env.headers import ipv4
from engine_model import (
    BOUNDARY_IN_USE,
    DONE,
    DONE_STALE,
    MALFORMED,
    NO_VECTOR_SPACE,
    OP_ADD_BOUNDARY,
    OP_ASSIGN_PROFILE,
    OP_COMMIT,
    OP_DELETE,
    OP_INSERT,
    OP_MODIFY_ACTION,
    OP_READ_COUNTERS,
    OP_REMOVE_BOUNDARY,
    PROFILE_DISABLED,
    PROFILE_IPV4,
    PROFILE_IPV6,
    SLOT_EMPTY,
    SLOT_OCCUPIED,
    TCAM_ENTRY_BUSY,
    TABLE_WORDS,
    TILE_CHUNKS,
    UNCORRECTABLE,
    VEC_IDS,
    EngineModel,
    Rule,
    SignatureSystem,
    chunk_cover,
)

NUM_TILES      = 3
HALF_W         = 11
ID_MASK        = 0x3F
REF_W          = 9
LANDING_LIMIT  = 1200
REBUILD_LIMIT  = 5000
WATCHDOG       = 20000
HDR_BYTES      = 128
FRAME_LEN      = 64
TBL_CHUNK_E    = 1
TBL_VECTOR     = 2
TBL_LANE_META  = 3
TBL_BOUNDARY   = 6
INJECT_TILE_W  = 4
# Bits of unit_regs_inject_done, numbered as the ErrSrc* sources of
# engine_harness.sv and dacl_top.sv
DONE_TILES     = 0
DONE_RANGE     = NUM_TILES + 2
DONE_ENGINE    = NUM_TILES + 6
STATUS_NAMES   = {
    0: "DONE", 1: "DONE_STALE", 2: "SLOT_OCCUPIED", 3: "SLOT_EMPTY",
    4: "NO_VECTOR_SPACE", 5: "RANGE_NOT_ON_BOUNDARIES", 6: "BOUNDARY_LIST_FULL",
    7: "BOUNDARY_PRESENT", 8: "BOUNDARY_ABSENT", 9: "BOUNDARY_IN_USE",
    10: "PROFILE_MISMATCH", 11: "GANG_NOT_ALIGNED", 12: "TCAM_ENTRY_BUSY",
    13: "UNCORRECTABLE", 14: "MALFORMED",
}


# ============================================================================
# Bench
# ============================================================================

def command_image(words):
    """Command words packed into the image of the command port"""
    image = 0
    for i, w in enumerate(words):
        image |= (w & 0xFFFFFFFF) << (32 * i)
    return image


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = EngineModel(NUM_TILES)
        self.cycle = 0
        self.grants = []
        self.signatures = SignatureSystem()

    async def start(self, load=False):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.cmd_valid.value = 0
        dut.cmd_image.value = 0
        dut.cmd_uncorrectable.value = 0
        dut.cpl_full.value = 0
        dut.inject.value = 0
        dut.scrub_req.value = 0
        dut.s_axis_hdr_tdata.value = 0
        dut.s_axis_hdr_tkeep.value = (1 << HDR_BYTES) - 1
        dut.s_axis_hdr_tlast.value = 1
        dut.s_axis_hdr_tuser.value = FRAME_LEN
        dut.m_axis_res_tready.value = 1
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, "s_axil_" + name).value = 0
        dut.s_axil_awaddr.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = 0
        dut.s_axil_wstrb.value = 0
        dut.s_axil_araddr.value = 0
        dut.s_axil_arprot.value = 0
        self.set_load(load)
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        cocotb.start_soon(self.count_cycles())
        for _ in range(10000):
            await RisingEdge(dut.clk)
            if int(dut.ready.value):
                break
        else:
            raise AssertionError("initialization did not finish in 10000 cycles")

    def set_load(self, load):
        """Full lookup load keeps a non-IP header waiting in every cycle."""
        self.dut.s_axis_hdr_tvalid.value = int(load)

    async def count_cycles(self):
        edge = RisingEdge(self.dut.clk)
        grant = self.dut.slot_grant
        while True:
            await edge
            self.cycle += 1
            if int(grant.value):
                self.grants.append(self.cycle)

    async def command(self, words):
        """Issue one command image, return (status, completion words, cycles
        from the cycle the engine took the command to its completion)."""
        dut = self.dut
        dut.cmd_image.value = command_image(words)
        dut.cmd_valid.value = 1
        start = None
        for _ in range(WATCHDOG):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.cmd_pop.value):
                # The engine latches the command one cycle before the pop
                start = self.cycle - 1
                break
        else:
            raise AssertionError("watchdog: command not taken")
        await RisingEdge(dut.clk)
        dut.cmd_valid.value = 0
        for _ in range(WATCHDOG):
            await ReadOnly()
            if int(dut.cpl_push.value):
                cpl = int(dut.cpl_image.value)
                words_out = [(cpl >> (32 * i)) & 0xFFFFFFFF for i in range(8)]
                cycles = self.cycle - start
                await RisingEdge(dut.clk)
                head = words_out[0]
                assert head >> 31 == 1, "completion valid bit clear"
                assert (head >> 8) & 0xF == words[0] & 0xF, "completion opcode"
                assert (head >> 16) & 0xFFF == (words[0] >> 16) & 0xFFF, "completion rule ID"
                return head & 0x1F, words_out, cycles
            await RisingEdge(dut.clk)
        raise AssertionError("watchdog: no completion within %d cycles" % WATCHDOG)

    async def command_stream(self, images, tile, banks):
        """Queue command images back to back and return (status, cycles) of
        each. The tile is checked one cycle after each completion against
        banks[i], the model's (shadow, active) banks after command i, while
        the next command is still in its walk."""
        dut = self.dut
        taken = []
        cocotb.start_soon(self.feed(images, taken))
        results = []
        pending = None
        for _ in range(WATCHDOG * len(images)):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if pending is not None:
                shadow = self.shadow_bank()
                model_shadow, model_active = banks[pending]
                self.check_tile(tile, [(shadow, model_shadow), (1 - shadow, model_active)])
                pending = None
                if len(results) == len(images):
                    await RisingEdge(dut.clk)
                    return results
            if int(dut.cpl_push.value):
                index = len(results)
                head = int(dut.cpl_image.value) & 0xFFFFFFFF
                words = images[index]
                assert head >> 31 == 1, "completion valid bit clear"
                assert (head >> 8) & 0xF == words[0] & 0xF, "completion opcode"
                assert (head >> 16) & 0xFFF == (words[0] >> 16) & 0xFFF, "completion rule ID"
                results.append((head & 0x1F, self.cycle - taken[index]))
                pending = index
        raise AssertionError("watchdog: %d of %d completions" % (len(results), len(images)))

    async def feed(self, images, taken):
        dut = self.dut
        for words in images:
            dut.cmd_image.value = command_image(words)
            dut.cmd_valid.value = 1
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                if int(dut.cmd_pop.value):
                    taken.append(self.cycle - 1)
                    break
            await RisingEdge(dut.clk)
        dut.cmd_valid.value = 0

    # ------------------------------------------------------------------
    # Commands with model expectations
    # ------------------------------------------------------------------
    async def expect(self, words, expected, what):
        status, cpl, cycles = await self.command(words)
        assert status == expected, "%s: status %s, model %s" % (
            what, STATUS_NAMES.get(status, status), STATUS_NAMES.get(expected, expected))
        return cpl, cycles

    async def insert(self, tile, slot, rule):
        expected = self.model.insert(tile, slot, rule)
        return await self.expect(rule.words(OP_INSERT, 256 * tile + slot), expected,
                                 "insert %d.%d" % (tile, slot))

    async def delete(self, tile, slot):
        expected = self.model.delete(tile, slot)
        words = [0] * 32
        words[0] = OP_DELETE | ((256 * tile + slot) << 16)
        return await self.expect(words, expected, "delete %d.%d" % (tile, slot))

    async def boundary(self, add, dst, value):
        if add:
            expected = self.model.add_boundary(dst, value)
        else:
            expected = self.model.remove_boundary(dst, value)
        words = [0] * 32
        words[0] = (OP_ADD_BOUNDARY if add else OP_REMOVE_BOUNDARY) | (int(dst) << 5)
        words[1] = value
        return await self.expect(words, expected, "boundary %s %d" % ("add" if add else "remove", value))

    async def profile(self, tile, profile, gang):
        expected = self.model.assign_profile(tile, profile, gang)
        words = [0] * 32
        words[0] = OP_ASSIGN_PROFILE | ((256 * tile) << 16)
        words[1] = profile | (int(gang) << 2)
        return await self.expect(words, expected, "profile %d" % tile)

    async def commit(self):
        self.model.commit()
        words = [0] * 32
        words[0] = OP_COMMIT
        cpl, cycles = await self.expect(words, DONE, "commit")
        # The resync runs after the completion; wait until the engine idles
        for _ in range(WATCHDOG):
            await RisingEdge(self.dut.clk)
            if not int(self.dut.engine_busy.value):
                return cpl
        raise AssertionError("watchdog: resync did not end")

    # ------------------------------------------------------------------
    # Table, vector and count inspection
    # ------------------------------------------------------------------
    def tile_handle(self, tile):
        return self.dut.g_tile[tile].u_tile

    def table_entries(self, tile, chunk):
        """Both banks' IDs of the 256 entries, read from the E copy."""
        mem = self.tile_handle(tile).g_chunk[chunk].u_chunk_table.u_engine_copy.g_flops.mem
        ids = [[0, 0] for _ in range(256)]
        for a in range(TABLE_WORDS):
            word = int(mem[a].value)
            for entry in range(2):
                for bank in range(2):
                    half = (word >> (HALF_W * (2 * entry + bank))) & ((1 << HALF_W) - 1)
                    ids[a + 128 * entry][bank] = half & ID_MASK
        return ids

    def vector(self, tile, chunk, vec_id):
        mem = self.tile_handle(tile).u_vectors.g_vector[chunk].u_vector_mem.g_flops.mem
        return int(mem[vec_id].value) & ((1 << 256) - 1)

    def lane_counts(self, tile, chunk):
        """Per-bank counts and signatures of the 64 IDs from the lane RAMs."""
        lane = self.dut.u_update_engine.g_position[tile % 3].g_chunk[chunk].g_lane.u_lane
        counts = [[0, 0] for _ in range(VEC_IDS)]
        sigs = [0] * VEC_IDS
        for half in range(2):
            mem = lane.u_meta.g_meta_ram[half].u_meta_ram.g_flops.mem
            for j in range(32):
                word = int(mem[(tile // 3) * 32 + j].value)
                vid = 2 * j + half
                counts[vid] = [word & 0x1FF, (word >> REF_W) & 0x1FF]
                sigs[vid] = (word >> (2 * REF_W)) & 0xFFFF
        return counts, sigs

    # ------------------------------------------------------------------
    # Error injection and reports
    # ------------------------------------------------------------------
    def arm_injection(self, table, tile, flip_mask, data=False):
        """Arm one injection and disarm it on the owner's done pulse, as the
        register block does."""
        self.inject_applied = None
        owners = {TBL_LANE_META: DONE_ENGINE, TBL_BOUNDARY: DONE_RANGE}
        owner = owners.get(table, DONE_TILES + tile)
        self.dut.inject.value = ((int(data) << (13 + INJECT_TILE_W)) |
                                 (1 << (12 + INJECT_TILE_W)) | (table << (8 + INJECT_TILE_W)) |
                                 (tile << 8) | flip_mask)
        cocotb.start_soon(self.watch_injection(owner))

    async def watch_injection(self, owner):
        while True:
            await ReadOnly()
            if (int(self.dut.unit_regs_inject_done.value) >> owner) & 1:
                self.inject_applied = self.cycle
                self.dut._log.info("injection applied in cycle %d", self.cycle)
                await RisingEdge(self.dut.clk)
                self.dut.inject.value = 0
                return
            await RisingEdge(self.dut.clk)

    async def watch_errors(self):
        """Collect the engine's uncorrectable error reports by table."""
        self.uncorrectable_tables = []
        report = self.dut.u_update_engine.engine_regs_err
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            word = int(report.value)
            if (word >> 20) & 1:
                self.uncorrectable_tables.append((word >> 16) & 0xF)

    def shadow_bank(self):
        return int(self.dut.epoch_unit_shadow_bank.value)

    def check_tile(self, tile, banks=None, chunks=range(TILE_CHUNKS)):
        """Tables against the model's vector sets, counts against tables."""
        shadow = self.shadow_bank()
        banks = banks or [(shadow, self.model.shadow), (1 - shadow, self.model.active)]
        for chunk in chunks:
            ids = self.table_entries(tile, chunk)
            counts, sigs = self.lane_counts(tile, chunk)
            cache = {}
            for bank, model_bank in banks:
                expected = self.model.vectors(model_bank, tile, chunk)
                for v in range(256):
                    vid = ids[v][bank]
                    if vid not in cache:
                        cache[vid] = self.vector(tile, chunk, vid)
                    assert cache[vid] == expected[v], (
                        "tile %d chunk %d value %d bank %d: ID %d holds %x, model %x" % (
                            tile, chunk, v, bank, vid, cache[vid], expected[v]))
            for bank in range(2):
                table_count = [0] * VEC_IDS
                for v in range(256):
                    table_count[ids[v][bank]] += 1
                for vid in range(VEC_IDS):
                    assert counts[vid][bank] == table_count[vid], (
                        "tile %d chunk %d ID %d bank %d: count %d, table %d" % (
                            tile, chunk, vid, bank, counts[vid][bank], table_count[vid]))
            # Exact deduplication: referenced IDs hold distinct vectors
            referenced = {ids[v][b] for v in range(256) for b in range(2)}
            contents = [cache[vid] if vid in cache else self.vector(tile, chunk, vid)
                        for vid in referenced]
            assert len(set(contents)) == len(contents), (
                "tile %d chunk %d: duplicate vectors among referenced IDs" % (tile, chunk))
            for vid, content in zip(referenced, contents):
                against = self.signatures.add(content, sigs[vid])
                assert against is None, (
                    "tile %d chunk %d ID %d: signature %04x of vector %x is not the XOR of "
                    "the signatures of the %d stored vectors that XOR to it: %s" % (
                        tile, chunk, vid, sigs[vid], content, len(against),
                        ["%x:%04x" % pair for pair in against]))
            assert self.vector(tile, chunk, 0) == 0, "ID 0 is not the empty vector"

    def snapshot(self, tiles):
        snap = {}
        for tile in tiles:
            for chunk in range(TILE_CHUNKS):
                snap[(tile, chunk)] = (self.table_entries(tile, chunk),
                                       self.lane_counts(tile, chunk)[0])
        return snap


def host_rule(last_byte, prio=100, action=0):
    return Rule(src_value=0x0A000000 | last_byte, src_mask=0xFFFFFFFF, prio=prio, action=action)


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def ipv4_inserts_and_purge(dut):
    """Inserts in IPv4 tiles, a delete that purges, commit and resync."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(0x1A4)
    await bench.boundary(True, False, 1024)
    await bench.boundary(True, True, 80)
    await bench.boundary(True, True, 81)
    rules = []
    for slot in range(6):
        rule = Rule(src_value=rng.getrandbits(32), src_mask=0xFFFFFF00 << rng.randrange(3) & 0xFFFFFFFF,
                    dst_value=rng.getrandbits(32), dst_mask=rng.choice([0, 0xFF000000, 0xFFFFFFFF]),
                    src_ports=rng.choice([(0, 0xFFFF), (0, 1023), (1024, 0xFFFF)]),
                    dst_ports=rng.choice([(0, 0xFFFF), (80, 80)]),
                    proto_value=6, proto_mask=rng.choice([0, 0xFF]), prio=slot)
        rules.append(rule)
        await bench.insert(slot % 2, slot, rule)
    bench.check_tile(0)
    bench.check_tile(1)
    await bench.commit()
    bench.check_tile(0)
    await bench.delete(0, 2)
    await bench.delete(0, 2)
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)
    bench.check_tile(1)


@cocotb.test()
async def ipv6_gang_insert(dut):
    """Whole-gang IPv6 profile, one IPv6 rule over all 39 lanes."""
    bench = Bench(dut)
    await bench.start()
    await bench.profile(0, PROFILE_IPV6, False)
    await bench.profile(1, PROFILE_IPV6, True)
    await bench.profile(0, 3, False)
    await bench.profile(5, PROFILE_IPV4, False)
    await bench.profile(0, PROFILE_IPV6, True)
    await bench.profile(1, PROFILE_IPV4, False)
    await bench.commit()
    rule = Rule(ipv6=True, src_value=0x20010DB8 << 96, src_mask=((1 << 48) - 1) << 80,
                dst_value=(0xFE80 << 112) | 0x1234, dst_mask=(1 << 128) - 1,
                proto_value=17, proto_mask=0xFF, prio=7)
    await bench.insert(0, 9, rule)
    await bench.insert(1, 9, Rule(ipv6=True))
    for tile in range(3):
        bench.check_tile(tile)
    await bench.commit()
    for tile in range(3):
        bench.check_tile(tile)
    await bench.delete(0, 9)
    for tile in range(3):
        bench.check_tile(tile)

    # The whole gang goes back to IPv4 and loses its rules
    await bench.profile(0, PROFILE_IPV4, True)
    for tile in range(3):
        bench.check_tile(tile)
    await bench.commit()
    for tile in range(3):
        bench.check_tile(tile)


@cocotb.test()
async def wildcard_among_exact_rules(dut):
    """Wildcard rules among 40 exact rules: their deletes leave them stale,
    the other slot takes a new rule, purging the old bits and setting the
    new ones in one pass, and the first is purged as exact rules go."""
    bench = Bench(dut)
    await bench.start()
    await bench.insert(0, 200, Rule(prio=1))
    await bench.insert(0, 201, Rule(prio=2, proto_value=6, proto_mask=0xFF))
    for i in range(40):
        await bench.insert(0, i, host_rule(i + 1))
    await bench.commit()
    bench.check_tile(0)
    await bench.delete(0, 200)
    await bench.delete(0, 201)
    assert bench.model.shadow.slots[0][200][1] is False
    assert bench.model.shadow.slots[0][201][1] is False
    bench.check_tile(0)
    await bench.commit()
    replacement = Rule(prio=3, dst_value=0x0B000000, dst_mask=0xFF000000)
    await bench.insert(0, 201, replacement)
    for i in range(30):
        await bench.delete(0, i)
    await bench.commit()
    bench.check_tile(0)
    await bench.delete(0, 200)
    assert 200 not in bench.model.shadow.slots[0]
    await bench.insert(0, 201, replacement)
    assert bench.model.shadow.slots[0][201][1] is True
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)


@cocotb.test()
async def purge_landing_many_vectors(dut):
    """A delete whose purge reads 63 referenced vectors of one chunk memory
    lands within 1,200 cycles under full lookup load."""
    bench = Bench(dut)
    await bench.start()
    for i in range(63):
        await bench.insert(0, i, host_rule(i + 1))
    await bench.commit()
    bench.set_load(True)
    _, cycles = await bench.delete(0, 17)
    dut._log.info("purge over 63 vectors landed in %d cycles", cycles)
    assert cycles <= LANDING_LIMIT, "landing %d cycles over %d" % (cycles, LANDING_LIMIT)
    bench.set_load(False)
    bench.check_tile(0)


@cocotb.test()
async def budget_refusal_changes_nothing(dut):
    """An insert that needs more vectors than the budget allows is refused
    and leaves tables and counts as they were."""
    bench = Bench(dut)
    await bench.start()
    for i in range(32):
        await bench.insert(0, i, host_rule(i + 1))
    await bench.commit()
    before = bench.snapshot([0])
    expected = bench.model.insert(0, 100, Rule(prio=5))
    assert expected == NO_VECTOR_SPACE, "model does not refuse the wildcard insert"
    status, _, _ = await bench.command(Rule(prio=5).words(OP_INSERT, 100))
    assert status == NO_VECTOR_SPACE, "status %s" % STATUS_NAMES.get(status)
    after = bench.snapshot([0])
    assert before == after, "a refused insert changed tables or counts"
    bench.check_tile(0)


@cocotb.test()
async def boundary_split_across_tiles(dut):
    """A boundary split duplicates the interval entry in every IPv4 tile;
    a removal is refused while any tile tells the two sides apart."""
    bench = Bench(dut)
    await bench.start()
    await bench.boundary(True, False, 1000)
    await bench.boundary(True, False, 3000)
    await bench.insert(0, 1, Rule(src_ports=(1000, 2999), prio=1))
    await bench.insert(1, 2, Rule(src_ports=(0, 999), prio=2))
    await bench.insert(2, 3, Rule(src_ports=(3000, 0xFFFF), prio=3))
    await bench.commit()
    await bench.boundary(True, False, 2000)
    for tile in range(3):
        bench.check_tile(tile)
    assert bench.model.remove_boundary(False, 1000) == BOUNDARY_IN_USE
    status, _, _ = await bench.command([OP_REMOVE_BOUNDARY, 1000] + [0] * 30)
    assert status == BOUNDARY_IN_USE, "status %s" % STATUS_NAMES.get(status)
    await bench.boundary(False, False, 2000)
    for tile in range(3):
        bench.check_tile(tile)
    await bench.commit()
    for tile in range(3):
        bench.check_tile(tile)


def valid_bit(handle):
    """The valid field, the top bit of a packed request or response."""
    value = handle.value
    return int(value) >> (len(value) - 1)


# Cycles after the resync pulse at which a case upsets shadow boundary records
UPSET_AFTER_RESYNC = 4


def upset_boundary_records(bench, records):
    """Invert check bit 0 of each (bank, field, record) of the boundary lists,
    record 127 being the count of the list. A write lands at the next edge,
    so the flips of one flop vector are gathered into one write."""
    block = bench.dut.u_port_range.u_port_bounds.g_bank
    masks = {}
    for bank, field, record in records:
        lists = block[bank].g_field[field]
        if record == 0x7F:
            handle, bit = lists.count_word_check_q, 0
        else:
            handle, bit = lists.check_q, 6 * record
        mask = masks.get(handle._path, (handle, 0))[1] ^ (1 << bit)
        masks[handle._path] = (handle, mask)
    for handle, mask in masks.values():
        handle.value = int(handle.value) ^ mask


async def behind_commit(bench, words, upsets=()):
    """Push a commit and the command words directly behind it, as a queue
    holding both would, and return the two completion statuses and the
    longest time from a request of the port range encoder to its response,
    one cycle when no request waits. Upsets, as (field, record) pairs, are
    made in the new shadow bank while the resync runs."""
    dut = bench.dut
    commit = [OP_COMMIT] + [0] * 31
    taken = []
    cocotb.start_soon(bench.feed([commit, words], taken))
    request = dut.u_port_range.engine_range_req
    response = dut.u_port_range.range_engine_rsp
    statuses = []
    asked = None
    longest = 0
    resync_seen = None
    for _ in range(WATCHDOG):
        await RisingEdge(dut.clk)
        if upsets and resync_seen is not None and bench.cycle - resync_seen == UPSET_AFTER_RESYNC:
            assert int(dut.resync_busy.value), "resync ended before the upsets"
            upset_boundary_records(bench, [(bench.shadow_bank(), field, record)
                                           for field, record in upsets])
        await ReadOnly()
        if resync_seen is None and int(dut.resync_busy.value):
            resync_seen = bench.cycle
        if valid_bit(response):
            longest = max(longest, bench.cycle - asked)
            asked = None
        if valid_bit(request):
            asked = bench.cycle
        if int(dut.cpl_push.value):
            statuses.append(int(dut.cpl_image.value) & 0x1F)
            if len(statuses) == 2:
                break
    else:
        raise AssertionError("watchdog: %d of 2 completions" % len(statuses))
    for _ in range(WATCHDOG):
        await RisingEdge(dut.clk)
        if not int(dut.engine_busy.value):
            return statuses, longest
    raise AssertionError("watchdog: engine still busy")


async def covered_upper_interval(dut):
    """Source boundaries 1, 6075 and 65535 and a rule in slot 4 of tile 0
    that covers source ports 6075 to 65534, committed twice so that both
    banks hold the list."""
    bench = Bench(dut)
    await bench.start()
    bench.range_reports = EngineReports(bench, dut.u_port_range.range_regs_err)
    for value in (1, 6075, 0xFFFF):
        await bench.boundary(True, False, value)
    await bench.insert(0, 4, Rule(src_ports=(6075, 0xFFFE), prio=4))
    await bench.commit()
    await bench.commit()
    return bench


async def behind_commit_case(bench, what, words, model_step, expected, upsets=()):
    """One command pushed behind a commit whose resync leaves single-bit
    errors in the new shadow lists: the source-port count by an injection,
    or the records named by upsets. The command must complete as on a clean
    list after waiting for the repair, and every error is reported once, as
    corrected."""
    since = bench.cycle
    if not upsets:
        bench.arm_injection(TBL_BOUNDARY, 0, 0x04)
    bench.model.commit()
    assert model_step() == expected, what
    statuses, latency = await behind_commit(bench, words, upsets)
    assert statuses == [DONE, expected], "%s: statuses %s, expected %s" % (
        what, [STATUS_NAMES.get(s, s) for s in statuses], STATUS_NAMES[expected])
    if not upsets:
        assert bench.inject_applied is not None, "%s: injection not taken" % what
    shadow = bench.shadow_bank()
    found = bench.range_reports.since(since)
    assert sorted((r["table"], r["address"], r["correctable"], r["uncorrectable"])
                  for r in found) == sorted(
        (TBL_BOUNDARY, (shadow << 8) | (field << 7) | record, 1, 0)
        for field, record in upsets or [(0, 0x7F)]), "%s: range reports %s" % (what, found)
    bench.dut._log.info("%s behind the commit: %s, encoder answered in %d cycles", what,
                        STATUS_NAMES[statuses[1]], latency)
    assert latency > 1, "%s: no request waited for the repair" % what
    bench.check_tile(0)


@cocotb.test()
async def boundary_commands_over_resync_injection(dut):
    """An injection taken by a commit's resync leaves a single-bit error in
    the source-port count of the new shadow bank, which the repair corrects
    only after the resync. A remove of 65535 and then an add queued behind
    such a commit start while the count waits for its repair. The remove is
    refused as in use and the add is done, as on a clean list."""
    bench = await covered_upper_interval(dut)
    await behind_commit_case(bench, "remove 65535", [OP_REMOVE_BOUNDARY, 0xFFFF] + [0] * 30,
                             lambda: bench.model.remove_boundary(False, 0xFFFF),
                             BOUNDARY_IN_USE)
    await behind_commit_case(bench, "add 30000", [OP_ADD_BOUNDARY, 30000] + [0] * 30,
                             lambda: bench.model.add_boundary(False, 30000), DONE)


@cocotb.test()
async def insert_over_resync_upsets(dut):
    """Upsets made while a resync runs leave single-bit errors in four
    records of the new shadow lists, which the repair corrects one after
    another once the resync has ended. The range translations of an insert
    queued behind the commit wait for them, and the insert is done."""
    bench = await covered_upper_interval(dut)
    upper = Rule(src_ports=(6075, 0xFFFE), prio=5)
    await behind_commit_case(bench, "insert 0.5", upper.words(OP_INSERT, 5),
                             lambda: bench.model.insert(0, 5, upper), DONE,
                             [(0, 0x7F), (0, 1), (0, 2), (1, 0x7F)])


# Records of both banks and fields of the boundary lists, which the sweep
# reads one a cycle
SWEEP_RECORDS       = 512
OP_RESTORE_BOUNDARY = 9
BOUND_PROBE         = 1
BOUND_INSERT        = 2


class RangeRequests:
    """Every request of the engine to the port range encoder, as (op,
    request cycle, answer cycle)."""

    def __init__(self, bench):
        self.bench = bench
        self.seen = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.bench.dut
        request = dut.u_port_range.engine_range_req
        response = dut.u_port_range.range_engine_rsp
        pending = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if pending is not None and valid_bit(response):
                self.seen.append((pending[0], pending[1], self.bench.cycle))
                pending = None
            if valid_bit(request):
                width = len(request.value)
                pending = ((int(request.value) >> (width - 4)) & 0x7, self.bench.cycle)

    def first(self, op, since):
        found = [entry for entry in self.seen if entry[0] == op and entry[1] >= since]
        assert found, "no range request of op %d since cycle %d" % (op, since)
        return found[0]


async def sweep_past(dut, record, offset):
    """Return in the cycle after the one in which the sweep address stands
    offset records past record, modulo the sweep pass. A negative offset
    places the sweep before the record."""
    sweep = dut.u_port_range.u_port_bounds.sweep_addr_q
    for _ in range(SWEEP_RECORDS + 1):
        await ReadOnly()
        at = int(sweep.value)
        await RisingEdge(dut.clk)
        if (at - record) % SWEEP_RECORDS == offset % SWEEP_RECORDS:
            return
    raise AssertionError("sweep address never stood %d records past record %d"
                         % (offset, record))


async def after_probe_answer(dut):
    """Return in the cycle after the answer of the next boundary probe."""
    request = dut.u_port_range.engine_range_req
    response = dut.u_port_range.range_engine_rsp
    probing = False
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if probing and valid_bit(response):
            break
        width = len(request.value)
        probing = bool(valid_bit(request) and
                       (int(request.value) >> (width - 4)) & 0x7 == BOUND_PROBE)
    await RisingEdge(dut.clk)


async def timed_boundary_add(bench, requests, value):
    """Add a source boundary and return the cycles from its push to the
    answer of its probe and to the request of its insert."""
    pushed = bench.cycle
    await bench.boundary(True, False, value)
    probe = requests.first(BOUND_PROBE, pushed)
    insert = requests.first(BOUND_INSERT, pushed)
    return probe[2] - pushed, insert[1] - pushed


@cocotb.test()
async def boundary_add_refused_at_edit(dut):
    """A shadow source boundary record, written by an add, takes an upset in
    two check bits after a second add has probed the list and before it
    edits it. The edit's read hands the record to the repair port, which
    marks it, so the add is refused as uncorrectable and leaves the
    port-chunk tables and lane counts of every tile as they were. Restore
    boundary then clears the mark, and after a commit a header classifies
    on the unchanged list."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench, dut.u_port_range.range_regs_err)
    requests = RangeRequests(bench)
    for value in (1000, 2000, 3000):
        await bench.boundary(True, False, value)
    rule = Rule(src_ports=(2000, 2999), prio=5, action=0x5151)
    await bench.insert(0, 1, rule)
    await bench.commit()
    await bench.commit()

    # The add of 5000 writes record 3 and times a clean add
    probe_cycles, edit_cycles = await timed_boundary_add(bench, requests, 5000)
    dut._log.info("clean add: probe answered after %d cycles, edit asked after %d",
                  probe_cycles, edit_cycles)
    assert edit_cycles > probe_cycles + 20, "no window between probe and edit"

    # Upset record 3 once the probe of the add of 500 is answered. The
    # parity stays even, so only a decode finds it.
    shadow = bench.shadow_bank()
    record = (shadow << 8) | 3
    checks = dut.u_port_range.u_port_bounds.g_bank[shadow].g_field[0].check_q
    upset = {}

    async def upset_after_probe():
        await after_probe_answer(dut)
        checks.value = int(checks.value) ^ (0x3 << (VALUE_CHECK_W * 3))
        upset["cycle"] = bench.cycle

    # Push the add when the sweep will read record 3 a few cycles before the
    # probe is answered, so that the sweep cannot find the upset before the
    # edit does
    await sweep_past(dut, record, 8 - probe_cycles)
    before = bench.snapshot(range(NUM_TILES))
    pushed = bench.cycle
    cocotb.start_soon(upset_after_probe())
    words = [OP_ADD_BOUNDARY, 500] + [0] * 30
    status, _, cycles = await bench.command(words)

    probe = requests.first(BOUND_PROBE, pushed)
    insert = requests.first(BOUND_INSERT, pushed)
    marks = [r["cycle"] for r in reports.since(pushed)
             if r["table"] == TBL_BOUNDARY and r["address"] == record and r["uncorrectable"]]
    dut._log.info("add of 500: probe answered in cycle %d, record upset in cycle %s, edit "
                  "asked in cycle %d and answered in cycle %d, record marked in %s, %s after "
                  "%d cycles", probe[2], upset.get("cycle"), insert[1], insert[2], marks,
                  STATUS_NAMES.get(status, status), cycles)
    assert "cycle" in upset and probe[2] <= upset["cycle"] < insert[1], (
        "record not upset between probe and edit")
    assert len(marks) == 1 and insert[1] <= marks[0] <= insert[2], (
        "record not marked while the edit waited")
    assert status == UNCORRECTABLE, "add of 500: status %s" % STATUS_NAMES.get(status, status)
    assert bench.snapshot(range(NUM_TILES)) == before, "a refused add changed tables or counts"

    # Restore and commit
    restore = [OP_RESTORE_BOUNDARY, 5000 | (3 << 16)] + [0] * 30
    status, _, _ = await bench.command(restore)
    assert status == DONE, "restore of 5000: status %s" % STATUS_NAMES.get(status, status)
    await bench.commit()
    for tile in range(NUM_TILES):
        bench.check_tile(tile)
    hdr = header_fields(0x0A000001, 0x0B000001, 2000, 80, 17)
    hdr["meta"] = 0
    [word] = await lookup(bench, [hdr])
    assert (word >> 45) & 1 == 0, "error result %x" % word
    assert (word >> 44) & 1 == 1, "miss on source port 2000: %x" % word
    assert (word >> 32) & 0xFFF == 1 and word & 0xFFFFFFFF == rule.action, (
        "rule %d action %x, expected rule 1 action %x" % (
            (word >> 32) & 0xFFF, word & 0xFFFFFFFF, rule.action))


# ============================================================================
# Boundary commands over upsets that parity misses
# ============================================================================

LIST_RECORDS     = 128
COUNT_RECORD     = 0x7F
VALUE_W          = 16
VALUE_CHECK_W    = 6
COUNT_W          = 7
FIELDS           = 2
CHUNK_WR_EN      = 39
SETTLE_CYCLES    = 600
WRITE_WATCH_TAIL = 4
SWEEP_CLEARANCE  = 8


def list_records(bench, bank, field):
    """The 128 records of one boundary list as (data, check) pairs, the
    count last."""
    lists = bench.dut.u_port_range.u_port_bounds.g_bank[bank].g_field[field]
    values = int(lists.value_q.value)
    checks = int(lists.check_q.value)
    records = [((values >> (VALUE_W * record)) & 0xFFFF,
                (checks >> (VALUE_CHECK_W * record)) & 0x3F)
               for record in range(LIST_RECORDS - 1)]
    records.append((int(lists.count_word_q.value), int(lists.count_word_check_q.value)))
    return records


def clean_records(bounds):
    """Records of a list that holds bounds with fresh check bits."""
    values = list(bounds) + [0] * (LIST_RECORDS - 1 - len(bounds))
    records = [(value, secded_model.encode(value, VALUE_W)) for value in values]
    records.append((len(bounds), secded_model.encode(len(bounds), COUNT_W)))
    return records


def write_record(bench, bank, field, record, value):
    """Replace a boundary record by another valid codeword, which neither
    parity nor a decoder can tell from a written one."""
    lists = bench.dut.u_port_range.u_port_bounds.g_bank[bank].g_field[field]
    values = int(lists.value_q.value) & ~(0xFFFF << (VALUE_W * record))
    checks = int(lists.check_q.value) & ~(0x3F << (VALUE_CHECK_W * record))
    lists.value_q.value = values | (value << (VALUE_W * record))
    lists.check_q.value = checks | (secded_model.encode(value, VALUE_W) << (VALUE_CHECK_W * record))


def check_lists(bench, what, shadow_records=None):
    """Both banks of both lists against the model, or the shadow source list
    against given records."""
    shadow = bench.shadow_bank()
    for bank, model_bank in ((shadow, bench.model.shadow), (1 - shadow, bench.model.active)):
        for field, name in enumerate(("src", "dst")):
            expected = clean_records(model_bank.bounds[name])
            if bank == shadow and field == 0 and shadow_records is not None:
                expected = shadow_records
            got = list_records(bench, bank, field)
            wrong = [(record, got[record], expected[record]) for record in range(LIST_RECORDS)
                     if got[record] != expected[record]]
            assert not wrong, "%s: bank %d %s list, (record, held, expected) %s" % (
                what, bank, name, wrong[:4])


class TableWrites:
    """Every engine write to a chunk table of any tile, every change of a
    lane metadata word of a port chunk and every change of a boundary
    record, by cycle, from start() to stop()."""

    def __init__(self, bench, lanes=True):
        self.bench = bench
        self.lanes = lanes
        self.running = False
        self.chunk_writes = []
        self.lane_changes = []
        self.list_changes = []

    def start(self):
        self.running = True
        self.lane_words = self.sample_lanes()
        self.records = self.sample_lists()
        cocotb.start_soon(self.watch())

    def stop(self):
        self.running = False

    def sample_lanes(self):
        if not self.lanes:
            return {}
        words = {}
        for tile in range(NUM_TILES):
            for chunk in (SRC_PORT_CHUNK, DST_PORT_CHUNK):
                lane = self.bench.dut.u_update_engine.g_position[tile % 3].g_chunk[chunk].g_lane
                for half in range(2):
                    mem = lane.u_lane.u_meta.g_meta_ram[half].u_meta_ram.g_flops.mem
                    for j in range(32):
                        words[(tile, chunk, 2 * j + half)] = int(mem[(tile // 3) * 32 + j].value)
        return words

    def sample_lists(self):
        return {(bank, field): list_records(self.bench, bank, field)
                for bank in range(2) for field in range(FIELDS)}

    async def watch(self):
        dut = self.bench.dut
        slice_mask = (1 << CHUNK_REQ_W) - 1
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.bench.cycle
            requests = int(dut.engine_tile_chunk_req.value)
            for tile in range(NUM_TILES):
                for chunk in range(TILE_CHUNKS):
                    req = (requests >> (CHUNK_REQ_W * (tile * TILE_CHUNKS + chunk))) & slice_mask
                    if req >> CHUNK_WR_EN & 1:
                        self.chunk_writes.append((cycle, tile, chunk))

            lane_words = self.sample_lanes()
            for key, word in lane_words.items():
                if word != self.lane_words[key]:
                    self.lane_changes.append((cycle,) + key)
            self.lane_words = lane_words

            records = self.sample_lists()
            for (bank, field), now in records.items():
                before = self.records[(bank, field)]
                for record in range(LIST_RECORDS):
                    if now[record] != before[record]:
                        self.list_changes.append(
                            (cycle, bank, field, record, before[record], now[record]))
            self.records = records


def check_nothing_written(writes, what, own_changes=()):
    """No chunk-table write and no lane word change, and no record change
    but those the case made itself, as (bank, field, record, new word)."""
    assert not writes.chunk_writes, "%s: chunk-table writes (cycle, tile, chunk) %s" % (
        what, writes.chunk_writes[:4])
    assert not writes.lane_changes, "%s: lane words changed (cycle, tile, chunk, ID) %s" % (
        what, writes.lane_changes[:4])
    others = [change for change in writes.list_changes
              if (change[1], change[2], change[3], change[5]) not in own_changes]
    assert not others, "%s: boundary records changed (cycle, bank, field, record, old, new) %s" % (
        what, others[:4])


async def command_watched(bench, words, writes):
    """One command with the table watch running from its push to a few
    cycles after its completion."""
    writes.start()
    status, _, cycles = await bench.command(words)
    await ClockCycles(bench.dut.clk, WRITE_WATCH_TAIL)
    writes.stop()
    return status, cycles


async def expect_source_ports(bench, ports, what):
    """Headers on the given source ports classify as the model's active bank
    gives, without the error flag."""
    hdrs = []
    for port in ports:
        hdr = header_fields(0x0A000001, 0x0B000001, port, 80, 17)
        hdr["meta"] = 0
        hdrs.append(hdr)
    words = await lookup(bench, hdrs)
    for hdr, word in zip(hdrs, words):
        best = expected_winner(bench.model.active, hdr, NUM_TILES)
        port = hdr["sport"]
        assert (word >> 45) & 1 == 0, "%s: error result %x on source port %d" % (what, word, port)
        if best is None:
            assert (word >> 44) & 1 == 0, "%s: hit %x on source port %d" % (what, word, port)
            continue
        assert (word >> 44) & 1, "%s: miss on source port %d, model rule %d" % (
            what, port, best[0][1])
        assert (word >> 32) & 0xFFF == best[0][1] and word & 0xFFFFFFFF == best[1].action, (
            "%s: source port %d hits rule %d action %x, model rule %d action %x" % (
                what, port, (word >> 32) & 0xFFF, word & 0xFFFFFFFF, best[0][1],
                best[1].action))


async def boundary_bench(dut, rule, committed=(1000, 2000, 3000), added=()):
    """Source boundaries and one rule in slot 1 of tile 0, committed twice so
    that both banks hold the list, then further boundaries added to the
    shadow list only. Each added boundary must split an interval that the
    rule covers, so that the table watch sees its writes."""
    bench = Bench(dut)
    await bench.start()
    bench.range_reports = EngineReports(bench, dut.u_port_range.range_regs_err)
    bench.requests = RangeRequests(bench)
    for value in committed:
        await bench.boundary(True, False, value)
    await bench.insert(0, 1, rule)
    await bench.commit()
    await bench.commit()

    # Watch control on clean adds
    for value in added:
        writes = TableWrites(bench)
        writes.start()
        await bench.boundary(True, False, value)
        await ClockCycles(dut.clk, WRITE_WATCH_TAIL)
        writes.stop()
        seen = (len(writes.chunk_writes), len(writes.lane_changes), len(writes.list_changes))
        assert all(seen), "add %d: watch saw (chunk writes, lane changes, record changes) %s" % (
            value, seen)
    return bench


async def behind_count_upset(bench, what, words, model_step):
    """Push a commit whose resync writes the source-port count of the new
    shadow bank with data bits 1:0 inverted, so that a count of 3 reads 0
    with the check bits of 3 and its written flag clear, and the command
    words right behind it. The command must complete as on the clean list,
    and the count be restored from the active bank and reported once, as a
    corrected error."""
    dut = bench.dut
    since = bench.cycle
    writes = TableWrites(bench, lanes=False)
    writes.start()
    bench.arm_injection(TBL_BOUNDARY, 0, 0x03, data=True)
    bench.model.commit()
    count = len(bench.model.active.bounds["src"])
    expected = model_step()
    statuses, latency = await behind_commit(bench, words)
    writes.stop()
    assert bench.inject_applied is not None, "%s: injection not taken" % what

    shadow = bench.shadow_bank()
    upset = (count ^ 0x3, secded_model.encode(count, COUNT_W))
    upsets = [change for change in writes.list_changes
              if change[1:4] == (shadow, 0, COUNT_RECORD) and change[5] == upset]
    assert upsets, "%s: count never held %s, changes %s" % (what, upset, writes.list_changes[:8])
    dut._log.info("%s: count upset in cycle %d, %s behind the commit, encoder answered in "
                  "%d cycles", what, upsets[0][0], STATUS_NAMES.get(statuses[1], statuses[1]),
                  latency)
    assert statuses == [DONE, expected], "%s: statuses %s, expected %s" % (
        what, [STATUS_NAMES.get(s, s) for s in statuses], STATUS_NAMES[expected])
    for tile in range(NUM_TILES):
        bench.check_tile(tile)
    check_lists(bench, what)

    # Nothing may be left for the sweep to find
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    found = [(r["table"], r["address"], r["correctable"], r["uncorrectable"])
             for r in bench.range_reports.since(since)]
    assert found == [(TBL_BOUNDARY, (shadow << 8) | COUNT_RECORD, 1, 0)], (
        "%s: range reports (table, address, corrected, uncorrectable) %s" % (what, found))
    await bench.commit()
    await bench.commit()
    check_lists(bench, what + " after two commits")
    await expect_source_ports(bench, (0, 999, 1000, 2000, 2999, 3000, 3499, 3500, 0xFFFF), what)


@cocotb.test()
async def boundary_add_over_count_upset(dut):
    """An add queued behind a commit whose resync leaves an even-weight
    upset in the source-port count of the new shadow list. The add waits
    for the count to be restored and splits the list as on a clean list."""
    bench = await boundary_bench(dut, Rule(src_ports=(2000, 2999), prio=20, action=0x5151))
    await behind_count_upset(bench, "add 3500", [OP_ADD_BOUNDARY, 3500] + [0] * 30,
                             lambda: bench.model.add_boundary(False, 3500))


@cocotb.test()
async def insert_translation_over_count_upset(dut):
    """An insert on every source port queued behind a commit whose resync
    leaves an even-weight upset in the source-port count of the new shadow
    list. Its range translation waits for the restored count and the rule
    covers every interval of the list."""
    bench = await boundary_bench(dut, Rule(src_ports=(2000, 2999), prio=20, action=0x5151))
    wide = Rule(prio=10, action=0x6000)
    await behind_count_upset(bench, "insert 0.2", wide.words(OP_INSERT, 2),
                             lambda: bench.model.insert(0, 2, wide))


async def edit_over_moved_list(bench, words, record, value, what):
    """Run a boundary command and, once its probe is answered, replace a
    record of the shadow source list by another valid codeword that moves
    the command's value to another position. The record must have been
    written since the resync, because an unwritten record is held equal to
    the other bank. The edit must be refused as uncorrectable with nothing
    written."""
    dut = bench.dut
    shadow = bench.shadow_bank()
    writes = TableWrites(bench)
    before = bench.snapshot(range(NUM_TILES))
    moved = list_records(bench, shadow, 0)
    moved[record] = (value, secded_model.encode(value, VALUE_W))
    pushed = bench.cycle
    changed = {}

    async def move_after_probe():
        await after_probe_answer(dut)
        write_record(bench, shadow, 0, record, value)
        changed["cycle"] = bench.cycle

    cocotb.start_soon(move_after_probe())
    status, cycles = await command_watched(bench, words, writes)

    probe = bench.requests.first(BOUND_PROBE, pushed)
    edit = [entry for entry in bench.requests.seen
            if entry[0] != BOUND_PROBE and entry[1] >= pushed]
    dut._log.info("%s: probe answered in cycle %d, record %d moved to %d in cycle %s, edit "
                  "requests %s, %s after %d cycles", what, probe[2], record, value,
                  changed.get("cycle"), edit, STATUS_NAMES.get(status, status), cycles)
    assert "cycle" in changed, "%s: record not moved" % what
    assert edit and probe[2] <= changed["cycle"] < edit[0][1], (
        "%s: record not moved between probe and edit" % what)
    assert status == UNCORRECTABLE, "%s: status %s" % (what, STATUS_NAMES.get(status, status))
    check_nothing_written(writes, what, {(shadow, 0, record, moved[record])})
    assert bench.snapshot(range(NUM_TILES)) == before, "%s: tables or counts changed" % what
    check_lists(bench, what, moved)


@cocotb.test()
async def boundary_edit_moved_list(dut):
    """An add of 2500 probes position 2 of the source list 1000, 2000, 3000,
    in which 2000 was added after the commits. Before its edit, boundary
    2000 is replaced by a valid record of 2600, which puts 2500 at position
    1. The edit is refused as uncorrectable and no table, lane word or
    record is written."""
    bench = await boundary_bench(dut, Rule(src_ports=(1000, 2999), prio=5, action=0x5151),
                                 (1000, 3000), (2000,))
    await edit_over_moved_list(bench, [OP_ADD_BOUNDARY, 2500] + [0] * 30, 1, 2600, "add 2500")


@cocotb.test()
async def boundary_remove_moved_list(dut):
    """A remove of 2000 probes position 1 of the source list 1000, 2000,
    3000, in which 2000 was added after the commits and one rule covers
    both intervals beside it. Before its edit, boundary 2000 is replaced by
    a valid record of 1500, which puts 2000 at position 2. The edit is
    refused as uncorrectable and no table, lane word or record is
    written."""
    bench = await boundary_bench(dut, Rule(src_ports=(1000, 2999), prio=5, action=0x5151),
                                 (1000, 3000), (2000,))
    await edit_over_moved_list(bench, [OP_REMOVE_BOUNDARY, 2000] + [0] * 30, 1, 1500,
                               "remove 2000")


@cocotb.test()
async def boundary_add_over_written_upset(dut):
    """An add of 5000 writes record 3 of the source list, whose check bits
    then take an even-weight upset a few cycles after the sweep has passed
    it. An add of 500 that would shift the record is refused as
    uncorrectable with nothing written, and the record is reported once, as
    uncorrectable."""
    bench = await boundary_bench(dut, Rule(src_ports=(3000, 0xFFFF), prio=5, action=0x5151),
                                 added=(5000,))
    shadow = bench.shadow_bank()
    record = (shadow << 8) | 3

    # Upset the record a few cycles after the sweep has passed it, so that
    # only the add's own read can find it before the list is edited
    await sweep_past(dut, record, SWEEP_CLEARANCE)
    lists = dut.u_port_range.u_port_bounds.g_bank[shadow].g_field[0]
    lists.check_q.value = int(lists.check_q.value) ^ (0x3 << (VALUE_CHECK_W * 3))
    upset = (5000, secded_model.encode(5000, VALUE_W) ^ 0x3)
    since = bench.cycle
    await RisingEdge(dut.clk)

    writes = TableWrites(bench)
    before = bench.snapshot(range(NUM_TILES))
    status, cycles = await command_watched(bench, [OP_ADD_BOUNDARY, 500] + [0] * 30, writes)
    found = [(r["table"], r["address"], r["correctable"], r["uncorrectable"])
             for r in bench.range_reports.since(since)]
    dut._log.info("add 500: %s after %d cycles, range reports %s",
                  STATUS_NAMES.get(status, status), cycles, found)
    assert status == UNCORRECTABLE, "add 500: status %s" % STATUS_NAMES.get(status, status)
    check_nothing_written(writes, "add 500")
    assert bench.snapshot(range(NUM_TILES)) == before, "add 500: tables or counts changed"
    expected = clean_records(bench.model.shadow.bounds["src"])
    expected[3] = upset
    check_lists(bench, "add 500", expected)
    assert found == [(TBL_BOUNDARY, record, 0, 1)], (
        "add 500: range reports (table, address, corrected, uncorrectable) %s" % found)


@cocotb.test()
async def metadata_bytes_apart(dut):
    """Rules whose two metadata bytes differ, exact and masked, in an IPv4
    tile. Each byte must reach its own chunk, the high byte chunk 11."""
    bench = Bench(dut)
    await bench.start()
    await bench.insert(0, 3, Rule(meta_value=0x12A4, meta_mask=0xFFFF, prio=1))
    await bench.insert(0, 4, Rule(meta_value=0x5600, meta_mask=0xFF00, prio=2))
    await bench.insert(0, 5, Rule(meta_value=0x0070, meta_mask=0x00F0, prio=3))
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)


@cocotb.test()
async def landing_under_full_load(dut):
    """Insert and delete land within 1,200 cycles of their start while a
    header waits in every cycle (one slot per four cycles)."""
    bench = Bench(dut)
    await bench.start(load=True)
    worst = 0
    for i in range(31):
        _, cycles = await bench.insert(0, i, host_rule(i + 1))
        worst = max(worst, cycles)
    await bench.commit()
    # A wildcard insert touches every referenced vector of chunk 3
    _, cycles = await bench.insert(0, 150, Rule(prio=9, dst_value=0x0C000000, dst_mask=0xFF000000))
    dut._log.info("wildcard insert landed in %d cycles", cycles)
    worst = max(worst, cycles)
    _, cycles = await bench.delete(0, 150)
    dut._log.info("wildcard delete landed in %d cycles", cycles)
    worst = max(worst, cycles)
    await bench.profile(0, PROFILE_IPV6, True)
    await bench.commit()
    _, cycles = await bench.insert(0, 5, Rule(ipv6=True, src_value=1, src_mask=0xFF))
    dut._log.info("IPv6 insert landed in %d cycles", cycles)
    worst = max(worst, cycles)
    spacing = [b - a for a, b in zip(bench.grants, bench.grants[1:])]
    assert spacing and min(spacing) >= 4, "slot spacing under load below four cycles"
    dut._log.info("worst landing %d cycles, limit %d", worst, LANDING_LIMIT)
    assert worst <= LANDING_LIMIT, "landing %d cycles over %d" % (worst, LANDING_LIMIT)
    for tile in range(3):
        bench.check_tile(tile)


# ============================================================================
# Lookups through the real pipeline
# ============================================================================

def header_fields(src, dst, sport, dport, proto):
    return {"src": src, "dst": dst, "sport": sport, "dport": dport, "proto": proto}


def rule_matches(rule, hdr, bounds):
    """IPv4 tile rule against header fields, by key chunks."""
    chunks = [(hdr["src"] >> (24 - 8 * i)) & 0xFF for i in range(4)]
    chunks += [(hdr["dst"] >> (24 - 8 * i)) & 0xFF for i in range(4)]
    chunks += [interval_of(bounds["src"], hdr["sport"]), interval_of(bounds["dst"], hdr["dport"])]
    chunks += [hdr["proto"], hdr["meta"] >> 8, hdr["meta"] & 0xFF]
    return all(chunks[c] in chunk_cover(rule, c, bounds) for c in range(TILE_CHUNKS))


def interval_of(bounds, port):
    return sum(1 for b in bounds if b <= port)


async def lookup(bench, hdrs):
    """Send headers one by one and return their result words."""
    dut = bench.dut
    results = []
    for hdr in hdrs:
        pkt = ipv4(src=str(ipaddress.IPv4Address(hdr["src"])),
                   dst=str(ipaddress.IPv4Address(hdr["dst"])),
                   l4="udp", sport=hdr["sport"], dport=hdr["dport"], frame_len=FRAME_LEN)
        dut.s_axis_hdr_tdata.value = pkt.tdata
        dut.s_axis_hdr_tkeep.value = pkt.tkeep
        dut.s_axis_hdr_tuser.value = pkt.tuser
        dut.s_axis_hdr_tvalid.value = 1
        for _ in range(WATCHDOG):
            await ReadOnly()
            accepted = int(dut.s_axis_hdr_tready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        else:
            raise AssertionError("watchdog: header not accepted")
        dut.s_axis_hdr_tvalid.value = 0
        for _ in range(WATCHDOG):
            await ReadOnly()
            if int(dut.m_axis_res_tvalid.value):
                results.append(int(dut.m_axis_res_tdata.value))
                await RisingEdge(dut.clk)
                break
            await RisingEdge(dut.clk)
        else:
            raise AssertionError("watchdog: no result")
    return results


def expected_winner(model_bank, hdr, num_tiles):
    best = None
    for tile in range(num_tiles):
        for slot, (rule, live) in model_bank.slots[tile].items():
            if live and not rule.ipv6 and rule_matches(rule, hdr, model_bank.bounds):
                key = (rule.prio, 256 * tile + slot)
                if best is None or key < best[0]:
                    best = (key, rule)
    return best


@cocotb.test()
async def lookups_follow_commit(dut):
    """Rules inserted by the engine classify headers only after the commit,
    with the winner and action that the rule list gives."""
    bench = Bench(dut)
    await bench.start()
    await bench.boundary(True, True, 53)
    await bench.boundary(True, True, 54)
    rules = {
        (0, 4): Rule(dst_value=0x0A000001, dst_mask=0xFFFFFFFF, prio=10, action=0x1111_0001),
        (1, 7): Rule(src_value=0x0A010000, src_mask=0xFFFF0000, prio=5, action=0x2222_0002),
        (2, 1): Rule(dst_ports=(53, 53), proto_value=17, proto_mask=0xFF, prio=20,
                     action=0x3333_0003),
    }
    for (tile, slot), rule in rules.items():
        await bench.insert(tile, slot, rule)
    hdrs = [
        header_fields(0x0A010203, 0x0A000001, 1000, 53, 17),
        header_fields(0x0B000001, 0x0A000001, 1000, 80, 17),
        header_fields(0x0B000001, 0x0C000001, 1000, 53, 17),
        header_fields(0x0B000001, 0x0C000001, 1000, 80, 17),
    ]
    for hdr in hdrs:
        hdr["meta"] = 0
    before = await lookup(bench, hdrs)
    for word in before:
        assert (word >> 44) & 1 == 0, "hit before the commit: %x" % word
    await bench.commit()
    after = await lookup(bench, hdrs)
    for hdr, word in zip(hdrs, after):
        best = expected_winner(bench.model.active, hdr, NUM_TILES)
        hit = (word >> 44) & 1
        assert (word >> 45) & 1 == 0, "error result %x" % word
        if best is None:
            assert hit == 0, "unexpected hit %x" % word
        else:
            assert hit == 1, "miss, model expects rule %d" % best[0][1]
            assert (word >> 32) & 0xFFF == best[0][1], "rule %d, model %d" % (
                (word >> 32) & 0xFFF, best[0][1])
            assert word & 0xFFFFFFFF == best[1].action, "action %x" % (word & 0xFFFFFFFF)


def simple_words(opcode, rule_id, arg=0, action=0):
    words = [0] * 32
    words[0] = opcode | (rule_id << 16)
    words[1] = arg
    words[2] = action
    return words


@cocotb.test()
async def tcam_modify_and_counters(dut):
    """TCAM insert and delete, action changes that wait for the commit, and
    read-and-clear of a rule's counters with its sequence number."""
    bench = Bench(dut)
    await bench.start()
    hdr = header_fields(0x0A020304, 0x0A090909, 1000, 80, 17)
    hdr["meta"] = 0
    # TCAM rules carry port value and mask, here both zero
    tcam_rule = Rule(dst_value=0x0A090909, dst_mask=0xFFFFFFFF, prio=1, action=0xAAAA_0001,
                     src_ports=(0, 0), dst_ports=(0, 0))
    status, _, _ = await bench.command(tcam_rule.words(OP_INSERT, 3072))
    assert status == DONE, "TCAM insert %s" % STATUS_NAMES.get(status)
    status, _, _ = await bench.command(tcam_rule.words(OP_INSERT, 3072))
    assert status == SLOT_OCCUPIED, "TCAM re-insert %s" % STATUS_NAMES.get(status)
    await bench.insert(0, 3, Rule(dst_value=0x0A090900, dst_mask=0xFFFFFF00, prio=50,
                                  action=0xBBBB_0002))
    await bench.commit()
    (word,) = await lookup(bench, [hdr])
    assert (word >> 32) & 0xFFF == 3072 and word & 0xFFFFFFFF == 0xAAAA_0001, "%x" % word

    # New actions wait for the commit
    status, _, _ = await bench.command(simple_words(OP_MODIFY_ACTION, 3, action=0xCCCC_0003))
    assert status == DONE
    status, _, _ = await bench.command(simple_words(OP_MODIFY_ACTION, 3072, action=0xDDDD_0004))
    assert status == DONE
    status, _, _ = await bench.command(simple_words(OP_MODIFY_ACTION, 9, action=1))
    assert status == SLOT_EMPTY
    (word,) = await lookup(bench, [hdr])
    assert word & 0xFFFFFFFF == 0xAAAA_0001, "action changed before the commit: %x" % word
    await bench.commit()
    (word,) = await lookup(bench, [hdr])
    assert word & 0xFFFFFFFF == 0xDDDD_0004, "TCAM action after the commit: %x" % word

    # Deleted entry stays busy until the commit
    status, _, _ = await bench.command(simple_words(OP_DELETE, 3072))
    assert status == DONE
    status, _, _ = await bench.command(tcam_rule.words(OP_INSERT, 3072))
    assert status == TCAM_ENTRY_BUSY, "insert into deleted entry %s" % STATUS_NAMES.get(status)
    await bench.commit()
    results = await lookup(bench, [hdr, hdr, hdr])
    for word in results:
        assert (word >> 32) & 0xFFF == 3 and word & 0xFFFFFFFF == 0xCCCC_0003, "%x" % word

    # Read and clear: the three hits above, then zero
    seq_before = int(dut.hdr_seq.value)
    status, cpl, _ = await bench.command(simple_words(OP_READ_COUNTERS, 3))
    assert status == DONE, "read counters %s" % STATUS_NAMES.get(status)
    assert cpl[1] == seq_before, "sequence %d, headers accepted %d" % (cpl[1], seq_before)
    active_gen = (cpl[2] >> 8) & 1
    packets = [cpl[3], cpl[6]]
    octets = [cpl[4] | ((cpl[5] & 0xFFFF) << 32), cpl[7] | ((cpl[5] >> 16) << 32)]
    assert packets[active_gen] == 3 and packets[1 - active_gen] == 0, "packets %s" % packets
    assert octets[active_gen] == 3 * FRAME_LEN, "bytes %s" % octets
    status, cpl, _ = await bench.command(simple_words(OP_READ_COUNTERS, 3))
    assert status == DONE and cpl[3] == 0 and cpl[6] == 0, "counters not cleared"
    status, _, _ = await bench.command(simple_words(OP_READ_COUNTERS, 2000))
    assert status == MALFORMED


# ============================================================================
# Read errors and signature collisions
# ============================================================================

@cocotb.test()
async def lane_metadata_double_error(dut):
    """A double-bit flip in the lane metadata of tile 0 refuses the next
    insert there with UNCORRECTABLE and leaves a delete's slot stale, while
    tile 1 keeps working."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watch_errors())
    await bench.insert(0, 5, host_rule(1))
    await bench.insert(1, 5, host_rule(2))
    await bench.commit()

    # Flip lands in the metadata written by the next tile 0 insert
    bench.arm_injection(TBL_LANE_META, 0, 0x03)
    await bench.insert(0, 6, host_rule(3))
    assert bench.inject_applied is not None, "lane metadata injection not applied"
    bench.check_tile(0)
    assert TBL_LANE_META not in bench.uncorrectable_tables, "error reported before the read"

    # Refused insert changes nothing
    before = bench.snapshot([0, 1])
    status, _, _ = await bench.command(host_rule(4).words(OP_INSERT, 7))
    assert status == UNCORRECTABLE, "insert over a bad word: %s" % STATUS_NAMES.get(status)
    assert TBL_LANE_META in bench.uncorrectable_tables, "no uncorrectable lane metadata report"
    assert bench.snapshot([0, 1]) == before, "a refused insert changed tables or counts"
    bench.check_tile(0)

    # Purge reads the bad word, so the slot stays stale
    words = [0] * 32
    words[0] = OP_DELETE | (5 << 16)
    status, _, _ = await bench.command(words)
    assert status == DONE_STALE, "delete over a bad word: %s" % STATUS_NAMES.get(status)
    bench.model.shadow.slots[0][5] = (bench.model.shadow.slots[0][5][0], False)
    assert bench.snapshot([0, 1]) == before, "a failed purge changed tables or counts"
    bench.check_tile(0)

    # Other tiles are unaffected
    await bench.insert(1, 6, host_rule(5))
    bench.check_tile(1)


@cocotb.test()
async def vector_double_error(dut):
    """A double-bit flip in a vector written by a tile 0 insert refuses a
    wildcard insert that reads it and leaves a delete's slot stale."""
    bench = Bench(dut)
    await bench.start()
    await bench.insert(0, 5, host_rule(1))
    await bench.commit()

    # Flip lands in a vector that the next insert writes
    bench.arm_injection(TBL_VECTOR, 0, 0x03)
    await bench.insert(0, 6, host_rule(2))
    assert bench.inject_applied is not None, "vector injection not applied"
    bench.check_tile(0)

    # A wildcard insert reads every referenced vector
    before = bench.snapshot([0, 1])
    status, _, _ = await bench.command(Rule(prio=3).words(OP_INSERT, 7))
    assert status == UNCORRECTABLE, "insert over a bad vector: %s" % STATUS_NAMES.get(status)
    assert bench.snapshot([0, 1]) == before, "a refused insert changed tables or counts"
    bench.check_tile(0)

    # Purge reads every referenced vector too
    words = [0] * 32
    words[0] = OP_DELETE | (6 << 16)
    status, _, _ = await bench.command(words)
    assert status == DONE_STALE, "delete over a bad vector: %s" % STATUS_NAMES.get(status)
    bench.model.shadow.slots[0][6] = (bench.model.shadow.slots[0][6][0], False)
    assert bench.snapshot([0, 1]) == before, "a failed purge changed tables or counts"
    bench.check_tile(0)

    await bench.insert(1, 6, host_rule(3))
    bench.check_tile(1)


@cocotb.test()
async def lane_metadata_injection_selects_tile(dut):
    """An injection into the lane metadata takes the tile field, so a flip
    armed for tile 0 is not applied by the metadata writes of tile 1."""
    bench = Bench(dut)
    await bench.start()
    await bench.insert(1, 5, host_rule(1))
    await bench.commit()
    bench.arm_injection(TBL_LANE_META, 0, 0x03)
    await bench.insert(1, 6, host_rule(2))
    assert bench.inject_applied is None, "tile 0 injection applied by a tile 1 insert"
    await bench.insert(1, 7, host_rule(3))
    await bench.insert(0, 6, host_rule(4))
    assert bench.inject_applied is not None, "injection not applied by the tile 0 insert"


# The engine's slot signature constants, copied from its package, only to
# pick slots whose signatures collide. The cases that use them check the
# collision on the stored signatures.
def engine_slot_signature(slot):
    mix = ((slot + 1) * 0x9E3779B1) & 0xFFFFFFFF
    mix ^= mix >> 15
    mix = (mix * 0x85EBCA6B) & 0xFFFFFFFF
    sig = (mix >> 16) ^ (mix & 0xFFFF)
    return sig or 1


SLOT_SIGNATURES = [engine_slot_signature(slot) for slot in range(256)]


def colliding_slots():
    """Slots x, a, b with sig(x) == sig(a) ^ sig(b), smallest first."""
    sigs = SLOT_SIGNATURES
    for top in range(256):
        for x in range(top + 1):
            for a in range(top + 1):
                b = top
                if len({x, a, b}) == 3 and sigs[x] == sigs[a] ^ sigs[b]:
                    return x, a, b
    raise AssertionError("no colliding slot triple")


@cocotb.test()
async def signature_collision_compare(dut):
    """Vectors {x} and {a, b} of chunk 0 share a signature. The insert that
    builds {a, b} must not take {x}, and the purge that rebuilds {a, b} must
    go past {x} to the equal vector."""
    bench = Bench(dut)
    await bench.start()
    x, a, b = colliding_slots()
    z = next(s for s in range(256) if s not in (x, a, b))
    dut._log.info("colliding slots x=%d a=%d b=%d, extra slot %d", x, a, b, z)

    # Value 1 holds {x}, values 2 and 3 hold {a, b}
    await bench.insert(0, x, Rule(src_value=0x01000000, src_mask=0xFF000000, prio=1))
    await bench.insert(0, a, Rule(src_value=0x02000000, src_mask=0xFE000000, prio=2))
    await bench.insert(0, b, Rule(src_value=0x02000000, src_mask=0xFE000000, prio=3))
    bench.check_tile(0)
    shadow = bench.shadow_bank()
    ids = bench.table_entries(0, 0)
    _, sigs = bench.lane_counts(0, 0)
    id_x, id_ab = ids[1][shadow], ids[2][shadow]
    assert id_x != id_ab, "{x} and {a, b} share ID %d" % id_x
    assert sigs[id_x] == sigs[id_ab], "signatures of IDs %d and %d differ, no collision" % (
        id_x, id_ab)

    # Value 3 gets {a, b, z}, then the purge of z must map it back
    await bench.insert(0, z, Rule(src_value=0x03000000, src_mask=0xFF000000, prio=4))
    bench.check_tile(0)
    await bench.delete(0, z)
    bench.check_tile(0)
    ids = bench.table_entries(0, 0)
    assert ids[3][shadow] == ids[2][shadow], "value 3 ID %d, value 2 ID %d" % (
        ids[3][shadow], ids[2][shadow])
    await bench.commit()
    bench.check_tile(0)


# ============================================================================
# Partial purge
# ============================================================================

async def expect_lookups(bench, hdrs):
    """Headers through the pipeline against the model's active bank."""
    for hdr, word in zip(hdrs, await lookup(bench, hdrs)):
        best = expected_winner(bench.model.active, hdr, NUM_TILES)
        rule_id = (word >> 32) & 0xFFF
        assert (word >> 45) & 1 == 0, "error result %x" % word
        if best is None:
            assert (word >> 44) & 1 == 0, "hit on rule %d, model expects a miss" % rule_id
        else:
            assert rule_id == best[0][1], "rule %d, model %d" % (rule_id, best[0][1])
            assert word & 0xFFFFFFFF == best[1].action, "action %x" % (word & 0xFFFFFFFF)


def host_headers(last_bytes, dst=0x0C000001):
    hdrs = [header_fields(0x0A000000 | b, dst, 1000, 80, 17) for b in last_bytes]
    for hdr in hdrs:
        hdr["meta"] = 0
    return hdrs


async def wildcard_over_exact(bench, exact_rules):
    """Wildcard in slot 200 over exact rules on the last source byte, so
    chunk 3 holds one vector per exact rule plus the wildcard alone."""
    await bench.insert(0, 200, Rule(prio=1, action=0xDD))
    for i in range(exact_rules):
        await bench.insert(0, i, host_rule(i + 1, action=0x100 + i))
    await bench.commit()
    bench.check_tile(0)


@cocotb.test()
async def partial_purge_wildcard_among_39(dut):
    """A wildcard among 39 exact rules of one chunk is deleted. The purge
    cleans the vectors that fit and leaves the slot stale, a second delete
    before the commit finds no room, and the delete after it ends the
    purge."""
    bench = Bench(dut)
    await bench.start()
    await wildcard_over_exact(bench, 39)
    hdrs = host_headers([5, 39, 40, 200])
    await expect_lookups(bench, hdrs)

    # Chunk 3 cleans 23 of its 39 vectors, every other chunk all of them
    await bench.delete(0, 200)
    residue = bench.model.residue_count(0, 200)
    assert residue == 16, "model leaves %s entries, the case needs 16" % residue
    bench.check_tile(0)
    await bench.delete(0, 200)
    assert bench.model.residue_count(0, 200) == residue
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)
    await expect_lookups(bench, hdrs)

    await bench.delete(0, 200)
    assert 200 not in bench.model.shadow.slots[0], "model leaves the slot stale"
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)
    await expect_lookups(bench, hdrs)


@cocotb.test()
async def partial_purge_over_commits(dut):
    """A wildcard among 50 exact rules takes four deletes, one per commit,
    until its bit has left every vector. Half of them run under full
    lookup load."""
    bench = Bench(dut)
    await bench.start()
    await wildcard_over_exact(bench, 50)
    statuses = []
    while 200 in bench.model.shadow.slots[0]:
        assert len(statuses) < 6, "purge does not end: %s" % statuses
        bench.set_load(len(statuses) % 2 == 1)
        before = bench.model.residue_count(0, 200)
        cpl, _ = await bench.delete(0, 200)
        bench.set_load(False)
        statuses.append(STATUS_NAMES[cpl[0] & 0x1F])
        after = bench.model.residue_count(0, 200)
        assert before is None or after < before, "purge made no progress"
        bench.check_tile(0)
        await bench.commit()
        bench.check_tile(0)
    dut._log.info("deletes until the slot is free: %s", ", ".join(statuses))
    assert len(statuses) >= 3, "case ends after %d deletes" % len(statuses)
    await expect_lookups(bench, host_headers([1, 25, 50, 51]))


@cocotb.test()
async def stale_slot_insert(dut):
    """A stale slot whose leftover bits block the purge takes a new rule
    whose final state fits, while an insert that needs every leftover bit
    cleaned is refused and changes nothing."""
    bench = Bench(dut)
    await bench.start()
    await wildcard_over_exact(bench, 39)
    await bench.delete(0, 200)
    assert bench.model.residue_count(0, 200), "case needs a stale slot"
    bench.check_tile(0)

    # An exact source address needs chunk 3 fully clean
    before = bench.snapshot([0])
    exact = Rule(prio=2, action=0xE1, src_value=0x0A000063, src_mask=0xFFFFFFFF,
                 dst_value=0x0B000001, dst_mask=0xFFFFFFFF)
    cpl, _ = await bench.insert(0, 200, exact)
    assert cpl[0] & 0x1F == NO_VECTOR_SPACE, "model takes the exact source insert"
    assert bench.snapshot([0]) == before, "a refused insert changed tables or counts"

    # Exact destination and protocol, every last source byte
    fitting = Rule(prio=2, action=0xE2, src_value=0x0A000000, src_mask=0xFFFFFF00,
                   dst_value=0x0B000001, dst_mask=0xFFFFFFFF, proto_value=17, proto_mask=0xFF)
    cpl, _ = await bench.insert(0, 200, fitting)
    assert cpl[0] & 0x1F == DONE, "model refuses the fitting insert"
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)
    hdrs = host_headers([5, 99, 200]) + host_headers([5, 99, 200], dst=0x0B000001)
    await expect_lookups(bench, hdrs)
    await bench.delete(0, 200)
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)
    await expect_lookups(bench, hdrs)


# ============================================================================
# Signature collisions under load
# ============================================================================

def gf2_combination(target, constants):
    """Keys of a subset of constants whose XOR is target, or None."""
    basis = {}
    for key, value in constants.items():
        combo = {key}
        for bit in sorted(basis, reverse=True):
            if value >> bit & 1:
                value ^= basis[bit][0]
                combo ^= basis[bit][1]
        if value:
            basis[value.bit_length() - 1] = (value, combo)
    combo = set()
    for bit in sorted(basis, reverse=True):
        if target >> bit & 1:
            target ^= basis[bit][0]
            combo ^= basis[bit][1]
    return None if target else combo


async def slot_constants(bench, slots):
    """Signature constant of each slot, read as the signature of the
    one-slot vector an exact rule leaves in chunk 3. The rules are deleted
    again before the function returns."""
    shadow = bench.shadow_bank()
    for index, slot in enumerate(slots):
        await bench.insert(0, slot, host_rule(index + 1))
    ids = bench.table_entries(0, 3)
    _, sigs = bench.lane_counts(0, 3)
    constants = {slot: sigs[ids[index + 1][shadow]] for index, slot in enumerate(slots)}
    for slot in slots:
        await bench.delete(0, slot)
    return constants


async def collision_landing(bench, pairs, commit_first, pool_size):
    """Chunk 3 holds pairs of vectors B_i | T1 and B_i | T2 whose XOR is T,
    with sig(T) equal to the constant of slot w. A wildcard insert into w
    turns each vector into a candidate whose signature equals its
    partner's, so every touched ID takes a failed compare."""
    dut = bench.dut
    w = 255
    pool = list(range(100, 100 + pool_size))
    constants = await slot_constants(bench, pool + [w])
    target = constants.pop(w)
    combo = gf2_combination(target, constants)
    assert combo, "constant of slot %d is not a sum of the others" % w
    group = sorted(combo)
    half = max(1, len(group) // 2)
    lower, upper = group[:half], group[half:]
    dut._log.info("slot %d constant %04x = XOR of slots %s", w, target, group)

    # Lower half covers last bytes 0-127, upper half 128-255
    for slot in lower:
        await bench.insert(0, slot, Rule(prio=20, src_value=0x00, src_mask=0x80))
    for slot in upper:
        await bench.insert(0, slot, Rule(prio=20, src_value=0x80, src_mask=0x80))
    for i in range(1, pairs + 1):
        await bench.insert(0, i, Rule(prio=30, src_value=i, src_mask=0x7F))
    if commit_first:
        await bench.commit()
    bench.check_tile(0)

    # Every referenced vector of chunk 3 meets its partner's signature
    shadow = bench.shadow_bank()
    ids = bench.table_entries(0, 3)
    _, sigs = bench.lane_counts(0, 3)
    referenced = {ids[v][shadow] for v in range(256)}
    stored = {sigs[vid]: vid for vid in referenced}
    colliding = sum(1 for vid in referenced if sigs[vid] ^ target in stored)
    dut._log.info("%d of %d referenced IDs of chunk 3 collide after the insert",
                  colliding, len(referenced))
    assert colliding >= 2 * pairs, "only %d colliding IDs" % colliding

    bench.set_load(True)
    for _ in range(20):
        await RisingEdge(dut.clk)
    _, cycles = await bench.insert(0, w, Rule(prio=1, action=0x77))
    bench.set_load(False)
    bench.check_tile(0)
    return cycles


@cocotb.test()
async def collision_landing_after_commit(dut):
    """Wildcard insert over 30 colliding vectors of a committed chunk lands
    within 1,200 cycles under full lookup load."""
    bench = Bench(dut)
    await bench.start()
    cycles = await collision_landing(bench, 14, commit_first=True, pool_size=24)
    dut._log.info("MEASURED collision landing, 30 touched IDs: %d cycles (limit %d)",
                  cycles, LANDING_LIMIT)
    assert cycles <= LANDING_LIMIT, "landing %d cycles over %d" % (cycles, LANDING_LIMIT)


@cocotb.test()
async def collision_landing_full_chunk(dut):
    """Wildcard insert over 62 colliding vectors that only the shadow bank
    holds. The vectors it supersedes are free within the command, so it
    fits the budget, and it lands within 1,200 cycles under full load."""
    bench = Bench(dut)
    await bench.start()
    cycles = await collision_landing(bench, 30, commit_first=False, pool_size=24)
    dut._log.info("MEASURED collision landing, 62 touched IDs: %d cycles (limit %d)",
                  cycles, LANDING_LIMIT)
    assert cycles <= LANDING_LIMIT, "landing %d cycles over %d" % (cycles, LANDING_LIMIT)


# ============================================================================
# Vector phase
# ============================================================================

# Eight last-byte rules (value, mask) that split chunk 3 into 62 distinct
# vectors besides the empty one
SPLIT_RULES = [(0x40, 0x44), (0x08, 0x0A), (0x02, 0x26), (0x0A, 0x0A),
               (0x00, 0x11), (0x00, 0x61), (0x42, 0x42), (0x80, 0xA0)]


def last_byte_rule(value, mask, prio=40, action=0):
    return Rule(src_value=value, src_mask=mask, prio=prio, action=action)


def zero_signature_slots(reserved):
    """Three free slots whose signature constants XOR to zero."""
    free = [slot for slot in range(256) if slot not in reserved]
    pairs = {}
    for i, a in enumerate(free):
        for b in free[i + 1:]:
            pairs.setdefault(SLOT_SIGNATURES[a] ^ SLOT_SIGNATURES[b], (a, b))
    for third in free:
        pair = pairs.get(SLOT_SIGNATURES[third])
        if pair and third not in pair:
            return sorted({third, *pair})
    raise AssertionError("no three free slots with signature zero")


def collider_pairs(count, reserved):
    """A free slot and `count` disjoint pairs of free slots whose signature
    constants XOR to the constant of that slot."""
    free = [slot for slot in range(256) if slot not in reserved]
    by_sum = {}
    for i, a in enumerate(free):
        for b in free[i + 1:]:
            by_sum.setdefault(SLOT_SIGNATURES[a] ^ SLOT_SIGNATURES[b], []).append((a, b))
    for slot in free:
        taken = {slot}
        pairs = []
        for a, b in by_sum.get(SLOT_SIGNATURES[slot], []):
            if not taken & {a, b}:
                pairs.append([a, b])
                taken |= {a, b}
        if len(pairs) >= count:
            return slot, pairs[:count]
    raise AssertionError("no slot with %d colliding pairs" % count)


def chunk_signature(bench, tile, chunk, value):
    """Vector ID and signature of one shadow entry."""
    ids = bench.table_entries(tile, chunk)
    _, sigs = bench.lane_counts(tile, chunk)
    vid = ids[value][bench.shadow_bank()]
    return vid, sigs[vid]


@cocotb.test()
async def compare_chains_on_purge(dut):
    """Purge candidates of chunk 3 whose signatures meet three stored
    vectors each: the equal vector built before its two colliders, the equal
    vector built after them, and ID 0 behind a vector of signature zero. An
    insert candidate then meets two colliders and no equal vector."""
    bench = Bench(dut)
    await bench.start()
    used = set()
    chains = []
    for _ in range(3):
        slot, pairs = collider_pairs(2, used)
        used |= {slot, *pairs[0], *pairs[1]}
        chains.append((slot, pairs))
    (y, (g1, g2)), (z, (h1, h2)), (w, (j1, j2)) = chains
    k0 = zero_signature_slots(used)
    used |= set(k0)
    s = next(slot for slot in range(255, -1, -1) if slot not in used)
    dut._log.info("colliders of %d: %s %s, of %d: %s %s, of %d: %s %s, zero: %s, purged %d",
                  y, g1, g2, z, h1, h2, w, j1, j2, k0, s)

    # Groups of 16 values by the upper nibble of the last byte. The first
    # slot of k0 goes in just before z so that z takes no ID freed by the
    # pairs before it.
    await bench.insert(0, y, last_byte_rule(0x20, 0xE0))
    for slots, value in ((g1, 0x00), (g2, 0x10), (h1, 0x40), (h2, 0x50)):
        for slot in slots:
            await bench.insert(0, slot, last_byte_rule(value, 0xF0))
    await bench.insert(0, k0[0], last_byte_rule(0xC0, 0xF0))
    await bench.insert(0, z, last_byte_rule(0x60, 0xE0))
    for slots, value in ((k0[1:], 0xC0), (j1, 0x80), (j2, 0x90)):
        for slot in slots:
            await bench.insert(0, slot, last_byte_rule(value, 0xF0))
    await bench.insert(0, s, last_byte_rule(0x30, 0x30))
    await bench.commit()
    bench.check_tile(0)

    entries = {group: chunk_signature(bench, 0, 3, 16 * group) for group in range(16)}
    dut._log.info("group ID and signature: %s",
                  ", ".join("%d:%d/%04x" % (g, *entries[g]) for g in range(16)))
    for colliders in ((0, 1, 2), (4, 5, 6), (8, 9)):
        assert len({entries[g][1] for g in colliders}) == 1, (
            "groups %s do not share a signature" % (colliders,))
    assert entries[12][1] == 0 and entries[12][0] != 0, "group 12 is not a zero signature"

    # Groups 3, 7, 11 and 15 lose slot s
    await bench.delete(0, s)
    bench.check_tile(0)
    ids = bench.table_entries(0, 3)
    shadow = bench.shadow_bank()
    assert ids[16 * 3][shadow] == ids[16 * 2][shadow], "group 3 did not map onto group 2"
    assert ids[16 * 7][shadow] == ids[16 * 6][shadow], "group 7 did not map onto group 6"
    assert ids[16 * 15][shadow] == 0, "group 15 did not map onto ID 0"

    # Candidate {w} meets groups 8 and 9
    await bench.insert(0, w, last_byte_rule(0xA0, 0xF0))
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)


@cocotb.test()
async def stale_insert_unchanged_reads(dut):
    """A wildcard left stale over 48 committed vectors of chunk 3 takes a
    wildcard again. Its residue entries read back unchanged and the cleaned
    ones map back onto committed vectors. Two inserts that would need the
    slot cleaned in half of the chunk are refused first."""
    bench = Bench(dut)
    await bench.start()
    for bit in range(5):
        await bench.insert(0, bit, last_byte_rule(1 << bit, 1 << bit))
    await bench.insert(0, 5, last_byte_rule(0x21, 0x21))
    await bench.insert(0, 200, Rule(prio=1, action=0xAB))
    await bench.commit()
    bench.check_tile(0)

    cpl, _ = await bench.delete(0, 200)
    assert cpl[0] & 0x1F == DONE_STALE, "model purges the wildcard fully"
    bench.check_tile(0)

    # Half-chunk rules need the residue cleaned
    for value in (0x80, 0x40):
        before = bench.snapshot([0])
        cpl, _ = await bench.insert(0, 200, last_byte_rule(value, value, prio=2))
        assert cpl[0] & 0x1F == NO_VECTOR_SPACE, "model takes the half-chunk insert"
        assert bench.snapshot([0]) == before, "a refused insert changed tables or counts"

    cpl, _ = await bench.insert(0, 200, Rule(prio=2, action=0xAC))
    assert cpl[0] & 0x1F == DONE, "model refuses the wildcard into the stale slot"
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)


@cocotb.test()
async def last_free_id_returned(dut):
    """Chunks 2 and 3 are committed with one free ID each. Inserts that need
    one new vector in one of them and two in the other take the last free
    ID and are refused, and an insert that needs one new vector in each then
    lands, which it can only do when the refused ones returned the ID."""
    bench = Bench(dut)
    await bench.start()
    for slot, (value, mask) in enumerate(SPLIT_RULES):
        await bench.insert(0, slot, Rule(src_value=(value << 8) | value,
                                         src_mask=(mask << 8) | mask, prio=40))
    await bench.commit()
    for chunk in (2, 3):
        referenced = set(bench.model.vectors(bench.model.shadow, 0, chunk)) | {0}
        assert len(referenced) == VEC_IDS - 1, "chunk %d holds %d vectors" % (
            chunk, len(referenced))
    bench.check_tile(0)

    # Values 0 and 1 hold different vectors, and both recur elsewhere
    for slot, mask in ((100, 0xFEFF), (101, 0xFFFE)):
        before = bench.snapshot([0])
        cpl, _ = await bench.insert(0, slot, Rule(src_value=0, src_mask=mask, prio=5))
        assert cpl[0] & 0x1F == NO_VECTOR_SPACE, "model takes the two-vector insert"
        assert bench.snapshot([0]) == before, "a refused insert changed tables or counts"

    cpl, _ = await bench.insert(0, 102, Rule(src_value=0, src_mask=0xFFFF, prio=5))
    assert cpl[0] & 0x1F == DONE, "model refuses the one-vector insert"
    bench.check_tile(0)
    before = bench.snapshot([0])
    cpl, _ = await bench.insert(0, 103, Rule(src_value=0x0101, src_mask=0xFFFF, prio=5))
    assert cpl[0] & 0x1F == NO_VECTOR_SPACE, "model takes an insert with no free ID"
    assert bench.snapshot([0]) == before, "a refused insert changed tables or counts"
    await bench.commit()
    bench.check_tile(0)


async def stall_results(bench, seed):
    """Random output stalls, with a long hold now and then."""
    rng = random.Random(seed)
    dut = bench.dut
    while True:
        if rng.random() < 0.003:
            dut.m_axis_res_tready.value = 0
            await ClockCycles(dut.clk, rng.randrange(20, 150))
        dut.m_axis_res_tready.value = int(rng.random() < 0.6)
        await RisingEdge(dut.clk)


@cocotb.test()
async def insert_purge_back_to_back(dut):
    """Insert, delete, insert and delete of one slot queued back to back
    under full lookup load with output stalls, over 63 shadow-only IDs of
    chunk 3. Every completion and the tables after it follow the model."""
    bench = Bench(dut)
    await bench.start()
    for slot, (value, mask) in enumerate(SPLIT_RULES):
        await bench.insert(0, slot, last_byte_rule(value, mask))
    bench.check_tile(0)

    w = 77
    steps = [("insert", Rule(prio=1, action=0x11)), ("delete", None),
             ("insert", Rule(prio=2, dst_value=0x0B000000, dst_mask=0xFF000000)),
             ("delete", None)]
    images = []
    expected = []
    for kind, rule in steps:
        if kind == "insert":
            expected.append(bench.model.insert(0, w, rule))
            images.append(rule.words(OP_INSERT, w))
        else:
            expected.append(bench.model.delete(0, w))
            words = [0] * 32
            words[0] = OP_DELETE | (w << 16)
            images.append(words)
        expected[-1] = (expected[-1], bench.model.shadow.copy(), bench.model.active.copy())
    assert [e[0] for e in expected] == [DONE] * 4, "model statuses %s" % [e[0] for e in expected]

    bench.set_load(True)
    stalls = cocotb.start_soon(stall_results(bench, "back_to_back"))
    await ClockCycles(dut.clk, 20)
    results = await bench.command_stream(images, tile=0, banks=[e[1:] for e in expected])
    stalls.cancel()
    dut.m_axis_res_tready.value = 1
    bench.set_load(False)
    for index, ((status, cycles), (want, _, _)) in enumerate(zip(results, expected)):
        dut._log.info("command %d: %s in %d cycles", index, STATUS_NAMES[status], cycles)
        assert status == want, "command %d: status %s, model %s" % (
            index, STATUS_NAMES[status], STATUS_NAMES[want])
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)


@cocotb.test()
async def landing_plan_worst_case(dut):
    """Wildcard insert over 63 shadow-only IDs of chunk 3, ID 0 among them,
    under full lookup load. Each ID but one is given up and taken again,
    three slots each, and the insert lands within 1,200 cycles."""
    bench = Bench(dut)
    await bench.start()
    for slot, (value, mask) in enumerate(SPLIT_RULES):
        await bench.insert(0, slot, last_byte_rule(value, mask))
    referenced = set(bench.model.vectors(bench.model.shadow, 0, 3)) | {0}
    assert len(referenced) == VEC_IDS - 1, "chunk 3 holds %d vectors" % len(referenced)
    bench.check_tile(0)

    bench.set_load(True)
    await ClockCycles(dut.clk, 20)
    _, cycles = await bench.insert(0, 100, Rule(prio=1, action=0x55))
    bench.set_load(False)
    dut._log.info("MEASURED landing over 63 touched IDs: %d cycles (limit %d)",
                  cycles, LANDING_LIMIT)
    bench.check_tile(0)
    assert cycles <= LANDING_LIMIT, "landing %d cycles over %d" % (cycles, LANDING_LIMIT)


# ============================================================================
# Fill pass over an upset vector
# ============================================================================

FILL_CHUNK       = 3
FILL_SLOT        = 100
FILL_RULE        = Rule(prio=50, action=0x5A5A0064)
UPSET_FLIPS      = 0x3
VEC_READ_SET     = 1
VEC_COMPARE      = 2
VEC_WRITE        = 3
VEC_RSP_W        = 4
LOOKUP_ID_STRIDE = 4
LISTED_PROBLEMS  = 8


class VectorPort:
    """Operations that tile 0 takes on one chunk of its vector port, their
    answers, and the uncorrectable vector reads that tile 0 reports, by
    cycle."""

    def __init__(self, bench, chunk):
        self.bench = bench
        self.chunk = chunk
        self.takes = []
        self.answers = []
        self.reports = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.bench.cycle
            request = (int(dut.engine_tile_vec_req.value) >> (VEC_REQ_W * self.chunk)) & (
                (1 << VEC_REQ_W) - 1)
            op = request >> (VEC_REQ_W - 2)
            if op and int(dut.engine_tile_vec_go.value) & 1 and int(dut.pipe_en.value):
                self.takes.append((cycle, op, (request >> 9) & ID_MASK))
            answer = (int(dut.tile_engine_vec_rsp.value) >> (VEC_RSP_W * self.chunk)) & 0xF
            if answer >> 3:
                self.answers.append((cycle, answer & 1))
            report = int(dut.tile_regs_err.value) & ((1 << TILE_REPORT_W) - 1)
            if report >> 40 & 1 and (report >> 16) & 0xF == TBL_VECTOR:
                self.reports.append((cycle, report & 0xFFFF))

    def operations(self, since):
        """Operations taken from since, as (cycle, op, ID, answered
        uncorrectable or None while unanswered). Every operation but
        VEC_NOP is answered, in order."""
        taken = [take for take in self.takes if take[0] >= since]
        answers = [bool(bad) for cycle, bad in self.answers if cycle > since]
        assert len(answers) <= len(taken), "%d answers to %d operations" % (
            len(answers), len(taken))
        answers += [None] * (len(taken) - len(answers))
        return [take + (bad,) for take, bad in zip(taken, answers)]


def fill_began(operations):
    """Index of the first READ_SET of an ID read before, or None."""
    seen = set()
    for index, (_, op, vec_id, _) in enumerate(operations):
        if op == VEC_READ_SET:
            if vec_id in seen:
                return index
            seen.add(vec_id)
    return None


def upset_vector(bench, chunk, vec_id):
    mem = bench.tile_handle(0).u_vectors.g_vector[chunk].u_vector_mem.g_flops.mem
    mem[vec_id].value = int(mem[vec_id].value) ^ UPSET_FLIPS
    bench.dut._log.info("vector %d of chunk %d upset in cycle %d", vec_id, chunk, bench.cycle)


async def upset_deferred(bench, port, since, vec_id):
    """Upset vec_id as soon as the fill has begun. Sets bench.fill_upset to
    (cycle, ID, READ_SETs of the ID up to then)."""
    while True:
        await RisingEdge(bench.dut.clk)
        operations = port.operations(since)
        if fill_began(operations) is not None:
            break
    upset_vector(bench, port.chunk, vec_id)
    reads = sum(1 for _, op, read_id, _ in operations if op == VEC_READ_SET and read_id == vec_id)
    bench.fill_upset = (bench.cycle, vec_id, reads)


async def upset_fill_target(bench, port, since, vec_id):
    """Upset the ID into which the fill writes the vector of vec_id, once
    that write is answered. Sets bench.fill_upset to (cycle, ID written,
    READ_SETs of vec_id up to then)."""
    while True:
        await RisingEdge(bench.dut.clk)
        operations = port.operations(since)
        began = fill_began(operations)
        if began is None:
            continue
        fill = operations[began:]
        reads = [index for index, (_, op, read_id, _) in enumerate(fill)
                 if op == VEC_READ_SET and read_id == vec_id]
        writes = [(index, write_id) for index, (_, op, write_id, bad) in enumerate(fill)
                  if op == VEC_WRITE and bad is not None and reads and index > reads[0]]
        if writes:
            break
    target = writes[0][1]
    upset_vector(bench, port.chunk, target)
    reads = sum(1 for _, op, read_id, _ in operations if op == VEC_READ_SET and read_id == vec_id)
    bench.fill_upset = (bench.cycle, target, reads)


def stored_uncorrectable(bench, chunk, vec_id):
    word = int(bench.tile_handle(0).u_vectors.g_vector[chunk].u_vector_mem.g_flops.mem[
        vec_id].value)
    data = word & ((1 << 256) - 1)
    _, _, double = secded_model.decode(data, word >> 256, 256)
    return double


def listed(what, found):
    """One problem line for a list of findings, the first few spelled out."""
    if not found:
        return []
    more = "" if len(found) <= LISTED_PROBLEMS else ", ..."
    return ["%s: %d, %s%s" % (what, len(found), ", ".join(found[:LISTED_PROBLEMS]), more)]


def fill_chunk_problems(bench, banks, upset_id, kept, intended, signature):
    """Chunk FILL_CHUNK of tile 0 after a fill that met upset_id. banks
    holds (bank, model bank, keeps): in a bank that keeps, the entries in
    kept point at upset_id, and every other entry of every bank points at
    another ID holding the model's vector. Counts follow the tables, the
    IDs other than upset_id hold distinct vectors with signatures that
    agree, and upset_id holds a bad word with the signature of intended,
    equal to signature unless that is None."""
    chunk = FILL_CHUNK
    ids = bench.table_entries(0, chunk)
    counts, sigs = bench.lane_counts(0, chunk)
    problems = []
    referenced = set()
    for bank, model_bank, keeps in banks:
        expected = bench.model.vectors(model_bank, 0, chunk)
        moved, on_upset, off_model = [], [], []
        for v in range(256):
            vid = ids[v][bank]
            referenced.add(vid)
            if keeps and v in kept:
                if vid != upset_id:
                    moved.append("%d->%d" % (v, vid))
            elif vid == upset_id:
                on_upset.append(str(v))
            elif bench.vector(0, chunk, vid) != expected[v]:
                off_model.append("%d@%d" % (v, vid))
        problems += listed("bank %d, kept entries off ID %d" % (bank, upset_id), moved)
        problems += listed("bank %d, other entries on ID %d" % (bank, upset_id), on_upset)
        problems += listed("bank %d, entries whose ID holds another vector than the model"
                           % bank, off_model)
        table_count = [0] * VEC_IDS
        for v in range(256):
            table_count[ids[v][bank]] += 1
        problems += listed("bank %d, counts off the table" % bank, [
            "ID %d %d/%d" % (vid, counts[vid][bank], table_count[vid])
            for vid in range(VEC_IDS) if counts[vid][bank] != table_count[vid]])
    others = sorted(referenced - {upset_id})
    contents = [bench.vector(0, chunk, vid) for vid in others]
    if len(set(contents)) != len(contents):
        problems.append("duplicate vectors among the referenced IDs")
    for vid, content in zip(others + [upset_id], contents + [intended]):
        if bench.signatures.add(content, sigs[vid]) is not None:
            problems.append("ID %d: signature %04x disagrees with vector %x" % (
                vid, sigs[vid], content))
    if signature is not None and sigs[upset_id] != signature:
        problems.append("ID %d: signature %04x, was %04x" % (upset_id, sigs[upset_id], signature))
    if not stored_uncorrectable(bench, chunk, upset_id):
        problems.append("ID %d no longer holds an uncorrectable word" % upset_id)
    if bench.vector(0, chunk, 0):
        problems.append("ID 0 is not the empty vector")
    return problems


def other_chunk_problems(bench):
    try:
        bench.check_tile(0, chunks=[c for c in range(TILE_CHUNKS) if c != FILL_CHUNK])
    except AssertionError as error:
        return [str(error)]
    return []


async def lookup_problems(bench, hdrs, erroring):
    """Headers against the model's active bank, except the last source
    bytes in erroring, which must give the error result."""
    problems = []
    for hdr, word in zip(hdrs, await lookup(bench, hdrs)):
        last_byte = hdr["src"] & 0xFF
        error = (word >> 45) & 1
        rule_id = (word >> 32) & 0xFFF
        if last_byte in erroring:
            if not error:
                problems.append("byte %d: result %x without the error flag" % (last_byte, word))
            continue
        best = expected_winner(bench.model.active, hdr, NUM_TILES)
        if error:
            problems.append("byte %d: error result %x" % (last_byte, word))
        elif best is None:
            if (word >> 44) & 1:
                problems.append("byte %d: hit on rule %d, model misses" % (last_byte, rule_id))
        elif rule_id != best[0][1] or word & 0xFFFFFFFF != best[1].action:
            problems.append("byte %d: rule %d action %x, model rule %d action %x" % (
                last_byte, rule_id, word & 0xFFFFFFFF, best[0][1], best[1].action))
    return problems


async def split_chunk_bench(dut, slots):
    """Split rules in the given slots, 63 shadow-only IDs of chunk 3.
    Returns the bench and the shadow IDs of chunk 3."""
    bench = Bench(dut)
    await bench.start()
    for index, (value, mask) in enumerate(SPLIT_RULES):
        await bench.insert(0, slots[index], last_byte_rule(value, mask, action=0x100 + index))
    referenced = set(bench.model.vectors(bench.model.shadow, 0, FILL_CHUNK)) | {0}
    assert len(referenced) == VEC_IDS - 1, "chunk 3 holds %d vectors" % len(referenced)
    bench.check_tile(0)
    shadow = bench.shadow_bank()
    return bench, [pair[shadow] for pair in bench.table_entries(0, FILL_CHUNK)]


async def fill_insert(bench, upset, vec_id):
    """The wildcard insert into FILL_SLOT, with the upset task started on
    vec_id. Returns the status, the port and the first and last cycle."""
    dut = bench.dut
    shadow = bench.shadow_bank()
    ids = [pair[shadow] for pair in bench.table_entries(0, FILL_CHUNK)]
    stored = [bench.vector(0, FILL_CHUNK, vid) for vid in range(VEC_IDS)]
    port = VectorPort(bench, FILL_CHUNK)
    bench.fill_upset = None
    since = bench.cycle
    cocotb.start_soon(upset(bench, port, since, vec_id))
    assert bench.model.insert(0, FILL_SLOT, FILL_RULE) == DONE, "model refuses the insert"
    status, _, cycles = await bench.command(FILL_RULE.words(OP_INSERT, FILL_SLOT))
    rewritten = [vid for vid in range(VEC_IDS) if bench.vector(0, FILL_CHUNK, vid) != stored[vid]]
    remapped = [v for v, pair in enumerate(bench.table_entries(0, FILL_CHUNK))
                if pair[shadow] != ids[v]]
    dut._log.info("insert %s in %d cycles, chunk 3 with %d IDs rewritten or upset and %d "
                  "entries remapped", STATUS_NAMES.get(status, status), cycles, len(rewritten),
                  len(remapped))
    assert bench.fill_upset is not None, "no upset made in the fill"
    return status, port, since, bench.cycle


async def fill_outcome_problems(bench, status, port, since, until, upset_id, kept, intended,
                                signature, sample):
    """Status, report, tables after the insert and after the commit, and
    lookups of the last source bytes in sample, for a fill that met the
    upset of upset_id."""
    problems = []
    if status != DONE:
        problems.append("insert %s, expected DONE" % STATUS_NAMES.get(status, status))
    address = (FILL_CHUNK << 8) | upset_id
    if not any(since <= cycle <= until and report == address for cycle, report in port.reports):
        problems.append("no uncorrectable report of vector address %03x" % address)
    shadow = bench.shadow_bank()
    problems += ["after the insert: " + problem for problem in fill_chunk_problems(
        bench, [(shadow, bench.model.shadow, True), (1 - shadow, bench.model.active, False)],
        upset_id, kept, intended, signature)]
    problems += ["after the insert: " + problem for problem in other_chunk_problems(bench)]

    await bench.commit()
    shadow = bench.shadow_bank()
    problems += ["after the commit: " + problem for problem in fill_chunk_problems(
        bench, [(shadow, bench.model.shadow, True), (1 - shadow, bench.model.active, True)],
        upset_id, kept, intended, signature)]
    problems += ["after the commit: " + problem for problem in other_chunk_problems(bench)]
    problems += ["lookup of " + problem for problem in await lookup_problems(
        bench, host_headers(sorted(sample)), set(kept))]
    for problem in problems:
        bench.dut._log.error(problem)
    return problems


def lookup_sample(ids, kept, also=()):
    """Kept values, four values of ID 0, the lowest value of every fourth
    ID and the values in also."""
    order = sorted(set(ids) - {0})
    return (set(kept) | set([v for v in range(256) if ids[v] == 0][:4]) | set(also) |
            {ids.index(vid) for vid in order[::LOOKUP_ID_STRIDE]})


@cocotb.test()
async def fill_read_upset_keeps_pair(dut):
    """Wildcard insert over 63 shadow-only IDs of chunk 3, in which all but
    one are deferred and filled. Once the fill has begun, a deferred ID is
    upset in two data bits, so its fill READ_SET is answered uncorrectable.
    The insert must be done, the ID must keep its entries, which give the
    error result after the commit, every other entry and lookup must follow
    the model with the new rule, and tile 0 must report the read."""
    bench, ids = await split_chunk_bench(dut, list(range(len(SPLIT_RULES))))

    # Upset ID from the middle of the ascending order
    order = sorted(set(ids) - {0})
    upset_id = order[len(order) // 2]
    kept = [v for v in range(256) if ids[v] == upset_id]
    signature = bench.lane_counts(0, FILL_CHUNK)[1][upset_id]
    original = bench.vector(0, FILL_CHUNK, upset_id)
    assert not stored_uncorrectable(bench, FILL_CHUNK, upset_id), "vector word layout"
    dut._log.info("ID %d of chunk 3 holds values %s", upset_id, kept)

    status, port, since, until = await fill_insert(bench, upset_deferred, upset_id)
    upset_cycle, _, reads_before = bench.fill_upset
    assert reads_before == 1, "ID %d read %d times before the fill began" % (
        upset_id, reads_before)
    fill_reads = [(cycle, bad) for cycle, op, vec_id, bad in port.operations(since)
                  if op == VEC_READ_SET and vec_id == upset_id and cycle > upset_cycle]
    dut._log.info("fill READ_SETs of ID %d after the upset: %s", upset_id, fill_reads)
    assert fill_reads and fill_reads[0][1], "no fill READ_SET of ID %d answered uncorrectable" % (
        upset_id)

    problems = await fill_outcome_problems(bench, status, port, since, until, upset_id, kept,
                                           original, signature, lookup_sample(ids, kept))
    assert not problems, "%d problems, the first: %s" % (len(problems), problems[0])


@cocotb.test()
async def fill_compare_upset_counts_unequal(dut):
    """The insert of fill_read_upset_keeps_pair with three split rules in
    slots whose signature constants XOR to zero, so that two deferred IDs
    P and Q of chunk 3 share a signature. The fill writes P's vector and
    then compares Q's candidate with it. The written vector is upset in
    two data bits before that compare, which is answered uncorrectable.
    The insert must be done, Q's entries must follow the model, P's
    entries must stay on the upset ID and give the error result after the
    commit, and tile 0 must report the compare."""
    slots = zero_signature_slots(set(range(3, len(SPLIT_RULES))) | {FILL_SLOT}) + list(
        range(3, len(SPLIT_RULES)))
    dut._log.info("split rules in slots %s", slots)
    bench, ids = await split_chunk_bench(dut, slots)

    # Lowest pair of nonzero IDs with equal stored signatures
    _, sigs = bench.lane_counts(0, FILL_CHUNK)
    order = sorted(set(ids) - {0})
    first, second = min((p, q) for p in order for q in order if p < q and sigs[p] == sigs[q])
    first_values = [v for v in range(256) if ids[v] == first]
    second_values = [v for v in range(256) if ids[v] == second]
    dut._log.info("IDs %d and %d of chunk 3 share signature %04x, values %s and %s", first,
                  second, sigs[first], first_values, second_values)

    status, port, since, until = await fill_insert(bench, upset_fill_target, first)
    upset_cycle, target, reads_before = bench.fill_upset
    assert reads_before == 2, "ID %d read %d times up to its fill write" % (first, reads_before)
    compares = [(cycle, bad) for cycle, op, vec_id, bad in port.operations(since)
                if op == VEC_COMPARE and vec_id == target and cycle > upset_cycle]
    dut._log.info("compares with ID %d after the upset: %s", target, compares)
    assert compares and compares[0][1], "no compare with ID %d answered uncorrectable" % target
    intended = bench.model.vectors(bench.model.shadow, 0, FILL_CHUNK)[first_values[0]]

    problems = await fill_outcome_problems(
        bench, status, port, since, until, target, first_values, intended, None,
        lookup_sample(ids, first_values, second_values))
    assert not problems, "%d problems, the first: %s" % (len(problems), problems[0])


# ============================================================================
# Engine copy rebuild
# ============================================================================

@cocotb.test()
async def engine_copy_rebuild(dut):
    """A double-bit flip in the E copy of one tile 0 word only. The next
    insert meets it in its walk, waits for the tile to rebuild the word from
    L and completes as the model says."""
    bench = Bench(dut)
    await bench.start()
    await bench.insert(0, 5, host_rule(1))
    await bench.commit()
    bench.arm_injection(TBL_CHUNK_E, 0, 0x03)
    await bench.insert(0, 6, host_rule(2))
    assert bench.inject_applied is not None, "E injection not applied"
    await bench.insert(0, 7, host_rule(3))
    bench.check_tile(0)
    await bench.delete(0, 6)
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)


# ============================================================================
# Landing across E rebuilds
# ============================================================================

ID_W            = 6
CHUNK_REQ_W     = 48
CHUNK_RSP_W     = 30
VEC_REQ_W       = 17
TILE_REPORT_W   = 58
SRC_PORT_CHUNK  = 8
DST_PORT_CHUNK  = 9
WALK_CHUNK      = 3
ROUND_CYCLES    = 2
MAX_ROUNDS      = 2
E_REBUILD_LIMIT = 16
E_REBUILD_SLOTS = 10
ROUNDS_LIMIT    = 50

# Rule whose rewrite changes word 0 of the source-port chunk and no lower
# chunk at word 0, so that an armed E flip lands there. Its last byte holds
# a vector of its own in chunk 3, so the chunk keeps 63 referenced IDs.
PORT_WORD_SLOT = 8
PORT_WORD_RULE = Rule(prio=40, src_value=0x0A010202, src_mask=0xFFFFFFFF,
                      dst_value=0x14040508, dst_mask=0xFFFFFFFF, src_ports=(0, 999),
                      proto_value=6, proto_mask=0xFF, meta_value=0x0101, meta_mask=0xFFFF)


def bad_engine_words(bench, tile):
    """Words of the tile's E copies with a half that does not decode clean,
    as (chunk, word)."""
    return bad_table_words(bench, tile, "u_engine_copy")


class TilePort:
    """Chunk-table reads, answers and repair_busy of tile 0, the engine's
    vector operations and slot requests, and the uncorrectable E reads that
    tile reports, by cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.reads = []
        self.answers = []
        self.busy = {}
        self.slot_requests = set()
        self.vector_ops = []
        self.reports = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.bench.dut
        req_mask = (1 << CHUNK_REQ_W) - 1
        rsp_mask = (1 << CHUNK_RSP_W) - 1
        in_flight = [[] for _ in range(TILE_CHUNKS)]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.bench.cycle
            requests = int(dut.engine_tile_chunk_req.value)
            answers = int(dut.tile_engine_chunk_rsp.value)
            vectors = int(dut.engine_tile_vec_req.value)
            if int(dut.engine_ingress_slot_req.value):
                self.slot_requests.add(cycle)
            if any((vectors >> (VEC_REQ_W * chunk + VEC_REQ_W - 2)) & 3
                   for chunk in range(TILE_CHUNKS)):
                self.vector_ops.append(cycle)

            # Answers pair with the reads of their chunk in order
            busy = 0
            for chunk in range(TILE_CHUNKS):
                rsp = (answers >> (CHUNK_RSP_W * chunk)) & rsp_mask
                busy |= (rsp >> 29 & 1) << chunk
                if rsp >> 28 & 1:
                    address = in_flight[chunk].pop(0) if in_flight[chunk] else None
                    self.answers.append((cycle, chunk, address, rsp & 0xF, rsp >> 29 & 1))
            self.busy[cycle] = busy

            for chunk in range(TILE_CHUNKS):
                req = (requests >> (CHUNK_REQ_W * chunk)) & req_mask
                if req >> 47 & 1:
                    address = (req >> 40) & 0x7F
                    in_flight[chunk].append(address)
                    self.reads.append((cycle, chunk, address))
            report = int(dut.tile_regs_err.value) & ((1 << TILE_REPORT_W) - 1)
            if report >> 40 & 1 and (report >> 16) & 0xF == TBL_CHUNK_E:
                self.reports.append((cycle, report & 0xFFFF, (report >> 42) & 0xFF))

    def walk(self, since, shadow):
        """The reads of one command up to its vector phase, split into the
        walk and the re-reads after it. Returns (walk reads by chunk, last
        walk read cycle, re-reads as (cycle, chunk, word), words kept by
        each chunk in the order of their walk answers)."""
        vector_phase = min((cycle for cycle in self.vector_ops if cycle >= since),
                           default=None)
        assert vector_phase is not None, "no vector operation after cycle %d" % since
        return split_walk(self, since, vector_phase - 1, vector_phase, shadow)

    def rebuild_times(self, since, until):
        """Each uncorrectable answer that raised repair_busy on an idle
        chunk, as (chunk, word, cycles after the answer with repair_busy
        still high, slots requested in the cycle before the answer)."""
        times = []
        for cycle, chunk, address, bad, busy in self.answers:
            if not (since <= cycle <= until and bad and busy and
                    not self.busy.get(cycle - 1, 0) >> chunk & 1):
                continue
            end = cycle + 1
            while self.busy.get(end, 0) >> chunk & 1:
                end += 1
            times.append((chunk, address, end - cycle - 1, cycle - 1 in self.slot_requests))
        return times


def split_walk(port, since, last_read, last_walk, shadow):
    """Reads of tile 0 from since to last_read, split into the walk and the
    re-reads after each chunk's walk, with the words each chunk's walk
    answered uncorrectable in a shadow half with repair_busy high, in answer
    order. An answer counts up to the cycle after the chunk's last walk read,
    or after last_walk for a chunk whose walk did not end."""
    shadow_halves = (1 << shadow) | (1 << (2 + shadow))
    walked = {chunk: [] for chunk in range(TILE_CHUNKS)}
    rereads = []
    walk_end = {}
    for cycle, chunk, address in port.reads:
        if not since <= cycle <= last_read:
            continue
        if chunk in walk_end:
            rereads.append((cycle, chunk, address))
            continue
        walked[chunk].append(address)
        if len(set(walked[chunk])) == TABLE_WORDS:
            walk_end[chunk] = cycle
    met = {chunk: [] for chunk in range(TILE_CHUNKS)}
    for cycle, chunk, address, bad, busy in port.answers:
        if (since <= cycle <= walk_end.get(chunk, last_walk) + 1 and bad & shadow_halves and
                busy and address not in met[chunk]):
            met[chunk].append(address)
    return walked, max(walk_end.values(), default=None), rereads, met


async def armed(bench, command):
    bench.arm_injection(TBL_CHUNK_E, 0, 0x03)
    await command
    assert bench.inject_applied is not None, "E injection not applied"


def check_reports(port, start, end):
    """Every uncorrectable answer of E from start to end is counted by the
    tile's report, which names the first such word of its cycle in chunk
    order. Returns the reports as (cycle from start, chunk, word, count)."""
    bad_answers = {}
    for cycle, chunk, address, bad, _ in port.answers:
        if start <= cycle <= end and bad:
            bad_answers.setdefault(cycle, []).append((chunk, address, bin(bad).count("1")))
    reports = {cycle: (address, count) for cycle, address, count in port.reports
               if cycle >= start}
    assert bad_answers, "no uncorrectable answer from E"
    first = min(bad_answers)
    delay = min((cycle for cycle in reports if cycle >= first), default=first) - first
    for cycle, found in sorted(bad_answers.items()):
        chunk, address, _ = min(found)
        expected = ((chunk << 8) | address, sum(halves for _, _, halves in found))
        got = reports.pop(cycle + delay, None)
        assert got == expected, (
            "uncorrectable answers %s in cycle %d reported as (address, count) %s, "
            "expected %s" % (found, cycle, got, expected))
    assert not reports, "uncorrectable E reports without an answer: %s" % reports
    return [(cycle + delay - start, *min(found)[:2], sum(halves for _, _, halves in found))
            for cycle, found in sorted(bad_answers.items())]


def split_rounds(rereads, kept):
    """Re-reads grouped into rounds of ROUND_CYCLES consecutive cycles. A
    lane reads its second kept word in the second cycle of a round, also
    when its first is no longer kept, so the round starts a cycle earlier."""
    rounds = []
    for cycle, chunk, address in sorted(rereads):
        first = cycle - (kept[chunk].index(address) if address in kept[chunk] else 0)
        if not rounds or first >= rounds[-1][0] + ROUND_CYCLES:
            rounds.append((first, []))
        rounds[-1][1].append((cycle, chunk, address))
    return rounds


def check_rereads(port, start, shadow, before, rounds_expected):
    """One walk of every chunk, then rounds of re-reads of the kept words
    only, with the waits, slot requests and rebuild times of the
    specification. Returns the rounds, the rebuild times and the cycles
    from the last walk read to the last re-read."""
    walked, last_walk, rereads, kept = port.walk(start, shadow)
    for chunk, addresses in walked.items():
        assert sorted(addresses) == list(range(TABLE_WORDS)), (
            "chunk %d walked %d reads over %d words" % (
                chunk, len(addresses), len(set(addresses))))
    bad = {}
    for chunk, address in before:
        bad.setdefault(chunk, set()).add(address)
    for chunk in range(TILE_CHUNKS):
        assert set(kept[chunk]) == bad.get(chunk, set()), (
            "chunk %d kept words %s, bad words %s" % (
                chunk, kept[chunk], sorted(bad.get(chunk, set()))))

    # Rounds over the kept words
    rounds = split_rounds(rereads, kept)
    assert len(rounds) == rounds_expected, "%d rounds of re-reads, expected %d, first %s" % (
        len(rounds), rounds_expected, rereads[:8])
    for first, reads in rounds:
        assert first > last_walk, "re-read in cycle %d before the walk ended in %d" % (
            first, last_walk)
        assert port.busy.get(first, 0) == 0, (
            "round in cycle %d started with repair_busy %#x" % (first, port.busy[first]))
        for cycle, chunk, address in reads:
            assert address in kept[chunk], "word %d of chunk %d read again, kept %s" % (
                address, chunk, kept[chunk])
            order = kept[chunk].index(address)
            assert cycle == first + order, (
                "word %d of chunk %d, kept %s, read in cycle %d of a round from %d" % (
                    address, chunk, kept[chunk], cycle, first))
    for chunk in range(TILE_CHUNKS):
        count = sum(1 for _, reread, _ in rereads if reread == chunk)
        assert count <= MAX_ROUNDS * 2, "chunk %d read %d times after its walk" % (chunk, count)

    # The last round answers every word it reads correctable
    answers = {(cycle, chunk): (address, bad_halves)
               for cycle, chunk, address, bad_halves, _ in port.answers}
    for cycle, chunk, address in rounds[-1][1] if rounds else []:
        answer = answers.get((cycle + 1, chunk))
        assert answer is not None and answer[0] == address, (
            "no answer to the re-read of word %d of chunk %d in cycle %d" % (
                address, chunk, cycle))
        assert not answer[1], "word %d of chunk %d still uncorrectable in cycle %d" % (
            address, chunk, cycle + 1)

    # Slot requests from the second cycle after the first kept answer
    if rounds:
        kept_answers = [cycle for cycle, chunk, address, bad_halves, busy in port.answers
                        if cycle >= start and bad_halves and busy and address in kept[chunk]]
        window = range(min(kept_answers) + 2, max(cycle for cycle, _, _ in rereads) + 2)
        missing = [cycle for cycle in window if cycle not in port.slot_requests]
        assert not missing, "no slot request in %d cycles from %d to %d, first %s" % (
            len(missing), window.start, window.stop - 1, missing[:8])

    # Rebuild times
    times = port.rebuild_times(start, max((cycle for cycle, _, _ in rereads), default=last_walk))
    for chunk, address, cycles, requested in times:
        limit = E_REBUILD_SLOTS if requested else E_REBUILD_LIMIT
        assert cycles <= limit, "rebuild of word %d of chunk %d took %d cycles, limit %d" % (
            address, chunk, cycles, limit)
    span = max((cycle for cycle, _, _ in rereads), default=last_walk) - last_walk
    return rounds, times, span


async def landing_over_bad_words(bench, port, words, rounds):
    """The insert of landing_plan_worst_case over E words of tile 0 that are
    uncorrectable in E only, landing within the limit."""
    dut = bench.dut
    before = bad_engine_words(bench, 0)
    assert len(before) == words, "%d bad E words before the insert, expected %d: %s" % (
        len(before), words, before)
    referenced = set(bench.model.vectors(bench.model.shadow, 0, WALK_CHUNK)) | {0}
    assert len(referenced) == VEC_IDS - 1, "chunk %d holds %d vectors" % (
        WALK_CHUNK, len(referenced))
    dut._log.info("bad E words of tile 0 as (chunk, word): %s", before)
    bench.check_tile(0)

    bench.set_load(True)
    await ClockCycles(dut.clk, 20)
    start = bench.cycle
    shadow = bench.shadow_bank()
    _, cycles = await bench.insert(0, 100, Rule(prio=1, action=0x55))
    bench.set_load(False)
    dut._log.info("MEASURED landing over 63 touched IDs and %d bad E words: %d cycles "
                  "(limit %d)", words, cycles, LANDING_LIMIT)

    reports = check_reports(port, start, bench.cycle)
    dut._log.info("uncorrectable E reports (cycle, chunk, word, count) %s", reports)
    found, times, span = check_rereads(port, start, shadow, before, rounds)
    dut._log.info("MEASURED rounds of re-reads at cycles %s, rebuilds (chunk, word, cycles, "
                  "slots already requested) %s, %d cycles from the last walk read to the "
                  "last re-read (limit %d)",
                  [first - start for first, _ in found], times, span, ROUNDS_LIMIT)
    assert span <= ROUNDS_LIMIT, "re-reads ended %d cycles after the walk" % span
    assert bad_engine_words(bench, 0) == [], "E words still bad after the insert: %s" % (
        bad_engine_words(bench, 0),)
    bench.check_tile(0)
    assert cycles <= LANDING_LIMIT, "landing %d cycles over %d" % (cycles, LANDING_LIMIT)


async def split_rules_bench(dut, boundaries):
    """A bench holding every rule of SPLIT_RULES in tile 0, with the given
    source-port boundaries added."""
    bench = Bench(dut)
    await bench.start()
    port = TilePort(bench)
    for slot, (value, mask) in enumerate(SPLIT_RULES):
        await bench.insert(0, slot, last_byte_rule(value, mask))
    for value in boundaries:
        await bench.boundary(True, False, value)
    return bench, port


@cocotb.test()
async def landing_plan_one_e_rebuild(dut):
    """The insert of landing_plan_worst_case over one E word made
    uncorrectable by the last rule before it. Its walk meets the word, the
    tile rebuilds it from L while the walk goes on and one round reads the
    word again."""
    bench = Bench(dut)
    await bench.start()
    port = TilePort(bench)
    for slot, (value, mask) in enumerate(SPLIT_RULES[:-1]):
        await bench.insert(0, slot, last_byte_rule(value, mask))
    await armed(bench, bench.insert(0, len(SPLIT_RULES) - 1, last_byte_rule(*SPLIT_RULES[-1])))
    await landing_over_bad_words(bench, port, words=1, rounds=1)


@cocotb.test()
async def landing_plan_two_e_rebuilds(dut):
    """The insert of landing_plan_worst_case over two bad E words of the
    source-port chunk, words 1 and 127. They are made by a boundary removal,
    whose shift writes word 1 first, and an add above the removed boundary,
    whose shift writes word 127 first and whose scan stays above word 1.
    The rebuild of word 1 ends during the walk, and one round reads both
    words again, word 1 first."""
    bench, port = await split_rules_bench(dut, (1000, 2000, 3000))
    await armed(bench, bench.boundary(False, False, 1000))
    await armed(bench, bench.boundary(True, False, 5000))
    assert {chunk for chunk, _ in bad_engine_words(bench, 0)} == {SRC_PORT_CHUNK}, (
        "bad E words outside the source-port chunk: %s" % bad_engine_words(bench, 0))
    await landing_over_bad_words(bench, port, words=2, rounds=1)


@cocotb.test()
async def landing_plan_second_round(dut):
    """The insert of landing_plan_worst_case over words 1 and 3 of the
    source-port chunk, made bad by the shifts of two boundary removals
    whose scans stay above word 1. The walk reads word 3 while the tile
    still rebuilds word 1, so the first round starts the rebuild of word 3
    and a second round reads it again in its second cycle."""
    bench, port = await split_rules_bench(dut, (1000, 2000, 3000, 4000))
    await armed(bench, bench.boundary(False, False, 1000))
    await armed(bench, bench.boundary(False, False, 4000))
    assert bad_engine_words(bench, 0) == [(SRC_PORT_CHUNK, 1), (SRC_PORT_CHUNK, 3)], (
        "bad E words %s" % bad_engine_words(bench, 0))
    await landing_over_bad_words(bench, port, words=2, rounds=2)


@cocotb.test()
async def landing_plan_first_and_last_e_words(dut):
    """The insert of landing_plan_worst_case over words 0 and 127 of the
    source-port chunk, the first and the last word its walk reads there.
    Word 0 is made bad by an exact rule over source-port interval 0, the
    only change at word 0 of any chunk up to the port chunk, and word 127
    by a boundary add whose scan starts at interval 3. One round reads word
    0 and then word 127 again."""
    bench, port = await split_rules_bench(dut, (1000, 2000, 3000))
    await armed(bench, bench.insert(0, PORT_WORD_SLOT, PORT_WORD_RULE))
    await armed(bench, bench.boundary(True, False, 5000))
    assert bad_engine_words(bench, 0) == [(SRC_PORT_CHUNK, 0), (SRC_PORT_CHUNK, 127)], (
        "bad E words %s" % bad_engine_words(bench, 0))
    await landing_over_bad_words(bench, port, words=2, rounds=1)


@cocotb.test()
async def landing_plan_e_words_in_two_chunks(dut):
    """The insert of landing_plan_worst_case over word 127 of both port
    chunks, read in the same cycle of its walk, so that two chunks of the
    tile rebuild at once. Each word is made bad by a boundary add of its
    field, whose shift writes word 127 first. One round reads both again
    in its first cycle."""
    bench, port = await split_rules_bench(dut, (1000, 2000, 3000))
    await armed(bench, bench.boundary(True, False, 5000))
    await armed(bench, bench.boundary(True, True, 443))
    assert bad_engine_words(bench, 0) == [(SRC_PORT_CHUNK, 127), (DST_PORT_CHUNK, 127)], (
        "bad E words %s" % bad_engine_words(bench, 0))
    await landing_over_bad_words(bench, port, words=2, rounds=1)


# ============================================================================
# Refusals over E words under rebuild
# ============================================================================

# Source-port boundaries of the refusal cases. Removing the boundary at
# position k of the list (from 1) writes word k of the source-port chunk
# first, and its scan and shift stay at word k - 1 and above, so removing
# 1000 (position 1), then 4000 (position 3), then 7000 (position 5), each
# with an E injection armed, leaves words 1, 3 and 5 bad in E only.
REFUSAL_BOUNDS   = (1000, 2000, 3000, 4000, 5000, 6000, 7000)
REFUSAL_REMOVALS = (1000, 4000, 7000)
REFUSAL_WORDS    = [(SRC_PORT_CHUNK, 1), (SRC_PORT_CHUNK, 3), (SRC_PORT_CHUNK, 5)]
REFUSAL_SLOT     = 5
REFUSED_SLOT     = 6
REPORT_SLACK     = 10


def bad_engine_halves(bench, tile, chunk, address):
    """Halves (2 * entry + bank) of one E word that do not decode clean."""
    mem = bench.tile_handle(tile).g_chunk[chunk].u_chunk_table.u_engine_copy.g_flops.mem
    word = int(mem[address].value)
    halves = set()
    for half in range(4):
        code = (word >> (HALF_W * half)) & ((1 << HALF_W) - 1)
        _, single, double = secded_model.decode(code & ID_MASK, code >> ID_W, ID_W)
        if single or double:
            halves.add(half)
    return halves


async def refusal_bench(dut):
    """A bench with one live exact rule in tile 0 and the source-port
    boundaries of REFUSAL_BOUNDS."""
    bench = Bench(dut)
    await bench.start()
    port = TilePort(bench)
    await bench.insert(0, REFUSAL_SLOT, host_rule(1))
    for value in REFUSAL_BOUNDS:
        await bench.boundary(True, False, value)
    return bench, port


def refusal_reads(port, start, end, shadow):
    """Reads of tile 0 from start to end by a command that ends without a
    vector phase, split as in TilePort.walk. Returns (walk reads by chunk,
    last walk read cycle, re-reads as (cycle, chunk, word), the words each
    chunk's walk answered uncorrectable in a shadow half with repair_busy
    high, in answer order)."""
    return split_walk(port, start, end, end, shadow)


def check_refusal_reads(port, start, end, shadow, met_expected, rounds_expected):
    """One walk of every chunk, the words met under rebuild, and rounds that
    follow section 6.3 of the specification: at most two, each after the
    walk with repair_busy low on every chunk, reading in its first cycle
    the word a lane kept first and in its second cycle the word it kept
    second, each while it is still kept, and a slot request in every cycle
    from the second cycle after the first kept answer to the answers of
    the last round. A lane keeps the first two words met. rounds_expected
    is None where the specification leaves the number open. Returns (the
    rounds, the kept words, the answers by (cycle, chunk))."""
    walked, last_walk, rereads, met = refusal_reads(port, start, end, shadow)
    for chunk, addresses in walked.items():
        assert sorted(addresses) == list(range(TABLE_WORDS)), (
            "chunk %d walked %d reads over %d words" % (
                chunk, len(addresses), len(set(addresses))))
    for chunk in range(TILE_CHUNKS):
        assert met[chunk] == met_expected.get(chunk, []), (
            "chunk %d walk met words %s uncorrectable under rebuild, expected %s" % (
                chunk, met[chunk], met_expected.get(chunk, [])))
    kept = {chunk: words[:2] for chunk, words in met.items()}
    shadow_halves = (1 << shadow) | (1 << (2 + shadow))
    answers = {(cycle, chunk): (address, bad, busy)
               for cycle, chunk, address, bad, busy in port.answers}

    rounds = split_rounds(rereads, kept)
    if rounds_expected is not None:
        assert len(rounds) == rounds_expected, (
            "%d rounds of re-reads, expected %d, first %s" % (
                len(rounds), rounds_expected, rereads[:8]))
    assert len(rounds) <= MAX_ROUNDS, "%d rounds of re-reads: %s" % (len(rounds), rereads)
    still = {chunk: list(words) for chunk, words in kept.items() if words}
    for first, reads in rounds:
        assert first > last_walk, "re-read in cycle %d before the walk ended in %d" % (
            first, last_walk)
        assert port.busy.get(first, 0) == 0, (
            "round in cycle %d started with repair_busy %#x" % (first, port.busy[first]))
        read = {(chunk, address) for _, chunk, address in reads}
        expected = {(chunk, address) for chunk, words in still.items() for address in words}
        assert read == expected, "round from cycle %d read %s, still kept %s" % (
            first, sorted(read), sorted(expected))
        for cycle, chunk, address in reads:
            order = kept[chunk].index(address)
            assert cycle == first + order, (
                "word %d of chunk %d, kept %s, read in cycle %d of a round from %d" % (
                    address, chunk, kept[chunk], cycle, first))
            answer = answers.get((cycle + 1, chunk))
            assert answer is not None and answer[0] == address, (
                "no answer to the re-read of word %d of chunk %d in cycle %d" % (
                    address, chunk, cycle))
            if not (answer[1] & shadow_halves and answer[2]):
                still[chunk].remove(address)
        still = {chunk: words for chunk, words in still.items() if words}
    for chunk in range(TILE_CHUNKS):
        count = sum(1 for _, reread, _ in rereads if reread == chunk)
        assert count <= MAX_ROUNDS * 2, "chunk %d read %d times after its walk" % (chunk, count)

    if rounds:
        kept_answers = [cycle for cycle, chunk, address, bad, busy in port.answers
                        if start <= cycle <= last_walk + 1 and bad & shadow_halves and busy and
                        address in kept[chunk]]
        window = range(min(kept_answers) + 2, max(cycle for cycle, _, _ in rereads) + 2)
        missing = [cycle for cycle in window if cycle not in port.slot_requests]
        assert not missing, "no slot request in %d cycles from %d to %d, first %s" % (
            len(missing), window.start, window.stop - 1, missing[:8])
    return rounds, kept, answers


async def refused_over_bad_words(bench, port, words, expected, met, rounds):
    """Run one command on tile 0 under full lookup load over the bad E words
    of the case and check its refusal: the status, the landing limit, no
    tables and counts unchanged and as the model gives them, the report of
    every uncorrectable answer, and the reads. Returns (rounds, answers by
    (cycle, chunk), cycles after the start with a vector port request of
    tile 0), so that the case checks the vector phase last."""
    dut = bench.dut
    bench.check_tile(0)
    before = bench.snapshot(range(NUM_TILES))
    bench.set_load(True)
    await ClockCycles(dut.clk, 20)
    start = bench.cycle
    shadow = bench.shadow_bank()
    status, _, cycles = await bench.command(words)
    end = bench.cycle
    bench.set_load(False)
    dut._log.info("MEASURED refusal over bad E words %s: status %s in %d cycles (limit %d)",
                  REFUSAL_WORDS, STATUS_NAMES.get(status, status), cycles, LANDING_LIMIT)
    await ClockCycles(dut.clk, REPORT_SLACK)

    assert status == expected, "status %s, expected %s" % (
        STATUS_NAMES.get(status, status), STATUS_NAMES.get(expected, expected))
    assert cycles <= LANDING_LIMIT, "command ended after %d cycles, limit %d" % (
        cycles, LANDING_LIMIT)
    assert bench.snapshot(range(NUM_TILES)) == before, (
        "a refused command changed tables or counts")
    bench.check_tile(0)

    reports = check_reports(port, start, end)
    dut._log.info("uncorrectable E reports (cycle, chunk, word, count) %s", reports)
    found, kept, answers = check_refusal_reads(port, start, end, shadow, met, rounds)
    dut._log.info("kept words %s, rounds of re-reads at cycles %s",
                  {chunk: words for chunk, words in kept.items() if words},
                  [(first - start, [(c - start, ch, a) for c, ch, a in reads])
                   for first, reads in found])
    vector_ops = [cycle - start for cycle in port.vector_ops if start <= cycle <= end]
    return found, answers, vector_ops


def check_no_vector_phase(vector_ops):
    """A refusal for an uncorrectable word ends the command after the last
    round without a vector phase (specification, section 6.4). Checked
    last, so that every other check of the case has run."""
    assert not vector_ops, (
        "vector port requests in %d cycles of a refused command, first in cycles %s "
        "after its start" % (len(vector_ops), vector_ops[:8]))


async def make_refusal_words(bench, commit_after_first):
    """Remove the boundaries of REFUSAL_REMOVALS with an E injection armed
    for each, with a commit after the first when asked."""
    for index, value in enumerate(REFUSAL_REMOVALS):
        await armed(bench, bench.boundary(False, False, value))
        if commit_after_first and index == 0:
            await bench.commit()
    assert bad_engine_words(bench, 0) == REFUSAL_WORDS, "bad E words %s, expected %s" % (
        bad_engine_words(bench, 0), REFUSAL_WORDS)


@cocotb.test()
async def refusal_by_third_kept_word(dut):
    """An insert under full lookup load whose walk meets words 1, 3 and 5
    of the source-port chunk, each bad in E only, in its shadow halves. The
    tile rebuilds word 1 from its answer, so the walk answers words 3 and 5
    uncorrectable with repair_busy high, and word 5 is a third such word of
    the lane, which keeps words 1 and 3. The insert returns UNCORRECTABLE
    without a vector phase, every table as it was, every uncorrectable
    answer reported, within 1,200 cycles, and the slot is still free."""
    bench, port = await refusal_bench(dut)
    await make_refusal_words(bench, commit_after_first=False)
    words = host_rule(2).words(OP_INSERT, REFUSED_SLOT)
    _, _, vector_ops = await refused_over_bad_words(
        bench, port, words, UNCORRECTABLE, {SRC_PORT_CHUNK: [1, 3, 5]}, None)
    await bench.delete(0, REFUSED_SLOT)
    dut._log.info("MEASURED case length %d cycles", bench.cycle)
    check_no_vector_phase(vector_ops)


@cocotb.test()
async def refusal_after_second_round(dut):
    """An insert under full lookup load whose walk meets word 1 of the
    source-port chunk bad in its active half only, left in E by a removal
    before a commit, then words 3 and 5 bad in their shadow halves. The
    tile starts a rebuild of word 1, which the lane does not keep, so it
    keeps words 3 and 5 unrebuilt. The first round starts the rebuild of
    word 3, so word 5 is still answered uncorrectable with repair_busy
    high, and the second round starts the rebuild of word 5, so its second
    re-read is answered uncorrectable with repair_busy high. The insert
    returns UNCORRECTABLE after that round, without a vector phase, every
    table as it was, every uncorrectable answer reported, within 1,200
    cycles, and the slot is still free."""
    bench, port = await refusal_bench(dut)
    await make_refusal_words(bench, commit_after_first=True)
    active = 1 - bench.shadow_bank()
    assert bad_engine_halves(bench, 0, SRC_PORT_CHUNK, 1) <= {active, 2 + active}, (
        "word 1 bad in halves %s, active bank %d" % (
            bad_engine_halves(bench, 0, SRC_PORT_CHUNK, 1), active))
    words = host_rule(2).words(OP_INSERT, REFUSED_SLOT)
    found, answers, vector_ops = await refused_over_bad_words(
        bench, port, words, UNCORRECTABLE, {SRC_PORT_CHUNK: [3, 5]}, MAX_ROUNDS)
    last = [(cycle, chunk, address) for cycle, chunk, address in found[-1][1]
            if (chunk, address) == (SRC_PORT_CHUNK, 5)]
    assert last, "word 5 not read in the second round: %s" % (found[-1][1],)
    shadow = bench.shadow_bank()
    _, bad, busy = answers[(last[0][0] + 1, SRC_PORT_CHUNK)]
    assert bad & ((1 << shadow) | (1 << (2 + shadow))) and busy, (
        "second re-read of word 5 answered with bad halves %#x and repair_busy %d, so the "
        "case does not reach a word still under rebuild at its second re-read" % (bad, busy))
    await bench.delete(0, REFUSED_SLOT)
    dut._log.info("MEASURED case length %d cycles", bench.cycle)
    check_no_vector_phase(vector_ops)


@cocotb.test()
async def delete_refused_over_kept_words(dut):
    """A delete of a live rule under full lookup load whose walk meets the
    words of refusal_by_third_kept_word. The lane keeps words 1 and 3 and
    word 5 refuses the purge: the shadow record is cleared and the slot is
    left stale with DONE_STALE (interface specification, section 7.2),
    every table as it was, every uncorrectable answer reported, within
    1,200 cycles. A second delete then continues the purge over the words
    still bad, lands with DONE and leaves E clean, and a third finds the
    slot free."""
    bench, port = await refusal_bench(dut)
    await make_refusal_words(bench, commit_after_first=False)
    words = [0] * 32
    words[0] = OP_DELETE | (REFUSAL_SLOT << 16)
    _, _, vector_ops = await refused_over_bad_words(
        bench, port, words, DONE_STALE, {SRC_PORT_CHUNK: [1, 3, 5]}, None)
    rule, _ = bench.model.shadow.slots[0][REFUSAL_SLOT]
    bench.model.shadow.slots[0][REFUSAL_SLOT] = (rule, False)
    bench.check_tile(0)

    left = bad_engine_words(bench, 0)
    dut._log.info("bad E words after the refused delete: %s", left)
    assert set(left) <= set(REFUSAL_WORDS), "new bad E words %s" % left
    _, cycles = await bench.delete(0, REFUSAL_SLOT)
    dut._log.info("MEASURED delete of the stale slot over bad E words %s: %d cycles",
                  left, cycles)
    assert cycles <= LANDING_LIMIT, "landing %d cycles over %d" % (cycles, LANDING_LIMIT)
    assert bad_engine_words(bench, 0) == [], "E words still bad after the delete: %s" % (
        bad_engine_words(bench, 0),)
    bench.check_tile(0)
    await bench.delete(0, REFUSAL_SLOT)
    dut._log.info("MEASURED case length %d cycles", bench.cycle)
    check_no_vector_phase(vector_ops)


# ============================================================================
# Table sequencer hold
# ============================================================================

# Reads in the answer cycle and the next are let through, because they can
# leave before the sequencer has taken the answer in
READ_SLACK = 2


def bad_table_words(bench, tile, copy):
    """Words of one copy of the tile's chunk tables with a half that does
    not decode clean, as (chunk, word)."""
    found = []
    for chunk in range(TILE_CHUNKS):
        table = bench.tile_handle(tile).g_chunk[chunk].u_chunk_table
        mem = getattr(table, copy).g_flops.mem
        for address in range(TABLE_WORDS):
            word = int(mem[address].value)
            for half in range(4):
                code = (word >> (HALF_W * half)) & ((1 << HALF_W) - 1)
                _, single, double = secded_model.decode(code & ID_MASK, code >> ID_W, ID_W)
                if single or double:
                    found.append((chunk, address))
                    break
    return found


class SequencerWatch:
    """Chunk-table traffic of every tile while the engine runs one pass of
    the table sequencer. A hold opens on an answer whose source half is
    uncorrectable with repair_busy high and closes in the first cycle with
    repair_busy low on every chunk."""

    def __init__(self, bench, source_bank):
        self.bench = bench
        self.source_mask = (1 << source_bank) | (1 << (2 + source_bank))
        self.holds = []
        self.reads_in_hold = []
        self.cycles_without_slot = []
        self.poisoned_writes = []
        self.rereads = []
        self.running = True
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.bench.dut
        lanes = NUM_TILES * TILE_CHUNKS
        req_mask = (1 << CHUNK_REQ_W) - 1
        rsp_mask = (1 << CHUNK_RSP_W) - 1
        in_flight = [[] for _ in range(lanes)]
        hold = None
        awaiting = {}
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.bench.cycle
            requests = int(dut.engine_tile_chunk_req.value)
            answers = int(dut.tile_engine_chunk_rsp.value)
            slot_request = int(dut.engine_ingress_slot_req.value)
            busy = False

            # Answers, in the order of their reads
            for lane in range(lanes):
                rsp = (answers >> (CHUNK_RSP_W * lane)) & rsp_mask
                repair_busy = rsp >> 29 & 1
                busy = busy or bool(repair_busy)
                if not rsp >> 28 & 1:
                    continue
                address = in_flight[lane].pop(0) if in_flight[lane] else None
                bad = rsp & 0xF & self.source_mask
                if (lane, address) in awaiting:
                    self.rereads.append((cycle, lane, address, bad, repair_busy))
                    del awaiting[(lane, address)]
                if bad and repair_busy:
                    self.holds.append((cycle, lane, address))
                    awaiting[(lane, address)] = cycle
                    if hold is None:
                        hold = cycle

            # Reads and writes
            for lane in range(lanes):
                req = (requests >> (CHUNK_REQ_W * lane)) & req_mask
                if req >> 47 & 1:
                    address = (req >> 40) & 0x7F
                    in_flight[lane].append(address)
                    if hold is not None and cycle >= hold + READ_SLACK:
                        self.reads_in_hold.append((cycle, lane, address))
                if req >> 39 & 1 and (req >> 24) & 0xF:
                    self.poisoned_writes.append((cycle, lane, (req >> 32) & 0x7F))

            if hold is not None:
                if not busy:
                    hold = None
                elif cycle >= hold + READ_SLACK and not slot_request:
                    self.cycles_without_slot.append(cycle)

    def check(self, what):
        self.running = False
        dut = self.bench.dut
        dut._log.info("%s: holds (cycle, tile * %d + chunk, word) %s, re-reads %s",
                      what, TILE_CHUNKS, self.holds, self.rereads)
        assert self.holds, "%s: no answer with a bad source half and repair_busy high" % what
        assert not self.reads_in_hold, "%s: reads issued in a hold: %s" % (
            what, self.reads_in_hold[:8])
        assert not self.cycles_without_slot, (
            "%s: no maintenance slot request in %d cycles of a hold, first %s" % (
                what, len(self.cycles_without_slot), self.cycles_without_slot[:8]))
        assert not self.poisoned_writes, "%s: poisoned writes over a good lookup copy: %s" % (
            what, self.poisoned_writes[:8])
        held = {(lane, address) for _, lane, address in self.holds}
        again = {(lane, address) for _, lane, address, _, _ in self.rereads}
        assert held <= again, "%s: held words not read again: %s" % (what, sorted(held - again))
        for cycle, lane, address, bad, _ in self.rereads:
            assert not bad, "%s: word %d of chunk %d read bad again in cycle %d" % (
                what, address, lane % TILE_CHUNKS, cycle)


async def commit_over_bad_word(bench, slot, rule, load, next_slot, next_rule):
    """Insert with an E injection armed, so that the insert's first write
    to tile 0 leaves a half bad in E only, then commit, so that the resync
    copies that half as its source. E keeps the bad half through the
    resync, and the next insert reads the word and rebuilds it."""
    await armed(bench, bench.insert(0, slot, rule))
    bad = bad_table_words(bench, 0, "u_engine_copy")
    assert len(bad) == 1, "bad E words after the insert: %s" % bad
    assert bad_table_words(bench, 0, "u_lookup_copy") == [], "L copy bad after the insert"

    watch = SequencerWatch(bench, bench.shadow_bank())
    bench.set_load(load)
    start = bench.cycle
    await bench.commit()
    bench.set_load(False)
    what = "resync %s lookup load" % ("under" if load else "without")
    bench.dut._log.info("MEASURED %s over bad E word %s: %d cycles to idle", what, bad,
                        bench.cycle - start)
    watch.check(what)

    left = bad_table_words(bench, 0, "u_engine_copy")
    assert set(left) <= set(bad), "E words bad after the resync: %s" % left
    assert bad_table_words(bench, 0, "u_lookup_copy") == [], "L words bad after the resync"

    await bench.insert(0, next_slot, next_rule)
    assert bad_table_words(bench, 0, "u_engine_copy") == [], "E words bad after the insert"
    bench.check_tile(0)


@cocotb.test()
async def resync_holds_for_rebuild(dut):
    """A resync whose source half is bad in the E copy only. The table
    sequencer holds, with no reads and a maintenance slot request in every
    cycle, until the tile has taken the half from L, then reads the word
    again and copies the good half. Once without lookups and once under full
    lookup load, where the L read of the rebuild gets a slot only through
    the requests of the hold."""
    bench = Bench(dut)
    await bench.start()
    for slot in range(3):
        await bench.insert(0, slot, host_rule(slot + 1))
    await bench.commit()

    await commit_over_bad_word(bench, 3, host_rule(4), False, 5, host_rule(4, prio=30))
    await commit_over_bad_word(bench, 4, host_rule(5, prio=20), True, 6, host_rule(6))

    await bench.delete(0, 3)
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)


# ============================================================================
# Lane metadata rebuild
# ============================================================================

async def retry_until_taken(bench, words, tiles, limit):
    """Issue one command until it returns something other than
    UNCORRECTABLE. Every refused attempt must leave tables and counts as
    they were. Returns (status, cycles since the first attempt, attempts)."""
    first = bench.cycle
    before = bench.snapshot(tiles)
    attempts = 0
    while True:
        status, _, _ = await bench.command(words)
        attempts += 1
        if status != UNCORRECTABLE:
            return status, bench.cycle - first, attempts
        assert bench.snapshot(tiles) == before, "a refused command changed tables or counts"
        assert bench.cycle - first <= limit, "word not rebuilt within %d cycles" % limit
        await ClockCycles(bench.dut.clk, 100)


@cocotb.test()
async def lane_metadata_rebuild(dut):
    """An uncorrectable lane metadata word of tile 0 in every lane. The
    delete that meets it leaves its slot stale and the tables as they were,
    inserts are refused until the word is rebuilt, and then the tile takes
    commands again with counts and signatures as the model gives them."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watch_errors())
    for slot in range(4):
        await bench.insert(0, slot, host_rule(slot + 1))
    await bench.insert(0, 100, Rule(prio=9, dst_value=0x0C000000, dst_mask=0xFF000000))
    await bench.insert(1, 5, host_rule(9))
    await bench.commit()

    # Flip lands in the word of IDs 0 and 1 of every lane of position 0
    bench.arm_injection(TBL_LANE_META, 0, 0x03)
    await bench.insert(0, 6, host_rule(7))
    assert bench.inject_applied is not None, "lane metadata injection not applied"
    bench.check_tile(0)

    before = bench.snapshot([0, 1])
    words = [0] * 32
    words[0] = OP_DELETE | (100 << 16)
    status, _, _ = await bench.command(words)
    assert status == DONE_STALE, "delete over a bad word: %s" % STATUS_NAMES.get(status)
    bench.model.shadow.slots[0][100] = (bench.model.shadow.slots[0][100][0], False)
    assert bench.snapshot([0, 1]) == before, "a failed purge changed tables or counts"
    assert TBL_LANE_META in bench.uncorrectable_tables, "no uncorrectable lane metadata report"

    # Other positions keep working
    await bench.insert(1, 6, host_rule(10))
    bench.check_tile(1)

    rule = host_rule(8)
    expected = bench.model.insert(0, 7, rule)
    status, cycles, attempts = await retry_until_taken(
        bench, rule.words(OP_INSERT, 7), [0], REBUILD_LIMIT)
    dut._log.info("insert taken after %d attempts, %d cycles after the first", attempts, cycles)
    assert status == expected, "insert after the rebuild: status %s, model %s" % (
        STATUS_NAMES.get(status), STATUS_NAMES.get(expected))
    bench.check_tile(0)

    # The stale slot is purged and the batch committed
    await bench.delete(0, 100)
    bench.check_tile(0)
    await bench.commit()
    bench.check_tile(0)
    await bench.insert(0, 9, host_rule(11))
    bench.check_tile(0)


# ============================================================================
# Engine walk steps
# ============================================================================

TBL_PROFILE        = 11
LANE_TILES         = 1
REBUILD_IDLE_LIMIT = 800
POSITION_LANES     = TILE_CHUNKS


def step_limit(tiles):
    return 2 + 2 * tiles


class EngineReports:
    """Every error report of the engine, or of another unit given by its
    report, with the cycle it appeared in."""

    def __init__(self, bench, report=None):
        self.bench = bench
        self.report = report if report is not None else bench.dut.u_update_engine.engine_regs_err
        self.seen = []
        self.steps = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        report = self.report
        while True:
            await RisingEdge(self.bench.dut.clk)
            await ReadOnly()
            word = int(report.value)
            if (word >> 20) & 3 or word >> 22:
                self.seen.append({
                    "cycle":         self.bench.cycle,
                    "address":       word & 0xFFFF,
                    "table":         (word >> 16) & 0xF,
                    "uncorrectable": (word >> 20) & 1,
                    "correctable":   (word >> 21) & 1,
                    "uncorr_count":  (word >> 22) & 0x3F,
                    "corr_count":    (word >> 28) & 0x3F,
                })

    def since(self, cycle):
        return [r for r in self.seen if r["cycle"] >= cycle]

    def totals(self, cycle):
        """(corrected, uncorrectable) counts reported from a cycle on."""
        found = self.since(cycle)
        return sum(r["corr_count"] for r in found), sum(r["uncorr_count"] for r in found)

    def check_lane(self, cycle, lane, corrected, uncorrectable, what):
        """Counts reported from a cycle on, each flagged report logging the
        lane metadata table and the lane."""
        found = self.since(cycle)
        assert self.totals(cycle) == (corrected, uncorrectable), (
            "%s: reported (corrected, uncorrectable) %s, expected %s, reports %s" % (
                what, self.totals(cycle), (corrected, uncorrectable), found))
        for r in found:
            assert r["table"] == TBL_LANE_META and r["address"] == lane, (
                "%s: report logs table %d address %d, expected table %d lane %d" % (
                    what, r["table"], r["address"], TBL_LANE_META, lane))
            assert r["correctable"] == (r["corr_count"] > 0), "%s: flag and count differ" % what
            assert r["uncorrectable"] == (r["uncorr_count"] > 0), "%s: flag and count differ" % what


async def walk_step(bench, table, address):
    """Present one engine walk step and hold it until done. Returns a dict
    of the answer's counts, the cycles from the request to done and the
    cycle of done."""
    dut = bench.dut
    dut.scrub_req.value = (1 << 20) | (table << 16) | address
    edges = 0
    for _ in range(WATCHDOG):
        await ReadOnly()
        rsp = int(dut.scrub_rsp.value)
        if rsp >> 12 & 1:
            done = bench.cycle
            await RisingEdge(dut.clk)
            dut.scrub_req.value = 0
            return {"corrected": (rsp >> 6) & 0x3F, "uncorrectable": rsp & 0x3F,
                    "latency": edges, "done": done}
        await RisingEdge(dut.clk)
        edges += 1
    raise AssertionError("watchdog: walk step %d:%04x not answered" % (table, address))


async def lane_step(bench, reports, lane, vec_id, corrected, uncorrectable, tiles=LANE_TILES):
    """One lane-metadata step with the engine idle, its answer and its
    reports checked."""
    mark = bench.cycle
    step = await walk_step(bench, TBL_LANE_META, (lane << 6) | vec_id)
    what = "lane %d ID %d step" % (lane, vec_id)
    assert (step["corrected"], step["uncorrectable"]) == (corrected, uncorrectable), (
        "%s: answered (corrected, uncorrectable) (%d, %d), expected (%d, %d)" % (
            what, step["corrected"], step["uncorrectable"], corrected, uncorrectable))
    kind = "uncorrectable" if uncorrectable else "corrected" if corrected else "clean"
    reports.steps.append((what, kind, step["latency"], step_limit(tiles)))
    await ClockCycles(bench.dut.clk, 2)
    reports.check_lane(mark, lane, corrected, uncorrectable, what)
    return step


def check_step_times(bench, reports):
    """Idle-engine step times against 2 + 2 L cycles, checked after the
    rest of a case so that a slow step does not hide its other results."""
    for kind in ("clean", "corrected", "uncorrectable", "other"):
        times = [latency for _, k, latency, _ in reports.steps if k == kind]
        if times:
            bench.dut._log.info("%s steps: %d, %d to %d cycles from request to done",
                                kind, len(times), min(times), max(times))
    slow = [(what, latency, limit) for what, _, latency, limit in reports.steps
            if latency > limit]
    assert not slow, "%d lane steps over their time, first %s" % (len(slow), slow[:3])


async def wait_rebuild(bench, reports, idle_since, lanes, what):
    """Rebuild of an idle engine: one corrected count per lane rebuilt,
    logged within 800 cycles of the cycle the engine went idle, and nothing
    further in the next 200 cycles."""
    mark = bench.cycle
    while not reports.totals(mark)[0] and bench.cycle - idle_since <= REBUILD_IDLE_LIMIT:
        await RisingEdge(bench.dut.clk)
    found = reports.since(mark)
    took = found[0]["cycle"] - idle_since if found else None
    await ClockCycles(bench.dut.clk, 200)
    found = reports.since(mark)
    assert took is not None and took <= REBUILD_IDLE_LIMIT, (
        "%s: no rebuild logged within %d cycles of going idle" % (what, REBUILD_IDLE_LIMIT))
    assert reports.totals(mark) == (len(lanes), 0), (
        "%s: rebuild reported (corrected, uncorrectable) %s, expected (%d, 0), reports %s" % (
            what, reports.totals(mark), len(lanes), found))
    for r in found:
        assert r["table"] == TBL_LANE_META and r["address"] in lanes, (
            "%s: rebuild logs table %d address %d" % (what, r["table"], r["address"]))
    bench.dut._log.info("%s: rebuild logged %d cycles after the engine went idle", what, took)


async def walk_setup(bench, mask):
    """Rules in tiles 0 and 1, a commit, then a flip in the metadata word of
    IDs 0 and 1 that the next tile 0 insert writes in all 13 lanes."""
    for slot in range(4):
        await bench.insert(0, slot, host_rule(slot + 1))
    await bench.insert(0, 100, Rule(prio=9, dst_value=0x0C000000, dst_mask=0xFF000000))
    await bench.insert(1, 5, host_rule(9))
    await bench.commit()
    bench.arm_injection(TBL_LANE_META, 0, mask)
    await bench.insert(0, 6, host_rule(7))
    assert bench.inject_applied is not None, "lane metadata injection not applied"
    await ClockCycles(bench.dut.clk, 2)


@cocotb.test()
async def walk_single_bit_lane_metadata(dut):
    """Single-bit errors in the metadata of IDs 0 and 1 of every tile 0
    lane, found by walk steps of an idle engine. Each step answers and
    reports one corrected error with its lane, and the word is corrected in
    place, so later steps and commands find nothing."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    await walk_setup(bench, 0x01)
    assert reports.totals(0) == (0, 0), "error reported before any read: %s" % reports.seen

    await single_bit_passes(bench, reports)

    # Commands on the corrected tile report nothing
    bench.check_tile(0)
    mark = bench.cycle
    await bench.insert(0, 7, host_rule(8))
    await bench.delete(0, 100)
    await bench.commit()
    await ClockCycles(dut.clk, 20)
    assert reports.totals(mark) == (0, 0), "reports after the correction: %s" % reports.since(mark)
    bench.check_tile(0)
    bench.check_tile(1)


async def single_bit_passes(bench, reports):
    """Steps over the flipped words of walk_setup(0x01): a first pass that
    finds each flipped half once, a second that finds nothing, then a step
    without a lane and both profile banks."""
    mark = bench.cycle
    for lane in range(POSITION_LANES):
        for vec_id in range(3):
            found = 1 if vec_id < 2 else 0
            await lane_step(bench, reports, lane, vec_id, found, 0)
    assert reports.totals(mark) == (2 * POSITION_LANES, 0), "pass reported %s" % (
        reports.totals(mark),)

    # Second pass finds nothing
    for lane in range(POSITION_LANES):
        for vec_id in range(2):
            await lane_step(bench, reports, lane, vec_id, 0, 0)
    for lane in range(POSITION_LANES, 2 * POSITION_LANES):
        await lane_step(bench, reports, lane, 0, 0, 0)

    # No lane at the address, then both profile banks
    mark = bench.cycle
    step = await walk_step(bench, TBL_LANE_META, (45 << 6) | 1)
    assert (step["corrected"], step["uncorrectable"]) == (0, 0), "step without a lane: %s" % step
    reports.steps.append(("step without a lane", "other", step["latency"], step_limit(0)))
    for bank in range(2):
        step = await walk_step(bench, TBL_PROFILE, bank)
        assert (step["corrected"], step["uncorrectable"]) == (0, 0), "profile step: %s" % step
        reports.steps.append(("profile bank %d step" % bank, "other", step["latency"],
                              step_limit(0)))
    await ClockCycles(bench.dut.clk, 2)
    assert reports.totals(mark) == (0, 0), "reports without errors: %s" % reports.since(mark)


@cocotb.test()
async def walk_step_times(dut):
    """Steps of an idle engine over clean words, over words with a
    single-bit error, without a lane and over the profile banks each take
    at most 2 + 2 L cycles from request to done, L tiles per lane."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    await walk_setup(bench, 0x01)
    await single_bit_passes(bench, reports)
    check_step_times(bench, reports)


@cocotb.test()
async def walk_double_bit_lane_metadata(dut):
    """Double-bit errors in the metadata word of IDs 0 and 1 of every tile 0
    lane. A walk step reports one uncorrectable error, the idle engine
    rebuilds that lane's word only and logs one corrected error, and an
    insert that meets the other lanes is refused until they are rebuilt."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    await walk_setup(bench, 0x03)
    assert reports.totals(0) == (0, 0), "error reported before any read: %s" % reports.seen

    # Lane 3, found through ID 1
    step = await lane_step(bench, reports, 3, 1, 0, 1)
    await wait_rebuild(bench, reports, step["done"], [3], "lane 3")
    await lane_step(bench, reports, 3, 1, 0, 0)
    await lane_step(bench, reports, 3, 0, 0, 0)

    # Lane 4, found through ID 0
    step = await lane_step(bench, reports, 4, 0, 0, 1)
    await wait_rebuild(bench, reports, step["done"], [4], "lane 4")
    await lane_step(bench, reports, 4, 1, 0, 0)
    await lane_step(bench, reports, 5, 2, 0, 0)
    bench.check_tile(0)

    # Insert meets the other eleven lanes
    before = bench.snapshot([0, 1])
    mark = bench.cycle
    status, _, _ = await bench.command(host_rule(8).words(OP_INSERT, 7))
    assert status == UNCORRECTABLE, "insert over bad words: %s" % STATUS_NAMES.get(status)
    assert bench.snapshot([0, 1]) == before, "a refused insert changed tables or counts"
    others = [lane for lane in range(POSITION_LANES) if lane not in (3, 4)]
    found = reports.since(mark)
    assert sum(r["uncorr_count"] for r in found) >= 1, "refused insert reported nothing"
    await wait_rebuild(bench, reports, bench.cycle, others, "eleven lanes")

    for lane in range(POSITION_LANES):
        for vec_id in range(2):
            await lane_step(bench, reports, lane, vec_id, 0, 0)
    bench.check_tile(0)
    await bench.insert(0, 7, host_rule(8))
    await bench.delete(0, 100)
    await bench.commit()
    bench.check_tile(0)
    bench.check_tile(1)
    check_step_times(bench, reports)


async def completions(bench, count, seen):
    """Cycle and status of the next completions."""
    dut = bench.dut
    while len(seen) < count:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.cpl_push.value):
            seen.append((bench.cycle, int(dut.cpl_image.value) & 0x1F))


async def timed_command(bench, words):
    """Raise one command and return (status, cycles to its pop, cycles to
    its completion), counted from the cycle it was raised."""
    dut = bench.dut
    dut.cmd_image.value = command_image(words)
    dut.cmd_valid.value = 1
    edges = 0
    popped = None
    for _ in range(WATCHDOG):
        await ReadOnly()
        if popped is None and int(dut.cmd_pop.value):
            popped = edges
        if int(dut.cpl_push.value):
            status = int(dut.cpl_image.value) & 0x1F
            await RisingEdge(dut.clk)
            return status, popped, edges
        await RisingEdge(dut.clk)
        edges += 1
        if popped is not None:
            dut.cmd_valid.value = 0
    raise AssertionError("watchdog: no completion within %d cycles" % WATCHDOG)


async def idle_cycles(bench, idle):
    """Cycles in which the engine runs no command and none waits."""
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.engine_busy.value) and not int(dut.cmd_valid.value):
            idle.append(bench.cycle)


async def wait_engine_idle(bench):
    for _ in range(WATCHDOG):
        await RisingEdge(bench.dut.clk)
        if not int(bench.dut.engine_busy.value):
            return bench.cycle
    raise AssertionError("watchdog: engine still busy")


@cocotb.test()
async def walk_step_waits_for_commands(dut):
    """A lane-metadata step raised while a command runs and two more wait
    starts only after the last of them, and then takes its idle time."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    for slot in range(4):
        await bench.insert(0, slot, host_rule(slot + 1))
    await bench.commit()

    rules = [(0, 10, host_rule(20)), (0, 11, Rule(prio=4, proto_value=17, proto_mask=0xFF)),
             (1, 12, host_rule(21))]
    images = [rule.words(OP_INSERT, 256 * tile + slot) for tile, slot, rule in rules]
    expected = [bench.model.insert(tile, slot, rule) for tile, slot, rule in rules]
    taken = []
    seen = []
    idle = []
    watcher = cocotb.start_soon(completions(bench, len(images), seen))
    cocotb.start_soon(idle_cycles(bench, idle))
    cocotb.start_soon(bench.feed(images, taken))
    while not taken:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 5)
    raised = bench.cycle
    step = await walk_step(bench, TBL_LANE_META, (3 << 6) | 1)
    await watcher
    statuses = [status for _, status in seen]
    assert statuses == expected, "statuses %s, model %s" % (
        [STATUS_NAMES.get(s) for s in statuses], [STATUS_NAMES.get(s) for s in expected])
    last = seen[-1][0]
    dut._log.info("step raised in cycle %d, completions in %s, done in cycle %d",
                  raised, [c for c, _ in seen], step["done"])
    assert step["done"] > last, "step done in cycle %d, before the last completion in %d" % (
        step["done"], last)
    assert (step["corrected"], step["uncorrectable"]) == (0, 0), "step answer %s" % step
    start = min(cycle for cycle in idle if cycle >= last)
    assert step["done"] - start <= step_limit(LANE_TILES), (
        "step done %d cycles after the engine went idle in cycle %d, limit %d" % (
            step["done"] - start, start, step_limit(LANE_TILES)))
    for tile in range(2):
        bench.check_tile(tile)
    assert reports.totals(0) == (0, 0), "reports: %s" % reports.seen


@cocotb.test()
async def walk_step_meets_command(dut):
    """A command that arrives while a lane-metadata step of its own lanes
    is in progress is taken and completed in exactly the cycles it takes
    with no step, for commands raised 0 to 24 cycles after the step."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    for i in range(32):
        await bench.insert(0, i, host_rule(i + 1))
    await bench.commit()
    assert bench.model.insert(0, 100, Rule(prio=5)) == NO_VECTOR_SPACE, \
        "model does not refuse the wildcard insert"
    refused = Rule(prio=5).words(OP_INSERT, 100)
    before = bench.snapshot([0])

    # Reference timing with no step
    reference = []
    for _ in range(2):
        reference.append(await timed_command(bench, refused))
        await wait_engine_idle(bench)
        await ClockCycles(dut.clk, 10)
    assert reference[0] == reference[1], "timing differs without a step: %s" % reference
    assert reference[0][0] == NO_VECTOR_SPACE, "status %s" % STATUS_NAMES.get(reference[0][0])
    dut._log.info("refused insert: pop after %d, completion after %d cycles", *reference[0][1:])

    # Same command raised during a step
    for offset in (0, 1, 2, 3, 4, 6, 9, 16, 24):
        vec_id = (1 + 7 * offset) % VEC_IDS
        step = cocotb.start_soon(walk_step(bench, TBL_LANE_META, (3 << 6) | vec_id))
        if offset:
            await ClockCycles(dut.clk, offset)
        got = await timed_command(bench, refused)
        answer = await step
        assert got == reference[0], (
            "command raised %d cycles after the step on ID %d: (status, pop, completion) %s, "
            "without a step %s" % (offset, vec_id, got, reference[0]))
        assert (answer["corrected"], answer["uncorrectable"]) == (0, 0), "step %s" % answer
        await wait_engine_idle(bench)
        await ClockCycles(dut.clk, 10)
    assert bench.snapshot([0]) == before, "refused inserts changed tables or counts"
    bench.check_tile(0)
    assert reports.totals(0) == (0, 0), "reports: %s" % reports.seen

    # Chunk 0 holds the XOR of the 32 one-slot vectors of chunk 3
    dut._log.info("stored signatures compared with earlier ones: %d, rank %d",
                  bench.signatures.compared, len(bench.signatures.rows))
    assert bench.signatures.compared, "no stored signature was compared with earlier ones"


async def arm_engine_injection(bench, table, flip_mask):
    """Arm one injection into an engine table and disarm it on the engine's
    done pulse."""
    bench.inject_applied = None
    bench.dut.inject.value = ((1 << (12 + INJECT_TILE_W)) | (table << (8 + INJECT_TILE_W)) |
                              flip_mask)
    cocotb.start_soon(bench.watch_injection(DONE_ENGINE))


def profile_reports(reports, cycle):
    found = [r for r in reports.since(cycle) if r["table"] == TBL_PROFILE]
    return (sum(r["corr_count"] for r in found), sum(r["uncorr_count"] for r in found))


async def profile_step(bench, reports, bank, uncorrectable, corrected=0):
    mark = bench.cycle
    step = await walk_step(bench, TBL_PROFILE, bank)
    await ClockCycles(bench.dut.clk, 2)
    assert (step["corrected"], step["uncorrectable"]) == (corrected, uncorrectable), (
        "profile bank %d step: answered (corrected, uncorrectable) (%d, %d), expected (%d, %d)" % (
            bank, step["corrected"], step["uncorrectable"], corrected, uncorrectable))
    assert reports.totals(mark) == (0, 0), "profile bank %d step logged %s" % (
        bank, reports.since(mark))


@cocotb.test()
async def walk_profile_steps(dut):
    """A single-bit error in a profile word is logged once when it appears
    and stays until the step of its bank counts it and writes it back, so a
    second step finds nothing. An uncorrectable profile
    word is logged once when it appears, and every step of its bank then
    counts it without logging it again, until a gang command rewrites it."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    await bench.insert(1, 5, host_rule(9))
    await bench.commit()

    # Single-bit error in the profile word of tile 1
    await arm_engine_injection(bench, TBL_PROFILE, 0x01)
    mark = bench.cycle
    await bench.profile(1, PROFILE_IPV4, False)
    assert bench.inject_applied is not None, "profile injection not applied"
    await ClockCycles(dut.clk, 4)
    assert profile_reports(reports, mark) == (1, 0), "single-bit profile error reported %s" % (
        reports.since(mark),)
    shadow = bench.shadow_bank()
    for bank, corrected in ((1 - shadow, 0), (shadow, 1), (shadow, 0)):
        await profile_step(bench, reports, bank, 0, corrected)

    # Double-bit error in the profile word of tile 2
    await arm_engine_injection(bench, TBL_PROFILE, 0x03)
    mark = bench.cycle
    await bench.profile(2, PROFILE_DISABLED, False)
    assert bench.inject_applied is not None, "profile injection not applied"
    await ClockCycles(dut.clk, 4)
    assert profile_reports(reports, mark) == (0, 1), "double-bit profile error reported %s" % (
        reports.since(mark),)
    shadow = bench.shadow_bank()
    for bank in (shadow, 1 - shadow, shadow):
        await profile_step(bench, reports, bank, int(bank == shadow))

    # Insert refused, then the gang command rewrites the word
    before = bench.snapshot([2])
    status, _, _ = await bench.command(host_rule(3).words(OP_INSERT, 512 + 4))
    assert status == UNCORRECTABLE, "insert on the bad profile: %s" % STATUS_NAMES.get(status)
    assert bench.snapshot([2]) == before, "a refused insert changed tables or counts"
    await bench.profile(0, PROFILE_IPV4, True)
    for bank in range(2):
        await profile_step(bench, reports, bank, 0)
    await bench.insert(2, 4, host_rule(3))
    await bench.commit()
    for tile in range(3):
        bench.check_tile(tile)


MEETS_COMMIT_OFFSETS = (0, 1)


async def timed_commit(bench):
    """Commit through timed_command, then (status, cycles to the pop, cycles
    to the completion, cycles to the end of the resync), all from the cycle
    it was raised."""
    bench.model.commit()
    raised = bench.cycle
    status, popped, completed = await timed_command(bench, simple_words(OP_COMMIT, 0))
    idle = await wait_engine_idle(bench)
    return status, popped, completed, idle - raised


@cocotb.test()
async def walk_step_meets_commit(dut):
    """A step over a lane 3 word with a single-bit error is met by a commit
    raised with it or one cycle after it. The commit and its resync take
    exactly the cycles of a commit with no step, and the word ends corrected
    with the counts the tables give."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    for slot in range(4):
        await bench.insert(0, slot, host_rule(slot + 1))
    await bench.commit()

    async def flip(slot):
        bench.arm_injection(TBL_LANE_META, 0, 0x01)
        await bench.insert(0, slot, host_rule(slot + 1))
        assert bench.inject_applied is not None, "lane metadata injection not applied"
        await ClockCycles(dut.clk, 10)

    # Reference timing with no step
    reference = []
    for slot in (10, 11):
        await flip(slot)
        reference.append(await timed_commit(bench))
        await ClockCycles(dut.clk, 10)
    assert reference[0] == reference[1], "commit timing differs without a step: %s" % reference
    assert reference[0][0] == DONE, "commit status %s" % STATUS_NAMES.get(reference[0][0])
    dut._log.info("commit: pop after %d, completion after %d, resync over after %d cycles",
                  *reference[0][1:])

    # Offsets 2, 3, 5 and 8 reached no line, branch or step answer beyond
    # those of offsets 0 and 1
    for index, offset in enumerate(MEETS_COMMIT_OFFSETS):
        await flip(20 + index)
        step = cocotb.start_soon(walk_step(bench, TBL_LANE_META, (3 << 6) | 0))
        if offset:
            await ClockCycles(dut.clk, offset)
        got = await timed_commit(bench)
        answer = await step
        assert got == reference[0], (
            "commit raised %d cycles after the step: (status, pop, completion, resync) %s, "
            "without a step %s" % (offset, got, reference[0]))
        assert answer["uncorrectable"] == 0 and answer["corrected"] <= 1, "step %s" % answer
        dut._log.info("commit raised %d cycles after the step: step answered %s", offset, answer)
        await ClockCycles(dut.clk, 10)
        for vec_id in range(2):
            await lane_step(bench, reports, 3, vec_id, 0, 0)
        bench.check_tile(0)
    assert sum(r["uncorr_count"] for r in reports.seen) == 0, "uncorrectable reports %s" % (
        reports.seen,)
    for r in reports.seen:
        assert r["table"] == TBL_LANE_META, "report of table %d" % r["table"]


# ============================================================================
# Lane metadata rebuild under commands
# ============================================================================

REBUILD_HOLD_AFTER = 1024
REBUILD_HELD_LIMIT = 1824
STREAM_LIMIT       = 300
STREAM_PAST_END    = 3
STREAM_FIRST_SLOT  = 20


class CommandTrace:
    """Pops and completions of the command port, by cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.pops = []
        self.done = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.cmd_pop.value):
                self.pops.append(self.bench.cycle)
            if int(dut.cpl_push.value):
                self.done.append((self.bench.cycle, int(dut.cpl_image.value) & 0xFFFFFFFF))

    def running_at(self, cycle):
        """Completion cycle of the command running in a cycle, or None. A
        command runs from the cycle before its pop."""
        for pop, (done, _) in zip(self.pops, self.done):
            if pop - 1 <= cycle < done:
                return done
        return None


def rebuild_end(reports, since):
    rebuilt = [r for r in reports.since(since) if r["corr_count"]]
    return rebuilt[0]["cycle"] if rebuilt else None


def check_rebuild_bound(bench, trace, reports, held, what):
    """Rebuild end against 1,824 cycles from the held word plus the rest of
    the command running at 1,024 pending cycles, and no pop from the end of
    that command to the rebuild's end. Returns (end, hold start or None)."""
    end = rebuild_end(reports, held)
    assert end is not None, "%s: no rebuild logged" % what
    reach = held + REBUILD_HOLD_AFTER
    running = trace.running_at(reach)
    hold = reach if running is None else running
    limit = held + REBUILD_HELD_LIMIT + (hold - reach)
    bench.dut._log.info("%s: word held by cycle %d, rebuild logged in cycle %d (%d cycles), "
                        "limit %d", what, held, end, end - held, limit - held)
    assert end <= limit, "%s: rebuild logged %d cycles after the word was held, limit %d" % (
        what, end - held, limit - held)
    if end <= reach:
        return end, None

    bench.dut._log.info("%s: hold from cycle %d, %d cycles from the hold to the rebuild's end",
                        what, hold, end - hold)
    assert end - hold <= REBUILD_IDLE_LIMIT, (
        "%s: rebuild ended %d cycles after the hold, more than %d" % (
            what, end - hold, REBUILD_IDLE_LIMIT))
    popped = [pop for pop in trace.pops if hold < pop < end]
    assert not popped, "%s: commands popped during the hold, in cycles %s (hold %d, end %d)" % (
        what, popped[:5], hold, end)
    return end, hold


async def check_lanes_clean(bench, reports):
    for lane in range(POSITION_LANES):
        for vec_id in range(2):
            await lane_step(bench, reports, lane, vec_id, 0, 0)


def check_rebuild_reports(reports, since, what):
    """One corrected count per lane of the position, every report naming a
    lane of the lane metadata table."""
    found = reports.since(since)
    corrected = sum(r["corr_count"] for r in found)
    assert corrected == POSITION_LANES, "%s: %d corrected counts, expected %d" % (
        what, corrected, POSITION_LANES)
    for r in found:
        assert r["table"] == TBL_LANE_META and r["address"] < POSITION_LANES, (
            "%s: report logs table %d address %d" % (what, r["table"], r["address"]))


async def rebuild_under_retries(dut, interval):
    """A refused insert on tile 0 retried every interval cycles: refused
    with nothing changed until the word is rebuilt, then taken as the model
    gives it."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    trace = CommandTrace(bench)
    await walk_setup(bench, 0x03)
    mark = bench.cycle

    rule = host_rule(8)
    words = rule.words(OP_INSERT, 7)
    before = bench.snapshot([0, 1])
    expected = bench.model.insert(0, 7, rule)
    held = None
    attempts = []
    while True:
        status, _, _ = await bench.command(words)
        attempts.append((trace.pops[-1], status))
        if status != UNCORRECTABLE:
            break
        if held is None:
            held = trace.done[-1][0]
        assert bench.snapshot([0, 1]) == before, "a refused insert changed tables or counts"
        assert bench.cycle - held <= REBUILD_LIMIT, (
            "insert still refused %d cycles after the word was held" % (bench.cycle - held))
        await ClockCycles(dut.clk, interval)

    what = "retries every %d cycles" % interval
    assert held is not None, "%s: insert over the bad word taken at once" % what
    assert status == expected, "%s: insert after the rebuild: status %s, model %s" % (
        what, STATUS_NAMES.get(status), STATUS_NAMES.get(expected))
    end, _ = check_rebuild_bound(bench, trace, reports, held, what)
    late = [pop for pop, refused in attempts[:-1] if pop >= end]
    assert not late, "%s: inserts popped after the rebuild and refused, cycles %s" % (what, late)
    dut._log.info("%s: %d attempts, insert taken %d cycles after the rebuild was logged",
                  what, len(attempts), attempts[-1][0] - end)

    await ClockCycles(dut.clk, 2)
    check_rebuild_reports(reports, mark, what)
    bench.check_tile(0)
    bench.check_tile(1)
    await check_lanes_clean(bench, reports)
    await bench.delete(0, 100)
    await bench.commit()
    bench.check_tile(0)


@cocotb.test()
async def lane_metadata_rebuild_retry_20(dut):
    await rebuild_under_retries(dut, 20)


@cocotb.test()
async def lane_metadata_rebuild_retry_100(dut):
    await rebuild_under_retries(dut, 100)


def other_tile_command(bench, index):
    """Inserts on tiles 1 and 2 in turn, every third one per tile a delete
    of an earlier slot. Returns (words, model status)."""
    tile = 1 + index % 2
    step = index // 2
    if step % 3 == 2:
        slot = STREAM_FIRST_SLOT + step - 2
        words = [0] * 32
        words[0] = OP_DELETE | ((256 * tile + slot) << 16)
        return words, bench.model.delete(tile, slot)
    slot = STREAM_FIRST_SLOT + step
    rule = host_rule(1 + step % 40, prio=50 + step % 64)
    return rule.words(OP_INSERT, 256 * tile + slot), bench.model.insert(tile, slot, rule)


async def raise_until_pop(dut, image, what):
    """Hold a command image on the port until the engine pops it"""
    dut.cmd_image.value = image
    dut.cmd_valid.value = 1
    for _ in range(WATCHDOG):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.cmd_pop.value):
            return
    raise AssertionError("watchdog: %s not taken" % what)


async def feed_other_tiles(bench, reports, held, issued):
    """Keep a command on tiles 1 and 2 waiting in every cycle until a few
    have been taken after the rebuild is logged."""
    dut = bench.dut
    past_end = 0
    while past_end < STREAM_PAST_END:
        assert len(issued) < STREAM_LIMIT, (
            "%d commands on other tiles and no rebuild logged" % STREAM_LIMIT)
        words, status = other_tile_command(bench, len(issued))
        issued.append((words, status))
        await raise_until_pop(dut, command_image(words),
                              "command %d of the stream" % len(issued))
        if rebuild_end(reports, held) is not None:
            past_end += 1
        await RisingEdge(dut.clk)
    dut.cmd_valid.value = 0


@cocotb.test()
async def lane_metadata_rebuild_other_tiles(dut):
    """A refused insert on tile 0, then commands on tiles 1 and 2 with one
    always waiting. The engine holds the queue after 1,024 pending cycles,
    the rebuild ends within its bound, and every completion follows the
    model in order."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    trace = CommandTrace(bench)
    await walk_setup(bench, 0x03)
    mark = bench.cycle

    rule = host_rule(8)
    before = bench.snapshot([0])
    status, _, _ = await bench.command(rule.words(OP_INSERT, 7))
    assert status == UNCORRECTABLE, "insert over bad words: %s" % STATUS_NAMES.get(status)
    assert bench.snapshot([0]) == before, "a refused insert changed tables or counts"
    held = trace.done[-1][0]

    # Stream on tiles 1 and 2
    first = len(trace.done)
    issued = []
    await feed_other_tiles(bench, reports, held, issued)
    for _ in range(WATCHDOG):
        if len(trace.done) >= first + len(issued):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("watchdog: %d of %d stream completions" % (
            len(trace.done) - first, len(issued)))
    await RisingEdge(dut.clk)

    for index, ((words, expected), (_, head)) in enumerate(zip(issued, trace.done[first:])):
        assert (head >> 8) & 0xF == words[0] & 0xF, "command %d: completion opcode" % index
        assert (head >> 16) & 0xFFF == (words[0] >> 16) & 0xFFF, (
            "command %d: completion rule ID %d, issued %d" % (
                index, (head >> 16) & 0xFFF, (words[0] >> 16) & 0xFFF))
        assert head & 0x1F == expected, "command %d: status %s, model %s" % (
            index, STATUS_NAMES.get(head & 0x1F), STATUS_NAMES.get(expected))
    dut._log.info("%d commands on tiles 1 and 2, statuses %s", len(issued),
                  sorted({STATUS_NAMES.get(s, s) for _, s in issued}))

    # Hold and bound
    end, hold = check_rebuild_bound(bench, trace, reports, held, "other tiles")
    assert hold is not None, (
        "other tiles: rebuild logged %d cycles after the word was held, before the hold "
        "although a command waited in every cycle" % (end - held))
    assert trace.pops[-1] > end, "other tiles: stream ended before the rebuild"

    await ClockCycles(dut.clk, 2)
    check_rebuild_reports(reports, mark, "other tiles")
    for tile in range(NUM_TILES):
        bench.check_tile(tile)
    await check_lanes_clean(bench, reports)
    await bench.insert(0, 7, rule)
    bench.check_tile(0)


@cocotb.test()
async def lane_metadata_rebuild_restarted(dut):
    """A commit pauses a running rebuild and its resync restarts it. The
    rebuild still ends within 800 idle cycles and the word is right."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    await walk_setup(bench, 0x03)

    rule = host_rule(8)
    status, _, _ = await bench.command(rule.words(OP_INSERT, 7))
    assert status == UNCORRECTABLE, "insert over bad words: %s" % STATUS_NAMES.get(status)
    held = bench.cycle

    # The two IDs take at least 256 vector reads, so the rebuild still runs
    await wait_engine_idle(bench)
    await ClockCycles(dut.clk, 200)
    assert rebuild_end(reports, held) is None, "rebuild ended before the commit"

    # Commit pauses the rebuild, its resync restarts it
    mark = bench.cycle
    await bench.commit()
    idle = bench.cycle
    found = reports.since(mark)
    assert sum(r["uncorr_count"] for r in found if r["table"] == TBL_LANE_META) >= 1, (
        "resync did not log the word again: %s" % found)
    assert not sum(r["corr_count"] for r in found), "rebuild logged during the commit: %s" % found
    await wait_rebuild(bench, reports, idle, list(range(POSITION_LANES)), "after the commit")

    await check_lanes_clean(bench, reports)
    bench.check_tile(0)
    await bench.insert(0, 7, rule)
    bench.check_tile(0)
    await bench.delete(0, 100)
    await bench.commit()
    bench.check_tile(0)


# ============================================================================
# Profiles of single tiles and idle slot requests
# ============================================================================

def check_profiles(bench, what):
    """Each tile's profile in both banks against the model."""
    word = int(bench.dut.engine_unit_profile.value)
    shadow = bench.shadow_bank()
    for bank, model_bank in ((shadow, bench.model.shadow), (1 - shadow, bench.model.active)):
        for tile in range(NUM_TILES):
            profile = (word >> (2 * (bank * NUM_TILES + tile))) & 3
            assert profile == model_bank.profile[tile], (
                "%s: tile %d bank %d profile %d, model %d" % (
                    what, tile, bank, profile, model_bank.profile[tile]))


@cocotb.test()
async def single_tile_profiles(dut):
    """Profile commands without the gang bit on tiles 0 and 1 change that
    tile only, and the tiles above keep their profile and rules."""
    bench = Bench(dut)
    await bench.start()
    for tile in range(NUM_TILES):
        await bench.insert(tile, 10 + tile, host_rule(10 + tile, prio=20 + tile))
    await bench.commit()
    check_profiles(bench, "after the inserts")

    for tile in (0, 1):
        await bench.profile(tile, PROFILE_DISABLED, False)
        check_profiles(bench, "tile %d disabled" % tile)
        for other in range(NUM_TILES):
            bench.check_tile(other)
        await bench.commit()
        check_profiles(bench, "tile %d disabled, committed" % tile)

    # Back to IPv4, tile 2 still holds its rule
    await bench.profile(0, PROFILE_IPV4, False)
    check_profiles(bench, "tile 0 back to IPv4")
    await bench.insert(1, 11, host_rule(11, prio=21))
    await bench.commit()
    check_profiles(bench, "final commit")
    for tile in range(NUM_TILES):
        bench.check_tile(tile)


async def check_no_slot_request(bench, cycles, what):
    dut = bench.dut
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.engine_ingress_slot_req.value), (
            "%s: maintenance slot requested in cycle %d by an idle engine" % (what, bench.cycle))
        assert not int(dut.slot_grant.value), (
            "%s: maintenance slot granted in cycle %d to an idle engine" % (what, bench.cycle))
    await RisingEdge(dut.clk)


@cocotb.test()
async def idle_engine_requests_no_slot(dut):
    """Under full lookup load, an idle engine asks the ingress for no
    maintenance slot, after reset and after each kind of command."""
    bench = Bench(dut)
    await bench.start(load=True)
    await check_no_slot_request(bench, 100, "after reset")

    steps = (
        ("insert", lambda: bench.insert(0, 3, host_rule(3))),
        ("action change", lambda: bench.command(simple_words(OP_MODIFY_ACTION, 3, action=0x55))),
        ("commit", bench.commit),
        ("counter read", lambda: bench.command(simple_words(OP_READ_COUNTERS, 3))),
        ("delete", lambda: bench.delete(0, 3)),
        ("profile", lambda: bench.profile(1, PROFILE_DISABLED, False)),
    )
    for what, step in steps:
        await step()
        await wait_engine_idle(bench)
        await ClockCycles(dut.clk, 4)
        await check_no_slot_request(bench, 100, "after the " + what)


# ============================================================================
# Insert completion against its counter write
# ============================================================================

class HeldCounterTake:
    """Result output ready one cycle in four, so that every pipeline move
    waits for it, and held low for a long stretch after each action take.
    The counter take of the slot that took the action then waits for the
    end of the stretch."""

    def __init__(self, bench, stretch):
        self.bench = bench
        self.stretch = stretch
        self.events = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.bench.dut
        hold = 0
        while True:
            await RisingEdge(dut.clk)
            if hold:
                dut.m_axis_res_tready.value = 0
                hold -= 1
            else:
                dut.m_axis_res_tready.value = int(self.bench.cycle % 4 == 0)
            await ReadOnly()
            for name, signal in (("action", dut.action_engine_wr_take),
                                 ("counter", dut.counter_engine_req_take),
                                 ("push", dut.cpl_push)):
                if int(signal.value):
                    self.events.append((name, self.bench.cycle))
            if int(dut.action_engine_wr_take.value):
                hold = self.stretch


@cocotb.test()
async def insert_completes_after_counter_write(dut):
    """Inserts under full lookup load with the counter take held hundreds
    of cycles after the action take of the same slot. No insert completes
    before its counter take."""
    bench = Bench(dut)
    await bench.start(load=True)
    held = HeldCounterTake(bench, 300)

    apart = []
    for step in range(2):
        slot = 40 + step
        mark = len(held.events)
        await bench.insert(0, slot, host_rule(slot, prio=60 + step, action=0xC00 + step))
        await ClockCycles(dut.clk, 350)
        events = held.events[mark:]
        push = [cycle for name, cycle in events if name == "push"][0]
        actions = [cycle for name, cycle in events if name == "action"]
        counters = [cycle for name, cycle in events if name == "counter"]
        assert actions and counters, "insert %d: takes missing, events %s" % (slot, events)
        assert max(counters + actions) <= push, (
            "insert %d: completion in cycle %d before its writes, events %s" % (slot, push, events))
        apart.append(counters[-1] - actions[-1])
    assert max(apart) >= 200, "the counter take was never held apart: %s cycles" % apart


# ============================================================================
# TCAM entry reuse
# ============================================================================

TBL_TCAM      = 5
DONE_TCAM     = NUM_TILES + 3   # ErrSrcTcam
INJECT_ARMED  = 1 << (12 + INJECT_TILE_W)


async def arm_tcam_injection(bench, flip_mask):
    bench.inject_applied = None
    bench.dut.inject.value = INJECT_ARMED | (TBL_TCAM << (8 + INJECT_TILE_W)) | flip_mask
    cocotb.start_soon(bench.watch_injection(DONE_TCAM))


def tcam_result(word):
    """(hit, rule ID, error, action) of a result word"""
    return (word >> 44) & 1, (word >> 32) & 0xFFF, (word >> 45) & 1, word & 0xFFFFFFFF


async def expect_tcam_lookups(bench, hdr, expected, what, count=2):
    for word in await lookup(bench, [hdr] * count):
        assert tcam_result(word) == expected, "%s: result %s, expected %s" % (
            what, tcam_result(word), expected)


async def expect_tcam_status(bench, words, expected, what):
    status, cpl, _ = await bench.command(words)
    assert status == expected, "%s: status %s, expected %s" % (
        what, STATUS_NAMES.get(status, status), STATUS_NAMES.get(expected, expected))
    return cpl


async def expect_tcam_counts(bench, entry, hits, what):
    """Read and clear: the hits since the last read, in either generation"""
    cpl = await expect_tcam_status(bench, simple_words(OP_READ_COUNTERS, entry), DONE, what)
    packets = cpl[3] + cpl[6]
    octets = cpl[4] + cpl[7] + (((cpl[5] & 0xFFFF) + (cpl[5] >> 16)) << 32)
    assert (packets, octets) == (hits, hits * FRAME_LEN), "%s: %d packets and %d bytes, " \
        "expected %d and %d" % (what, packets, octets, hits, hits * FRAME_LEN)


@cocotb.test()
async def tcam_entry_reuse_across_commits(dut):
    """A TCAM entry deleted, taken again after the commit, replaced through a
    free entry with a modify action in the same batch, and poisoned in the
    active bank before its delete, with lookups on both sides of every
    commit and the counters of each rule."""
    bench = Bench(dut)
    await bench.start()
    hdr = header_fields(0x0A020304, 0x0A090909, 1000, 80, 17)
    hdr["meta"] = 0
    miss = (0, 4095, 0, 0)
    first, second = 3072, 3073

    def tcam_rule(action):
        return Rule(dst_value=0x0A090909, dst_mask=0xFFFFFFFF, prio=1, action=action,
                    src_ports=(0, 0), dst_ports=(0, 0))

    # Insert, modify, delete
    await expect_tcam_status(bench, tcam_rule(0x5100_0001).words(OP_INSERT, first), DONE,
                             "first insert")
    await bench.commit()
    await expect_tcam_lookups(bench, hdr, (1, first, 0, 0x5100_0001), "first insert")
    await expect_tcam_status(bench, simple_words(OP_MODIFY_ACTION, first, action=0x5100_0002),
                             DONE, "modify")
    await expect_tcam_lookups(bench, hdr, (1, first, 0, 0x5100_0001), "modify before the commit")
    await bench.commit()
    await expect_tcam_lookups(bench, hdr, (1, first, 0, 0x5100_0002), "modify after the commit")
    await expect_tcam_status(bench, simple_words(OP_DELETE, first), DONE, "delete")
    await expect_tcam_lookups(bench, hdr, (1, first, 0, 0x5100_0002), "delete before the commit")
    await expect_tcam_status(bench, tcam_rule(0x5100_0003).words(OP_INSERT, first),
                             TCAM_ENTRY_BUSY, "insert before the commit")
    await bench.commit()
    await expect_tcam_lookups(bench, hdr, miss, "delete after the commit")
    await expect_tcam_counts(bench, first, 8, "counters of the deleted rule")

    # Same entry taken again after the resync
    await expect_tcam_status(bench, tcam_rule(0x5200_0001).words(OP_INSERT, first), DONE,
                             "insert after the resync")
    await expect_tcam_lookups(bench, hdr, miss, "insert before the commit")
    await bench.commit()
    await expect_tcam_lookups(bench, hdr, (1, first, 0, 0x5200_0001), "insert after the commit")

    # Replacement through a free entry, the new rule modified in the same batch
    await expect_tcam_status(bench, tcam_rule(0x5300_0001).words(OP_INSERT, second), DONE,
                             "replacement insert")
    await expect_tcam_status(bench, simple_words(OP_DELETE, first), DONE, "replaced delete")
    await expect_tcam_status(bench, simple_words(OP_MODIFY_ACTION, second, action=0x5300_0002),
                             DONE, "replacement modify")
    await expect_tcam_lookups(bench, hdr, (1, first, 0, 0x5200_0001), "replacement before the commit")
    await bench.commit()
    await expect_tcam_lookups(bench, hdr, (1, second, 0, 0x5300_0002), "replacement after the commit")
    await expect_tcam_counts(bench, first, 4, "counters of the replaced rule")
    await expect_tcam_counts(bench, second, 2, "counters of the replacement")

    # Shadow bits poisoned by a modify, made active by the commit
    await arm_tcam_injection(bench, 0x03)
    await expect_tcam_status(bench, simple_words(OP_MODIFY_ACTION, second, action=0x5300_0003),
                             DONE, "modify that takes the flip")
    await ClockCycles(dut.clk, 200)
    assert bench.inject_applied is not None, "TCAM injection not applied"
    await expect_tcam_lookups(bench, hdr, (1, second, 0, 0x5300_0002), "shadow bits poisoned")
    await bench.commit()
    await expect_tcam_lookups(bench, hdr, (0, 4095, 1, 0), "active bits poisoned")
    await expect_tcam_status(bench, simple_words(OP_MODIFY_ACTION, second, action=0x5300_0004),
                             UNCORRECTABLE, "modify over poisoned bits")
    await expect_tcam_status(bench, tcam_rule(0x5400_0001).words(OP_INSERT, second),
                             UNCORRECTABLE, "insert over poisoned bits")
    await expect_tcam_status(bench, simple_words(OP_DELETE, second), DONE, "delete of poisoned bits")
    await bench.commit()
    await expect_tcam_lookups(bench, hdr, miss, "poisoned entry deleted")
    await expect_tcam_counts(bench, second, 2, "counters of the poisoned rule")
    await expect_tcam_status(bench, tcam_rule(0x5400_0001).words(OP_INSERT, second), DONE,
                             "insert after the poisoned delete")
    await bench.commit()
    await expect_tcam_lookups(bench, hdr, (1, second, 0, 0x5400_0001), "insert after the poison")
    await expect_tcam_counts(bench, second, 2, "counters after the poison")

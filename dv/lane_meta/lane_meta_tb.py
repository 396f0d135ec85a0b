# ============================================================================
# lane_meta_tb.py : drivers and monitor of the lane metadata testbench
# ============================================================================

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from lane_meta_model import LANE_PAIRS, LaneMetaModel

LANE_TILES   = int(os.environ.get("DACL_LANE_TILES", "4"))
LANE_IDS     = 64
REF_W        = 9
SIG_W        = 16
INIT_LIMIT   = 1000
SEQ_LIMIT    = 400
STEP_TIME    = 2 * LANE_TILES + 1
SHADOW_BANK  = 1
WRITE_DELAY  = 1

INPUTS = [
    "lane_meta_target", "lane_meta_shadow_bank", "lane_meta_load",
    "lane_meta_writeback", "lane_meta_resync", "lane_meta_count", "lane_meta_sig",
    "lane_meta_scrub_start", "lane_meta_scrub_id", "lane_meta_rebuild_write",
    "lane_meta_rebuild_drop", "lane_meta_rebuild_count", "lane_meta_rebuild_sig",
    "lane_meta_inject", "lane_meta_inject_tile", "lane_meta_inject_mask",
]


def pack_counts(counts):
    """lane_meta_count, indexed by bank and then ID"""
    value = 0
    for bank in range(2):
        for vector_id in range(LANE_IDS):
            value |= counts[bank][vector_id] << (bank * LANE_IDS + vector_id) * REF_W
    return value


def pack_sigs(sigs):
    return sum(sig << vector_id * SIG_W for vector_id, sig in enumerate(sigs))


def pair_counts(value):
    """Counts of one ID pair, indexed by half and then bank"""
    mask = (1 << REF_W) - 1
    return [[(value >> (half * 2 + bank) * REF_W) & mask for bank in range(2)]
            for half in range(2)]


def pack_pair_counts(counts):
    return sum(counts[half][bank] << (half * 2 + bank) * REF_W
               for half in range(2) for bank in range(2))


def pair_sigs(value):
    return [(value >> half * SIG_W) & 0xFFFF for half in range(2)]


class LoadRecord:
    def __init__(self, cycle, pair, counts, sigs, error):
        self.cycle = cycle
        self.pair = pair
        self.counts = counts
        self.sigs = sigs
        self.error = error


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = LaneMetaModel(LANE_TILES, LANE_IDS)
        self.cycle = 0
        self.pulsed = []
        self.loads = []
        self.dones = []
        self.injects = []
        self.busy = []
        self.corrected = []
        self.uncorrectable = []
        self.rebuild_offer = None

    # ========================================================================
    # Clock, reset and monitor
    # ========================================================================

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.lane_meta_shadow_bank.value = SHADOW_BANK
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await self.wait_for(lambda: int(dut.meta_lane_init_done.value), INIT_LIMIT,
                            "initialization done")

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if int(dut.meta_lane_load_valid.value):
                self.loads.append(LoadRecord(
                    self.cycle, int(dut.meta_lane_load_pair.value),
                    pair_counts(int(dut.meta_lane_load_count.value)),
                    pair_sigs(int(dut.meta_lane_load_sig.value)),
                    int(dut.meta_lane_load_error.value)))
            if int(dut.meta_lane_scrub_done.value):
                self.dones.append((self.cycle, int(dut.meta_lane_scrub_corrected.value),
                                   int(dut.meta_lane_scrub_uncorrectable.value)))
            if int(dut.meta_lane_inject_done.value):
                self.injects.append(self.cycle)
            if int(dut.meta_lane_busy.value):
                self.busy.append(self.cycle)
            if int(dut.meta_lane_corrected.value):
                self.corrected.append(self.cycle)
            if int(dut.meta_lane_uncorrectable.value):
                self.uncorrectable.append(self.cycle)
            if int(dut.meta_lane_rebuild_req.value):
                self.rebuild_offer = (int(dut.meta_lane_rebuild_tile.value),
                                      int(dut.meta_lane_rebuild_pair.value))
            else:
                self.rebuild_offer = None

    # ========================================================================
    # Cycles
    # ========================================================================

    async def tick(self, cycles=1):
        """Move to the next cycle, ending every pulse of the last one"""
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.end_pulses()

    def pulse(self, name):
        getattr(self.dut, name).value = 1
        self.pulsed.append(name)
        return self.cycle

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            await self.tick()
            if condition():
                return
        raise AssertionError("watchdog: %s not seen within %d cycles" % (what, limit))

    async def wait_idle(self, what):
        """Until the lane has been idle for a few cycles"""
        await self.wait_for(lambda: not self.busy or self.cycle - self.busy[-1] > 3,
                            SEQ_LIMIT, what)

    # ========================================================================
    # Sequences
    # ========================================================================

    def issue_load(self, tile):
        self.dut.lane_meta_target.value = tile
        return self.pulse("lane_meta_load")

    def issue_writeback(self, tile, counts, sigs):
        self.dut.lane_meta_target.value = tile
        self.dut.lane_meta_count.value = pack_counts(counts)
        self.dut.lane_meta_sig.value = pack_sigs(sigs)
        return self.pulse("lane_meta_writeback")

    def issue_resync(self):
        return self.pulse("lane_meta_resync")

    def issue_step(self, vector_id):
        self.dut.lane_meta_scrub_id.value = vector_id
        return self.pulse("lane_meta_scrub_start")

    def load_records(self, strobe):
        return [record for record in self.loads if record.cycle > strobe]

    async def load(self, tile):
        """Load one tile and return its 32 records and the strobe cycle"""
        strobe = self.issue_load(tile)
        await self.wait_for(lambda: len(self.load_records(strobe)) >= LANE_PAIRS,
                            SEQ_LIMIT, "load of tile %d" % tile)
        await self.wait_idle("end of load")
        return self.load_records(strobe), strobe

    def check_load(self, tile, records):
        """Every pair of the tile once, in order, in consecutive cycles, with
        the model's words"""
        assert len(records) == LANE_PAIRS, \
            "load of tile %d: %d records" % (tile, len(records))
        first = records[0].cycle
        for pair, record in enumerate(records):
            counts, sigs, bad = self.model.word(tile, pair)
            place = "load of tile %d pair %d" % (tile, pair)
            assert record.cycle == first + pair, "%s in cycle %d, expected %d" % (
                place, record.cycle, first + pair)
            assert record.pair == pair, "%s: pair %d answered" % (place, record.pair)
            assert record.error == int(bad), "%s: error flag %d, model %d" % (
                place, record.error, int(bad))
            if not bad:
                assert record.counts == counts and record.sigs == sigs, \
                    "%s: counts %s signatures %s, model %s %s" % (
                        place, record.counts, [hex(s) for s in record.sigs],
                        counts, [hex(s) for s in sigs])
            self.model.read(tile, 2 * pair)
            self.model.read(tile, 2 * pair + 1)

    async def check_tiles(self, tiles=None):
        for tile in (range(LANE_TILES) if tiles is None else tiles):
            records, _ = await self.load(tile)
            self.check_load(tile, records)

    async def writeback(self, tile, counts, sigs):
        strobe = self.issue_writeback(tile, counts, sigs)
        await self.tick()
        await self.wait_idle("end of write-back")
        self.model.writeback(tile, counts, sigs)
        return strobe

    async def resync(self):
        strobe = self.issue_resync()
        await self.tick()
        await self.wait_idle("end of resync")
        self.model.resync(SHADOW_BANK)
        return strobe

    async def step(self, vector_id):
        """One scrub step alone, returning its time and counts"""
        start = self.issue_step(vector_id)
        await self.wait_for(lambda: self.dones and self.dones[-1][0] > start,
                            SEQ_LIMIT, "scrub done of ID %d" % vector_id)
        done, corrected, uncorrectable = self.dones[-1]
        await self.tick()
        return done - start, corrected, uncorrectable

    # ========================================================================
    # Error placement
    # ========================================================================

    def tile_data(self, tile):
        counts = [[self.model.counts[tile][i][bank] for i in range(LANE_IDS)]
                  for bank in range(2)]
        return counts, list(self.model.sigs[tile])

    def end_pulses(self):
        for name in self.pulsed:
            getattr(self.dut, name).value = 0
        self.pulsed.clear()

    async def request_injection(self, edges):
        """Raise the injection request just after a rising edge, as the
        register block's flop does, and drop it just after the edge that ends
        the cycle of inject_done. Done comes in the cycle of the write that
        takes the flip, so a request changed between edges would move that
        write. Returns, per request cycle, whether done was seen."""
        dut = self.dut
        for _ in range(edges):
            await RisingEdge(dut.clk)
            self.end_pulses()
        dut.lane_meta_inject.value = 1
        seen = []
        for _ in range(SEQ_LIMIT):
            await ReadOnly()
            done = int(dut.meta_lane_inject_done.value)
            seen.append(done)
            await RisingEdge(dut.clk)
            self.end_pulses()
            if done:
                break
        dut.lane_meta_inject.value = 0
        await FallingEdge(dut.clk)
        return seen

    async def place(self, tile, pair, mask, counts=None, sigs=None):
        """Write a tile back with a check-bit flip in the word of one ID pair.

        The write-back writes pair p in cycle WRITE_DELAY + p after its
        strobe, so the request is raised from the edge that starts that
        cycle. The documents do not give WRITE_DELAY, and every case checks
        the placement through the steps and loads that find the flip."""
        if counts is None:
            counts, sigs = self.tile_data(tile)
        dut = self.dut
        dut.lane_meta_inject_tile.value = tile
        dut.lane_meta_inject_mask.value = mask
        self.issue_writeback(tile, counts, sigs)
        seen = await self.request_injection(WRITE_DELAY + pair)
        assert seen == [1], \
            "injection for pair %d: done in request cycles %s, expected the first" % (pair, seen)
        await self.wait_idle("end of write-back")
        self.model.writeback(tile, counts, sigs, pair, mask)

    # ========================================================================
    # Rebuild
    # ========================================================================

    async def rebuild_write(self, counts, sigs):
        """Answer the offered word with new data and wait for the offer to end"""
        tile, pair = self.rebuild_offer
        dut = self.dut
        dut.lane_meta_rebuild_count.value = pack_pair_counts(counts)
        dut.lane_meta_rebuild_sig.value = sigs[0] | sigs[1] << SIG_W
        self.pulse("lane_meta_rebuild_write")
        await self.wait_for(lambda: self.rebuild_offer is None, SEQ_LIMIT,
                            "end of the rebuild offer")
        self.model.rebuild_write(tile, pair, counts, sigs)

    async def rebuild_drop(self):
        self.pulse("lane_meta_rebuild_drop")
        await self.wait_for(lambda: self.rebuild_offer is None, SEQ_LIMIT,
                            "end of the dropped rebuild offer")
        self.model.rebuild = None

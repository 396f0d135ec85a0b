# ============================================================================
# lane_meta_tests.py : cocotb tests of dacl_update_lane_meta
# ============================================================================

import random

import cocotb

from lane_meta_model import INIT_COUNT, LANE_PAIRS
from lane_meta_tb import LANE_IDS, LANE_TILES, SHADOW_BANK, STEP_TIME, WRITE_DELAY, Bench

SINGLE_MASKS = [0x01, 0x02, 0x10, 0x40]
DOUBLE_MASKS = [0x03, 0x21, 0x0C, 0x50]


def random_tile(rng):
    counts = [[rng.randrange(INIT_COUNT + 1) for _ in range(LANE_IDS)] for _ in range(2)]
    sigs = [rng.randrange(1 << 16) for _ in range(LANE_IDS)]
    return counts, sigs


def random_pair(rng):
    counts = [[rng.randrange(INIT_COUNT + 1) for _ in range(2)] for _ in range(2)]
    return counts, [rng.randrange(1 << 16) for _ in range(2)]


def check_step(what, answer, expected_time, corrected, uncorrectable):
    time, got_corrected, got_uncorrectable = answer
    assert time == expected_time, "%s: done %d cycles after the start, expected %d" % (
        what, time, expected_time)
    assert (got_corrected, got_uncorrectable) == (corrected, uncorrectable), \
        "%s: counts %d corrected %d uncorrectable, expected %d and %d" % (
            what, got_corrected, got_uncorrectable, corrected, uncorrectable)


# ============================================================================
# Initialization and round trip
# ============================================================================

@cocotb.test()
async def init_and_round_trip(dut):
    """Every tile loads its initial words, then random write-backs of every
    tile load back unchanged, with no error reported."""
    bench = Bench(dut)
    await bench.start()
    await bench.tick(2)
    await bench.check_tiles()

    rng = random.Random("lane_meta_round_trip")
    for _ in range(2):
        for tile in rng.sample(range(LANE_TILES), LANE_TILES):
            counts, sigs = random_tile(rng)
            await bench.writeback(tile, counts, sigs)
        await bench.check_tiles(rng.sample(range(LANE_TILES), LANE_TILES))

    assert not bench.corrected and not bench.uncorrectable, \
        "errors reported in cycles %s %s" % (bench.corrected, bench.uncorrectable)
    assert not bench.dones, "scrub done without a step"
    assert bench.rebuild_offer is None, "rebuild offered without an error"


# ============================================================================
# Step timing
# ============================================================================

@cocotb.test()
async def step_time(dut):
    """A step of an idle lane answers exactly 2 L + 1 cycles after its start,
    also when it corrects a word, with steps back to back."""
    bench = Bench(dut)
    await bench.start()
    await bench.tick(2)

    for vector_id in (0, 1, 30, 63):
        check_step("clean step of ID %d" % vector_id, await bench.step(vector_id),
                   STEP_TIME, 0, 0)

    # One single-bit word in each tile in turn, the last tile's correction
    # falling in the cycle of done
    for tile in range(LANE_TILES):
        vector_id = 2 * (7 + 5 * tile) + tile % 2
        await bench.place(tile, vector_id >> 1, SINGLE_MASKS[tile])
        check_step("step of ID %d, single-bit word in tile %d" % (vector_id, tile),
                   await bench.step(vector_id), STEP_TIME, 1, 0)
        check_step("second step of ID %d" % vector_id, await bench.step(vector_id),
                   STEP_TIME, 0, 0)

    # A single-bit word in every tile
    vector_id = 41
    for tile in range(LANE_TILES):
        await bench.place(tile, vector_id >> 1, SINGLE_MASKS[tile])
    for vector_id in (41, 40):
        check_step("step of ID %d, four single-bit words" % vector_id,
                   await bench.step(vector_id), STEP_TIME, LANE_TILES, 0)
        check_step("second step of ID %d" % vector_id, await bench.step(vector_id),
                   STEP_TIME, 0, 0)
    await bench.check_tiles()


# ============================================================================
# Step counts and rebuild offer
# ============================================================================

@cocotb.test()
async def step_counts(dut):
    """A step counts the single-bit and uncorrectable words of its ID over
    the four tiles, corrects the single-bit ones and offers the first
    uncorrectable word for a rebuild."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random("lane_meta_step_counts")
    for tile in range(LANE_TILES):
        counts, sigs = random_tile(rng)
        await bench.writeback(tile, counts, sigs)

    vector_id = 45
    pair = vector_id >> 1
    masks = [SINGLE_MASKS[0], DOUBLE_MASKS[1], SINGLE_MASKS[2], DOUBLE_MASKS[3]]
    for tile, mask in enumerate(masks):
        await bench.place(tile, pair, mask)

    # Both IDs of the pair took the flips, and each half is corrected alone
    for each_id in (vector_id, vector_id ^ 1):
        answer = await bench.step(each_id)
        expected = bench.model.step(each_id)
        check_step("first step of ID %d" % each_id, answer, STEP_TIME, *expected)
        assert expected == (2, 2)
        assert bench.rebuild_offer == (1, pair), \
            "rebuild offer %s, expected tile 1 pair %d" % (bench.rebuild_offer, pair)
    for each_id in (vector_id, vector_id ^ 1):
        check_step("second step of ID %d" % each_id, await bench.step(each_id),
                   STEP_TIME, *bench.model.step(each_id))

    # Rebuild the two bad words in turn, each offered by the next step. The
    # first offer of tile 3 is dropped, which leaves the word bad.
    for tile, reply in ((1, "write"), (3, "drop"), (3, "write")):
        assert bench.rebuild_offer == (tile, pair), \
            "rebuild offer %s, expected tile %d pair %d" % (bench.rebuild_offer, tile, pair)
        if reply == "drop":
            await bench.rebuild_drop()
        else:
            await bench.rebuild_write(*random_pair(rng))
        await bench.tick(2)
        check_step("step of ID %d after the rebuild %s of tile %d" % (vector_id, reply, tile),
                   await bench.step(vector_id), STEP_TIME, *bench.model.step(vector_id))
    assert bench.rebuild_offer is None, "rebuild offered with every word rebuilt"
    check_step("step of ID %d" % (vector_id ^ 1), await bench.step(vector_id ^ 1),
               STEP_TIME, 0, 0)
    await bench.check_tiles()


# ============================================================================
# Steps that meet sequences
# ============================================================================

# Start of the step relative to the strobe of the sequence
MEET_OFFSETS = [-1, 0, 1, 2, 4, 7]
MEET_LIMIT   = 400


async def meet_trial(bench, rng, kind, offset, baseline=False):
    """One sequence, with a step of an ID that has errors in tiles 1 to 3
    started offset cycles after the sequence's strobe, or with no step.
    Returns the busy cycles and load records relative to the strobe."""
    vector_id = rng.randrange(LANE_IDS - 2)
    pair = vector_id >> 1
    target = 0

    # Fresh words with both bank counts apart, so that a stale correction
    # after a resync would show, and errors in tiles 1 to 3
    for tile in range(LANE_TILES):
        counts, sigs = random_tile(rng)
        for each_id in (2 * pair, 2 * pair + 1):
            if counts[0][each_id] == counts[1][each_id]:
                counts[1][each_id] ^= 1
        if tile == 0:
            await bench.writeback(tile, counts, sigs)
        else:
            mask = DOUBLE_MASKS[tile] if tile == 2 else SINGLE_MASKS[tile]
            await bench.place(tile, pair, mask, counts, sigs)
    await bench.tick(2)

    if kind == "writeback":
        data = random_tile(rng)
    issue = {
        "load": lambda: bench.issue_load(target),
        "writeback": lambda: bench.issue_writeback(target, *data),
        "resync": bench.issue_resync,
    }[kind]

    dones = len(bench.dones)
    busy = len(bench.busy)
    strobe = None
    start = None
    for cycle in range(abs(offset) + 1):
        if cycle == max(-offset, 0):
            strobe = issue()
        if not baseline and cycle == max(offset, 0):
            start = bench.issue_step(vector_id)
        await bench.tick()
    await bench.wait_for(lambda: (baseline or len(bench.dones) > dones)
                         and (bench.cycle - bench.busy[-1] > 3), MEET_LIMIT,
                         "end of %s with step at %+d" % (kind, offset))

    what = "%s with a step of ID %d at %+d" % (kind, vector_id, offset)
    profile = [cycle - strobe for cycle in bench.busy[busy:]]
    records = bench.load_records(strobe)
    if kind == "load":
        bench.check_load(target, records)
    elif kind == "writeback":
        bench.model.writeback(target, *data)

    if not baseline:
        done, corrected, uncorrectable = bench.dones[-1]
        assert len(bench.dones) == dones + 1, "%s: %d answers" % (
            what, len(bench.dones) - dones)
        bench.dut._log.info("%s: answered %d cycles after its start, %d corrected",
                            what, done - start, corrected)
        if kind == "resync":
            # The order of the resync's and the step's reads of the same word
            # is not fixed, so the resync may correct the single-bit words
            # before the step reads them. The uncorrectable word stays so.
            assert uncorrectable == 1 and corrected <= 2, \
                "%s: counts %d corrected %d uncorrectable" % (
                    what, corrected, uncorrectable)
            bench.model.step(vector_id)
        else:
            expected = bench.model.step(vector_id)
            assert (corrected, uncorrectable) == expected, \
                "%s: counts %d corrected %d uncorrectable, model %s" % (
                    what, corrected, uncorrectable, expected)
    if kind == "resync":
        bench.model.resync(SHADOW_BANK)
    return profile, [(record.cycle - strobe, record.pair) for record in records]


@cocotb.test()
async def steps_meet_sequences(dut):
    """A step started around a load, a write-back or a resync leaves the
    sequence's timing and words as they are without it, and answers the
    counts of its own words.

    The documents fix the sequence lengths and that a step never delays a
    sequence, so each sequence's busy cycles and load answers are compared
    with its run without a step. They leave open how long the step then
    takes, so its answer is only required within the watchdog."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random("lane_meta_steps_meet_sequences")
    for kind in ("load", "writeback", "resync"):
        alone = await meet_trial(bench, rng, kind, 0, baseline=True)
        await bench.check_tiles([0, 1, 3])
        for offset in MEET_OFFSETS:
            met = await meet_trial(bench, rng, kind, offset)
            assert met[0] == alone[0], \
                "%s with a step at %+d: busy cycles %s, alone %s" % (
                    kind, offset, met[0], alone[0])
            assert met[1] == alone[1], \
                "%s with a step at %+d: load cycles differ from the load alone" % (
                    kind, offset)
            await bench.check_tiles([0, 1, 3])


# ============================================================================
# Correction against a write-back
# ============================================================================

@cocotb.test()
async def correction_meets_writeback(dut):
    """A correction of a word that a write-back writes before the correction
    is taken is dropped, and the written word stays."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random("lane_meta_correction_meets_writeback")
    last = LANE_TILES - 1
    for pair in (0, 13, LANE_PAIRS - 2):
        vector_id = 2 * pair + 1
        for offset in range(3, 12):
            await bench.place(0, pair, SINGLE_MASKS[0])
            await bench.place(last, pair, SINGLE_MASKS[last])
            await bench.tick(2)

            data = random_tile(rng)
            dones = len(bench.dones)
            start = bench.issue_step(vector_id)
            await bench.tick(offset)
            bench.issue_writeback(last, *data)
            await bench.wait_for(lambda: len(bench.dones) > dones and
                                 bench.cycle - bench.busy[-1] > 3, MEET_LIMIT,
                                 "end of step and write-back")

            # The write-back may come before the step's read of the last
            # tile, which then finds the new word clean
            what = "write-back %d cycles after a step of ID %d" % (offset, vector_id)
            done, corrected, uncorrectable = bench.dones[-1]
            assert uncorrectable == 0 and corrected in (1, 2), \
                "%s: counts %d corrected %d uncorrectable" % (what, corrected, uncorrectable)
            bench.dut._log.info("%s: answered %d cycles after its start, %d corrected",
                                what, done - start, corrected)
            bench.model.step(vector_id, [0])
            bench.model.writeback(last, *data)
            records, _ = await bench.load(last)
            bench.check_load(last, records)
            check_step(what + ", second step", await bench.step(vector_id), STEP_TIME, 0, 0)


# ============================================================================
# Injection
# ============================================================================

async def scan_pairs(bench):
    """Tiles and pairs whose even half a step finds uncorrectable"""
    found = []
    for pair in range(LANE_PAIRS):
        _, corrected, uncorrectable = await bench.step(2 * pair)
        if corrected or uncorrectable:
            found.append((pair, corrected, uncorrectable))
    return found


@cocotb.test()
async def injection_takes_next_word(dut):
    """An injection request held from a rising edge until the edge after
    inject_done flips exactly the next word written for its tile, and done
    comes in the cycle of that write. Raised before a write-back it lands on
    pair 0, and raised in the cycle of the last word, on pair 31."""
    bench = Bench(dut)
    await bench.start()
    tile = 2
    dut = bench.dut
    dut.lane_meta_inject_tile.value = tile
    dut.lane_meta_inject_mask.value = DOUBLE_MASKS[0]
    problems = []

    for early, pair in ((True, 0), (False, LANE_PAIRS - 1)):
        counts, sigs = bench.tile_data(tile)
        dones = len(bench.injects)
        if early:
            request = cocotb.start_soon(bench.request_injection(1))
            await bench.tick(3)
            strobe = bench.issue_writeback(tile, counts, sigs)
        else:
            strobe = bench.issue_writeback(tile, counts, sigs)
            request = cocotb.start_soon(bench.request_injection(WRITE_DELAY + pair))
        seen = await request
        await bench.wait_idle("end of write-back")
        took = [cycle - strobe for cycle in bench.injects[dones:]]
        bench.model.writeback(tile, counts, sigs, pair, DOUBLE_MASKS[0])
        found = await scan_pairs(bench)
        what = "request %s" % ("raised before the write-back" if early else
                               "raised in the cycle of pair %d" % pair)
        if sum(seen) != 1 or took != [WRITE_DELAY + pair]:
            problems.append("%s: inject_done in cycles %s after the strobe, expected %d" % (
                what, took, WRITE_DELAY + pair))
        if found != [(pair, 0, 1)]:
            problems.append("%s: uncorrectable pairs %s, expected pair %d" % (
                what, [entry[0] for entry in found], pair))

        # Rewrite the tile clean for the next part
        await bench.writeback(tile, counts, sigs)
        bench.model.rebuild = None
    assert not problems, "; ".join(problems)

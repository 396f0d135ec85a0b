# ============================================================================
# handover_tests.py : rebuild port handover at every command end
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from engine_tb import (
    OP_ASSIGN_PROFILE,
    OP_INSERT,
    PROFILE_IPV4,
    STATUS_NAMES,
    TBL_LANE_META,
    TILE_CHUNKS,
    UNCORRECTABLE,
    Bench,
    EngineReports,
    check_rebuild_reports,
    host_rule,
    walk_setup,
)

# Gaps from the end of the command that holds the word to the next command,
# past the settle cycles and the first answers of the rebuild
HANDOVER_GAPS = range(0, 12)
REBUILD_WAIT  = 3000
CHUNK_REQ_W   = 48
VEC_REQ_W     = 17


def tile0_reads(bench):
    """A chunk read or vector operation on the ports of tile 0. Between
    commands only the rebuild issues them."""
    chunk = int(bench.dut.engine_tile_chunk_req.value)
    vector = int(bench.dut.engine_tile_vec_req.value)
    for c in range(TILE_CHUNKS):
        if (chunk >> (CHUNK_REQ_W * c + CHUNK_REQ_W - 1)) & 1:
            return True
        if (vector >> (VEC_REQ_W * c + VEC_REQ_W - 2)) & 3:
            return True
    return False


async def wait_rebuild_logged(bench, reports, mark, what):
    for _ in range(REBUILD_WAIT):
        await RisingEdge(bench.dut.clk)
        if reports.totals(mark)[0]:
            break
    await ClockCycles(bench.dut.clk, 200)
    check_rebuild_reports(reports, mark, what)


@cocotb.test()
async def rebuild_handover_gaps(dut):
    """A lane metadata word of tile 0 made uncorrectable, held by a refused
    insert, whose end starts the rebuild from idle, and a next command 0 to
    11 cycles after that end: on even gaps a profile command on the tile,
    which restarts the rebuild, on odd gaps an insert on tile 1, which pauses
    it. The rebuild checker fails if an answer to a command read reaches the
    ports while the rebuild has them. Each word is rebuilt in every lane."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    await walk_setup(bench, 0x03)

    rule = host_rule(8)
    refused = rule.words(OP_INSERT, 7)
    profile = [0] * 32
    profile[0] = OP_ASSIGN_PROFILE
    profile[1] = PROFILE_IPV4
    owned_gaps = []
    for gap in HANDOVER_GAPS:
        what = "gap %d" % gap
        if gap:
            bench.arm_injection(TBL_LANE_META, 0, 0x03)
            await bench.insert(0, 20 + gap, host_rule(20 + gap))
            assert bench.inject_applied is not None, "%s: injection not applied" % what
        mark = bench.cycle
        status, _, _ = await bench.command(refused)
        assert status == UNCORRECTABLE, "%s: insert over the bad word: %s" % (
            what, STATUS_NAMES.get(status, status))

        owned = False
        for _ in range(gap):
            await FallingEdge(dut.clk)
            owned = owned or tile0_reads(bench)
        if owned:
            owned_gaps.append(gap)
        if gap % 2 == 0:
            expected = bench.model.assign_profile(0, PROFILE_IPV4, False)
            status, _, _ = await bench.command(profile)
            assert status == expected, "%s: profile command: %s, model %s" % (
                what, STATUS_NAMES.get(status, status), STATUS_NAMES.get(expected, expected))
        else:
            await bench.insert(1, 20 + gap, host_rule(40 + gap))
        await wait_rebuild_logged(bench, reports, mark, what)

    dut._log.info("rebuild read tile 0 before the next command after gaps %s", owned_gaps)
    assert owned_gaps, "the rebuild never read tile 0 before the next command"

    expected = bench.model.insert(0, 7, rule)
    status, _, _ = await bench.command(refused)
    assert status == expected, "insert after the rebuilds: status %s, model %s" % (
        STATUS_NAMES.get(status), STATUS_NAMES.get(expected))
    bench.check_tile(0)
    bench.check_tile(1)

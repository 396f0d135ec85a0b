# ============================================================================
# interlock_tests.py : resync interlock and injection codes without a tile
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from engine_tb import (
    DONE,
    DONE_ENGINE,
    INJECT_TILE_W,
    NUM_TILES,
    OP_COMMIT,
    OP_DELETE,
    POSITION_LANES,
    SLOT_EMPTY,
    STATUS_NAMES,
    TBL_LANE_META,
    WATCHDOG,
    Bench,
    EngineReports,
    command_image,
    host_rule,
    lane_step,
    raise_until_pop,
    simple_words,
)

RESYNC_HOLD   = 40
ABSENT_TILES  = (12, 5)
EVERY_LANE    = POSITION_LANES * NUM_TILES


# ============================================================================
# Cycle trace
# ============================================================================

class CycleTrace:
    """Pop, completion, engine busy and epoch resync busy of every cycle,
    sampled after the clock edge."""

    def __init__(self, bench):
        self.bench = bench
        self.rows = []
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.rows.append({
                "cycle":  self.bench.cycle,
                "pop":    int(dut.cmd_pop.value),
                "push":   int(dut.cpl_push.value),
                "status": int(dut.cpl_image.value) & 0x1F,
                "busy":   int(dut.engine_busy.value),
                "resync": int(dut.resync_busy.value),
                "hold":   int(dut.resync_hold.value),
            })

    def stop(self):
        self.task.cancel()

    def first(self, key, after):
        for row in self.rows:
            if row["cycle"] > after and row[key]:
                return row
        raise AssertionError("no %s after cycle %d" % (key, after))

    def first_idle(self, after):
        for row in self.rows:
            if row["cycle"] > after and not row["busy"]:
                return row
        raise AssertionError("engine never idle after cycle %d" % after)

    def row(self, cycle):
        return next(row for row in self.rows if row["cycle"] == cycle)


async def commit_then_command(bench, hold):
    """A commit with a delete of an empty slot queued behind it. With hold
    set, the engine's view of the epoch resync is held high from the
    commit's completion until RESYNC_HOLD cycles after the engine's own
    resync has ended. Returns the trace, the cycle the commit was raised
    and the cycles from it to the commit's completion, the end of the
    engine's resync and the delete's pop and completion."""
    dut = bench.dut
    bench.model.commit()
    trace = CycleTrace(bench)
    start = bench.cycle
    await raise_until_pop(dut, command_image(simple_words(OP_COMMIT, 0)), "commit")
    await RisingEdge(dut.clk)
    dut.cmd_image.value = command_image(simple_words(OP_DELETE, 256 + 3))

    for _ in range(WATCHDOG):
        await ReadOnly()
        if int(dut.cpl_push.value):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("watchdog: no commit completion")
    await RisingEdge(dut.clk)
    if hold:
        dut.resync_hold.value = 1

    popped = None
    for _ in range(WATCHDOG):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.cmd_pop.value):
            popped = bench.cycle
            break
    else:
        raise AssertionError("watchdog: queued command not taken")
    await RisingEdge(dut.clk)
    dut.cmd_valid.value = 0
    if hold:
        await ClockCycles(dut.clk, RESYNC_HOLD)
        dut.resync_hold.value = 0
    for _ in range(WATCHDOG):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.cpl_push.value) and bench.cycle > popped:
            break
    else:
        raise AssertionError("watchdog: no completion of the queued command")
    await ClockCycles(dut.clk, 4)
    trace.stop()

    commit_cpl = trace.first("push", start)
    assert commit_cpl["status"] == DONE, "commit status %s" % STATUS_NAMES.get(
        commit_cpl["status"], commit_cpl["status"])
    idle = trace.first_idle(commit_cpl["cycle"])
    done = trace.first("push", popped)
    assert done["status"] == SLOT_EMPTY, "delete of an empty slot: %s" % STATUS_NAMES.get(
        done["status"], done["status"])
    return trace, start, {"completion": commit_cpl["cycle"] - start,
                          "idle": idle["cycle"] - start,
                          "pop": popped - start,
                          "done": done["cycle"] - start}


@cocotb.test()
async def command_waits_for_resync(dut):
    """A command queued behind a commit is taken in the cycle after the
    engine's resync ends and decoded only once the epoch resync is over.
    When the resolver has finished first it loses no cycle. With the resync
    held past the engine's own, the commit and the engine's resync keep
    their cycles and the command completes exactly the held cycles later."""
    bench = Bench(dut)
    await bench.start()
    await bench.insert(0, 1, host_rule(1))
    await bench.commit()

    trace, start, plain = await commit_then_command(bench, hold=False)
    dut._log.info("MEASURED commit then command: completion %d, resync over %d, pop %d, "
                  "done %d cycles from the commit", plain["completion"], plain["idle"],
                  plain["pop"], plain["done"])
    assert plain["pop"] == plain["idle"] + 1, (
        "command popped %d cycles after the resync ended, expected 1" % (
            plain["pop"] - plain["idle"]))
    assert not trace.row(start + plain["pop"])["resync"], (
        "command decoded while the epoch resync was busy")
    await ClockCycles(dut.clk, 10)

    trace, start, held = await commit_then_command(bench, hold=True)
    dut._log.info("MEASURED commit then command with the resync held: completion %d, "
                  "resync over %d, pop %d, done %d cycles from the commit",
                  held["completion"], held["idle"], held["pop"], held["done"])
    for key in ("completion", "idle", "pop"):
        assert held[key] == plain[key], "%s after %d cycles with the hold, %d without" % (
            key, held[key], plain[key])
    held_cycles = sum(row["hold"] for row in trace.rows if row["cycle"] >= start + held["pop"])
    assert held_cycles > RESYNC_HOLD, "hold seen for %d cycles from the pop" % held_cycles
    assert held["done"] - plain["done"] == held_cycles, (
        "command completed %d cycles later under a hold of %d cycles" % (
            held["done"] - plain["done"], held_cycles))
    for row in trace.rows:
        if start + held["pop"] <= row["cycle"] < start + held["done"]:
            assert row["busy"], "engine idle in cycle %d while a command waited" % row["cycle"]
    bench.check_tile(0)


# ============================================================================
# Injection codes without a tile
# ============================================================================

class Injection:
    """One lane metadata injection held armed until the engine's done pulse
    or until it is withdrawn."""

    def __init__(self, bench, tile, flip_mask):
        self.bench = bench
        self.applied = None
        bench.dut.inject.value = ((1 << (12 + INJECT_TILE_W)) |
                                  (TBL_LANE_META << (8 + INJECT_TILE_W)) | (tile << 8) |
                                  flip_mask)
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.bench.dut
        while True:
            await ReadOnly()
            if (int(dut.unit_regs_inject_done.value) >> DONE_ENGINE) & 1:
                self.applied = self.bench.cycle
                await RisingEdge(dut.clk)
                dut.inject.value = 0
                return
            await RisingEdge(dut.clk)

    def withdraw(self):
        self.task.cancel()
        self.bench.dut.inject.value = 0


@cocotb.test()
async def lane_injection_without_tile(dut):
    """Lane metadata injections naming tile 12, and tile 5 of this 3-tile
    block, are taken by no lane through inserts on tiles 0 and 2 and a
    commit, whose resync writes every metadata word of every lane. Steps
    over IDs 0 and 1 of every lane then find nothing. An injection naming
    tile 0 is still taken by the next tile 0 insert, in all its lanes."""
    bench = Bench(dut)
    await bench.start()
    reports = EngineReports(bench)
    for tile in range(NUM_TILES):
        await bench.insert(tile, 1, host_rule(tile + 1))
    await bench.commit()

    for index, tile in enumerate(ABSENT_TILES):
        injection = Injection(bench, tile, 0x01)
        await bench.insert(0, 2 + index, host_rule(10 + index))
        await bench.insert(2, 2 + index, host_rule(20 + index))
        await bench.commit()
        assert injection.applied is None, "injection naming tile %d taken in cycle %d" % (
            tile, injection.applied)
        injection.withdraw()
        await ClockCycles(dut.clk, 2)

    mark = bench.cycle
    for lane in range(EVERY_LANE):
        for vec_id in range(2):
            await lane_step(bench, reports, lane, vec_id, 0, 0)
    assert reports.totals(mark) == (0, 0), "reports after the refused injections: %s" % (
        reports.since(mark),)

    injection = Injection(bench, 0, 0x01)
    await bench.insert(0, 9, host_rule(30))
    assert injection.applied is not None, "injection naming tile 0 not taken by a tile 0 insert"
    await ClockCycles(dut.clk, 2)
    mark = bench.cycle
    for lane in range(POSITION_LANES):
        for vec_id in range(2):
            await lane_step(bench, reports, lane, vec_id, 1, 0)
    assert reports.totals(mark) == (2 * POSITION_LANES, 0), "tile 0 injection reported %s" % (
        reports.totals(mark),)
    for tile in range(NUM_TILES):
        bench.check_tile(tile)

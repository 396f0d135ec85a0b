# ============================================================================
# scrub_top_tests.py : scrubber pass length and walks at the top level
# ============================================================================

import logging
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

NUM_TILES = int(os.environ["DACL_NUM_TILES"])
TCAM_ENTRIES = int(os.environ["DACL_TCAM_ENTRIES"])

STATUS = 0x010
IRQ_STATUS = 0x020
ERR_COUNTS = 0x038
SCRUB_CONTROL = 0x060
SCRUB_PASSES = 0x068
SCRUB_ERRORS = 0x06C
STATUS_INIT_BUSY = 1
INIT_LIMIT = 4000

# Pass length at the fastest interval with no traffic, from the design
# specification: the longest of the tile, action and engine walks, plus three
TILE_WALK_CYCLES = 8 * (128 + 128) + 6 * 64
ACTION_WALK_CYCLES = 4 * (2 * (256 * NUM_TILES + TCAM_ENTRIES) + 2)
ENGINE_WALK_CYCLES = 64 * 13 * (6 + 2 * NUM_TILES) + 4
PASS_CYCLES_MAX = max(TILE_WALK_CYCLES, ACTION_WALK_CYCLES, ENGINE_WALK_CYCLES) + 3


class Cycles:
    def __init__(self, dut):
        self.count = 0
        cocotb.start_soon(self.run(dut))

    async def run(self, dut):
        while True:
            await RisingEdge(dut.clk)
            self.count += 1


async def bounded(dut, work, cycles, what):
    task = cocotb.start_soon(work)
    await First(task.complete, ClockCycles(dut.clk, cycles))
    if not task.done():
        task.cancel()
        raise AssertionError(f"watchdog: {what} not done within {cycles} cycles")
    return task.result()


async def start(dut):
    dut.rst_n.value = 0
    dut.s_axis_hdr_tvalid.value = 0
    dut.s_axis_hdr_tdata.value = 0
    dut.s_axis_hdr_tkeep.value = 0
    dut.s_axis_hdr_tlast.value = 0
    dut.s_axis_hdr_tuser.value = 0
    dut.m_axis_res_tready.value = 1
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
    axil.write_if.log.setLevel(logging.WARNING)
    axil.read_if.log.setLevel(logging.WARNING)
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)
    return axil


async def read(dut, axil, address):
    response = await bounded(dut, axil.read(address, 4), 200, f"read 0x{address:03x}")
    return int.from_bytes(response.data, "little")


async def write(dut, axil, address, value):
    await bounded(dut, axil.write(address, value.to_bytes(4, "little")), 200,
                  f"write 0x{address:03x}")


async def wait_init(dut, axil):
    for _ in range(INIT_LIMIT // 8):
        if not await read(dut, axil, STATUS) & STATUS_INIT_BUSY:
            return
    raise AssertionError("initialization did not end")


@cocotb.test()
async def pass_length_fastest(dut):
    """Passes at interval 0 with no traffic take the specified cycles and find
    no error in freshly initialized tables."""
    axil = await start(dut)
    cycles = Cycles(dut)
    await wait_init(dut, axil)
    control = await read(dut, axil, SCRUB_CONTROL)
    assert control == 0, f"SCRUB_CONTROL after reset 0x{control:08x}"

    await write(dut, axil, SCRUB_CONTROL, 1)
    changes = []
    last = await read(dut, axil, SCRUB_PASSES)
    assert last == 0
    limit = cycles.count + 4 * PASS_CYCLES_MAX + 200
    while len(changes) < 3 and cycles.count < limit:
        passes = await read(dut, axil, SCRUB_PASSES)
        if passes != last:
            assert passes == last + 1, f"passes went from {last} to {passes}"
            changes.append(cycles.count)
            last = passes
    assert len(changes) == 3, f"{len(changes)} passes within {limit} cycles"
    lengths = [b - a for a, b in zip(changes, changes[1:])]
    dut._log.info(f"pass length at {NUM_TILES} tiles and {TCAM_ENTRIES} TCAM entries: "
                  f"{lengths} cycles (polled, within 8), limit {PASS_CYCLES_MAX}")
    for length in lengths:
        assert length <= PASS_CYCLES_MAX + 8, f"pass took {length} cycles"
        assert length >= PASS_CYCLES_MAX - 16, f"pass took only {length} cycles"

    for address in (ERR_COUNTS, SCRUB_ERRORS):
        value = await read(dut, axil, address)
        assert value == 0, f"errors found on clean tables: 0x{address:03x} = 0x{value:08x}"

    # Clearing the enable stops the passes
    await write(dut, axil, SCRUB_CONTROL, 0)
    await ClockCycles(dut.clk, PASS_CYCLES_MAX + 50)
    stopped = await read(dut, axil, SCRUB_PASSES)
    await ClockCycles(dut.clk, 2 * PASS_CYCLES_MAX)
    assert await read(dut, axil, SCRUB_PASSES) == stopped, "passes continued while disabled"

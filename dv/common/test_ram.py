# ============================================================================
# test_ram.py : RAM wrapper tests against the cycle models
# ============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ram_model import Ram1r1wModel, RamSpModel

RANDOM_CYCLES = 3000


def settings():
    return (os.environ["DACL_RAM_KIND"], int(os.environ["DACL_RAM_WIDTH"]),
            int(os.environ["DACL_RAM_DEPTH"]))


class Pins:
    """Signals of the shape under test, named in the shapes harness after
    the kind and size, with the clock that every shape shares"""

    def __init__(self, dut):
        kind, width, depth = settings()
        self._dut = dut
        self._prefix = f"{'sp' if kind == 'sp' else 'dual'}_{width}x{depth}_"

    def __getattr__(self, name):
        if name == "clk":
            return self._dut.clk
        return getattr(self._dut, self._prefix + name)


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())


# ============================================================================
# One-port wrapper
# ============================================================================

class SpBench:
    def __init__(self, dut, width, depth):
        self.dut = dut
        self.width = width
        self.depth = depth
        self.model = RamSpModel(depth)
        self.reads = 0

    async def cycle(self, en=0, we=0, addr=0, wdata=0):
        """Apply one cycle of inputs, then compare rdata after the edge."""
        dut = self.dut
        dut.en.value = en
        dut.we.value = we
        dut.addr.value = addr
        dut.wdata.value = wdata
        self.model.clock(en, we, addr, wdata)
        await FallingEdge(dut.clk)
        if self.model.rdata is not None:
            got = int(dut.rdata.value)
            assert got == self.model.rdata, (
                f"rdata {got:#x}, expected {self.model.rdata:#x}")
            if en and not we:
                self.reads += 1

    async def fill(self, rng):
        for addr in range(self.depth):
            await self.cycle(1, 1, addr, rng.getrandbits(self.width))


async def sp_setup(dut):
    kind, width, depth = settings()
    assert kind == "sp"
    dut = Pins(dut)
    start_clock(dut)
    dut.en.value = 0
    dut.we.value = 0
    await FallingEdge(dut.clk)
    return SpBench(dut, width, depth)


@cocotb.test()
async def sp_hold(dut):
    bench = await sp_setup(dut)
    rng = random.Random("sp-hold")
    await bench.fill(rng)
    last = bench.depth - 1

    # Read, then write the same word, idle and write elsewhere: rdata holds
    await bench.cycle(1, 0, last)
    held = bench.model.rdata
    await bench.cycle(1, 1, last, rng.getrandbits(bench.width))
    for _ in range(5):
        await bench.cycle()
    await bench.cycle(1, 1, 0, rng.getrandbits(bench.width))
    await bench.cycle(0, 1, last, rng.getrandbits(bench.width))
    assert int(bench.dut.rdata.value) == held

    # The next read returns the new word
    await bench.cycle(1, 0, last)
    assert int(bench.dut.rdata.value) == bench.model.mem[last]
    assert bench.reads == 2


@cocotb.test()
async def sp_random(dut):
    bench = await sp_setup(dut)
    rng = random.Random(f"sp-random-{bench.width}x{bench.depth}")
    await bench.fill(rng)
    for _ in range(RANDOM_CYCLES):
        en = rng.random() < 0.7
        we = rng.random() < 0.4
        await bench.cycle(int(en), int(we), rng.randrange(bench.depth),
                          rng.getrandbits(bench.width))
    assert bench.reads > RANDOM_CYCLES // 4


# ============================================================================
# One-read one-write wrapper
# ============================================================================

class DualBench:
    def __init__(self, dut, width, depth):
        self.dut = dut
        self.width = width
        self.depth = depth
        self.full = (1 << width) - 1
        self.model = Ram1r1wModel(depth, width)
        self.reads = 0

    async def cycle(self, wr_en=0, wr_addr=0, wr_data=0, wr_mask=None,
                    rd_en=0, rd_addr=0):
        dut = self.dut
        wr_mask = self.full if wr_mask is None else wr_mask
        dut.wr_en.value = wr_en
        dut.wr_addr.value = wr_addr
        dut.wr_data.value = wr_data
        dut.wr_mask.value = wr_mask
        dut.rd_en.value = rd_en
        dut.rd_addr.value = rd_addr
        self.model.clock(wr_en, wr_addr, wr_data, wr_mask, rd_en, rd_addr)
        await FallingEdge(dut.clk)
        if self.model.rd_data is not None:
            got = int(dut.rd_data.value)
            assert got == self.model.rd_data, (
                f"rd_data {got:#x}, expected {self.model.rd_data:#x}")
            if rd_en:
                self.reads += 1

    async def fill(self, rng):
        for addr in range(self.depth):
            await self.cycle(1, addr, rng.getrandbits(self.width))


async def dual_setup(dut):
    kind, width, depth = settings()
    assert kind == "1r1w"
    dut = Pins(dut)
    start_clock(dut)
    dut.wr_en.value = 0
    dut.rd_en.value = 0
    await FallingEdge(dut.clk)
    return DualBench(dut, width, depth)


@cocotb.test()
async def dual_read_during_write(dut):
    bench = await dual_setup(dut)
    rng = random.Random("dual-rdw")
    await bench.fill(rng)
    for addr in (0, bench.depth - 1, bench.depth // 2):
        old = bench.model.mem[addr]
        new = old ^ bench.full
        await bench.cycle(1, addr, new, None, 1, addr)
        assert int(bench.dut.rd_data.value) == old, "same-cycle read must return the old word"
        await bench.cycle(0, 0, 0, None, 1, addr)
        assert int(bench.dut.rd_data.value) == new
    assert bench.reads == 6


@cocotb.test()
async def dual_mask(dut):
    bench = await dual_setup(dut)
    rng = random.Random("dual-mask")
    await bench.fill(rng)
    for _ in range(50):
        addr = rng.randrange(bench.depth)
        before = bench.model.mem[addr]
        mask = rng.getrandbits(bench.width)
        data = rng.getrandbits(bench.width)
        await bench.cycle(1, addr, data, mask)
        await bench.cycle(0, 0, 0, None, 1, addr)
        expected = (before & ~mask & bench.full) | (data & mask)
        assert int(bench.dut.rd_data.value) == expected


@cocotb.test()
async def dual_hold(dut):
    bench = await dual_setup(dut)
    rng = random.Random("dual-hold")
    await bench.fill(rng)
    await bench.cycle(0, 0, 0, None, 1, 3 % bench.depth)
    held = int(bench.dut.rd_data.value)
    for _ in range(6):
        await bench.cycle(1, 3 % bench.depth, rng.getrandbits(bench.width))
        await bench.cycle()
    assert int(bench.dut.rd_data.value) == held


@cocotb.test()
async def dual_random(dut):
    bench = await dual_setup(dut)
    rng = random.Random(f"dual-random-{bench.width}x{bench.depth}")
    await bench.fill(rng)
    for _ in range(RANDOM_CYCLES):
        same = rng.random() < 0.1
        wr_addr = rng.randrange(bench.depth)
        rd_addr = wr_addr if same else rng.randrange(bench.depth)
        mask = bench.full if rng.random() < 0.5 else rng.getrandbits(bench.width)
        await bench.cycle(int(rng.random() < 0.5), wr_addr, rng.getrandbits(bench.width),
                          mask, int(rng.random() < 0.6), rd_addr)
    assert bench.reads > RANDOM_CYCLES // 4

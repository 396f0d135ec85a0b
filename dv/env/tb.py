# ============================================================================
# tb.py : top-level environment and base test
# ============================================================================

import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from pyuvm import uvm_env, uvm_sequencer, uvm_test

from env import coverage
from env.commands import IRQ_COMPLETION, Reg
from env.host import CycleClock, Host
from env.scoreboard import Scoreboard
from env.stream import Harness, HeaderDriver, HeaderSequence, ResultMonitor

CLOCK_NS = 10
RESET_CYCLES = 4
SETTLE_LIMIT = 20000


class TopEnv(uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        self.clock = CycleClock(self.dut, CLOCK_NS)
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = HeaderDriver("driver", self)
        self.monitor = ResultMonitor("monitor", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.driver.ap.connect(self.scoreboard.hdr_fifo.analysis_export)
        self.monitor.ap.connect(self.scoreboard.res_fifo.analysis_export)
        self.driver.clock = self.clock
        self.monitor.clock = self.clock
        self.harness = Harness(self.dut, self.clock)
        self.driver.connect_harness(self.harness)
        self.monitor.connect_harness(self.harness, f"result_backpressure:{type(self.get_parent()).__name__}")
        self.scoreboard.feeds = [self.driver, self.monitor]

    def start(self):
        self.harness.start()
        self.driver.start()
        self.monitor.start()


class IrqWatch:
    """Cycle numbers at which irq was first seen high on a clock edge."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.rises = []

    async def run(self):
        # irq is sampled on the first edge, and after that a rise is taken
        # from the pin itself. A rise in one cycle is seen on the next edge.
        irq = self.dut.irq
        await RisingEdge(self.dut.clk)
        if int(irq.value):
            self.rises.append(self.clock.cycle)
        rise = RisingEdge(irq)
        while True:
            await rise
            self.rises.append(self.clock.next_edge())


class TopTest(uvm_test):
    """Clock, reset, initialization and end-of-test drain around body()."""

    watchdog_cycles = 200000
    stall_chance = 0.0

    def build_phase(self):
        self.env = TopEnv("env", self)
        self.num_tiles = int(os.environ.get("DACL_NUM_TILES", "3"))
        self.tcam_entries = int(os.environ.get("DACL_TCAM_ENTRIES", "16"))

    def end_of_elaboration_phase(self):
        self.dut = cocotb.top
        self.clock = self.env.clock
        self.driver = self.env.driver
        self.monitor = self.env.monitor
        self.scoreboard = self.env.scoreboard
        self.scoreboard.num_tiles = self.num_tiles
        self.scoreboard.tcam_entries = self.tcam_entries
        self.monitor.stall_chance = self.stall_chance

    def accepted(self):
        return self.driver.accepted

    async def watchdog(self):
        remaining = self.watchdog_cycles - self.clock.cycle
        if remaining > 0:
            await Timer(remaining * CLOCK_NS, unit="ns")
        raise AssertionError(f"{type(self).__name__}: cycle watchdog expired after "
                             f"{self.watchdog_cycles} cycles")

    async def apply_reset(self, cycles=RESET_CYCLES, mid_test=False):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.env.harness.calibrate()
        if mid_test:
            self.scoreboard.cut(self.host.commands)
            self.host.commands = []
        self.host.after_reset()
        self.driver.after_reset()
        self.monitor.after_reset()
        dut.rst_n.value = 1

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
        # Give rst_n a falling edge before the first clock edge. A random
        # initial value of 0 would otherwise leave the asynchronous reset
        # unapplied until the first edge, where the checkers already sample.
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.env.start()
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.host = Host(dut, self.clock, self.logger)
        self.irq = IrqWatch(dut, self.clock)
        cocotb.start_soon(self.irq.run())
        self.watchdog_task = cocotb.start_soon(self.watchdog())
        await self.apply_reset()
        await self.body()
        await self.settle()
        self.scoreboard.finish(self.host.commands)
        self.watchdog_task.cancel()
        self.drop_objection()

    def report_phase(self):
        build = Path(os.environ.get("DACL_COVERAGE_DIR", "."))
        database = os.environ.get("DACL_COVER_POINTS",
                                  build / f"coverage_{type(self).__name__}.xml")
        coverage.report(self.logger, database)

    async def body(self):
        raise NotImplementedError

    # ------------------------------------------------------------------------
    # Helpers for test bodies
    # ------------------------------------------------------------------------

    async def init(self):
        cycles = await self.host.wait_init()
        await self.host.write(Reg.IRQ_MASK, IRQ_COMPLETION)
        return cycles

    async def send(self, header_list, gaps=None, wait=True):
        header_list = list(header_list)
        gap_list = HeaderSequence("headers", header_list, gaps).gap_list()
        if wait:
            await self.driver.send(header_list, gap_list)
            return None
        return cocotb.start_soon(self.driver.send(header_list, gap_list))

    async def run(self, image, limit=4000):
        return await self.host.run(image, self.accepted, limit)

    async def push(self, image):
        return await self.host.push(image, self.accepted)

    async def drain_commands(self, limit=8000):
        await self.host.drain(self.accepted, limit)

    async def settle(self, limit=SETTLE_LIMIT):
        """Wait until every accepted header has its result."""
        deadline = self.clock.cycle + limit
        harness = self.env.harness
        while True:
            end = self.driver.end_count
            remaining = max(1, deadline - self.clock.cycle) * CLOCK_NS
            done = await harness.accepts.wait(end, remaining)
            if done:
                target = self.monitor.base + self.driver.accepted
                remaining = max(1, deadline - self.clock.cycle) * CLOCK_NS
                done = await harness.results.wait(target, remaining)
            if not done:
                raise AssertionError(f"{self.driver.accepted - self.monitor.count} results "
                                     f"missing {limit} cycles after traffic ended")
            if self.driver.end_count == end and not self.driver.busy:
                break
        await self.host.drain(self.accepted)

    async def cycles(self, count):
        """Return on the count-th rising edge from now."""
        if count <= 0:
            return
        await self.clock.edges(count)

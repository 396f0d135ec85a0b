# ============================================================================
# stream.py : header driver, result monitor and header sequences
# ============================================================================

import random
from functools import lru_cache

import cocotb

from cocotb.triggers import RisingEdge
from pyuvm import uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence, uvm_sequence_item

from env.commands import Result
from env.headers import dissect


class HeaderItem(uvm_sequence_item):
    def __init__(self, name="header", header=None, gap=0):
        super().__init__(name)
        self.header = header
        self.gap = gap


# Tests send the same header slices many times. The fields depend on the
# valid bytes and the input port only, and no reader changes them, so one
# dissection serves every copy.
@lru_cache(maxsize=8192)
def header_fields(valid, in_port):
    return dissect(valid, len(valid), in_port)


class Accepted:
    """A header as it was accepted by the block."""
    __slots__ = ("seq", "header", "fields", "cycle")

    def __init__(self, seq, header, cycle):
        self.seq = seq
        self.header = header
        self.fields = header_fields(bytes(header.data[:header.n]), header.in_port)
        self.cycle = cycle


class Observed:
    __slots__ = ("index", "result", "raw", "cycle")

    def __init__(self, index, raw, cycle):
        self.index = index
        self.raw = raw
        self.result = Result.decode(raw)
        self.cycle = cycle


class HeaderSequence(uvm_sequence):
    """Sends a fixed list of header slices with idle gaps."""

    def __init__(self, name="headers", headers=(), gaps=None):
        super().__init__(name)
        self.headers = list(headers)
        self.gaps = gaps

    async def body(self):
        for index, header in enumerate(self.headers):
            gap = self.gaps(index) if callable(self.gaps) else 0
            item = HeaderItem(f"header{index}", header, gap)
            await self.start_item(item)
            await self.finish_item(item)


class HeaderDriver(uvm_driver):
    """Drives one header per beat on the AXI4-Stream input."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.clock = None
        self.accepted = 0
        self.busy = False
        self.log_accepted = []

    def start_of_simulation_phase(self):
        self.idle()

    def idle(self):
        self.dut.s_axis_hdr_tvalid.value = 0
        self.dut.s_axis_hdr_tlast.value = 1

    def after_reset(self):
        self.accepted = 0
        self.log_accepted = []

    async def run_phase(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        rst_n = dut.rst_n
        tready = dut.s_axis_hdr_tready
        while True:
            item = await self.seq_item_port.get_next_item()
            self.busy = True
            for _ in range(item.gap):
                await edge
            header = item.header
            dut.s_axis_hdr_tdata.value = header.tdata
            dut.s_axis_hdr_tkeep.value = header.tkeep
            dut.s_axis_hdr_tuser.value = header.tuser
            dut.s_axis_hdr_tlast.value = 1
            dut.s_axis_hdr_tvalid.value = 1
            while True:
                await edge
                if int(rst_n.value) and int(tready.value):
                    break
            accepted = Accepted(self.accepted, header, self.clock.cycle)
            self.log_accepted.append(accepted)
            self.ap.write(accepted)
            self.accepted += 1
            dut.s_axis_hdr_tvalid.value = 0
            self.busy = False
            self.seq_item_port.item_done()


class ResultMonitor(uvm_monitor):
    """Takes results with a programmable chance of holding tready low."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.clock = None
        self.stall_chance = 0.0
        self.rng = random.Random("result_backpressure")
        self.count = 0
        self.stalled_cycles = 0
        self.observed = []

    def after_reset(self):
        self.count = 0
        self.observed = []

    async def run_phase(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        rst_n = dut.rst_n
        tvalid = dut.m_axis_res_tvalid
        tdata = dut.m_axis_res_tdata
        tready = dut.m_axis_res_tready
        ready = 1
        tready.value = ready
        while True:
            await edge
            if ready and int(tvalid.value) and int(rst_n.value):
                raw = int(tdata.value)
                observed = Observed(self.count, raw, self.clock.cycle)
                self.observed.append(observed)
                self.ap.write(observed)
                self.count += 1

            # Drive tready only when it changes. Every write costs the
            # simulator one more evaluation of the design in that cycle.
            next_ready = int(self.rng.random() >= self.stall_chance)
            if not next_ready:
                self.stalled_cycles += 1
            if next_ready != ready:
                tready.value = next_ready
                ready = next_ready

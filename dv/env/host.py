# ============================================================================
# host.py : register access, command push and completion pop
# ============================================================================

import logging
import math
from dataclasses import dataclass, field

from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from env.commands import CMD_WORDS, CPL_WORDS, Completion, Reg, STATUS_INIT_BUSY

INIT_CYCLES_MAX = 3300
POLL_LIMIT = 4000
RAW_LIMIT = 200


@dataclass
class CommandRecord:
    """One pushed command with what the testbench saw around it."""
    words: list
    push_cycle: int
    accepted_at_push: int
    response: int
    completion: Completion = None
    pop_cycle: int = None
    accepted_at_pop: int = None
    expected: object = None
    notes: list = field(default_factory=list)


class Host:
    """Host software view of the register block."""

    def __init__(self, dut, clock, log):
        self.dut = dut
        self.clock = clock
        self.log = log
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)
        self.staged = [0] * CMD_WORDS
        self.commands = []
        self.pending = []

    def after_reset(self):
        self.staged = [0] * CMD_WORDS
        self.pending = []

    # ------------------------------------------------------------------------
    # Plain accesses
    # ------------------------------------------------------------------------

    async def read(self, address):
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little")

    async def write(self, address, value):
        response = await self.axil.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------

    async def stage(self, words):
        for index, word in enumerate(words):
            if self.staged[index] != word:
                await self.write(Reg.STAGING + 4 * index, word)
                self.staged[index] = word

    async def push(self, words, accepted=0):
        """Stage and push one command. Returns its record."""
        await self.stage(words)
        before = accepted() if callable(accepted) else accepted
        response = await self.write(Reg.CMD_PUSH, 1)
        record = CommandRecord(list(words), self.clock.cycle, before, response)
        self.commands.append(record)
        if response == AxiResp.OKAY:
            self.pending.append(record)
        return record

    async def completion_level(self):
        return (await self.read(Reg.QUEUE_LEVEL) >> 16) & 0x7F

    async def wait_completion(self, limit=POLL_LIMIT):
        start = self.clock.cycle
        while self.clock.cycle - start < limit:
            if await self.completion_level():
                return True
        return False

    async def pop(self, accepted=None):
        """Read the head of the completion queue and remove it."""
        words = [await self.read(Reg.COMPLETION + 4 * i) for i in range(CPL_WORDS)]
        response = await self.write(Reg.CPL_POP, 1)
        completion = Completion.decode(words)
        if self.pending:
            record = self.pending.pop(0)
            record.completion = completion
            record.pop_cycle = self.clock.cycle
            record.accepted_at_pop = accepted() if callable(accepted) else accepted
        return completion, response

    async def run(self, words, accepted=None, limit=POLL_LIMIT):
        """Push one command and wait for its completion."""
        record = await self.push(words, accepted)
        if record.response != AxiResp.OKAY:
            return record
        if not await self.wait_completion(limit):
            raise AssertionError(f"no completion within {limit} cycles for command "
                                 f"pushed at cycle {record.push_cycle}")
        await self.pop(accepted)
        return record

    async def drain(self, accepted=None, limit=POLL_LIMIT):
        """Pop until every pushed command has completed."""
        while self.pending:
            if not await self.wait_completion(limit):
                raise AssertionError(f"{len(self.pending)} commands still without "
                                     f"completion after {limit} cycles")
            await self.pop(accepted)

    # ------------------------------------------------------------------------
    # Raw accesses beside the master
    # ------------------------------------------------------------------------

    async def raw_access(self, write=None, read=None, limit=RAW_LIMIT):
        """Present a write (address, data, strobe) and a read address in the
        same cycle on the AXI4-Lite port. Returns the cycle of every handshake
        by channel, the write response and the read data."""
        dut = self.dut
        await self.axil.write_if.wait()
        await self.axil.read_if.wait()
        await RisingEdge(dut.clk)
        wanted = set()
        if write is not None:
            address, data, strobe = write
            dut.s_axil_awaddr.value = address
            dut.s_axil_wdata.value = data & 0xFFFFFFFF
            dut.s_axil_wstrb.value = strobe
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
            wanted |= {"aw", "w", "b"}
        if read is not None:
            dut.s_axil_araddr.value = read
            dut.s_axil_arvalid.value = 1
            wanted |= {"ar", "r"}
        seen = {}
        response = data_read = None
        start = self.clock.cycle
        while set(seen) != wanted:
            await RisingEdge(dut.clk)
            if self.clock.cycle - start > limit:
                raise AssertionError(f"raw access unanswered after {limit} cycles: {seen}")
            cycle = self.clock.cycle
            if "aw" in wanted and "aw" not in seen and int(dut.s_axil_awready.value):
                seen["aw"] = cycle
                dut.s_axil_awvalid.value = 0
            if "w" in wanted and "w" not in seen and int(dut.s_axil_wready.value):
                seen["w"] = cycle
                dut.s_axil_wvalid.value = 0
            if "ar" in wanted and "ar" not in seen and int(dut.s_axil_arready.value):
                seen["ar"] = cycle
                dut.s_axil_arvalid.value = 0
            if "b" in wanted and "b" not in seen and int(dut.s_axil_bvalid.value) and \
                    int(dut.s_axil_bready.value):
                seen["b"] = cycle
                response = int(dut.s_axil_bresp.value)
            if "r" in wanted and "r" not in seen and int(dut.s_axil_rvalid.value) and \
                    int(dut.s_axil_rready.value):
                seen["r"] = cycle
                data_read = int(dut.s_axil_rdata.value)

        # The master's response sinks took the raw responses as well
        await RisingEdge(dut.clk)
        self.axil.write_if.b_channel.clear()
        self.axil.read_if.r_channel.clear()
        return seen, response, data_read

    async def raw_push(self, words, strobe=0xF, read=None, accepted=0):
        """Push the image with a raw write, with an optional read in the same
        cycle. Returns the record, the handshake cycles and the read data."""
        await self.stage(words)
        before = accepted() if callable(accepted) else accepted
        seen, response, data_read = await self.raw_access((Reg.CMD_PUSH, 1, strobe), read)
        record = CommandRecord(list(words), self.clock.cycle, before, response)
        self.commands.append(record)
        if response == AxiResp.OKAY:
            self.pending.append(record)
        return record, seen, data_read

    async def raw_pop(self, read_word=0, strobe=0xF, accepted=None):
        """Pop the head completion with a raw write and read one of its words
        in the same cycle. Returns the record words read before, the
        handshake cycles and the word read beside the pop."""
        words = [await self.read(Reg.COMPLETION + 4 * i) for i in range(CPL_WORDS)]
        seen, response, data_read = await self.raw_access(
            (Reg.CPL_POP, 1, strobe), Reg.COMPLETION + 4 * read_word)
        if response == AxiResp.OKAY and self.pending:
            record = self.pending.pop(0)
            record.completion = Completion.decode(words)
            record.pop_cycle = self.clock.cycle
            record.accepted_at_pop = accepted() if callable(accepted) else accepted
        return words, seen, data_read

    async def wait_init(self, limit=INIT_CYCLES_MAX + 500):
        start = self.clock.cycle
        while self.clock.cycle - start < limit:
            if not await self.read(Reg.STATUS) & STATUS_INIT_BUSY:
                return self.clock.cycle - start
        raise AssertionError(f"STATUS.INIT_BUSY still set {limit} cycles after reset")


class CycleClock:
    """Cycle number of the block clock, taken from simulation time so that
    every coroutine woken by one edge sees the same number."""

    def __init__(self, dut, period_ns):
        self.dut = dut
        self.period_ns = period_ns
        self.phase_ns = None

    @property
    def cycle(self):
        return int(round(get_sim_time(unit="ns") / self.period_ns))

    def mark_edge(self):
        """Take the phase of the rising edges, at a rising edge."""
        if self.phase_ns is None:
            self.phase_ns = get_sim_time(unit="ns") % self.period_ns

    def edge_index(self, offset):
        # Index of the last edge at or before now, plus offset
        now = get_sim_time(unit="ns")
        return math.floor((now - self.phase_ns) / self.period_ns + 1e-6) + offset

    def edge_time(self, index):
        return self.phase_ns + index * self.period_ns

    def next_edge(self):
        """Cycle number of the first rising edge after now."""
        return int(round(self.edge_time(self.edge_index(1)) / self.period_ns))

    async def edges(self, count):
        """Return on the count-th rising edge after now, with one timer in
        place of an await per edge. The timer ends half a period before
        that edge so that it never races the clock at the same time step."""
        edge = RisingEdge(self.dut.clk)
        if self.phase_ns is None:
            for _ in range(count):
                await edge
            return
        wake = self.edge_time(self.edge_index(count)) - self.period_ns / 2

        # Whole picoseconds, the simulator's precision, because a float
        # difference of nanoseconds need not be representable
        delay = round((wake - get_sim_time(unit="ns")) * 1000)
        if delay > 0:
            await Timer(delay, unit="ps")
        await edge

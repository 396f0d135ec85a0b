# ============================================================================
# stream.py : header FIFO driver, result log monitor and header sequences
# ============================================================================

import heapq
import itertools
import zlib
from functools import lru_cache

import cocotb

from cocotb.triggers import Event, First, ReadWrite, RisingEdge, Timer
from pyuvm import uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence, uvm_sequence_item

from env.commands import Result
from env.headers import dissect

GAP_MAX = (1 << 16) - 1
STALL_SCALE = 1 << 16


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

    def gap_list(self):
        return [self.gaps(index) if callable(self.gaps) else 0
                for index in range(len(self.headers))]

    async def body(self):
        for index, (header, gap) in enumerate(zip(self.headers, self.gap_list())):
            item = HeaderItem(f"header{index}", header, gap)
            await self.start_item(item)
            await self.finish_item(item)


# ============================================================================
# Harness counts
# ============================================================================

class CountWatch:
    """Wakes coroutines when a count of the harness reaches their targets.
    The harness compares the count with one programmed target, the lowest
    one waited for, so Python wakes once per target instead of every cycle."""

    def __init__(self, count, target, reached):
        self.count = count
        self.target = target
        self.reached = reached
        self.waiters = []
        self.order = itertools.count()
        self.task = None

    def value(self):
        return int(self.count.value)

    async def wait(self, goal, timeout_ns=None):
        """Return True once the count is at least goal, False on time-out."""
        if self.value() >= goal:
            return True
        waiter = [goal, next(self.order), Event()]
        heapq.heappush(self.waiters, waiter)
        if self.waiters[0] is waiter:
            self.target.value = goal
        if self.task is None or self.task.done():
            self.task = cocotb.start_soon(self.run())
        if timeout_ns is None:
            await waiter[2].wait()
            return True
        await First(waiter[2].wait(), Timer(timeout_ns, unit="ns"))
        if not waiter[2].is_set():
            self.waiters.remove(waiter)
            heapq.heapify(self.waiters)
        return waiter[2].is_set()

    async def run(self):
        # The count only moves on a clock edge. Reading it after the writes
        # of this time step are in means that a target met in the same step
        # as it was programmed is not missed, since reached never falls then.
        edge = RisingEdge(self.reached)
        while self.waiters:
            await ReadWrite()
            count = self.value()
            while self.waiters and self.waiters[0][0] <= count:
                heapq.heappop(self.waiters)[2].set()
            if not self.waiters:
                break
            self.target.value = self.waiters[0][0]
            await edge


class Harness:
    """Handles of dacl_top_harness and the cycle base of its records."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.offset = None
        self.hdr_depth = len(dut.hdr_entry_mem)
        self.log_depth = len(dut.hdr_cycle_mem)
        self.hdr_entries = dut.hdr_entry_mem
        self.hdr_cycles = dut.hdr_cycle_mem
        self.res_log = dut.res_log_mem
        self.hdr_w = len(dut.s_axis_hdr_tdata)
        self.keep_w = len(dut.s_axis_hdr_tkeep)
        self.user_w = len(dut.s_axis_hdr_tuser)
        self.result_w = len(dut.m_axis_res_tdata)
        self.accepts = CountWatch(dut.hdr_accept_count, dut.hdr_accept_target,
                                  dut.hdr_accept_reached)
        self.results = CountWatch(dut.res_count, dut.res_count_target, dut.res_count_reached)

    def start(self):
        # The harness sets its counts in initial blocks, which run on the
        # first evaluation. Before it they hold random values.
        self.dut.hdr_accept_target.value = 0
        self.dut.res_count_target.value = 0

    def calibrate(self):
        """Take the cycle base right after a rising edge, where the counter
        still holds the value that this edge's records carry."""
        if self.offset is None:
            self.offset = self.clock.cycle - int(self.dut.cycle_count.value)
            self.clock.mark_edge()

    def cycle(self, count):
        return count + self.offset

    def entry(self, header, gap):
        if not 0 <= gap <= GAP_MAX:
            raise ValueError(f"header gap {gap} outside 0..{GAP_MAX}")
        value = gap
        value = (value << self.user_w) | header.tuser
        value = (value << self.keep_w) | header.tkeep
        return (value << self.hdr_w) | header.tdata


# ============================================================================
# Driver
# ============================================================================

class HeaderDriver(uvm_driver):
    """Fills the harness header FIFO in bulk. The harness offers each entry
    after its gap and logs the cycle of every acceptance."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.clock = None
        self.harness = None
        self.queue = []
        self.pushed = []
        self.push_count = 0
        self.pushed_base = 0
        self.base = 0
        self.synced = 0
        self.records = []
        self.feeder = None
        self.started = Event()

    def connect_harness(self, harness):
        self.harness = harness

    def start(self):
        count = int(self.dut.hdr_accept_count.value)
        self.push_count = self.pushed_base = self.base = self.synced = count
        self.dut.hdr_push_count.value = count
        self.started.set()

    @property
    def accepted(self):
        return int(self.dut.hdr_accept_count.value) - self.base

    @property
    def end_count(self):
        return self.push_count + len(self.queue)

    @property
    def busy(self):
        return int(self.dut.hdr_accept_count.value) < self.end_count

    @property
    def log_accepted(self):
        self.sync()
        return self.records

    def after_reset(self):
        self.sync()
        self.base = self.synced
        self.records = []

    def sync(self):
        """Read the acceptance cycles logged since the last call."""
        count = int(self.dut.hdr_accept_count.value)
        depth = self.harness.log_depth
        if count - self.synced > depth:
            raise AssertionError(f"header log overrun: {count - self.synced} acceptances "
                                 f"unread, log holds {depth}")
        cycles = self.harness.hdr_cycles
        for number in range(self.synced, count):
            header = self.pushed[number - self.pushed_base]
            cycle = self.harness.cycle(int(cycles[number % depth].value))
            accepted = Accepted(number - self.base, header, cycle)
            self.records.append(accepted)
            self.ap.write(accepted)
        if count > self.synced:
            del self.pushed[:count - self.pushed_base]
            self.pushed_base = self.synced = count

    # ------------------------------------------------------------------------
    # Filling the FIFO
    # ------------------------------------------------------------------------

    def fill(self):
        harness = self.harness
        depth = harness.hdr_depth
        room = depth - (self.push_count - int(self.dut.hdr_accept_count.value))
        if room <= 0 or not self.queue:
            return
        batch, self.queue = self.queue[:room], self.queue[room:]
        entries = harness.hdr_entries
        for header, gap in batch:
            entries[self.push_count % depth].value = harness.entry(header, gap)
            self.pushed.append(header)
            self.push_count += 1
        self.dut.hdr_push_count.value = self.push_count

    async def feed(self):
        # Top the FIFO up each time half of it has drained
        while self.queue:
            await self.harness.accepts.wait(self.push_count - self.harness.hdr_depth // 2)
            self.sync()
            self.fill()

    async def send(self, header_list, gaps):
        """Queue headers and return when the last one was accepted."""
        self.queue.extend(zip(header_list, gaps))
        end = self.end_count
        self.fill()
        if self.queue and (self.feeder is None or self.feeder.done()):
            self.feeder = cocotb.start_soon(self.feed())
        await self.harness.accepts.wait(end)

    async def run_phase(self):
        cocotb.start_soon(self.watch_log())
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.send([item.header], [item.gap])
            self.seq_item_port.item_done()

    async def watch_log(self):
        # Read the acceptance log each time half of it has filled
        harness = self.harness
        await self.started.wait()
        while True:
            await harness.accepts.wait(self.synced + harness.log_depth // 2)
            self.sync()


# ============================================================================
# Monitor
# ============================================================================

class ResultMonitor(uvm_monitor):
    """Reads the harness result log. tready is drawn in the harness from a
    seeded generator, low with the chance stall_chance."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.clock = None
        self.harness = None
        self.started = Event()
        self._stall_chance = 0.0
        self.base = 0
        self.synced = 0
        self.records = []
        self.drainer = None

    def connect_harness(self, harness, seed_name):
        self.harness = harness
        self.seed_name = seed_name

    def start(self):
        self.dut.stall_seed.value = zlib.crc32(self.seed_name.encode())
        self.started.set()
        self.stall_chance = self._stall_chance
        self.base = self.synced = int(self.dut.res_count.value)

    @property
    def stall_chance(self):
        return self._stall_chance

    @stall_chance.setter
    def stall_chance(self, chance):
        self._stall_chance = chance
        if self.started.is_set():
            self.dut.stall_threshold.value = min(STALL_SCALE, max(0, round(chance * STALL_SCALE)))

    @property
    def stalled_cycles(self):
        return int(self.dut.stall_cycle_count.value)

    @property
    def count(self):
        return int(self.dut.res_count.value) - self.base

    @property
    def observed(self):
        self.sync()
        return self.records

    def after_reset(self):
        self.sync()
        self.base = self.synced
        self.records = []

    def sync(self):
        count = int(self.dut.res_count.value)
        depth = self.harness.log_depth
        if count - self.synced > depth:
            raise AssertionError(f"result log overrun: {count - self.synced} results "
                                 f"unread, log holds {depth}")
        mask = (1 << self.harness.result_w) - 1
        log = self.harness.res_log
        for number in range(self.synced, count):
            word = int(log[number % depth].value)
            observed = Observed(number - self.base, word & mask,
                                self.harness.cycle(word >> self.harness.result_w))
            self.records.append(observed)
            self.ap.write(observed)
        self.synced = count

    async def run_phase(self):
        # Read the log whenever half of it has filled
        harness = self.harness
        await self.started.wait()
        while True:
            await harness.results.wait(self.synced + harness.log_depth // 2)
            self.sync()

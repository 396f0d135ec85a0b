# ============================================================================
# test_host_regs.py : register block and queue tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.task import Task
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import host_model as hm
from host_model import ErrorReport, HostModel

NUM_TILES = 12
ERR_SOURCES = NUM_TILES + 7
ERR_SRC_QUEUE = NUM_TILES + 6
ERR_REPORT_W = 58
TILE_COUNT_MAX = 255
UNIT_COUNT_MAX = 63
TBL_CHUNK_BOTH = 14
CPL_W = 256
WATCHDOG_CYCLES = 2000
# doc/interface.rst section 5: cycle 0 begins at the edge that releases the
# logic and the AXI4-Lite ready outputs rise in cycle 1, so an access offered
# at the release has its handshake in cycle 1
READY_CYCLE = 1

REGISTERS = [hm.ID, hm.CONFIG, hm.VERSION, hm.STATUS, hm.EPOCH, hm.QUEUE_LEVEL, hm.HDR_SEQ,
             hm.IRQ_STATUS, hm.IRQ_MASK, hm.IRQ_CLEAR, hm.ERR_CORR_LOG,
             hm.ERR_UNCORR_LOG, hm.ERR_COUNTS, hm.ERR_INJECT, hm.STAT_TRUNC,
             hm.STAT_NONIP, hm.SCRUB_CONTROL, hm.SCRUB_GUARD, hm.SCRUB_PASSES,
             hm.SCRUB_ERRORS, hm.CMD_PUSH, hm.CPL_POP]
UNLISTED = [0x00C, 0x02C, 0x03C, 0x044, 0x058, 0x088, 0x0FC, 0x1A0, 0x200, 0xFFC]


def random_words(rng, count):
    return [rng.getrandbits(32) for _ in range(count)]


async def awaited(work):
    return await work


async def bounded(dut, work, what, cycles=WATCHDOG_CYCLES):
    """Await a coroutine, task or trigger for at most a number of clock cycles."""
    task = work if isinstance(work, Task) else cocotb.start_soon(awaited(work))
    if not task.done():
        await First(task.complete, ClockCycles(dut.clk, cycles))
    if not task.done():
        task.cancel()
        raise AssertionError(f"watchdog: {what} not done within {cycles} cycles")
    return task.result()


def report_vector(reports):
    """Every source in the tile report layout, which names an error of each
    kind. The harness gives the other units the corrected one."""
    value = 0
    for report in reports:
        limit = TILE_COUNT_MAX if report.source < NUM_TILES else UNIT_COUNT_MAX
        assert report.corrected_count <= limit and report.uncorrectable_count <= limit
        if report.source >= NUM_TILES:
            assert (report.uncorr_table, report.uncorr_address) == (report.table, report.address)
        field = (report.corrected_count << 50 | report.uncorrectable_count << 42
                 | int(report.correctable) << 41 | int(report.uncorrectable) << 40
                 | (report.table & 0xF) << 36 | (report.address & 0xFFFF) << 20
                 | (report.uncorr_table & 0xF) << 16 | (report.uncorr_address & 0xFFFF))
        value |= field << (ERR_REPORT_W * report.source)
    return value


class Bench:

    def __init__(self, dut, master=True):
        self.dut = dut
        self.model = HostModel(num_tiles=NUM_TILES, tcam_entries=64)
        self.rng = random.Random(int(cocotb.RANDOM_SEED))
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.axil = None
        if master:
            self.attach_master()
        else:
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
            dut.s_axil_arvalid.value = 0
            dut.s_axil_bready.value = 1
            dut.s_axil_rready.value = 1
        self.idle_inputs()

    def attach_master(self):
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk,
                                  self.dut.rst_n, reset_active_level=False)
        self.axil.write_if.log.setLevel("WARNING")
        self.axil.read_if.log.setLevel("WARNING")

    def idle_inputs(self):
        dut = self.dut
        dut.engine_queue_cmd_pop.value = 0
        dut.engine_queue_cpl_push.value = 0
        dut.engine_queue_cpl.value = 0
        dut.init_busy.value = int(self.model.init_busy)
        dut.engine_regs_busy.value = 0
        dut.epoch_regs_busy.value = 0
        dut.epoch_regs_active.value = 0
        dut.ingress_regs_hdr_seq.value = 0
        dut.extract_regs_trunc.value = 0
        dut.extract_regs_nonip.value = 0
        dut.action_regs_lookup_error.value = 0
        dut.other_regs_err.value = 0
        dut.other_regs_inject_done.value = 0
        dut.scrub_regs_pass_done.value = 0
        dut.scrub_regs_corrected.value = 0
        dut.scrub_regs_uncorrectable.value = 0
        dut.scrub_queue_req.value = 0

    async def reset(self, init_busy=True):
        self.dut.rst_n.value = 0
        self.model.init_busy = init_busy
        self.dut.init_busy.value = int(init_busy)
        await ClockCycles(self.dut.clk, 4)
        self.model.reset()
        self.dut.rst_n.value = 1
        await bounded(self.dut, RisingEdge(self.dut.rst_n_sync), "reset release")
        await ClockCycles(self.dut.clk, 2)

    async def settle(self, cycles=8):
        await ClockCycles(self.dut.clk, cycles)

    # ------------------------------------------------------------------------
    # Bus
    # ------------------------------------------------------------------------

    async def write(self, address, data, expect=None):
        response = await bounded(
            self.dut, self.axil.write(address, (data & hm.MASK32).to_bytes(4, "little")),
            f"write 0x{address:03x}")
        expected = self.model.write(address, data)
        got = int(response.resp)
        assert got == expected, f"write 0x{address:03x}: resp {got}, expected {expected}"
        if expect is not None:
            assert got == expect, f"write 0x{address:03x}: resp {got}, test expected {expect}"
        return got

    async def write_bytes(self, address, data):
        """Write len(data) bytes from address, so the strobes cover just them."""
        response = await bounded(self.dut, self.axil.write(address, data),
                                 f"write 0x{address:03x}")
        word = address & ~3
        shift = address & 3
        strobe = ((1 << len(data)) - 1) << shift
        value = int.from_bytes(data, "little") << (8 * shift)
        expected = self.model.write(word, value, strobe)
        assert int(response.resp) == expected

    async def read(self, address):
        response = await bounded(self.dut, self.axil.read(address, 4), f"read 0x{address:03x}")
        assert int(response.resp) == hm.OKAY, f"read 0x{address:03x}: resp {response.resp}"
        return int.from_bytes(response.data, "little")

    async def check(self, address, note=""):
        got = await self.read(address)
        expected = self.model.read(address)
        assert got == expected, \
            f"read 0x{address:03x} {note}: got 0x{got:08x}, expected 0x{expected:08x}"
        return got

    async def check_all(self, note=""):
        for address in REGISTERS + UNLISTED:
            await self.check(address, note)
        for word in range(hm.STAGING_WORDS):
            await self.check(hm.STAGING + 4 * word, note)
        for word in range(hm.COMPLETION_WORDS):
            await self.check(hm.COMPLETION + 4 * word, note)
        await FallingEdge(self.dut.clk)
        assert int(self.dut.irq.value) == int(self.model.irq()), note

    async def stage(self, words):
        for index, word in enumerate(words):
            await self.write(hm.STAGING + 4 * index, word)

    # ------------------------------------------------------------------------
    # Engine side, driven and sampled on falling edges
    # ------------------------------------------------------------------------

    async def engine_pop(self, timeout=WATCHDOG_CYCLES):
        dut = self.dut
        for _ in range(timeout):
            await FallingEdge(dut.clk)
            if int(dut.queue_engine_cmd_valid.value):
                image = int(dut.queue_engine_cmd.value)
                uncorrectable = int(dut.queue_engine_cmd_uncorrectable.value)
                dut.engine_queue_cmd_pop.value = 1
                await FallingEdge(dut.clk)
                dut.engine_queue_cmd_pop.value = 0
                return hm.int_to_words(image, hm.STAGING_WORDS), uncorrectable
        raise AssertionError("watchdog: no command at the queue head")

    async def engine_push(self, words):
        dut = self.dut
        await FallingEdge(dut.clk)
        assert not int(dut.queue_engine_cpl_full.value), "completion queue full"
        dut.engine_queue_cpl.value = hm.words_to_int(words)
        dut.engine_queue_cpl_push.value = 1
        await FallingEdge(dut.clk)
        dut.engine_queue_cpl_push.value = 0
        self.model.engine_push(words)

    async def pulse_errors(self, reports, lookup_error=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.other_regs_err.value = report_vector(reports)
        dut.action_regs_lookup_error.value = int(lookup_error)
        await FallingEdge(dut.clk)
        dut.other_regs_err.value = 0
        dut.action_regs_lookup_error.value = 0
        self.model.error_cycle(reports)
        if lookup_error:
            self.model.lookup_error()

    async def hold_errors(self, reports, cycles):
        """Hold the same reports on the error inputs for a run of cycles, for
        the counts to saturate. The model takes cycles + 1 of them."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.other_regs_err.value = report_vector(reports)
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.other_regs_err.value = 0
        for _ in range(cycles + 1):
            self.model.error_cycle(reports)
        await self.settle()


    async def scrub(self, table, address, cycles=200):
        """Hold one scrub request until the queue answers, return its counts."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.scrub_queue_req.value = 1 << 20 | (table & 0xF) << 16 | (address & 0xFFFF)
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            response = int(dut.queue_scrub_rsp.value)
            if response >> 12 & 1:
                await FallingEdge(dut.clk)
                dut.scrub_queue_req.value = 0
                return response >> 6 & 0x3F, response & 0x3F
        raise AssertionError(f"watchdog: scrub of table {table} word {address} not answered")


async def start(dut, init_busy=True):
    bench = Bench(dut)
    await bench.reset(init_busy=init_busy)
    return bench


async def pop_flipped_command(bench, clean, image, single, address, note):
    """Pop the clean commands pushed ahead of a command pushed with an
    injected flip at the given queue address, then that command: a single
    flip comes back corrected, a double one flagged. The queue's report goes
    to the model and the block is given time to log it."""
    model = bench.model
    for expected in clean:
        model.engine_pop()
        words, uncorrectable = await bench.engine_pop()
        assert words == hm.stored_command(expected) and not uncorrectable
    model.engine_pop()
    words, uncorrectable = await bench.engine_pop()
    if single:
        assert not uncorrectable and words == hm.stored_command(image), \
            f"single flip not corrected, {note}"
    else:
        assert uncorrectable, f"double flip not flagged, {note}"
    model.error_cycle([ErrorReport(ERR_SRC_QUEUE, correctable=single, uncorrectable=not single,
                                   table=hm.TBL_CMD_QUEUE, address=address)])
    await bench.settle()


# ============================================================================
# Reset values and decode
# ============================================================================

@cocotb.test()
async def test_reset_values(dut):
    bench = await start(dut)
    await bench.check_all("after reset")
    assert await bench.read(hm.STATUS) == 0x1
    assert await bench.read(hm.VERSION) == 0x00010000

    # Read-only and unlisted writes are ignored with OKAY
    for address in [hm.ID, hm.CONFIG, hm.VERSION, hm.STATUS, hm.EPOCH, hm.QUEUE_LEVEL, hm.HDR_SEQ,
                    hm.IRQ_STATUS, hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG] + UNLISTED \
            + [hm.COMPLETION + 4 * word for word in range(hm.COMPLETION_WORDS)]:
        await bench.write(address, 0xFFFFFFFF, expect=hm.OKAY)
    await bench.check_all("after ignored writes")

    # Live status inputs
    dut.engine_regs_busy.value = 1
    dut.epoch_regs_busy.value = 1
    dut.epoch_regs_active.value = 0xA5
    dut.ingress_regs_hdr_seq.value = 0xDEADBEEF
    bench.model.engine_busy = True
    bench.model.epoch_busy = True
    bench.model.epoch = 0xA5
    bench.model.hdr_seq = 0xDEADBEEF
    for address in [hm.STATUS, hm.EPOCH, hm.HDR_SEQ]:
        await bench.check(address, "status inputs")


# ============================================================================
# Staging window
# ============================================================================

@cocotb.test()
async def test_staging_strobes(dut):
    bench = await start(dut)
    rng = bench.rng
    await bench.stage(random_words(rng, hm.STAGING_WORDS))

    # Byte and half-word writes only touch their lanes
    for _ in range(80):
        word = rng.randrange(hm.STAGING_WORDS)
        length = rng.choice([1, 2])
        offset = rng.randrange(0, 5 - length, length)
        data = bytes(rng.getrandbits(8) for _ in range(length))
        await bench.write_bytes(hm.STAGING + 4 * word + offset, data)
    for word in range(hm.STAGING_WORDS):
        await bench.check(hm.STAGING + 4 * word, "after strobed writes")

    # IRQ_MASK honours strobes, byte lanes above 0 hold nothing
    await bench.write_bytes(hm.IRQ_MASK + 1, b"\x1f")
    await bench.check(hm.IRQ_MASK, "mask, upper lane")
    await bench.write_bytes(hm.IRQ_MASK, b"\x15")
    await bench.check(hm.IRQ_MASK, "mask, lane 0")

    # The image reaching the engine is the staged one, and staging survives
    await bench.write(hm.CMD_PUSH, 0)
    words, uncorrectable = await bench.engine_pop()
    expected = bench.model.engine_pop()
    assert not uncorrectable
    assert words == expected, "pushed image differs from staging"
    for word in range(hm.STAGING_WORDS):
        await bench.check(hm.STAGING + 4 * word, "after push")


# ============================================================================
# Command queue
# ============================================================================

@cocotb.test()
async def test_push_pop_order(dut):
    bench = await start(dut)
    rng = bench.rng
    popped = []

    async def engine():
        for _ in range(40):
            await ClockCycles(dut.clk, rng.randrange(0, 12))
            words, uncorrectable = await bench.engine_pop()
            assert not uncorrectable
            popped.append(words)

    engine_task = cocotb.start_soon(engine())
    pushed = []
    for _ in range(40):
        for _ in range(rng.randrange(1, 4)):
            await bench.write(hm.STAGING + 4 * rng.randrange(hm.STAGING_WORDS), rng.getrandbits(32))
        await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
        pushed.append(hm.stored_command(bench.model.staging))
    await engine_task
    bench.model.cmd_queue.clear()
    assert popped == pushed, "command order or content differs"
    await bench.check(hm.QUEUE_LEVEL, "drained")


@cocotb.test()
async def test_full_queue_overflow(dut):
    bench = await start(dut)
    rng = bench.rng
    images = []
    for index in range(hm.QUEUE_DEPTH):
        await bench.write(hm.STAGING, index)
        await bench.write(hm.STAGING + 4 * 31, rng.getrandbits(32))
        await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
        images.append(hm.stored_command(bench.model.staging))
    await bench.check(hm.QUEUE_LEVEL, "full")

    # Push into a full queue
    await bench.write(hm.IRQ_MASK, 1 << hm.IRQ_CMD_OVERFLOW)
    await bench.write(hm.CMD_PUSH, 0, expect=hm.SLVERR)
    await bench.settle()
    await bench.check(hm.IRQ_STATUS, "overflow")
    await bench.check(hm.STATUS, "overflow")
    await bench.check(hm.QUEUE_LEVEL, "full after refusal")
    assert int(dut.irq.value) == 1

    # Room again, but the sticky overflow still refuses every push
    words, _ = await bench.engine_pop()
    assert words == bench.model.engine_pop() == images[0]
    for _ in range(3):
        await bench.write(hm.STAGING, 0x7)
        await bench.write(hm.CMD_PUSH, 0, expect=hm.SLVERR)
    await bench.check(hm.QUEUE_LEVEL, "sticky overflow")

    # Clearing the cause lets pushes in again
    await bench.write(hm.IRQ_CLEAR, 1 << hm.IRQ_CMD_OVERFLOW)
    await bench.settle()
    await bench.check(hm.IRQ_STATUS, "cleared")
    assert int(dut.irq.value) == 0
    await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
    await bench.check(hm.QUEUE_LEVEL, "after clear")

    # Drain in order
    for expected in images[1:] + [bench.model.cmd_queue[-1]]:
        words, _ = await bench.engine_pop()
        assert words == expected
        bench.model.engine_pop()
    await bench.check(hm.QUEUE_LEVEL, "drained")


# ============================================================================
# Completion queue
# ============================================================================

@cocotb.test()
async def test_pop_empty(dut):
    bench = await start(dut)
    await bench.write(hm.CPL_POP, 0, expect=hm.SLVERR)
    await bench.settle()
    await bench.check_all("after empty pop")


@cocotb.test()
async def test_completion_window(dut):
    bench = await start(dut)
    rng = bench.rng
    await bench.write(hm.IRQ_MASK, 1 << hm.IRQ_COMPLETION)
    for word in range(hm.COMPLETION_WORDS):
        await bench.check(hm.COMPLETION + 4 * word, "empty")

    # Fill to the top, the engine sees full
    for _ in range(hm.QUEUE_DEPTH):
        await bench.engine_push(random_words(bench.rng, hm.COMPLETION_WORDS))
    await FallingEdge(dut.clk)
    assert int(dut.queue_engine_cpl_full.value) == 1
    await bench.settle()
    await bench.check(hm.QUEUE_LEVEL, "completion queue full")
    await bench.check(hm.IRQ_STATUS, "completion pending")
    assert int(dut.irq.value) == 1

    # IRQ_CLEAR does not clear the level cause
    await bench.write(hm.IRQ_CLEAR, 0x1F)
    await bench.settle()
    await bench.check(hm.IRQ_STATUS, "completion after clear")

    # Pop everything, reading the window before each pop
    while bench.model.cpl_queue:
        for word in rng.sample(range(hm.COMPLETION_WORDS), 3):
            await bench.check(hm.COMPLETION + 4 * word, "head")
        await bench.write(hm.CPL_POP, 0, expect=hm.OKAY)
        if rng.random() < 0.3:
            await bench.engine_push(random_words(rng, hm.COMPLETION_WORDS))
        if len(bench.model.cpl_queue) % 16 == 0:
            await bench.check(hm.QUEUE_LEVEL, "level")
    await bench.settle()
    for word in range(hm.COMPLETION_WORDS):
        await bench.check(hm.COMPLETION + 4 * word, "drained")
    await bench.check(hm.IRQ_STATUS, "drained")
    assert int(dut.irq.value) == 0
    await bench.write(hm.CPL_POP, 0, expect=hm.SLVERR)


# ============================================================================
# Interrupts
# ============================================================================

@cocotb.test()
async def test_interrupt_causes(dut):
    bench = await start(dut)
    model = bench.model

    async def check_irq(note):
        await bench.settle()
        await bench.check(hm.IRQ_STATUS, note)
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == int(model.irq()), f"irq pin, {note}"

    # Initialization end
    await check_irq("init busy")
    dut.init_busy.value = 0
    model.set_init_busy(False)
    await check_irq("init done, masked")
    await bench.write(hm.IRQ_MASK, 1 << hm.IRQ_INIT_DONE)
    await check_irq("init done, enabled")
    await bench.write(hm.IRQ_CLEAR, 1 << hm.IRQ_INIT_DONE)
    await check_irq("init done cleared")

    # Error causes, one at a time, each against its own mask bit
    await bench.write(hm.IRQ_MASK, 1 << hm.IRQ_CORRECTABLE)
    await bench.pulse_errors([ErrorReport(3, correctable=True, table=2, address=0x55)])
    await check_irq("correctable")
    await bench.pulse_errors([ErrorReport(5, uncorrectable=True, table=4, address=0x66)])
    await check_irq("uncorrectable, masked")
    await bench.write(hm.IRQ_MASK, 1 << hm.IRQ_UNCORRECTABLE)
    await check_irq("uncorrectable, enabled")
    await bench.write(hm.IRQ_CLEAR, 0x1F)
    await check_irq("all cleared")

    # An error result alone raises UNCORRECTABLE
    await bench.pulse_errors([], lookup_error=True)
    await check_irq("lookup error")
    await bench.write(hm.IRQ_CLEAR, 1 << hm.IRQ_UNCORRECTABLE)
    await check_irq("lookup error cleared")

    # Writing IRQ_STATUS has no effect
    await bench.pulse_errors([ErrorReport(0, correctable=True)])
    await bench.write(hm.IRQ_STATUS, 0)
    await bench.write(hm.IRQ_MASK, 0x1F)
    await check_irq("status is read-only")

    # A second falling edge of init_busy raises INIT_DONE again
    dut.init_busy.value = 1
    model.set_init_busy(True)
    await check_irq("busy again")
    dut.init_busy.value = 0
    model.set_init_busy(False)
    await check_irq("second init done")


# ============================================================================
# Error logs and counters
# ============================================================================

@cocotb.test()
async def test_error_logs_counts(dut):
    bench = await start(dut)
    rng = bench.rng
    sources = [s for s in range(ERR_SOURCES) if s != ERR_SRC_QUEUE]

    for _ in range(30):
        reports = []
        for source in rng.sample(sources, rng.randrange(1, 6)):
            kind = rng.randrange(3)
            reports.append(ErrorReport(source, correctable=kind != 1, uncorrectable=kind != 0,
                                       table=rng.randrange(12), address=rng.getrandbits(16)))
        await bench.pulse_errors(reports)
        if rng.random() < 0.3:
            await bench.settle()
            for address in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS, hm.IRQ_STATUS]:
                await bench.check(address, "error burst")
    await bench.settle()
    for address in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS]:
        await bench.check(address, "after bursts")

    # Any write clears both counts, logs stay
    await bench.write(hm.ERR_COUNTS, 0x12345678)
    await bench.settle()
    for address in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS]:
        await bench.check(address, "after count clear")

    # Every source reports every cycle until the corrected count saturates
    all_sources = [ErrorReport(s, correctable=True, table=1, address=s) for s in sources]
    await bench.hold_errors(all_sources, 0xFFFF // len(all_sources) + 20)
    await bench.check(hm.ERR_COUNTS, "saturated")
    await bench.check(hm.ERR_CORR_LOG, "saturated")

    # Header statistics count pulses and clear on write
    for _ in range(25):
        trunc = rng.random() < 0.5
        nonip = rng.random() < 0.5
        await FallingEdge(dut.clk)
        dut.extract_regs_trunc.value = int(trunc)
        dut.extract_regs_nonip.value = int(nonip)
        bench.model.header_stat(trunc, nonip)
    await FallingEdge(dut.clk)
    dut.extract_regs_trunc.value = 0
    dut.extract_regs_nonip.value = 0
    await bench.settle()
    await bench.check(hm.STAT_TRUNC, "trunc")
    await bench.check(hm.STAT_NONIP, "nonip")
    await bench.write(hm.STAT_TRUNC, 1)
    await bench.check(hm.STAT_TRUNC, "trunc cleared")
    await bench.check(hm.STAT_NONIP, "nonip kept")
    await bench.write(hm.STAT_NONIP, 0)
    await bench.check(hm.STAT_NONIP, "nonip cleared")


# ============================================================================
# Error injection
# ============================================================================

@cocotb.test()
async def test_error_injection(dut):
    bench = await start(dut)
    rng = bench.rng
    model = bench.model
    push_count = 0

    async def push_command(words):
        nonlocal push_count
        await bench.stage(words)
        await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
        address = push_count % hm.QUEUE_DEPTH
        push_count += 1
        return address

    # The request reaches the units as written, tile field included
    await bench.write(hm.ERR_INJECT, 0x00A5_0B01 | (hm.TBL_CMD_QUEUE << 4))
    await bench.check(hm.ERR_INJECT, "armed")
    await FallingEdge(dut.clk)
    inject = int(dut.regs_unit_inject.value)
    assert inject == (1 << 16 | hm.TBL_CMD_QUEUE << 12 | 0xB << 8 | 0xA5), hex(inject)

    # BOTH_COPIES reads back as written and turns a chunk-table request into
    # the code for both copies. Other tables pass unchanged.
    for table, sent in [(hm.TBL_CHUNK_L, TBL_CHUNK_BOTH), (hm.TBL_CHUNK_E, TBL_CHUNK_BOTH),
                        (hm.TBL_CMD_QUEUE, hm.TBL_CMD_QUEUE)]:
        await bench.write(hm.ERR_INJECT, 0x0033_0207 | table << 4)
        await bench.check(hm.ERR_INJECT, "both copies armed")
        await FallingEdge(dut.clk)
        inject = int(dut.regs_unit_inject.value)
        assert inject == (1 << 17 | 1 << 16 | sent << 12 | 0x2 << 8 | 0x33), hex(inject)
    await bench.write(hm.ERR_INJECT, 0x00A5_0B01 | (hm.TBL_CMD_QUEUE << 4))

    # Another unit's done pulse disarms it
    await FallingEdge(dut.clk)
    dut.other_regs_inject_done.value = 1 << 4
    await FallingEdge(dut.clk)
    dut.other_regs_inject_done.value = 0
    model.inject_done()
    await bench.check(hm.ERR_INJECT, "disarmed by another unit")

    # A flipped check bit is corrected, two are flagged, both are logged. A
    # word pushed behind two others goes through the RAM, otherwise it is
    # copied straight to the head.
    for flip_mask, ahead in [(0x04, 0), (0x81, 0), (0x40, 2), (0x06, 2)]:
        single = bin(flip_mask).count("1") == 1
        clean = [random_words(rng, hm.STAGING_WORDS) for _ in range(ahead)]
        for image in clean:
            await push_command(image)
        await bench.write(hm.ERR_INJECT, 1 | hm.TBL_CMD_QUEUE << 4 | flip_mask << 16)
        image = random_words(rng, hm.STAGING_WORDS)
        address = await push_command(image)
        await bench.check(hm.ERR_INJECT, "disarmed by the push")
        note = f"command queue, mask 0x{flip_mask:02x}, {ahead} ahead"
        await pop_flipped_command(bench, clean, image, single, address, note)
        for register in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS, hm.IRQ_STATUS]:
            await bench.check(register, note)

        # The next word is clean again
        image = random_words(rng, hm.STAGING_WORDS)
        await push_command(image)
        model.engine_pop()
        words, uncorrectable = await bench.engine_pop()
        assert words == hm.stored_command(image) and not uncorrectable

    # Completion queue, addressed by its own write position
    await bench.write(hm.IRQ_CLEAR, 0x1F)
    cpl_count = 0
    for flip_mask, ahead in [(0x10, 0), (0x03, 0), (0x01, 2), (0x90, 2)]:
        single = bin(flip_mask).count("1") == 1
        for _ in range(ahead):
            await bench.engine_push(random_words(rng, hm.COMPLETION_WORDS))
            cpl_count += 1
        await bench.write(hm.ERR_INJECT, 1 | hm.TBL_CPL_QUEUE << 4 | flip_mask << 16)
        await bench.engine_push(random_words(rng, hm.COMPLETION_WORDS))
        address = cpl_count % hm.QUEUE_DEPTH
        cpl_count += 1
        await bench.check(hm.ERR_INJECT, "completion armed cleared")
        for _ in range(ahead):
            await bench.write(hm.CPL_POP, 0, expect=hm.OKAY)
        await bench.settle()
        if single:
            for word in range(hm.COMPLETION_WORDS):
                await bench.check(hm.COMPLETION + 4 * word, "corrected completion")
        await bench.write(hm.CPL_POP, 0, expect=hm.OKAY)
        model.error_cycle([ErrorReport(ERR_SRC_QUEUE, correctable=single, uncorrectable=not single,
                                       table=hm.TBL_CPL_QUEUE, address=address)])
        await bench.settle()
        for register in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS, hm.IRQ_STATUS]:
            await bench.check(register, f"completion queue, mask 0x{flip_mask:02x}, {ahead} ahead")

    # A request for another table leaves the queues alone
    await bench.write(hm.ERR_INJECT, 1 | 5 << 4 | 0x03 << 16)
    image = random_words(rng, hm.STAGING_WORDS)
    await push_command(image)
    model.engine_pop()
    words, uncorrectable = await bench.engine_pop()
    assert words == hm.stored_command(image) and not uncorrectable
    await bench.check(hm.ERR_INJECT, "other table stays armed")


# ============================================================================
# Same-cycle requests
# ============================================================================

async def write_and_read(bench, write_address, write_data, read_address):
    """Start a write and a read together and check that the block took the
    address and data of both in one cycle, so they are handled in the same
    cycle."""
    dut = bench.dut
    handshakes = []

    async def watch():
        for cycle in range(WATCHDOG_CYCLES):
            await RisingEdge(dut.clk)
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                handshakes.append(("aw", cycle))
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                handshakes.append(("w", cycle))
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                handshakes.append(("ar", cycle))
            if len(handshakes) == 3:
                return

    watcher = cocotb.start_soon(watch())
    await RisingEdge(dut.clk)
    write_event = bench.axil.init_write(write_address, write_data.to_bytes(4, "little"))
    read_event = bench.axil.init_read(read_address, 4)
    await bounded(dut, write_event.wait(), "same-cycle write")
    await bounded(dut, read_event.wait(), "same-cycle read")
    await watcher
    cycles = {name: cycle for name, cycle in handshakes}
    assert len(cycles) == 3 and len(set(cycles.values())) == 1, \
        f"write and read not taken in one cycle: {handshakes}"
    return int(write_event.data.resp), int.from_bytes(read_event.data.data, "little")


@cocotb.test()
async def test_same_cycle_write_read(dut):
    bench = await start(dut)
    model = bench.model

    # The read returns the value before the write
    await bench.write(hm.IRQ_MASK, 0x03)
    before = model.read(hm.IRQ_MASK)
    bresp, rdata = await write_and_read(bench, hm.IRQ_MASK, 0x1C, hm.IRQ_MASK)
    model.write(hm.IRQ_MASK, 0x1C)
    assert bresp == hm.OKAY and rdata == before, f"mask read 0x{rdata:x}"
    await bench.check(hm.IRQ_MASK, "after same-cycle write")

    await bench.write(hm.STAGING + 8, 0x11111111)
    before = model.read(hm.STAGING + 8)
    bresp, rdata = await write_and_read(bench, hm.STAGING + 8, 0x22222222, hm.STAGING + 8)
    model.write(hm.STAGING + 8, 0x22222222)
    assert rdata == before
    await bench.check(hm.STAGING + 8, "after same-cycle write")

    # A COMPLETION read and a pop in one cycle return the record before the pop
    for _ in range(2):
        await bench.engine_push(random_words(bench.rng, hm.COMPLETION_WORDS))
    await bench.settle()
    before = model.read(hm.COMPLETION + 4)
    bresp, rdata = await write_and_read(bench, hm.CPL_POP, 0, hm.COMPLETION + 4)
    assert model.write(hm.CPL_POP, 0) == bresp == hm.OKAY
    assert rdata == before
    await bench.check(hm.COMPLETION + 4, "next record")


# ============================================================================
# Reset
# ============================================================================

async def offer_through_release(bench, requests, response, what):
    """Hold one AXI4-Lite request on the bus through a reset and up to its
    handshake. requests maps each request channel ("aw", "w", "ar") to the
    payload it drives, {"addr": ...} or {"data": ..., "strb": ...}, and
    response names the channel that answers ("b" or "r"). Returns the cycle
    after the release in which the request was taken (0 for the cycle of
    the release) and, for a read, the read data. The response must be
    OKAY."""
    dut = bench.dut

    def port(channel, name):
        return getattr(dut, f"s_axil_{channel}{name}")

    response_valid = port(response, "valid")
    dut.rst_n.value = 0
    dut.init_busy.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    for channel, payload in requests.items():
        for name, value in payload.items():
            port(channel, name).value = value
        port(channel, "valid").value = 1
    port(response, "ready").value = 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.model.reset()

    # Sampled mid-cycle, so a handshake seen here completes at the next edge
    taken = None
    released = None
    for cycle in range(20):
        await FallingEdge(dut.clk)
        if not int(dut.rst_n_sync.value):
            for channel in requests:
                assert not int(port(channel, "ready").value), \
                    f"{what}: {channel}ready before the release"
            assert not int(response_valid.value), f"{what}: response before the release"
            continue
        released = cycle if released is None else released
        if all(int(port(channel, "ready").value) for channel in requests):
            taken = cycle - released
            break
    assert taken is not None, f"{what} not taken after the release"
    await FallingEdge(dut.clk)
    for channel in requests:
        port(channel, "valid").value = 0
    for _ in range(WATCHDOG_CYCLES):
        if int(response_valid.value):
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError(f"watchdog: no response to {what}")
    assert int(port(response, "resp").value) == hm.OKAY, f"{what}: resp not OKAY"
    data = int(dut.s_axil_rdata.value) if response == "r" else None
    await FallingEdge(dut.clk)
    return taken, data


async def read_through_release(bench, address):
    """Hold a read of one register on the bus through a reset. Returns the
    cycle after the release in which the address was taken and the read
    data."""
    return await offer_through_release(bench, {"ar": {"addr": address}}, "r",
                                       f"read of 0x{address:03x}")


@cocotb.test()
async def test_push_first_cycle_after_reset(dut):
    """A write waiting at the release has its handshake in cycle 1 after it,
    and a push straight after it is queued during initialization."""
    bench = Bench(dut, master=False)
    taken, _ = await offer_through_release(
        bench, {"aw": {"addr": hm.STAGING}, "w": {"data": 0x00010007, "strb": 0xF}}, "b",
        "write of STAGING")
    assert bench.model.write(hm.STAGING, 0x00010007) == hm.OKAY
    dut._log.info("first write taken in cycle %d after the release", taken)
    assert taken == READY_CYCLE, f"write waiting at the release taken in cycle {taken} " \
                                 f"after it, expected cycle {READY_CYCLE}"
    bench.attach_master()

    # Push straight away, while initialization is still running
    await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
    await bench.check(hm.QUEUE_LEVEL, "queued during init")
    await bench.check(hm.STATUS, "init busy")
    words, _ = await bench.engine_pop()
    assert words == bench.model.engine_pop()


@cocotb.test()
async def test_read_first_cycle_after_reset(dut):
    """VERSION and ID read with the address held through a reset, then
    writes to VERSION, which are ignored with OKAY."""
    bench = Bench(dut, master=False)
    for address in (hm.VERSION, hm.ID):
        taken, data = await read_through_release(bench, address)
        dut._log.info("read of 0x%03x taken in cycle %d after the release", address, taken)
        expected = bench.model.read(address)
        assert data == expected, \
            f"read 0x{address:03x} after the release: got 0x{data:08x}, expected 0x{expected:08x}"

    bench.attach_master()
    await bench.write(hm.VERSION, 0x0002FFFF, expect=hm.OKAY)
    await bench.write(hm.VERSION, 0, expect=hm.OKAY)
    await bench.check(hm.VERSION, "after ignored writes")
    await bench.check(hm.CONFIG, "beside VERSION")
    await bench.check(hm.STATUS, "beside VERSION")


@cocotb.test()
async def test_read_waiting_at_release(dut):
    """A read waiting at the release has its handshake in cycle 1 after it,
    where the ready outputs rise."""
    bench = Bench(dut, master=False)
    taken, data = await read_through_release(bench, hm.VERSION)
    assert data == hm.VERSION_VALUE, f"VERSION after the release: 0x{data:08x}"
    assert taken == READY_CYCLE, f"read waiting at the release taken in cycle {taken} " \
                                 f"after it, expected cycle {READY_CYCLE}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await start(dut)
    rng = bench.rng

    async def host_traffic():
        while True:
            await bench.axil.write(hm.STAGING + 4 * rng.randrange(32),
                                   rng.getrandbits(32).to_bytes(4, "little"))
            await bench.axil.write(hm.CMD_PUSH, bytes(4))

    async def engine_traffic():
        while True:
            await FallingEdge(dut.clk)
            dut.engine_queue_cpl.value = rng.getrandbits(CPL_W)
            dut.engine_queue_cpl_push.value = int(rng.random() < 0.3
                                                  and not int(dut.queue_engine_cpl_full.value))

    host_task = cocotb.start_soon(host_traffic())
    engine_task = cocotb.start_soon(engine_traffic())
    dut.other_regs_err.value = report_vector([ErrorReport(1, correctable=True, table=3)])
    await ClockCycles(dut.clk, rng.randrange(150, 250))
    await bench.read(hm.QUEUE_LEVEL)

    # Reset lands in the middle of bus and engine traffic
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    engine_task.cancel()
    host_task.cancel()
    bench.idle_inputs()
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        for ready in (dut.s_axil_awready, dut.s_axil_wready, dut.s_axil_arready):
            assert int(ready.value) == 0, "ready during reset"
        assert int(dut.s_axil_bvalid.value) == 0 and int(dut.s_axil_rvalid.value) == 0
    assert int(dut.queue_engine_cmd_valid.value) == 0
    assert int(dut.queue_regs_cmd_level.value) == 0
    assert int(dut.queue_regs_cpl_level.value) == 0
    assert int(dut.irq.value) == 0

    bench.model.reset()
    dut.rst_n.value = 1
    await bounded(dut, RisingEdge(dut.rst_n_sync), "reset release")
    await ClockCycles(dut.clk, 2)
    await bench.check_all("after mid-traffic reset")

    # The block works normally again
    image = random_words(rng, hm.STAGING_WORDS)
    await bench.stage(image)
    await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
    words, _ = await bench.engine_pop()
    assert words == bench.model.engine_pop() == hm.stored_command(image)
    await bench.engine_push(random_words(rng, hm.COMPLETION_WORDS))
    await bench.settle()
    for word in range(hm.COMPLETION_WORDS):
        await bench.check(hm.COMPLETION + 4 * word, "after reset")


# ============================================================================
# Queue stress
# ============================================================================

@cocotb.test()
async def test_queue_stress(dut):
    """Both queues near empty under busy traffic, so pushes land next to
    fetches from the RAM, then a burst deep into each queue."""
    bench = await start(dut)
    rng = bench.rng
    model = bench.model
    commands = 300
    completions = 300
    beside_fetch = 0
    last_word_arriving = 0

    async def watch_boundary():
        nonlocal beside_fetch, last_word_arriving
        queues = [dut.u_cmd_queue.g_queue[0], dut.u_cmd_queue.g_queue[1]]
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            for queue in queues:
                if int(queue.push.value) and int(queue.fetch_q.value):
                    beside_fetch += 1
                    if not int(queue.stored_q.value):
                        last_word_arriving += 1

    async def engine_pops():
        for _ in range(commands):
            await ClockCycles(dut.clk, rng.choice([0, 1, 2, 4, 8, 12]))
            words, uncorrectable = await bench.engine_pop()
            assert not uncorrectable
            assert words == model.engine_pop(), "command order or content differs"

    async def engine_pushes():
        for _ in range(completions):
            await ClockCycles(dut.clk, rng.choice([0, 0, 1, 3, 6]))
            for _ in range(WATCHDOG_CYCLES):
                if not int(dut.queue_engine_cpl_full.value):
                    break
                await FallingEdge(dut.clk)
            else:
                raise AssertionError("watchdog: completion queue stays full")
            await bench.engine_push(random_words(rng, hm.COMPLETION_WORDS))

    watcher = cocotb.start_soon(watch_boundary())
    pop_task = cocotb.start_soon(engine_pops())
    push_task = cocotb.start_soon(engine_pushes())

    # Host alternates command pushes and completion pops. The model sees a
    # push only after the block took it, so pushes stop short of full.
    pushed = 0
    popped = 0
    while pushed < commands or popped < completions:
        if pushed < commands and rng.random() < 0.6:
            await bench.write(hm.STAGING + 4 * rng.randrange(4), rng.getrandbits(32))
            if len(model.cmd_queue) < hm.QUEUE_DEPTH - 4:
                await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
                pushed += 1
        elif model.cpl_queue:
            await bench.check(hm.COMPLETION + 4 * rng.randrange(hm.COMPLETION_WORDS), "stress")
            await bench.write(hm.CPL_POP, 0, expect=hm.OKAY)
            popped += 1
        else:
            await ClockCycles(dut.clk, 2)
    await pop_task
    await push_task
    watcher.cancel()
    # The push that meets the last stored word is reached by
    # test_push_beside_fetch; random traffic rarely lines it up
    dut._log.info("push beside a fetch: %d cycles, of which %d as the last stored word "
                  "arrives", beside_fetch, last_word_arriving)
    assert beside_fetch > 0, "stress never pushed beside a fetch"
    await bench.settle()
    await bench.check(hm.QUEUE_LEVEL, "after stress")


@cocotb.test()
async def test_push_beside_fetch(dut):
    """A push lands in the cycle in which the last stored word arrives from
    the RAM, on both queues, and order is kept."""
    bench = await start(dut)
    rng = bench.rng
    model = bench.model
    regs = dut.u_regs
    queues = [dut.u_cmd_queue.g_queue[0], dut.u_cmd_queue.g_queue[1]]
    hits = [0, 0]

    async def watch_boundary():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            for index, queue in enumerate(queues):
                if (int(queue.push.value) and int(queue.fetch_q.value)
                        and not int(queue.stored_q.value)):
                    hits[index] += 1

    async def pop_before_push_fires():
        # Pop one cycle ahead of the cycle in which CMD_PUSH is applied
        while True:
            await FallingEdge(dut.clk)
            address_held = int(regs.write_addr_held_q.value)
            data_held = int(regs.write_data_held_q.value)
            address_taken = int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value)
            data_taken = int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value)
            address = (int(dut.s_axil_awaddr.value) if address_taken
                       else int(regs.write_addr_q.value) << 2)
            fires_next = (not (address_held and data_held)
                          and (address_held or address_taken) and (data_held or data_taken))
            if fires_next and address == hm.CMD_PUSH:
                image = hm.int_to_words(int(dut.queue_engine_cmd.value), hm.STAGING_WORDS)
                dut.engine_queue_cmd_pop.value = 1
                await FallingEdge(dut.clk)
                dut.engine_queue_cmd_pop.value = 0
                assert image == model.engine_pop()
                return

    async def push_after_pop():
        while True:
            await FallingEdge(dut.clk)
            if int(queues[1].pop.value):
                await FallingEdge(dut.clk)
                record = random_words(rng, hm.COMPLETION_WORDS)
                dut.engine_queue_cpl.value = hm.words_to_int(record)
                dut.engine_queue_cpl_push.value = 1
                await FallingEdge(dut.clk)
                dut.engine_queue_cpl_push.value = 0
                model.engine_push(record)
                return

    watcher = cocotb.start_soon(watch_boundary())

    # Command queue: two words at the head, one in the RAM
    for _ in range(3):
        await bench.stage(random_words(rng, 2))
        await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
    await bench.write(hm.STAGING, rng.getrandbits(32))
    helper = cocotb.start_soon(pop_before_push_fires())
    await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
    await bounded(dut, helper, "pop ahead of CMD_PUSH")
    while model.cmd_queue:
        words, _ = await bench.engine_pop()
        assert words == model.engine_pop(), "command order or content differs"

    # Completion queue, the same case from the engine side
    for _ in range(3):
        await bench.engine_push(random_words(rng, hm.COMPLETION_WORDS))
    await bench.settle()
    helper = cocotb.start_soon(push_after_pop())
    await bench.write(hm.CPL_POP, 0, expect=hm.OKAY)
    await bounded(dut, helper, "push after CPL_POP")
    while model.cpl_queue:
        await bench.settle(4)
        for word in range(hm.COMPLETION_WORDS):
            await bench.check(hm.COMPLETION + 4 * word, "after push beside fetch")
        await bench.write(hm.CPL_POP, 0, expect=hm.OKAY)

    watcher.cancel()
    assert hits == [1, 1], f"push beside fetch reached {hits} times"
    await bench.check(hm.QUEUE_LEVEL, "drained")


# ============================================================================
# Error counts
# ============================================================================

@cocotb.test()
async def test_error_counts_added(dut):
    """Every report adds its counts, also several errors of one unit and
    cycle, and both kinds from one unit at once."""
    bench = await start(dut)
    rng = bench.rng
    sources = [s for s in range(ERR_SOURCES) if s != ERR_SRC_QUEUE]

    for _ in range(40):
        reports = []
        for source in rng.sample(sources, rng.randrange(1, 8)):
            tile = source < NUM_TILES
            top = TILE_COUNT_MAX if tile else UNIT_COUNT_MAX
            corrected = rng.choice([0, 1, 2, rng.randrange(3, top + 1)])
            uncorrectable = rng.choice([0, 1, 3, rng.randrange(4, top + 1)])
            if corrected == 0 and uncorrectable == 0:
                corrected = 1
            table, address = rng.randrange(14), rng.getrandbits(16)
            if tile:
                uncorr_table, uncorr_address = rng.randrange(14), rng.getrandbits(16)
            else:
                uncorr_table, uncorr_address = table, address
            reports.append(ErrorReport(source, correctable=corrected > 0,
                                       uncorrectable=uncorrectable > 0,
                                       table=table, address=address,
                                       corrected_count=corrected,
                                       uncorrectable_count=uncorrectable,
                                       uncorr_table=uncorr_table,
                                       uncorr_address=uncorr_address))
        await bench.pulse_errors(reports)
        if rng.random() < 0.25:
            await bench.settle()
            for address in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS]:
                await bench.check(address, "counted burst")
    await bench.settle()
    for address in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS, hm.IRQ_STATUS]:
        await bench.check(address, "after counted bursts")

    # Largest counts from every source in one cycle, then saturation
    await bench.write(hm.ERR_COUNTS, 0)
    everything = [ErrorReport(s, correctable=True, uncorrectable=True, table=7, address=s,
                              corrected_count=TILE_COUNT_MAX if s < NUM_TILES else UNIT_COUNT_MAX,
                              uncorrectable_count=TILE_COUNT_MAX if s < NUM_TILES
                              else UNIT_COUNT_MAX)
                  for s in sources]
    await bench.pulse_errors(everything)
    await bench.settle()
    await bench.check(hm.ERR_COUNTS, "one cycle of largest counts")
    await bench.hold_errors(everything, 0xFFFF // (UNIT_COUNT_MAX * len(everything)) + 10)
    await bench.check(hm.ERR_COUNTS, "saturated by counts")


# ============================================================================
# Scrubber registers
# ============================================================================

@cocotb.test()
async def test_scrub_registers(dut):
    bench = await start(dut)
    rng = bench.rng
    model = bench.model
    for address in [hm.SCRUB_CONTROL, hm.SCRUB_GUARD, hm.SCRUB_PASSES, hm.SCRUB_ERRORS]:
        await bench.check(address, "after reset")

    # Control and guard reach the scrubber and the ingress as written
    for _ in range(8):
        control = rng.getrandbits(32)
        guard = rng.getrandbits(32)
        await bench.write(hm.SCRUB_CONTROL, control)
        await bench.write(hm.SCRUB_GUARD, guard)
        await bench.check(hm.SCRUB_CONTROL, "control")
        await bench.check(hm.SCRUB_GUARD, "guard")
        await FallingEdge(dut.clk)
        assert int(dut.regs_scrub_enable.value) == control & 1
        assert int(dut.regs_scrub_interval.value) == control >> 16
        assert int(dut.regs_ingress_scrub_guard.value) == guard & 0xFFFF

    # Passes and error counts follow the scrubber's pulses
    async def pulses(cycles, pass_rate, largest):
        for _ in range(cycles):
            pass_done = int(rng.random() < pass_rate)
            corrected = rng.randrange(largest + 1) if rng.random() < 0.4 else 0
            uncorrectable = rng.randrange(largest + 1) if rng.random() < 0.2 else 0
            await FallingEdge(dut.clk)
            dut.scrub_regs_pass_done.value = pass_done
            dut.scrub_regs_corrected.value = corrected
            dut.scrub_regs_uncorrectable.value = uncorrectable
            model.scrub_cycle(pass_done, corrected, uncorrectable)
        await FallingEdge(dut.clk)
        dut.scrub_regs_pass_done.value = 0
        dut.scrub_regs_corrected.value = 0
        dut.scrub_regs_uncorrectable.value = 0
        await bench.settle()

    await pulses(300, 0.3, 3)
    for address in [hm.SCRUB_PASSES, hm.SCRUB_ERRORS, hm.ERR_COUNTS]:
        await bench.check(address, "after pulses")

    # A write clears both error counts and leaves the passes
    await bench.write(hm.SCRUB_ERRORS, rng.getrandbits(32))
    await bench.write(hm.SCRUB_PASSES, rng.getrandbits(32))
    for address in [hm.SCRUB_PASSES, hm.SCRUB_ERRORS]:
        await bench.check(address, "after clear")

    # Counts saturate
    await pulses(200, 0.0, 1023)
    await bench.check(hm.SCRUB_ERRORS, "saturated")
    await bench.check_all("scrub registers done")


# ============================================================================
# Queue scrub port
# ============================================================================

@cocotb.test()
async def test_queue_scrub(dut):
    """Scrubbed queue words are corrected in place, an uncorrectable word is
    reported once, and words without an entry are answered with no error."""
    bench = await start(dut)
    rng = bench.rng
    model = bench.model
    images = []

    async def push_command(inject=None):
        image = random_words(rng, hm.STAGING_WORDS)
        await bench.stage(image)
        if inject is not None:
            await bench.write(hm.ERR_INJECT, inject)
        await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
        images.append(hm.stored_command(image))

    # The first two commands go straight to the head buffer and are not in
    # the RAM. Words 2 to 5 are: a check-bit flip, two check-bit flips, a
    # data-bit flip and a clean word.
    await push_command()
    await push_command()
    await push_command(1 | hm.TBL_CMD_QUEUE << 4 | 0x10 << 16)
    await push_command(1 | hm.TBL_CMD_QUEUE << 4 | 0x41 << 16)
    await push_command(3 | hm.TBL_CMD_QUEUE << 4 | 0x01 << 16)
    await push_command()
    expected = {2: (1, 0), 3: (0, 1), 4: (1, 0)}

    for address in range(hm.QUEUE_DEPTH):
        counts = await bench.scrub(hm.TBL_CMD_QUEUE, address)
        want = expected.get(address, (0, 0))
        assert counts == want, f"first pass, word {address}: {counts}, expected {want}"
        if want != (0, 0):
            model.error_cycle([ErrorReport(ERR_SRC_QUEUE, correctable=want[0] > 0,
                                           uncorrectable=want[1] > 0, table=hm.TBL_CMD_QUEUE,
                                           address=address)])
            await bench.settle()
            for register in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS]:
                await bench.check(register, f"scrubbed word {address}")

    # A second pass finds nothing new
    for address in range(hm.QUEUE_DEPTH):
        counts = await bench.scrub(hm.TBL_CMD_QUEUE, address)
        assert counts == (0, 0), f"second pass, word {address}: {counts}"

    # The completion queue is empty, so nothing is read
    for address in range(0, hm.QUEUE_DEPTH, 7):
        counts = await bench.scrub(hm.TBL_CPL_QUEUE, address)
        assert counts == (0, 0)

    # Popping gives the corrected words and no further report
    for index, image in enumerate(images):
        model.engine_pop()
        words, uncorrectable = await bench.engine_pop()
        if index == 3:
            assert uncorrectable, "uncorrectable word lost its flag"
        else:
            assert words == image and not uncorrectable, f"command {index} differs"
    await bench.settle()
    for register in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS, hm.QUEUE_LEVEL]:
        await bench.check(register, "after the pops")


@cocotb.test()
async def test_queue_data_injection(dut):
    """Data-bit flips on the command and completion queues, through the RAM
    and through the head-buffer bypass."""
    bench = await start(dut)
    rng = bench.rng
    model = bench.model
    pushed = 0
    for ahead in (0, 2):
        for flip_mask in (0x08, 0x81):
            single = bin(flip_mask).count("1") == 1
            clean = [random_words(rng, hm.STAGING_WORDS) for _ in range(ahead)]
            for image in clean:
                await bench.stage(image)
                await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
                pushed += 1
            image = random_words(rng, hm.STAGING_WORDS)
            await bench.stage(image)
            await bench.write(hm.ERR_INJECT, 3 | hm.TBL_CMD_QUEUE << 4 | flip_mask << 16)
            await bench.write(hm.CMD_PUSH, 0, expect=hm.OKAY)
            address = pushed % hm.QUEUE_DEPTH
            pushed += 1
            await bench.check(hm.ERR_INJECT, "data injection applied")
            note = f"data flip 0x{flip_mask:02x}, {ahead} ahead"
            await pop_flipped_command(bench, clean, image, single, address, note)
            for register in [hm.ERR_CORR_LOG, hm.ERR_UNCORR_LOG, hm.ERR_COUNTS]:
                await bench.check(register, note)

    # Completion queue: the status bits take the flip and come back corrected
    words = random_words(rng, hm.COMPLETION_WORDS)
    await bench.write(hm.ERR_INJECT, 3 | hm.TBL_CPL_QUEUE << 4 | 0x02 << 16)
    await bench.engine_push(words)
    await bench.settle()
    for word in range(hm.COMPLETION_WORDS):
        await bench.check(hm.COMPLETION + 4 * word, "completion with a data flip")

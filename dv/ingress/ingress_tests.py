# ============================================================================
# ingress_tests.py : cocotb tests of dacl_ingress
# ============================================================================

import random
import zlib
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from ingress_model import (
    EPOCH_W,
    FRAME_LEN_W,
    HDR_BYTES,
    HDR_W,
    IN_PORT_W,
    L3_NONE,
    SLOT_SPACING,
    Beat,
    IngressModel,
    Inputs,
    Tag,
    mask,
)

CLOCK_NS = 2
RESET_CYCLES = 4
REPORT_LIMIT = 10


def seed_of(name):
    return zlib.crc32(name.encode())


# ============================================================================
# Stimulus profiles
# ============================================================================

@dataclass
class Profile:
    pipe_en: float = 1.0        # chance that pipe_en is high
    init_busy: float = 0.0      # chance that an init_busy burst starts
    new_beat: float = 1.0       # chance that the source offers a new beat
    slot_req: float = 0.0       # chance that the engine requests a slot
    flip: float = 0.0           # chance of an epoch flip
    reset: float = 0.0          # chance that a reset starts
    scrub_req: float = 0.0      # chance that the scrubber requests a slot
    guards: tuple = (0,)        # scrubber guard intervals to pick from


# ============================================================================
# Bench
# ============================================================================

class Bench:
    def __init__(self, dut, name, profile):
        self.dut = dut
        self.rng = random.Random(seed_of(name))
        self.profile = profile
        self.model = IngressModel()
        self.errors = []
        self.counts = Counter()
        self.pending = None
        self.epoch = self.rng.randrange(1 << EPOCH_W)
        self.busy_left = 0
        self.enabled_grants = deque([0] * (SLOT_SPACING - 1), maxlen=SLOT_SPACING - 1)
        self.guard = self.rng.choice(profile.guards)

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= REPORT_LIMIT:
            self.dut._log.error(text)

    def random_beat(self):
        rng = self.rng
        n = rng.randint(0, HDR_BYTES)
        return Beat(rng.getrandbits(HDR_W), mask(n), rng.randrange(1 << IN_PORT_W),
                    rng.randrange(1 << FRAME_LEN_W))

    async def start(self, clock=True):
        dut = self.dut
        if not clock:
            await self.reset(RESET_CYCLES)
            return
        # Reset is applied before the first rising edge so that no flop or
        # assertion ever runs from its random initial state
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        await self.reset(RESET_CYCLES)

    def drive(self, inputs, rst_n=1):
        dut = self.dut
        beat = inputs.beat if inputs.tvalid else self.random_beat()
        dut.rst_n.value = rst_n
        dut.pipe_en.value = inputs.pipe_en
        dut.init_busy.value = inputs.init_busy
        dut.s_axis_hdr_tvalid.value = inputs.tvalid
        dut.s_axis_hdr_tdata.value = beat.data
        dut.s_axis_hdr_tkeep.value = beat.keep
        dut.s_axis_hdr_tlast.value = 1
        dut.s_axis_hdr_tuser.value = beat.tuser
        dut.engine_ingress_slot_req.value = inputs.slot_req
        dut.scrub_ingress_slot_req.value = inputs.scrub_req
        dut.regs_ingress_scrub_guard.value = inputs.guard
        dut.epoch_ingress_active.value = inputs.epoch
        dut.epoch_ingress_flip.value = inputs.flip

    async def reset(self, cycles):
        """Hold reset with every request asserted. Nothing may be taken or granted."""
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            inputs = Inputs(pipe_en=1, init_busy=0, tvalid=1, beat=self.random_beat(),
                            slot_req=1, epoch=self.epoch, flip=0, scrub_req=1, guard=1)
            self.drive(inputs, rst_n=0)
            await ReadOnly()
            tag = Tag.unpack(int(dut.ingress_extract_tag_p0.value))
            observed = (int(dut.s_axis_hdr_tready.value),
                        int(dut.ingress_engine_slot_grant.value)
                        | int(dut.ingress_scrub_slot_grant.value),
                        int(dut.ingress_epoch_accept.value),
                        int(dut.ingress_epoch_flip_done.value),
                        int(dut.ingress_regs_hdr_seq.value),
                        tag.hdr_valid, tag.maint_valid)
            if observed != (0, 0, 0, 0, 0, 0, 0):
                self.error(f"in reset: tready, grant, accept, flip_done, hdr_seq, "
                           f"hdr_valid, maint_valid = {observed}")
            self.counts["reset_cycles"] += 1
        self.model.reset()
        self.pending = None
        self.enabled_grants = deque([0] * (SLOT_SPACING - 1), maxlen=SLOT_SPACING - 1)

        # init_busy stays high for a while after reset, as it does in the block
        self.busy_left = 1 + self.rng.randrange(3)

    def next_inputs(self):
        rng = self.rng
        profile = self.profile
        if self.pending is None and rng.random() < profile.new_beat:
            self.pending = self.random_beat()
        if self.busy_left == 0 and rng.random() < profile.init_busy:
            self.busy_left = rng.randint(1, 12)
        busy = int(self.busy_left > 0)
        self.busy_left = max(0, self.busy_left - 1)
        return Inputs(
            pipe_en=int(rng.random() < profile.pipe_en),
            init_busy=busy,
            tvalid=int(self.pending is not None),
            beat=self.pending,
            slot_req=int(rng.random() < profile.slot_req),
            epoch=self.epoch,
            flip=int(rng.random() < profile.flip),
            scrub_req=int(rng.random() < profile.scrub_req),
            guard=self.guard)

    async def step(self, inputs=None):
        """One cycle: drive, check every output against the model, clock."""
        dut = self.dut
        if inputs is None:
            inputs = self.next_inputs()
        await FallingEdge(dut.clk)
        self.drive(inputs)
        await ReadOnly()
        want = self.model.evaluate(inputs)
        self.check(inputs, want)
        self.rules(inputs)
        self.model.clock(inputs, want)

        # Source and epoch controller react to the handshake
        if want.accept:
            self.pending = None
        if inputs.flip:
            self.epoch = (self.epoch + 1) & mask(EPOCH_W)
        return want

    def check(self, inputs, want):
        dut = self.dut
        got = {
            "tready": int(dut.s_axis_hdr_tready.value),
            "grant": int(dut.ingress_engine_slot_grant.value),
            "scrub_grant": int(dut.ingress_scrub_slot_grant.value),
            "accept": int(dut.ingress_epoch_accept.value),
            "hdr_seq": int(dut.ingress_regs_hdr_seq.value),
            "flip_done": int(dut.ingress_epoch_flip_done.value),
        }
        expected = {
            "tready": want.tready,
            "grant": want.grant,
            "scrub_grant": want.scrub_grant,
            "accept": want.accept,
            "hdr_seq": want.hdr_seq,
            "flip_done": want.flip_done,
        }
        if want.accept:
            got["accept_bank"] = int(dut.ingress_epoch_accept_bank.value)
            expected["accept_bank"] = want.accept_bank
        if want.flip_done:
            got["flip_seq"] = int(dut.ingress_epoch_flip_seq.value)
            expected["flip_seq"] = want.flip_seq
        if got != expected:
            self.error(f"outputs {got}, expected {expected} (inputs pipe_en "
                       f"{inputs.pipe_en} init_busy {inputs.init_busy} tvalid "
                       f"{inputs.tvalid} slot_req {inputs.slot_req})")

        # p0 register as left by the previous enabled cycle
        tag = Tag.unpack(int(dut.ingress_extract_tag_p0.value))
        model_tag = self.model.tag
        seen = (tag.hdr_valid, tag.maint_valid, tag.l3)
        wanted = (model_tag.hdr_valid, model_tag.maint_valid, L3_NONE)
        if model_tag.hdr_valid:
            seen += (tag.epoch, tag.frame_len)
            wanted += (model_tag.epoch, model_tag.frame_len)
        if seen != wanted:
            self.error(f"p0 tag {seen}, expected {wanted}")
        if model_tag.hdr_valid:
            beat = Beat.unpack(int(dut.ingress_extract_beat_p0.value))
            if beat != self.model.beat:
                self.error("p0 beat differs from the accepted beat")
            self.counts["p0_headers"] += 1

    def rules(self, inputs):
        """Stream and slot rules checked straight from the ports."""
        dut = self.dut
        tready = int(dut.s_axis_hdr_tready.value)
        grant = int(dut.ingress_engine_slot_grant.value)
        scrub_grant = int(dut.ingress_scrub_slot_grant.value)
        if tready and (inputs.init_busy or not inputs.pipe_en or grant or scrub_grant):
            self.error("tready high while busy, stalled or granting a slot")
        if scrub_grant and (inputs.slot_req or not inputs.scrub_req):
            self.error("scrubber slot granted against an engine request or without request")
        if scrub_grant and inputs.tvalid and not inputs.guard:
            self.error("scrubber slot granted to a waiting header with the guard off")
        if scrub_grant and inputs.tvalid and any(self.enabled_grants):
            self.error(f"scrubber slot granted to a waiting header within {SLOT_SPACING} cycles")
        if grant and not (inputs.slot_req and inputs.pipe_en and not inputs.init_busy):
            self.error("slot granted without request, enable or init done")
        if grant and inputs.tvalid and any(self.enabled_grants):
            self.error(f"slot granted to a waiting header within {SLOT_SPACING} cycles")
        if inputs.pipe_en:
            self.enabled_grants.append(grant or scrub_grant)

        # Coverage of the conditions the rules speak about
        self.counts["grant"] += grant
        self.counts["grant_waiting"] += grant and inputs.tvalid
        self.counts["grant_idle"] += grant and not inputs.tvalid
        self.counts["scrub_grant"] += scrub_grant
        self.counts["scrub_grant_waiting"] += scrub_grant and inputs.tvalid
        self.counts["scrub_grant_idle"] += scrub_grant and not inputs.tvalid
        self.counts["scrub_refused_engine"] += inputs.scrub_req and inputs.slot_req
        self.counts["accept"] += tready and inputs.tvalid
        self.counts["held_busy"] += inputs.tvalid and inputs.init_busy
        self.counts["held_stall"] += inputs.tvalid and not inputs.pipe_en
        self.counts["held_slot"] += inputs.tvalid and grant
        self.counts["flip"] += inputs.flip
        self.counts["flip_with_accept"] += inputs.flip and tready and inputs.tvalid

    def finish(self, **minimum):
        self.dut._log.info(f"counts {dict(self.counts)}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        for name, least in minimum.items():
            assert self.counts[name] >= least, \
                f"only {self.counts[name]} {name}, at least {least} needed"


# ============================================================================
# Slot grants
# ============================================================================

@cocotb.test()
async def slot_spacing_saturated(dut):
    """Headers always waiting, slots always requested: one slot in four."""
    bench = Bench(dut, "slot_spacing_saturated", Profile(slot_req=1.0))
    await bench.start()
    cycles = 400
    grants = []
    for _ in range(cycles + 8):
        want = await bench.step()
        grants.append(want.grant)
    bench.finish(grant_waiting=cycles // SLOT_SPACING)

    # After init, every fourth cycle is a slot and the rest are headers
    steady = grants[8:]
    assert sum(steady) == cycles // SLOT_SPACING, f"{sum(steady)} slots in {cycles} cycles"
    assert bench.counts["accept"] >= cycles - cycles // SLOT_SPACING


@cocotb.test()
async def slot_back_to_back_idle(dut):
    """No header waiting: a slot in every enabled cycle."""
    bench = Bench(dut, "slot_back_to_back_idle", Profile(new_beat=0.0, slot_req=1.0))
    await bench.start()
    cycles = 200
    for _ in range(8):
        await bench.step()
    before = bench.counts["grant"]
    for _ in range(cycles):
        await bench.step()
    bench.finish()
    assert bench.counts["grant"] - before == cycles


@cocotb.test()
async def slot_mixed_traffic(dut):
    """Bursty headers and requests with stalls."""
    bench = Bench(dut, "slot_mixed_traffic",
                  Profile(pipe_en=0.85, new_beat=0.6, slot_req=0.5))
    await bench.start()
    for _ in range(3000):
        await bench.step()
    bench.finish(grant_waiting=200, grant_idle=200, held_slot=200, accept=1000)


# ============================================================================
# Ready rules
# ============================================================================

@cocotb.test()
async def tready_rules(dut):
    """Ready low while init is busy, while stalled and while a slot enters."""
    bench = Bench(dut, "tready_rules",
                  Profile(pipe_en=0.6, init_busy=0.1, new_beat=0.8, slot_req=0.3))
    await bench.start()
    for _ in range(3000):
        await bench.step()
    bench.finish(held_busy=100, held_stall=300, held_slot=100, accept=500)


# ============================================================================
# Sequence numbers and epochs
# ============================================================================

@cocotb.test()
async def flip_sequence(dut):
    """Flip acknowledge one cycle later with the first new-epoch sequence."""
    bench = Bench(dut, "flip_sequence",
                  Profile(pipe_en=0.9, new_beat=0.9, slot_req=0.2, flip=0.15))
    await bench.start()
    for _ in range(3000):
        await bench.step()
    bench.finish(flip=300, flip_with_accept=100, accept=1500)


@cocotb.test()
async def flip_directed(dut):
    """A header accepted in the flip cycle keeps the old epoch and is counted
    before the flip. The next header starts the new epoch."""
    bench = Bench(dut, "flip_directed", Profile())
    await bench.start()
    for cycle in range(6):
        await bench.step(Inputs(pipe_en=1, init_busy=int(cycle < 3), tvalid=0,
                                epoch=bench.epoch))
    for index in range(5):
        bench.pending = bench.random_beat()
        await bench.step(Inputs(pipe_en=1, init_busy=0, tvalid=1, beat=bench.pending,
                                epoch=bench.epoch))
    old_epoch = bench.epoch
    bench.pending = bench.random_beat()
    want = await bench.step(Inputs(pipe_en=1, init_busy=0, tvalid=1, beat=bench.pending,
                                   epoch=bench.epoch, flip=1))
    assert want.accept and want.hdr_seq == 5
    bench.pending = bench.random_beat()
    await bench.step(Inputs(pipe_en=1, init_busy=0, tvalid=1, beat=bench.pending,
                            epoch=bench.epoch))
    dut = bench.dut
    tag = Tag.unpack(int(dut.ingress_extract_tag_p0.value))
    assert tag.hdr_valid and tag.epoch == old_epoch, f"flip-cycle header tag {tag}"
    assert int(dut.ingress_epoch_flip_done.value) == 1
    assert int(dut.ingress_epoch_flip_seq.value) == 6
    await bench.step(Inputs(pipe_en=1, init_busy=0, tvalid=0, epoch=bench.epoch))
    tag = Tag.unpack(int(dut.ingress_extract_tag_p0.value))
    assert tag.hdr_valid and tag.epoch == (old_epoch + 1) & mask(EPOCH_W)
    assert int(dut.ingress_epoch_flip_done.value) == 0
    bench.finish()


# ============================================================================
# Reset and long random runs
# ============================================================================

@cocotb.test()
async def reset_mid_traffic(dut):
    """Resets at random points: nothing accepted in reset, state cleared."""
    bench = Bench(dut, "reset_mid_traffic",
                  Profile(pipe_en=0.9, new_beat=0.8, slot_req=0.3, flip=0.05))
    await bench.start()
    for _ in range(12):
        for _ in range(bench.rng.randint(20, 200)):
            await bench.step()
        await bench.reset(bench.rng.randint(1, 4))
        want = await bench.step()
        assert want.hdr_seq == 0
    bench.finish(reset_cycles=20, accept=300)


@cocotb.test()
async def random_long(dut):
    """Every input random at once."""
    bench = Bench(dut, "random_long",
                  Profile(pipe_en=0.8, init_busy=0.02, new_beat=0.7, slot_req=0.4,
                          flip=0.05))
    await bench.start()
    for _ in range(8000):
        await bench.step()
    bench.finish(grant_waiting=300, grant_idle=300, flip_with_accept=50, accept=2500)


# ============================================================================
# Scrubber slots
# ============================================================================

@cocotb.test()
async def scrub_guard_off_saturated(dut):
    """Guard off: headers always waiting, the scrubber never gets a slot."""
    bench = Bench(dut, "scrub_guard_off_saturated", Profile(scrub_req=1.0))
    await bench.start()
    cycles = 600
    for _ in range(cycles + 8):
        await bench.step()
    bench.finish(accept=cycles)
    assert bench.counts["scrub_grant"] == 0


@cocotb.test()
async def scrub_guard_on_saturated(dut):
    """Guard on, headers always waiting: one scrubber slot per guard interval,
    never closer than the slot spacing."""
    for index, guard in enumerate((16, 5, 4, 1)):
        bench = Bench(dut, f"scrub_guard_on_saturated_{guard}",
                      Profile(scrub_req=1.0, guards=(guard,)))
        await bench.start(clock=index == 0)
        for _ in range(8):
            await bench.step()
        before = bench.counts["scrub_grant"]
        cycles = 480
        for _ in range(cycles):
            await bench.step()
        period = max(guard, SLOT_SPACING)
        granted = bench.counts["scrub_grant"] - before
        assert abs(granted - cycles // period) <= 1, \
            f"guard {guard}: {granted} slots in {cycles} cycles, expected {cycles // period}"
        bench.finish(scrub_grant_waiting=cycles // period - 1)


@cocotb.test()
async def scrub_engine_wins(dut):
    """Both ask in every cycle: the engine keeps its one in four and the
    scrubber gets nothing, with the guard on and with no header waiting."""
    for index, new_beat in enumerate((1.0, 0.0)):
        bench = Bench(dut, f"scrub_engine_wins_{new_beat}",
                      Profile(new_beat=new_beat, slot_req=1.0, scrub_req=1.0, guards=(1,)))
        await bench.start(clock=index == 0)
        for _ in range(400):
            await bench.step()
        bench.finish(grant=90, scrub_refused_engine=390)
        assert bench.counts["scrub_grant"] == 0


@cocotb.test()
async def scrub_mixed_traffic(dut):
    """Engine, scrubber, headers, stalls and guard values at random."""
    bench = Bench(dut, "scrub_mixed_traffic",
                  Profile(pipe_en=0.85, init_busy=0.02, new_beat=0.7, slot_req=0.3,
                          scrub_req=0.6, flip=0.05, guards=(3, 7)))
    await bench.start()
    for _ in range(6000):
        await bench.step()
    bench.finish(grant_waiting=200, scrub_grant_waiting=100, scrub_grant_idle=200,
                 accept=2000)

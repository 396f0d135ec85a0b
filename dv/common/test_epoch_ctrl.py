# ============================================================================
# test_epoch_ctrl.py : epoch controller tests against the cycle model
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from epoch_model import EpochInputs, EpochModel

PIPE_CYCLES = 23

# Pipeline plus result queue, with margin. The ingress stops accepting at
# this many headers in flight, as backpressure does in the block.
MAX_IN_FLIGHT = 40


class EpochBench:
    """Drives the ingress, pipeline and engine sides of the controller and
    compares every output with the model in every cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = EpochModel()
        self.cycle_count = 0

        # Ingress and pipeline
        self.accept_rate = 0.0
        self.retire_rate = 1.0
        self.hold_retire = False
        self.hdr_seq = 0
        self.in_flight = deque()
        self.flip_seen = 0

        # Engine
        self.want_commit = 0
        self.commit_req = 0
        self.resync_delay = (1, 1)
        self.resync_due = None

        # Resolver master resync, busy from the cycle after the pulse
        self.resolve_delay = (0, 0)
        self.resolve_until = None

        # Log of (cycle, name) events
        self.events = []

    async def reset(self):
        dut = self.dut

        # Inputs settle before the clock of this test starts, so pulses left
        # by the previous test never reach an edge.
        dut.rst_n.value = 0
        for name in ("engine_epoch_commit_req", "ingress_epoch_flip_done", "ingress_epoch_flip_seq",
                     "ingress_epoch_accept", "ingress_epoch_accept_bank", "action_epoch_retire",
                     "action_epoch_retire_bank", "engine_epoch_resync_done",
                     "resolve_epoch_resync_busy"):
            getattr(dut, name).value = 0
        await Timer(2, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def log(self, name):
        self.events.append((self.cycle_count, name))

    def cycles_of(self, name):
        return [cycle for cycle, event in self.events if event == name]

    async def step(self):
        dut = self.dut
        rng = self.rng
        inputs = EpochInputs()

        # Flop outputs, known before this cycle's inputs are applied
        active = int(dut.epoch_ingress_active.value)

        # Ingress answers a flip in the next cycle
        inputs.flip_done = self.flip_seen
        inputs.flip_seq = self.hdr_seq
        if len(self.in_flight) < MAX_IN_FLIGHT and rng.random() < self.accept_rate:
            inputs.accept = 1
            inputs.accept_bank = active & 1
            self.in_flight.append((self.cycle_count + PIPE_CYCLES, active & 1))
            self.hdr_seq = (self.hdr_seq + 1) & 0xFFFFFFFF

        # Results leave in order once due and the output is ready
        if (self.in_flight and self.in_flight[0][0] <= self.cycle_count and not self.hold_retire
                and rng.random() < self.retire_rate):
            _, bank = self.in_flight.popleft()
            inputs.retire = 1
            inputs.retire_bank = bank

        # Engine
        if self.want_commit and not self.commit_req:
            self.commit_req = 1
            self.want_commit -= 1
        inputs.commit_req = self.commit_req
        inputs.resync_done = int(self.resync_due == self.cycle_count)
        inputs.resolve_busy = int(self.resolve_until is not None and
                                  self.cycle_count <= self.resolve_until)

        dut.engine_epoch_commit_req.value = inputs.commit_req
        dut.ingress_epoch_flip_done.value = inputs.flip_done
        dut.ingress_epoch_flip_seq.value = inputs.flip_seq
        dut.ingress_epoch_accept.value = inputs.accept
        dut.ingress_epoch_accept_bank.value = inputs.accept_bank
        dut.action_epoch_retire.value = inputs.retire
        dut.action_epoch_retire_bank.value = inputs.retire_bank
        dut.engine_epoch_resync_done.value = inputs.resync_done
        dut.resolve_epoch_resync_busy.value = inputs.resolve_busy
        await Timer(1, unit="ns")

        # Compare
        expected = self.model.outputs(inputs)
        got = {
            "active": active,
            "flip": int(dut.epoch_ingress_flip.value),
            "shadow_bank": int(dut.epoch_unit_shadow_bank.value),
            "resync": int(dut.epoch_unit_resync.value),
            "busy": int(dut.epoch_regs_busy.value),
            "resync_busy": int(dut.epoch_unit_resync_busy.value),
            "commit_done": int(dut.epoch_engine_commit_done.value),
        }
        assert got == expected, f"cycle {self.cycle_count}: got {got}, expected {expected}"
        assert int(dut.epoch_engine_resync_start.value) == expected["resync"]
        if expected["commit_done"]:
            assert int(dut.epoch_engine_commit_epoch.value) == self.model.active
            assert int(dut.epoch_engine_commit_seq.value) == inputs.flip_seq

        # Record and react for the next cycle
        for name in ("flip", "resync", "commit_done"):
            if expected[name]:
                self.log(name)
        if inputs.resync_done:
            self.log("resync_done")
        if expected["resync_busy"]:
            self.log("resync_busy")
        if inputs.retire:
            self.log(f"retire{inputs.retire_bank}")
        self.flip_seen = expected["flip"]
        if expected["commit_done"]:
            self.commit_req = 0
        if expected["resync"]:
            low, high = self.resync_delay
            self.resync_due = self.cycle_count + rng.randint(low, high)
            low, high = self.resolve_delay
            length = rng.randint(low, high)
            self.resolve_until = self.cycle_count + length if length else None

        self.model.clock(inputs)
        self.cycle_count += 1
        await FallingEdge(dut.clk)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until_idle(self, limit=2000):
        for _ in range(limit):
            await self.step()
            if not self.want_commit and not self.commit_req and self.model.phase == "idle":
                return
        raise AssertionError("controller did not return to idle")


async def start(dut, name):
    bench = EpochBench(dut, random.Random(name))
    await bench.reset()
    return bench


# ============================================================================
# Directed
# ============================================================================

@cocotb.test()
async def commit_flip_timing(dut):
    bench = await start(dut, "flip-timing")
    await bench.run(4)
    bench.hdr_seq = 0x1234
    bench.want_commit = 1
    start_cycle = bench.cycle_count
    await bench.run_until_idle()

    flips = bench.cycles_of("flip")
    done = bench.cycles_of("commit_done")
    assert flips == [start_cycle + 1], f"flip cycles {flips}"
    assert done == [flips[0] + 1], f"commit_done cycles {done}"
    assert int(dut.epoch_ingress_active.value) == 1
    assert int(dut.epoch_unit_shadow_bank.value) == 0
    assert len(bench.cycles_of("resync")) == 1


@cocotb.test()
async def drain_waits_for_old_bank(dut):
    bench = await start(dut, "drain")
    bench.accept_rate = 1.0
    bench.hold_retire = True
    await bench.run(10)

    # Commit with ten old-bank headers held in the pipeline
    bench.want_commit = 1
    await bench.run(3)
    bench.accept_rate = 0.5
    await bench.run(60)
    assert bench.cycles_of("flip"), "no flip"
    assert not bench.cycles_of("resync"), "resync before the old bank drained"
    assert bench.model.count[0] >= 10

    # Release the pipeline; the resync follows the last old-bank retire
    bench.hold_retire = False
    bench.accept_rate = 0.0
    await bench.run(120)
    resyncs = bench.cycles_of("resync")
    last_old = bench.cycles_of("retire0")[-1]
    assert resyncs == [last_old + 2], f"resync {resyncs}, last old-bank retire {last_old}"
    assert bench.model.count == [0, 0]


@cocotb.test()
async def resync_sequencing(dut):
    bench = await start(dut, "resync")
    bench.resync_delay = (40, 40)
    bench.want_commit = 1
    await bench.run(100)
    resync = bench.cycles_of("resync")
    done = bench.cycles_of("resync_done")
    assert len(resync) == 1 and done == [resync[0] + 40]
    assert int(dut.epoch_regs_busy.value) == 0


@cocotb.test()
async def resync_waits_for_both(dut):
    """The resync window lasts until the later of the engine and the resolver."""
    bench = await start(dut, "resync-both")
    for engine, resolver in ((40, 66), (66, 40), (50, 50), (3, 120)):
        bench.events = []
        bench.resync_delay = (engine, engine)
        bench.resolve_delay = (resolver, resolver)
        bench.want_commit = 1
        await bench.run_until_idle()
        await bench.run(4)
        resync = bench.cycles_of("resync")
        window = bench.cycles_of("resync_busy")
        assert len(resync) == 1, f"resync pulses {resync}"
        # The resolver is busy from the cycle after the pulse for its length
        expected_end = resync[0] + max(engine, resolver + 1)
        assert window == list(range(resync[0], expected_end + 1)), \
            f"engine {engine}, resolver {resolver}: busy {window[0]}..{window[-1]}, " \
            f"pulse {resync[0]}"
        assert int(dut.epoch_regs_busy.value) == 0


@cocotb.test()
async def back_to_back_commits_wait(dut):
    bench = await start(dut, "back-to-back")
    bench.resync_delay = (25, 25)
    bench.accept_rate = 0.6
    bench.want_commit = 3
    await bench.run(400)
    flips = bench.cycles_of("flip")
    done = bench.cycles_of("resync_done")
    assert len(flips) == 3, f"flips {flips}"
    for later_flip, earlier_done in zip(flips[1:], done):
        assert later_flip > earlier_done, f"flip {later_flip} before resync done {earlier_done}"
    assert int(dut.epoch_ingress_active.value) == 3


@cocotb.test()
async def epoch_wraps(dut):
    bench = await start(dut, "wrap")
    bench.want_commit = 260
    await bench.run(260 * 8)
    assert len(bench.cycles_of("flip")) == 260
    assert int(dut.epoch_ingress_active.value) == 260 & 0xFF


# ============================================================================
# Random
# ============================================================================

@cocotb.test()
async def random_traffic(dut):
    bench = await start(dut, "random")
    rng = bench.rng
    for _ in range(40):
        bench.accept_rate = rng.choice([0.0, 0.3, 0.9, 1.0])
        bench.retire_rate = rng.choice([0.2, 0.8, 1.0])
        bench.resync_delay = rng.choice([(1, 3), (10, 150), (128, 300)])
        bench.resolve_delay = rng.choice([(0, 0), (65, 65), (1, 200)])
        if rng.random() < 0.6:
            bench.want_commit += rng.randint(1, 2)
        await bench.run(rng.randint(50, 500))
    bench.accept_rate = 0.0
    bench.want_commit = 0
    await bench.run(800)
    assert len(bench.cycles_of("flip")) >= 20
    assert bench.model.count == [0, 0]

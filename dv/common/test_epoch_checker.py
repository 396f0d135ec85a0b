# ============================================================================
# test_epoch_checker.py : stimulus that the epoch checker must reject
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer


@cocotb.test()
async def retire_from_empty_bank(dut):
    for name in ("engine_epoch_commit_req", "ingress_epoch_flip_done", "ingress_epoch_flip_seq",
                 "ingress_epoch_accept", "ingress_epoch_accept_bank", "action_epoch_retire",
                 "action_epoch_retire_bank", "engine_epoch_resync_done"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(2, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)

    # No header was accepted, so this retire underflows bank 0
    dut.action_epoch_retire.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)

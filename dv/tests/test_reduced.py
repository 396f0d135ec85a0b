# ============================================================================
# test_reduced.py : unit tests at the reduced layout parameters
# ============================================================================

import pytest

import sim

RTL = sim.RTL
DV = sim.ROOT / "dv"
COMMON = [RTL / name for name in ("dacl_pkg.sv", "dacl_secded_enc.sv", "dacl_secded_dec.sv",
                                  "dacl_ram_sp.sv", "dacl_ram_1r1w.sv")]

pytestmark = pytest.mark.reduced


# ============================================================================
# Priority resolver, one tile of 16 slots
# ============================================================================

def test_prio_resolve_slots_16():
    sources = COMMON + [RTL / "dacl_slot_records.sv", RTL / "dacl_prio_slice.sv",
                        RTL / "dacl_prio_merge.sv", RTL / "dacl_prio_resolve.sv",
                        RTL / "dacl_prio_resolve_checker.sv", RTL / "dacl_prio_slice_checker.sv",
                        RTL / "dacl_slot_records_checker.sv"]
    sim.run("dacl_prio_resolve", "test_dacl_prio_resolve", DV / "tile", sources=sources,
            parameters={"NumTiles": 1, "SliceSlots": 16}, build_name="reduced/prio_resolve_1x16",
            extra_env={"DACL_NUM_TILES": "1", "DACL_SLICE_SLOTS": "16"})


# ============================================================================
# Command queue of 16 words
# ============================================================================

def test_host_regs_cmd_queue_words_16():
    sources = [RTL / name for name in (
        "dacl_pkg.sv", "dacl_secded_enc.sv", "dacl_secded_dec.sv", "dacl_ram_1r1w.sv",
        "dacl_reset_sync.sv", "dacl_regs_errors.sv", "dacl_regs.sv", "dacl_regs_checker.sv",
        "dacl_regs_errors_checker.sv", "dacl_cmd_queue.sv", "dacl_cmd_queue_checker.sv")]
    sources.append(DV / "host" / "dacl_host_harness.sv")
    sim.run("dacl_host_harness", "test_host_regs", DV / "host", sources=sources,
            parameters={"CmdQueueWords": 16}, build_name="reduced/host_cmd_queue_16",
            extra_env={"DACL_CMD_QUEUE_WORDS": "16"})

# ============================================================================
# test_reduced.py : unit tests at the reduced layout parameters
# ============================================================================

import importlib.util

import pytest

import sim

RTL = sim.RTL
DV = sim.ROOT / "dv"
COMMON = [RTL / name for name in ("dacl_pkg.sv", "dacl_secded_enc.sv", "dacl_secded_dec.sv",
                                  "dacl_ram_sp.sv", "dacl_ram_1r1w.sv")]

pytestmark = pytest.mark.reduced

# The proof runner of make formal
_spec = importlib.util.spec_from_file_location("run_formal", DV / "formal" / "run_formal.py")
run_formal = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(run_formal)


# ============================================================================
# Priority resolver, one tile of 16 slots
# ============================================================================

def test_prio_resolve_slots_16():
    sources = COMMON + [RTL / name for name in (
        "dacl_slot_records.sv", "dacl_prio_slice.sv", "dacl_prio_merge.sv",
        "dacl_prio_resolve.sv", "dacl_prio_resolve_checker.sv", "dacl_prio_slice_checker.sv",
        "dacl_slot_records_checker.sv")]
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


# ============================================================================
# Port range encoder, lists of 11 boundaries
# ============================================================================

PORT_RANGE_SOURCES = COMMON + [RTL / name for name in (
    "dacl_port_bounds.sv", "dacl_port_range.sv", "dacl_port_bounds_checker.sv",
    "dacl_port_range_checker.sv")]


def test_port_range_boundaries_11():
    sim.run("dacl_port_range", "port_range_tests", DV / "edge", sources=PORT_RANGE_SOURCES,
            parameters={"ListBoundaries": 11}, build_name="reduced/port_range_11",
            extra_env={"DACL_LIST_BOUNDARIES": "11"})


# ============================================================================
# Tile of 2 chunks
# ============================================================================

def test_tile_vector_chunks_2():
    sources = COMMON + [RTL / name for name in (
        "dacl_chunk_table.sv", "dacl_tile_vectors.sv", "dacl_tile_report.sv", "dacl_tile.sv",
        "dacl_chunk_table_checker.sv", "dacl_tile_checker.sv", "dacl_tile_vectors_checker.sv")]
    sources.append(DV / "tile" / "dacl_tile_harness.sv")
    sim.run("dacl_tile_harness", "test_dacl_tile", DV / "tile", sources=sources,
            parameters={"TileIndex": 1, "VectorChunks": 2}, build_name="reduced/tile_chunks_2",
            extra_env={"DACL_TILE_INDEX": "1", "DACL_VECTOR_CHUNKS": "2"})


# ============================================================================
# Update lane of 16 IDs, by its proofs
# ============================================================================

# The lane has no testbench of its own, so its proofs run at the reduced size
# instead. The proofs do not read the bound engine checker, which is covered
# at this size by lint only.
@pytest.mark.parametrize("task", ["counts", "vectors", "fill"])
def test_lane_proofs_ids_16(task):
    build = sim.BUILD / "reduced" / "formal"
    line, passed = run_formal.proof(build, "lane_vectors_16.sby", task)
    assert passed, line


# The lane's planted bugs of make formal, which the proofs at 16 IDs must
# catch as well
@pytest.mark.parametrize("mutant", run_formal.LANE_MUTANTS, ids=lambda mutant: mutant[0])
def test_lane_planted_bugs_ids_16(mutant):
    name, rtl_name, old, new, _, task = mutant
    build = sim.BUILD / "reduced" / "formal"
    line, caught = run_formal.planted_bug(build, name, rtl_name, old, new,
                                          "lane_vectors_16.sby", task)
    assert caught, line

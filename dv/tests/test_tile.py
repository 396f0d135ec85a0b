# ============================================================================
# test_tile.py : tile and priority resolver unit tests
# ============================================================================

import cocotb_tools.runner
import pytest

import sim

# Keep Verilator builds to two compile jobs
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

RTL = sim.RTL
COMMON = [RTL / name for name in ("dacl_pkg.sv", "dacl_secded_enc.sv", "dacl_secded_dec.sv",
                                  "dacl_ram_sp.sv", "dacl_ram_1r1w.sv")]
TILE_DIR = sim.ROOT / "dv" / "tile"


@pytest.mark.parametrize("tile_index", [1, 2])
def test_tile(tile_index):
    sources = COMMON + [RTL / "dacl_chunk_table.sv", RTL / "dacl_tile_vectors.sv",
                        RTL / "dacl_tile_report.sv", RTL / "dacl_tile.sv",
                        RTL / "dacl_chunk_table_checker.sv", RTL / "dacl_tile_checker.sv",
                        RTL / "dacl_tile_vectors_checker.sv", TILE_DIR / "dacl_tile_harness.sv"]
    sim.run("dacl_tile_harness", "test_dacl_tile", TILE_DIR, sources=sources,
            parameters={"TileIndex": tile_index}, build_name=f"tile/tile_harness_{tile_index}",
            extra_env={"DACL_TILE_INDEX": str(tile_index)})


def test_prio_resolve():
    sources = COMMON + [RTL / "dacl_slot_records.sv", RTL / "dacl_prio_slice.sv",
                        RTL / "dacl_prio_merge.sv", RTL / "dacl_prio_resolve.sv",
                        RTL / "dacl_prio_resolve_checker.sv", RTL / "dacl_prio_slice_checker.sv",
                        RTL / "dacl_slot_records_checker.sv"]
    sim.run("dacl_prio_resolve", "test_dacl_prio_resolve", TILE_DIR, sources=sources,
            parameters={"NumTiles": 6}, build_name="tile/prio_resolve_6",
            extra_env={"DACL_NUM_TILES": "6"})

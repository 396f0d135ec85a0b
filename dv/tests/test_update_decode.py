# ============================================================================
# test_update_decode.py : command decode testbench entry point
# ============================================================================

from pathlib import Path

import pytest

import sim

TEST_DIR = Path(__file__).resolve().parent.parent / "engine"
SOURCES = [sim.RTL / "dacl_pkg.sv",
           sim.RTL / "dacl_update_pkg.sv",
           sim.RTL / "dacl_update_decode.sv"]


@pytest.mark.parametrize("tiles", [1, 3])
def test_update_decode(tiles):
    sim.run("dacl_update_decode", "decode_tests", TEST_DIR, sources=SOURCES,
            parameters={"NumTiles": tiles, "TcamEntries": 16},
            build_name=f"engine_decode_{tiles}",
            extra_env={"DACL_NUM_TILES": str(tiles)})

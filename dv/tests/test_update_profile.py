# ============================================================================
# test_update_profile.py : profile unit testbench entry point
# ============================================================================

from pathlib import Path

import sim

TEST_DIR = Path(__file__).resolve().parent.parent / "engine"
SOURCES = [sim.RTL / "dacl_pkg.sv",
           sim.RTL / "dacl_secded_enc.sv",
           sim.RTL / "dacl_secded_dec.sv",
           sim.RTL / "dacl_update_profile.sv"]


def test_update_profile():
    sim.run("dacl_update_profile", "profile_tests", TEST_DIR, sources=SOURCES,
            parameters={"NumTiles": 3}, build_name="engine_profile")

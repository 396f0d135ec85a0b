# ============================================================================
# test_lane_meta.py : lane metadata testbench entry point
# ============================================================================

from pathlib import Path

import pytest

import sim

TEST_DIR = Path(__file__).resolve().parent.parent / "lane_meta"
SOURCES = [sim.RTL / "dacl_pkg.sv",
           sim.RTL / "dacl_update_pkg.sv",
           sim.RTL / "dacl_secded_enc.sv",
           sim.RTL / "dacl_secded_dec.sv",
           sim.RTL / "dacl_ram_1r1w.sv",
           sim.RTL / "dacl_update_lane_meta.sv",
           sim.RTL / "dacl_update_lane_meta_checker.sv"]

# Full-size lane, four tiles of one gang position
LANE_TILES = 4
LANE_IDS = 64

CASES = [
    "init_and_round_trip",
    "step_time",
    "step_counts",
    "steps_meet_sequences",
    "correction_meets_writeback",
    "injection_takes_next_word",
]


@pytest.mark.parametrize("case", CASES)
def test_lane_meta(case):
    sim.run("dacl_update_lane_meta", "lane_meta_tests", TEST_DIR, sources=SOURCES,
            parameters={"LaneTiles": LANE_TILES, "LaneIds": LANE_IDS},
            build_name="engine_lane_meta", testcase=case,
            extra_env={"DACL_LANE_TILES": str(LANE_TILES)})

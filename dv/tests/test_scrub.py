# ============================================================================
# test_scrub.py : scrubber unit testbench entry point
# ============================================================================

from pathlib import Path

import sim
import test_top

TEST_DIR = Path(__file__).resolve().parent.parent / "scrub"
SOURCES = [sim.RTL / "dacl_pkg.sv",
           sim.RTL / "dacl_scrubber.sv",
           sim.RTL / "dacl_scrubber_checker.sv"]

# Small sizes keep a pass short
NUM_TILES = 2
TCAM_ENTRIES = 4
LANE_META_WORDS = 10
PROFILE_WORDS = 2


def test_scrubber():
    sim.run("dacl_scrubber", "scrub_tests", TEST_DIR, sources=SOURCES,
            parameters={"NumTiles": NUM_TILES, "TcamEntries": TCAM_ENTRIES,
                        "LaneMetaWords": LANE_META_WORDS, "ProfileWords": PROFILE_WORDS},
            build_name="scrub/unit",
            extra_env={"DACL_NUM_TILES": str(NUM_TILES),
                       "DACL_TCAM_ENTRIES": str(TCAM_ENTRIES),
                       "DACL_LANE_META_WORDS": str(LANE_META_WORDS),
                       "DACL_PROFILE_WORDS": str(PROFILE_WORDS)})


# Top level at one tile, in the build of the top-level tests at that size.
# The harness FIFO stays empty and its result tready high, which is the idle
# stream this test drives on its own.
TOP_TILES = 1
TOP_TCAM_ENTRIES = 16


def test_scrubber_top():
    sim.run(test_top.TOPLEVEL, "scrub_top_tests", TEST_DIR, sources=test_top.sources(),
            parameters={"NumTiles": TOP_TILES, "TcamEntries": TOP_TCAM_ENTRIES},
            build_name=f"top/tiles{TOP_TILES}_tcam{TOP_TCAM_ENTRIES}", ports_only=True,
            extra_env={"DACL_NUM_TILES": str(TOP_TILES),
                       "DACL_TCAM_ENTRIES": str(TOP_TCAM_ENTRIES)})

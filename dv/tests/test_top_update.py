# ============================================================================
# test_top_update.py : top-level purge and counter-read tests
# ============================================================================

from pathlib import Path

import pytest

import sim

TEST_DIR = Path(__file__).resolve().parent.parent / "top"
TOPLEVEL = "dacl_top"
MODULE = "update_tests"
TILES = 3
TCAM_ENTRIES = 16

TESTS = [
    "PartialPurgeTest",
    "StaleSlotInsertTest",
    "StalledCounterReadTest",
]

# Failing tests kept in the suite, with the reason
KNOWN_ISSUES = {
    "PartialPurgeTest": "partial purge not built in the engine",
    "StalledCounterReadTest": "engine tracks a maintenance slot by cycles, not by the stage enable",
}


def cases():
    for name in TESTS:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, id=name, marks=marks)


@pytest.mark.parametrize("name", list(cases()))
def test_top_update(name):
    build_name = f"top/tiles{TILES}_tcam{TCAM_ENTRIES}"
    build_dir = sim.BUILD / build_name
    sim.run(TOPLEVEL, MODULE, TEST_DIR, parameters={"NumTiles": TILES, "TcamEntries": TCAM_ENTRIES},
            build_name=build_name, testcase=name, ports_only=True,
            extra_env={"DACL_NUM_TILES": str(TILES), "DACL_TCAM_ENTRIES": str(TCAM_ENTRIES),
                       "DACL_COVERAGE_DIR": str(build_dir)})

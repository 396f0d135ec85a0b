# ============================================================================
# test_top.py : top-level testbench entry points
# ============================================================================

from pathlib import Path

import pytest

import sim

TEST_DIR = Path(__file__).resolve().parent.parent / "top"
TOPLEVEL = "dacl_top"
MODULE = "top_tests"

# Test name, tiles, TCAM entries
TESTS = [
    ("FiveRuleTest", 1, 16),
    ("RandomSeedAlder", 3, 16),
    ("RandomSeedBirch", 3, 16),
    ("RandomSeedCedar", 3, 16),
    ("RandomBudgetTest", 3, 16),
    ("CommitUnderTrafficTest", 3, 16),
    ("CommitsFasterThanDrainTest", 3, 16),
    ("BoundarySplitTest", 3, 16),
    ("BoundaryListFullTest", 3, 16),
    ("BudgetRefusalTest", 3, 16),
    ("BudgetReuseTest", 3, 16),
    ("BudgetChurnTest", 3, 16),
    ("StaleDeleteTest", 3, 16),
    ("QueueOverflowTest", 3, 16),
    ("ResetTest", 3, 16),
    ("TileToGangTest", 3, 16),
    ("Ipv6BeyondWindowTest", 3, 16),
    ("RuleIdEdgesTest", 3, 16),
    ("CounterGenerationTest", 3, 16),
    ("SlotRewriteTest", 3, 16),
    ("LatencyTest", 3, 16),
    ("ThroughputIdleTest", 3, 16),
    ("ThroughputUpdatesTest", 3, 16),
    ("LandingTimeTest", 3, 16),
    ("CommitTimeTest", 3, 16),
]


# Failing tests kept in the suite, each listed in doc/known_issues.rst
KNOWN_ISSUES = {
    "RandomBudgetTest": "engine budget check is stricter than the vector "
                        "budget rule near 64 vectors",
    "StaleDeleteTest": "partial purge frees the slot at the second delete, "
                       "the test still expects DONE_STALE there",
}


def cases():
    for name, tiles, entries in TESTS:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, tiles, entries, id=name, marks=marks)


@pytest.mark.parametrize("name, tiles, entries", list(cases()))
def test_top(name, tiles, entries):
    build_name = f"top/tiles{tiles}_tcam{entries}"
    build_dir = sim.BUILD / build_name
    sim.run(TOPLEVEL, MODULE, TEST_DIR, parameters={"NumTiles": tiles, "TcamEntries": entries},
            build_name=build_name, testcase=name,
            extra_env={"DACL_NUM_TILES": str(tiles), "DACL_TCAM_ENTRIES": str(entries),
                       "DACL_COVERAGE_DIR": str(build_dir)})

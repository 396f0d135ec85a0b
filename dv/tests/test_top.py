# ============================================================================
# test_top.py : top-level testbench entry points
# ============================================================================

from pathlib import Path

import pytest

import sim

TEST_DIR = Path(__file__).resolve().parent.parent / "top"
TOPLEVEL = "dacl_top_harness"
HARNESS = TEST_DIR / "dacl_top_harness.sv"

# Test name, tiles, TCAM entries
TESTS = [
    ("FiveRuleTest", 1, 16),
    ("RandomSeedDogwood", 1, 16),
    ("InitEndTest", 1, 16),
    ("InitDefaultCountTest", 1, 16),
    ("InitEndTest", 3, 16),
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
    ("Ipv6NonFirstFragmentTest", 3, 16),
    ("Ipv6NonFirstFragmentSecondTest", 3, 16),
    ("Ipv6NonFirstFragmentVlanTest", 3, 16),
    ("Ipv6NonFirstFragmentDataTest", 3, 16),
    ("RuleIdEdgesTest", 3, 16),
    ("CounterGenerationTest", 3, 16),
    ("SlotRewriteTest", 3, 16),
    ("LatencyTest", 3, 16),
    ("ThroughputIdleTest", 3, 16),
    ("ThroughputUpdatesTest", 3, 16),
    ("LandingTimeTest", 3, 16),
    ("CommitTimeTest", 3, 16),
    ("TcamModifyTest", 3, 16),
    ("RegisterConcurrencyTest", 3, 16),
    ("MaintenanceShareTest", 3, 16),
    ("MaintenanceShareDenseTest", 3, 16),
]

# Full-size tests, with their module. Those marked for CI run in make test,
# the others in make test-full.
FULL_TESTS = [
    ("full_size_tests", "FullSizeMergeTest", True),
    ("full_size_tests", "FullSizeRandomSeedElm", True),
    ("full_size_tests", "FullSizeTcamTest", False),
    ("full_size_tests", "FullSizeGangMoveTest", False),
    ("full_size_tests", "FullSizeRandomTest", False),
    ("top_tests", "InitEndTest", False),
]


# Tests run only by make test-full, because the tests left in make test
# reach every line, branch and cover-point bin they reach (doc/testplan.rst)
OUT_OF_CI = {"RandomSeedBirch", "RandomBudgetTest"}

# Failing tests kept in the suite, each listed in doc/known_issues.rst
KNOWN_ISSUES = {}


def cases(tests, module):
    seen = set()
    for name, tiles, entries in tests:
        marks = [pytest.mark.full] if name in OUT_OF_CI else []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))

        # A test run at a second size is named after its build as well
        test_id = name if name not in seen else f"{name}-tiles{tiles}"
        seen.add(name)
        yield pytest.param(module, name, tiles, entries, id=test_id, marks=marks)


def full_cases():
    for module, name, in_ci in FULL_TESTS:
        marks = [] if in_ci else [pytest.mark.full]
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(module, name, 12, 64, id=name, marks=marks)


def sources():
    return sim.file_list() + [HARNESS]


def run_top(module, name, tiles, entries):
    build_name = f"top/tiles{tiles}_tcam{entries}"
    build_dir = sim.BUILD / build_name
    sim.run(TOPLEVEL, module, TEST_DIR, sources=sources(),
            parameters={"NumTiles": tiles, "TcamEntries": entries},
            build_name=build_name, testcase=name, ports_only=True,
            extra_env={"DACL_NUM_TILES": str(tiles), "DACL_TCAM_ENTRIES": str(entries),
                       "DACL_COVERAGE_DIR": str(build_dir)})


@pytest.mark.parametrize("module, name, tiles, entries", list(cases(TESTS, "top_tests")))
def test_top(module, name, tiles, entries):
    run_top(module, name, tiles, entries)


@pytest.mark.parametrize("module, name, tiles, entries", list(full_cases()))
def test_top_full(module, name, tiles, entries):
    run_top(module, name, tiles, entries)

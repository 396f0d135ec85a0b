# ============================================================================
# test_top_update.py : top-level command status, purge and counter tests
# ============================================================================

import pytest

from test_top import run_top

MODULE = "update_tests"
TILES = 3
TCAM_ENTRIES = 16
SMALL_TILES = 1

TESTS = [
    "PartialPurgeTest",
    "PartialPurgeOrderTest",
    "StaleSlotInsertTest",
    "StalledCounterReadTest",
    "TcamDeleteEmptyTest",
    "TcamDeleteTwiceTest",
    "TcamDeletePoisonedTest",
    "CountSingleRemoveTest",
    "CountSingleInsertTest",
    "TcamBitsSingleTest",
    "BoundaryMarkedRefusalTest",
    "TcamBitsDoubleTest",
]

# Tests on the 1-tile build, which test_top.py shares
SMALL_TESTS = [
    "TcamBitsSingleProbeTest",
    "ProfileSingleCommandsTest",
    "TcamDeleteBothBanksTest",
]

# Failing tests kept in the suite, with the reason
KNOWN_ISSUES = {}


def cases():
    for name in TESTS:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, id=name, marks=marks)


def small_cases():
    for name in SMALL_TESTS:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, SMALL_TILES, TCAM_ENTRIES, id=name, marks=marks)


# Same build and run as test_top.py, so every top-level file of this
# configuration shares one build
@pytest.mark.parametrize("name", list(cases()))
def test_top_update(name):
    run_top(MODULE, name, TILES, TCAM_ENTRIES)


@pytest.mark.parametrize("name, tiles, entries", list(small_cases()))
def test_top_update_small(name, tiles, entries):
    run_top(MODULE, name, tiles, entries)

# ============================================================================
# test_top_update.py : top-level command status, purge and counter tests
# ============================================================================

import pytest

from test_top import run_top

MODULE = "update_tests"
TILES = 3
TCAM_ENTRIES = 16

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

# Failing tests kept in the suite, with the reason
KNOWN_ISSUES = {}


def cases():
    for name in TESTS:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, id=name, marks=marks)


# Same build and run as test_top.py, so every top-level file of this
# configuration shares one build
@pytest.mark.parametrize("name", list(cases()))
def test_top_update(name):
    run_top(MODULE, name, TILES, TCAM_ENTRIES)

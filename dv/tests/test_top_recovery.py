# ============================================================================
# test_top_recovery.py : top-level recovery and rebuild tests
# ============================================================================

import pytest

from test_top import run_top

MODULE = "recovery_tests"
POISON_MODULE = "poison_tests"
REBUILD_TIME_MODULE = "rebuild_time_tests"
TILES = 3
TCAM_ENTRIES = 16

TESTS = [
    "ChunkBothCopiesTest",
    "TcamContentRecoveryTest",
    "TcamBankBitsRecoveryTest",
    "MasterRebuildMatchingTest",
    "ProfileRestoreTest",
    "BoundaryShadowRestoreTest",
    "BoundaryActiveRestoreTest",
    "BoundaryMarkedRepairTest",
    "MetadataSaturatedBoundTest",
    "MetadataRestartCommitTest",
    "MetadataRestartAddBoundaryTest",
    "MetadataRestartRemoveBoundaryTest",
    "MetadataRestartOtherTileTest",
    "BadImageEveryOpcodeTest",
    "BadCommitImageTest",
    "MalformedEveryOpcodeTest",
    "CommandStatusesTest",
    "HeaderKindsTest",
]

POISON_TESTS = [
    "PortShiftAddTest",
    "PortShiftRemoveTest",
    "ShadowDeleteTest",
    "OneCopyResyncTest",
    "OneCopyScrubTest",
    "OneCopyShiftEngineTest",
    "OneCopyShiftLookupTest",
]

REBUILD_TIME_TESTS = [
    "CommitRebuildTimeTest",
    "CommitRebuildCopyTest",
    "LandingRebuildTimeTest",
]

# Failing tests kept in the suite, each listed in doc/known_issues.rst
KNOWN_ISSUES = {}


def cases(tests=TESTS):
    for name in tests:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, id=name, marks=marks)


# Same build as test_top_errors.py
@pytest.mark.parametrize("name", list(cases()))
def test_top_recovery(name):
    run_top(MODULE, name, TILES, TCAM_ENTRIES)


@pytest.mark.parametrize("name", list(cases(POISON_TESTS)))
def test_top_poison(name):
    run_top(POISON_MODULE, name, TILES, TCAM_ENTRIES)


@pytest.mark.parametrize("name", list(cases(REBUILD_TIME_TESTS)))
def test_top_rebuild_time(name):
    run_top(REBUILD_TIME_MODULE, name, TILES, TCAM_ENTRIES)

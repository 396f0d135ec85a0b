# ============================================================================
# test_top_errors.py : top-level error injection tests
# ============================================================================

import pytest

from test_top import run_top

MODULE = "error_tests"
TILES = 3
TCAM_ENTRIES = 16
SMALL_TILES = 1
FULL_TILES = 12
FULL_TCAM_ENTRIES = 64

TESTS = [
    "ActionWordSingleTest",
    "ActionWordDoubleTest",
    "CounterSingleTest",
    "CounterDoubleTest",
    "CommandQueueSingleTest",
    "CommandQueueDoubleTest",
    "CompletionQueueSingleTest",
    "CompletionQueueDoubleTest",
    "ChunkLookupSingleTest",
    "ChunkLookupDoubleTest",
    "VectorSingleTest",
    "VectorDoubleTest",
    "ChunkEngineSingleTest",
    "ChunkEngineDoubleTest",
    "ChunkEngineRereadTest",
    "VectorMidUpdateTest",
    "PurgeVectorDoubleTest",
    "LaneMetadataSingleTest",
    "LaneMetadataDoubleTest",
    "SlotLookupSingleTest",
    "SlotLookupCommitTest",
    "SweepPeriodTest",
    "SlotMasterSingleTest",
    "SlotMasterDoubleTest",
    "SlotSweepPairTest",
    "SlotRebuildPairTest",
    "TcamSingleTest",
    "TcamDoubleTest",
    "TcamValidBitTest",
    "TcamValidBitCommitTest",
    "BoundarySingleTest",
    "BoundaryDoubleTest",
    "ProfileSingleTest",
    "ProfileDoubleTest",
    "DefaultActionSingleTest",
    "DefaultActionDoubleTest",
    "ResyncInjectionTest",
    "ScrubPassTest",
    "ActionWordScrubTest",
    "ChunkLookupScrubTest",
    "VectorScrubTest",
    "ChunkEngineScrubTest",
    "DefaultActionScrubTest",
    "LaneMetadataScrubTest",
    "LaneMetadataRebuildTest",
    "LaneMetadataRetryTest",
    "ProfileScrubSingleTest",
    "ProfileScrubDoubleTest",
    "ScrubThroughputIdleTest",
    "ScrubThroughputUpdatesTest",
    "ScrubLandingTimeTest",
    "ScrubGuardSixteenTest",
    "ScrubGuardFourTest",
]

# Tests on the 1-tile build, which test_top.py shares
SMALL_TESTS = [
    "ActionWordErrorCountTest",
    "TcamActionWordErrorCountTest",
    "ActionWordMixedCountTest",
    "ActionWordMixedStallCountTest",
    "ActionWordMissCountTest",
    "ActionWordMissStallCountTest",
    "ChunkLookupErrorCountTest",
    "VectorErrorCountTest",
    "TcamContentErrorCountTest",
    "TcamBitsErrorCountTest",
    "BoundaryErrorCountTest",
    "BoundaryAddMarkedTest",
    "BoundaryRemoveMarkedTest",
    "BoundaryAddCountUpsetTest",
    "InsertCountUpsetTest",
    "BoundaryRemoveCountUpsetTest",
    "BoundaryWrittenUpsetTest",
    "InsertWrittenUpsetTest",
    "ProfileErrorCountTest",
    "DefaultActionErrorCountTest",
]

# Tests also run on the full-size build, in make test-full only
FULL_TESTS = [
    "ScrubPassTest",
]

# Failing tests kept in the suite, each listed in doc/known_issues.rst
KNOWN_ISSUES = {
}
FULL_KNOWN_ISSUES = {
}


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


def full_cases():
    for name in FULL_TESTS:
        marks = [pytest.mark.full]
        if name in FULL_KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=FULL_KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, FULL_TILES, FULL_TCAM_ENTRIES, id=name, marks=marks)


# Same build and run as test_top.py, so every top-level file of this
# configuration shares one build
@pytest.mark.parametrize("name", list(cases()))
def test_top_errors(name):
    run_top(MODULE, name, TILES, TCAM_ENTRIES)


@pytest.mark.parametrize("name, tiles, entries", list(small_cases()))
def test_top_errors_small(name, tiles, entries):
    run_top(MODULE, name, tiles, entries)


# The 12-tile build of the full-size tests in test_top.py
@pytest.mark.parametrize("name, tiles, entries", list(full_cases()))
def test_top_errors_full(name, tiles, entries):
    run_top(MODULE, name, tiles, entries)

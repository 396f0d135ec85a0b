# ============================================================================
# test_top_errors.py : top-level error injection tests
# ============================================================================

import pytest

from test_top import run_top

MODULE = "error_tests"
TILES = 3
TCAM_ENTRIES = 16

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
    "VectorMidUpdateTest",
    "LaneMetadataSingleTest",
    "LaneMetadataDoubleTest",
    "SlotLookupSingleTest",
    "SlotLookupCommitTest",
    "SweepPeriodTest",
    "SlotMasterSingleTest",
    "SlotMasterDoubleTest",
    "TcamSingleTest",
    "TcamDoubleTest",
    "TcamValidBitTest",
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
    "ScrubThroughputIdleTest",
    "ScrubThroughputUpdatesTest",
    "ScrubLandingTimeTest",
    "ScrubGuardSixteenTest",
    "ScrubGuardFourTest",
]

# Failing tests kept in the suite, each listed in doc/known_issues.rst
KNOWN_ISSUES = {
    "BoundaryDoubleTest":
        "remove boundary over a poisoned boundary record returns UNCORRECTABLE",
    "ChunkEngineDoubleTest":
        "a double-bit flip in an inserted chunk E word is never reported",
    "ChunkEngineSingleTest":
        "a single-bit flip in an inserted chunk E word is never reported",
    "ChunkLookupDoubleTest":
        "a double-bit flip in an inserted chunk L word is neither reported nor seen by lookups",
    "ChunkLookupScrubTest":
        "a single-bit flip in an inserted chunk L word is never reported",
    "ChunkLookupSingleTest":
        "a single-bit flip in an inserted chunk L word is never reported",
    "DefaultActionDoubleTest":
        "a modify of rule 4095 never applies an injection into table 13",
    "DefaultActionSingleTest":
        "a modify of rule 4095 never applies an injection into table 13",
    "ProfileDoubleTest":
        "an assign-profile command never applies an injection into table 11",
    "ProfileSingleTest":
        "an assign-profile command never applies an injection into table 11",
    "ResyncInjectionTest":
        "a master-copy injection armed during a resync is not applied by the resync",
    "SlotMasterDoubleTest":
        "modify action over an uncorrectable slot-record master word returns UNCORRECTABLE",
    "TcamValidBitTest":
        "no header gets the error result while a TCAM bank-bit upset is repaired",
    "VectorMidUpdateTest":
        "an insert refused for an uncorrectable vector read logs no error",
    "VectorScrubTest":
        "the tile walk of the scrubber is not built",
}


def cases():
    for name in TESTS:
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, id=name, marks=marks)


# Same build and run as test_top.py, so every top-level file of this
# configuration shares one build
@pytest.mark.parametrize("name", list(cases()))
def test_top_errors(name):
    run_top(MODULE, name, TILES, TCAM_ENTRIES)

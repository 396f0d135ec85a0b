# ============================================================================
# conftest.py : test order and markers of the pytest suite
# ============================================================================

# Tests that run for minutes go first, longest first by their last measured
# run time, so that pytest-xdist does not end on one long test. Each pattern
# is matched against the start of a test name or against a test file name,
# in this order, and every other test follows in collection order.
LONG_FIRST = [
    "test_engine",
    "test_top[RandomBudgetTest",
    "test_top_errors[ScrubThroughputUpdatesTest",
    "test_tile",
    "test_top_update[StalledCounterReadTest",
    "test_formal_sva",
    "test_top_update[PartialPurgeTest",
    "test_top[ThroughputUpdatesTest",
    "test_top[MaintenanceShareTest",
    "test_top_errors[ScrubPassTest",
    "test_top[RandomSeedBirch",
    "test_top[RandomSeedAlder",
    "test_top_full",
    "test_top[RandomSeedCedar",
    "test_top[",
    "test_top_errors[",
    "test_top_update[",
    "test_host",
    "test_key_extract",
]


def pytest_configure(config):
    config.addinivalue_line("markers", "full: top-level test at 12 tiles and 64 TCAM "
                                       "entries, run by make test-full")


def build_group(item):
    """Tests of one top-level configuration share one simulation build, and
    so do the cases of the engine testbench and of its lane twins."""
    callspec = getattr(item, "callspec", None)
    if callspec and {"tiles", "entries"} <= set(callspec.params):
        return ("top", callspec.params["tiles"], callspec.params["entries"])
    if item.path.stem in ("test_top_errors", "test_top_update"):
        return ("top", item.module.TILES, item.module.TCAM_ENTRIES)
    if item.path.stem == "test_engine" and callspec:
        return ("engine",)
    if item.originalname == "test_lane_twins_in_engine_testbench":
        return ("engine_twins",)
    return item.nodeid


def pytest_collection_modifyitems(config, items):
    def rank(item):
        for index, pattern in enumerate(LONG_FIRST):
            if item.name.startswith(pattern) or item.path.stem == pattern:
                return index
        return len(LONG_FIRST)

    # The first test of each build goes ahead of the others, so that the
    # builds run in parallel rather than one after another on a lock
    items.sort(key=rank)
    groups = set()
    first, rest = [], []
    for item in items:
        group = build_group(item)
        (rest if group in groups else first).append(item)
        groups.add(group)
    items[:] = first + rest

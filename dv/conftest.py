# ============================================================================
# conftest.py : test order and markers of the pytest suite
# ============================================================================

# Tests that run for minutes go first, so that pytest-xdist does not end on
# one long test. Each pattern is matched against the start of a test name
# or against a test file name, in this order, and every other test follows
# in collection order.
LONG_FIRST = [
    "test_top[RandomSeedAlder",
    "test_top_full",
    "test_top[RandomSeedBirch",
    "test_top[RandomBudgetTest",
    "test_engine",
    "test_top[RandomSeedCedar",
    "test_top[MaintenanceShareTest",
    "test_top[ThroughputUpdatesTest",
    "test_top[",
    "test_formal_sva",
    "test_tile",
    "test_host",
    "test_key_extract",
]


def pytest_configure(config):
    config.addinivalue_line("markers", "full: top-level test at 12 tiles and 64 TCAM "
                                       "entries, run by make test-full")


def build_group(item):
    """Tests of one top-level configuration share one simulation build."""
    callspec = getattr(item, "callspec", None)
    if callspec and {"tiles", "entries"} <= set(callspec.params):
        return ("top", callspec.params["tiles"], callspec.params["entries"])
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

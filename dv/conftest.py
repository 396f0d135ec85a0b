# ============================================================================
# conftest.py : test order, scheduling and markers of the pytest suite
# ============================================================================

import itertools
import json
import os
import resource
import time

import pytest

import sim

# Builds that take minutes, largest first, by their build group. The first
# test of each starts on a worker of its own, so that these builds run side
# by side from the start of the session.
LARGEST_BUILDS = [
    ("top", 12, 64),
    ("engine",),
    ("top", 3, 16),
    ("top", 1, 16),
    "dv/tests/test_tile.py::test_prio_resolve",
    "dv/tests/test_edge.py::test_port_range",
    "dv/tests/test_host.py::test_host_regs_sim",
]

# Tests that run for minutes go first, longest first by their last measured
# run time, so that pytest-xdist does not end on one long test. Each pattern
# is matched against the start of a test name or against a test file name,
# in this order, and every other test follows in collection order.
LONG_FIRST = [
    "test_engine[collision_landing",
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
    "test_top_errors_full",
    "test_top_full",
    "test_top[RandomSeedCedar",
    "test_top[",
    "test_top_errors[",
    "test_top_update[",
    "test_host",
    "test_key_extract",
]

_jobserver = None


def pytest_configure(config):
    config.addinivalue_line("markers", "full: test left out of make test, because its "
                                       "reach is held by the others, run by make test-full")
    config.addinivalue_line("markers", "reduced: unit test at a reduced parameter of the "
                                       "layout runs, run by make test-full")

    # One pool of compile jobs for every build of the session, and a number
    # of Verilator conversions at a time set once from the free memory
    global _jobserver
    if not hasattr(config, "workerinput"):
        slots = int(os.environ.get("DACL_BUILD_JOBS", str(sim.usable_cores())))
        _jobserver = sim.start_jobserver(slots, sim.BUILD)
        os.environ.setdefault("DACL_CONVERSIONS", str(sim.conversion_slots()))


def pytest_unconfigure(config):
    global _jobserver
    sim.stop_jobserver(_jobserver)
    _jobserver = None


def build_group(item):
    """Tests of one top-level configuration share one simulation build, and
    so do the cases of the engine and lane metadata testbenches."""
    callspec = getattr(item, "callspec", None)
    if callspec and {"tiles", "entries"} <= set(callspec.params):
        return ("top", callspec.params["tiles"], callspec.params["entries"])
    if item.path.stem in ("test_top_errors", "test_top_update", "test_top_recovery"):
        return ("top", item.module.TILES, item.module.TCAM_ENTRIES)
    if item.name == "test_scrubber_top":
        return ("top", item.module.TOP_TILES, item.module.TOP_TCAM_ENTRIES)
    if item.path.stem == "test_engine" and callspec:
        return ("engine",)
    if item.path.stem == "test_lane_meta":
        return ("lane_meta",)
    return item.nodeid


def rank(item):
    for index, pattern in enumerate(LONG_FIRST):
        if item.name.startswith(pattern) or item.path.stem == pattern:
            return index
    return len(LONG_FIRST)


def build_rank(item):
    group = build_group(item)
    return LARGEST_BUILDS.index(group) if group in LARGEST_BUILDS else len(LARGEST_BUILDS)


# The order is set after the -m selection has left out the tests of make
# test-full, because a test left out cannot lead the tests of its build
@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(config, items):
    if os.environ.get("DACL_TEST_ORDER") == "collection":
        return

    # The first test of each build goes ahead of the others, so that the
    # builds run in parallel rather than one after another on a lock. The
    # first tests of the largest builds lead.
    items.sort(key=rank)
    groups = set()
    first, rest = [], []
    for item in items:
        group = build_group(item)
        (rest if group in groups else first).append(item)
        groups.add(group)
    first.sort(key=build_rank)
    items[:] = first + rest


# ============================================================================
# CPU time per test
# ============================================================================

# With DACL_CPU_RECORD set, every test appends its wall time and the CPU
# time of the worker and of its children (builds and simulators) to that
# file, one JSON line per test
@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_protocol(item, nextitem):
    record = os.environ.get("DACL_CPU_RECORD")
    if not record:
        yield
        return

    def cpu(who):
        usage = resource.getrusage(who)
        return usage.ru_utime + usage.ru_stime

    start = time.time()
    own, children = cpu(resource.RUSAGE_SELF), cpu(resource.RUSAGE_CHILDREN)
    yield
    line = {"test": item.nodeid, "start": start, "wall": time.time() - start,
            "self": cpu(resource.RUSAGE_SELF) - own,
            "children": cpu(resource.RUSAGE_CHILDREN) - children}
    with open(record, "a") as output:
        output.write(json.dumps(line) + "\n")


# ============================================================================
# Scheduling
# ============================================================================

@pytest.hookimpl(tryfirst=True, optionalhook=True)
def pytest_xdist_make_scheduler(config, log):
    if config.getvalue("dist") != "load":
        return None
    from xdist.scheduler import LoadScheduling

    class OneAheadScheduling(LoadScheduling):
        """Load scheduling that deals the first tests round the workers and
        then keeps each worker one test ahead. A worker needs its next test
        before it runs the current one, so a longer queue would hold tests
        behind a long build while other workers stand idle."""

        def __init__(self, config, log=None):
            super().__init__(config, log)
            self.maxschedchunk = 1

        def schedule(self):
            if self.collection is not None or not self._check_nodes_have_same_collection():
                super().schedule()
                return
            self.collection = next(iter(self.node2collection.values()))
            self.pending[:] = range(len(self.collection))
            for node in itertools.chain(self.nodes, self.nodes):
                self._send_tests(node, 1)
            if not self.pending:
                for node in self.nodes:
                    node.shutdown()

    return OneAheadScheduling(config, log)

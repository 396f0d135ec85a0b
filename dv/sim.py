# ============================================================================
# sim.py : Verilator build and run helper for the cocotb tests
# ============================================================================

import os
import sys
import zlib
from pathlib import Path

from cocotb_tools.check_results import get_results
import cocotb_tools.runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
BUILD = Path(os.environ.get("DACL_BUILD", ROOT / "build"))

cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("DACL_BUILD_JOBS", "4"))


def file_list(name="dacl_sim.f"):
    """Sources of a .f list and the lists it includes with -f, relative to
    the repository root."""
    sources = []
    words = iter((RTL / name).read_text().split())
    for word in words:
        if word == "-f":
            sources += file_list(Path(next(words)).name)
        elif not word.startswith("//"):
            sources.append(ROOT / word)
    return sources


def reset_seed(test_module, testcase):
    """Fixed seed of the random initial state, named after the test."""
    name = f"{test_module}:{testcase or 'all'}"
    return zlib.crc32(name.encode()) % 0x7FFFFFFF + 1


def run(toplevel, test_module, test_dir, sources=None, parameters=None,
        build_name=None, testcase=None, extra_env=None, waves=False, seed=None):
    """Build toplevel with assertions on, run one cocotb test module and
    fail unless at least one test ran and none failed."""
    test_dir = str(Path(test_dir).resolve())
    for path in (str(ROOT / "dv"), test_dir):
        if path not in sys.path:
            sys.path.insert(0, path)
    sources = sources if sources is not None else file_list()
    parameters = parameters or {}
    build_dir = BUILD / (build_name or toplevel)
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        build_dir=str(build_dir),
        parameters=parameters,
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "-Wno-MULTIDRIVEN",
        ] + (["--trace-fst", "--trace-structs"] if waves else []),
        timescale=("1ns", "1ps"),
        waves=waves,
    )
    env = dict(extra_env or {})
    state_seed = reset_seed(test_module, testcase)
    results_xml = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=str(build_dir),
        build_dir=str(build_dir),
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{state_seed}"],
        extra_env=env,
        seed=seed if seed is not None else state_seed,
        waves=waves,
    )
    tests, failed = get_results(results_xml)
    assert tests > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {tests} tests failed"
    return tests

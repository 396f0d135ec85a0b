# ============================================================================
# test_gate_top.py : five-rule classifier test on the synthesized netlist
# ============================================================================

import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

import sim

TOP_DIR = sim.ROOT / "dv" / "top"
TOPLEVEL = "dacl_top_harness"
HARNESS = TOP_DIR / "dacl_top_harness.sv"

GATE_DIR = sim.BUILD / "gate"
NETLIST = Path(os.environ.get("DACL_GATE_NETLIST", GATE_DIR / "dacl_top_gate.v"))
WIDTHS = Path(os.environ.get("DACL_GATE_PKG", GATE_DIR / "dacl_gate_pkg.sv"))
TILES = int(os.environ.get("DACL_GATE_TILES", "1"))
ENTRIES = int(os.environ.get("DACL_GATE_TCAM_ENTRIES", "16"))


def sources():
    macros = sorted((sim.RTL / "asap7").glob("*.sv"))
    return macros + [WIDTHS, NETLIST, HARNESS]


# Icarus through cocotb, with the harness and the test of make test. The
# harness reads only the port widths from dacl_pkg, which the joined netlist
# leaves in a package of its own.
def test_gate_five_rule():
    for path in (NETLIST, WIDTHS):
        assert path.is_file(), f"{path}: missing, made by syn/gate_netlist.py"
    for path in (str(sim.ROOT / "dv"), str(TOP_DIR)):
        if path not in sys.path:
            sys.path.insert(0, path)

    build_dir = GATE_DIR / "icarus"
    parameters = {"NumTiles": TILES, "TcamEntries": ENTRIES}
    runner = get_runner("icarus")
    runner.build(sources=[str(source) for source in sources()], hdl_toplevel=TOPLEVEL,
                 build_dir=str(build_dir), parameters=parameters,
                 timescale=("1ns", "1ps"), always=True)
    results_xml = runner.test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module="top_tests",
        test_dir=str(build_dir),
        build_dir=str(build_dir),
        testcase="FiveRuleTest",
        parameters=parameters,
        extra_env={"DACL_NUM_TILES": str(TILES), "DACL_TCAM_ENTRIES": str(ENTRIES),
                   "DACL_COVERAGE_DIR": str(build_dir)},
        timescale=("1ns", "1ps"),
    )
    tests, failed = get_results(results_xml)
    assert tests == 1, f"FiveRuleTest: {tests} tests ran"
    assert failed == 0, "FiveRuleTest failed on the netlist"

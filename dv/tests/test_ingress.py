# ============================================================================
# test_ingress.py : ingress unit testbench entry point
# ============================================================================

from pathlib import Path

import sim

TEST_DIR = Path(__file__).resolve().parent.parent / "ingress"
SOURCES = [sim.RTL / "dacl_pkg.sv",
           sim.RTL / "dacl_ingress.sv",
           sim.RTL / "dacl_ingress_checker.sv"]


def test_ingress():
    sim.run("dacl_ingress", "ingress_tests", TEST_DIR, sources=SOURCES,
            build_name="ingress")

# ============================================================================
# test_edge.py : port range, TCAM, action and counter unit tests
# ============================================================================

from pathlib import Path

import pytest

import sim

EDGE = Path(__file__).resolve().parent.parent / "edge"
RTL = sim.RTL

COMMON = ["dacl_pkg.sv", "dacl_secded_enc.sv", "dacl_secded_dec.sv", "dacl_ram_sp.sv",
          "dacl_ram_1r1w.sv"]


def sources(*names, harness=None):
    files = [RTL / name for name in COMMON + list(names)]
    if harness:
        files.append(EDGE / harness)
    return files


def test_port_range():
    sim.run(
        "dacl_port_range",
        "port_range_tests",
        EDGE,
        sources=sources("dacl_port_bounds.sv", "dacl_port_range.sv",
                        "dacl_port_bounds_checker.sv", "dacl_port_range_checker.sv"),
        build_name="edge/port_range",
    )


@pytest.mark.parametrize("entries", [64, 16])
def test_tcam(entries):
    sim.run(
        "dacl_tcam",
        "tcam_tests",
        EDGE,
        sources=sources("dacl_tcam.sv", "dacl_tcam_checker.sv"),
        parameters={"TcamEntries": entries},
        build_name=f"edge/tcam_{entries}",
        extra_env={"DACL_TCAM_ENTRIES": str(entries)},
    )


def test_tcam_cmd():
    sim.run(
        "dacl_update_tcam_cmd",
        "tcam_cmd_tests",
        EDGE,
        sources=sources("dacl_update_pkg.sv", "dacl_update_tcam_cmd.sv"),
        build_name="edge/tcam_cmd",
    )


@pytest.mark.parametrize("tiles", [1, 12])
def test_action_format(tiles):
    sim.run(
        "dacl_action_format_harness",
        "action_format_tests",
        EDGE,
        sources=sources("dacl_action_format.sv", "dacl_action_format_checker.sv",
                        harness="dacl_action_format_harness.sv"),
        parameters={"NumTiles": tiles, "TcamEntries": 16},
        build_name=f"edge/action_format_{tiles}",
        extra_env={"DACL_NUM_TILES": str(tiles), "DACL_TCAM_ENTRIES": "16"},
    )


@pytest.mark.parametrize("tiles", [1, 12])
def test_counters(tiles):
    sim.run(
        "dacl_counters_harness",
        "counters_tests",
        EDGE,
        sources=sources("dacl_counters.sv", "dacl_counters_checker.sv",
                        harness="dacl_counters_harness.sv"),
        parameters={"NumTiles": tiles, "TcamEntries": 16},
        build_name=f"edge/counters_{tiles}",
        extra_env={"DACL_NUM_TILES": str(tiles), "DACL_TCAM_ENTRIES": "16"},
    )

# ============================================================================
# test_common.py : SECDED, RAM wrapper and epoch controller tests
# ============================================================================

from pathlib import Path

import pytest

import sim

COMMON = Path(__file__).resolve().parent.parent / "common"
RTL = sim.RTL


def rtl(*names):
    return [RTL / "dacl_pkg.sv"] + [RTL / name for name in names]


# ============================================================================
# SECDED
# ============================================================================

# Every width is instanced in one build, and each case drives its own
@pytest.mark.parametrize("data_w", [6, 17, 39, 64, 266])
def test_secded(data_w):
    sim.run(
        "dacl_secded_widths_tb",
        "test_secded",
        COMMON,
        sources=rtl("dacl_secded_enc.sv", "dacl_secded_dec.sv")
        + [COMMON / "dacl_secded_tb.sv", COMMON / "dacl_secded_widths_tb.sv"],
        build_name="common/secded",
        extra_env={"DACL_DATA_W": str(data_w)},
    )


# ============================================================================
# RAM wrappers
# ============================================================================

SP_TESTS = ["sp_hold", "sp_random"]
DUAL_TESTS = ["dual_read_during_write", "dual_mask", "dual_hold", "dual_random"]
MACRO_MODELS = sorted((RTL / "asap7").glob("*.sv"))

# Every shape of one macro mapping is instanced in one build, and each case
# drives its own. Macro shapes picked by the wrappers: 266x64 on
# fakeram7_64x256 beside fakeram7_64x21, 39x300 on three rows of
# fakeram7_128x64, 70x200 on two rows of fakeram7_128x64 beside one
# fakeram7_256x32, 44x128 on one fakeregfile_128x64, 88x200 on two rows of
# fakeregfile_128x64 for each of two column groups.
RAM_CASES = [
    ("sp", 16, 32, False),
    ("sp", 39, 300, False),
    ("sp", 266, 64, True),
    ("sp", 39, 300, True),
    ("sp", 70, 200, True),
    ("1r1w", 12, 16, False),
    ("1r1w", 44, 128, False),
    ("1r1w", 44, 128, True),
    ("1r1w", 88, 200, True),
]


@pytest.mark.parametrize("kind,width,depth,macros", RAM_CASES,
                         ids=[f"{k}_{w}x{d}{'_asap7' if m else ''}" for k, w, d, m in RAM_CASES])
def test_ram(kind, width, depth, macros):
    sources = rtl("dacl_ram_sp.sv", "dacl_ram_1r1w.sv") + [COMMON / "dacl_ram_shapes_tb.sv"]
    if macros:
        sources = [COMMON / "dacl_macro_define.sv"] + sources[:1] + MACRO_MODELS + sources[1:]
    sim.run(
        "dacl_ram_shapes_tb",
        "test_ram",
        COMMON,
        sources=sources,
        build_name=f"common/ram{'_asap7' if macros else ''}",
        testcase=SP_TESTS if kind == "sp" else DUAL_TESTS,
        extra_env={"DACL_RAM_KIND": kind, "DACL_RAM_WIDTH": str(width),
                   "DACL_RAM_DEPTH": str(depth)},
    )


# ============================================================================
# Epoch controller
# ============================================================================

def test_epoch_ctrl():
    sim.run(
        "dacl_epoch_ctrl",
        "test_epoch_ctrl",
        COMMON,
        sources=rtl("dacl_epoch_ctrl.sv", "dacl_epoch_ctrl_checker.sv"),
        build_name="common/epoch_ctrl",
    )


# Both tests run on one build
def test_epoch_checker_catches_underflow(capfd):
    """The bound checker must stop a run that retires from an empty bank."""
    with pytest.raises((AssertionError, RuntimeError, SystemExit)):
        sim.run(
            "dacl_epoch_ctrl",
            "test_epoch_checker",
            COMMON,
            sources=rtl("dacl_epoch_ctrl.sv", "dacl_epoch_ctrl_checker.sv"),
            build_name="common/epoch_ctrl",
        )
    captured = capfd.readouterr()
    assert "a_no_underflow" in captured.out + captured.err

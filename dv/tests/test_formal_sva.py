# ============================================================================
# test_formal_sva.py : Verilator run of the formal property twins
# ============================================================================

import fcntl
import importlib.util
import os
import subprocess
from pathlib import Path

import pytest

import sim

ROOT = Path(__file__).resolve().parent.parent.parent
RTL = ROOT / "rtl"
FORMAL = ROOT / "dv" / "formal"
BUILD = Path(os.environ.get("DACL_BUILD", ROOT / "build")) / "formal" / "sva"

UNITS = ["dacl_pkg.sv", "dacl_secded_enc.sv", "dacl_secded_dec.sv", "dacl_ram_sp.sv",
         "dacl_action_format.sv", "dacl_epoch_ctrl.sv"]
TWINS = [FORMAL / "dacl_formal_sva.sv", FORMAL / "dacl_formal_sva_tb.sv"]
SEEDS = [1, 29, 4242]

# The planted bugs are shared with the proof runner
_spec = importlib.util.spec_from_file_location("run_formal", FORMAL / "run_formal.py")
run_formal = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(run_formal)


def build(name, rtl_files):
    """Build the twin testbench over the given unit sources. Workers that
    need the same build wait on its lock, and a later one finds it made."""
    folder = BUILD / name
    folder.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "dacl_formal_sva_tb", "-Mdir", str(folder / "obj")]
    command += [str(path) for path in rtl_files + TWINS]
    with open(folder / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
    assert result.returncode == 0, result.stdout[-4000:]
    return folder / "obj" / "Vdacl_formal_sva_tb"


def run(binary, seed):
    return subprocess.run([str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
                          stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True, timeout=300)


@pytest.fixture(scope="module")
def clean_binary():
    return build("clean", [RTL / name for name in UNITS])


@pytest.mark.parametrize("seed", SEEDS)
def test_twins_hold(clean_binary, seed):
    result = run(clean_binary, seed)
    assert result.returncode == 0, result.stdout[-4000:]
    assert "TWINS PASS" in result.stdout, result.stdout[-4000:]


# Deliberate test bugs on copies of the RTL. Each must trip a twin assertion.
@pytest.mark.parametrize("mutant", run_formal.MUTANTS, ids=[m[0] for m in run_formal.MUTANTS])
def test_twins_catch_planted_bug(mutant):
    name, rtl_name, old, new, _, _ = mutant
    source = (RTL / rtl_name).read_text()
    assert source.count(old) == 1, f"{name}: line not found once in {rtl_name}"
    folder = BUILD / "mutants" / name
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / rtl_name
    copy.write_text(source.replace(old, new))
    files = [copy if unit == rtl_name else RTL / unit for unit in UNITS]
    binary = build(f"mutants/{name}", files)
    result = run(binary, SEEDS[0])
    assert result.returncode != 0, f"{name} survived the twins"
    assert "u_order_sva" in result.stdout or "u_drain_sva" in result.stdout, \
        result.stdout[-4000:]

# ============================================================================
# sim.py : Verilator build and run helper for the cocotb tests
# ============================================================================

import fcntl
import hashlib
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import time
import zlib
from contextlib import contextmanager
from pathlib import Path

from cocotb_tools.check_results import get_results
import cocotb_tools.runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
BUILD = Path(os.environ.get("DACL_BUILD", ROOT / "build"))
STAMP = "dacl_build.json"

cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("DACL_BUILD_JOBS", "4"))
JOBSERVER_OPTION = "--jobserver-auth=fifo:"

# Compile through ccache when it is installed. Most C++ of a build, and all
# of the Verilator runtime, is the same in every build and mutant copy.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))

BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-MULTIDRIVEN",
]
WAVE_ARGS = ["--trace-fst", "--trace-structs"]

# Line and branch coverage, with one data file per simulation
COVERAGE = os.environ.get("DACL_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line"]
COVERAGE_DATA = BUILD / "coverage" / "data"
coverage_runs = 0
SOURCE_SUFFIXES = {".sv", ".svh", ".v", ".vlt"}

# Memory held by one Verilator conversion. The 12-tile top level peaks at
# about 2.5 GB, and the other large builds at 1 to 1.6 GB.
CONVERSION_MB = 3000

# C++ optimisation of the model's per-cycle code, in place of Verilator's
# -Os. It takes about 40 % less compile time on the large builds, and the
# model runs as fast (doc/testplan.rst, section 7.2).
OPT_FAST = os.environ.get("DACL_OPT_FAST", "-O1")

# Builds whose per-cycle code is compiled without optimisation, because
# their compilation at -O1 costs more CPU time than -O0 loses in their
# simulations (doc/testplan.rst, section 7.2). DACL_OPT_FAST overrides them.
OPT_FAST_BUILDS = {
    "top/tiles12_tcam64": "-O0",
}

# The runtime stays at Verilator's -Os. At -O0 it compiles 9 s faster but
# the cocotb VPI calls in it make every simulation about 30 % slower.
OPT_GLOBAL = os.environ.get("DACL_OPT_GLOBAL", "-Os")

# C++ compiler of the models, clang++ where it is installed, because it
# compiles a model in about a fifth less CPU time than g++. Its precompiled
# header names the build folder, so a copy of a build in another folder
# misses the compiler cache (doc/testplan.rst, section 7.2).
CXX = os.environ.get("DACL_CXX", "clang++" if shutil.which("clang++") else "g++")

# C++ file layout. The per-cycle code goes into eight files, which clang++
# compiles in about 15 % less CPU time than Verilator's own layout.
OUTPUT_SPLIT = os.environ.get("DACL_OUTPUT_SPLIT", "")
OUTPUT_GROUPS = os.environ.get("DACL_OUTPUT_GROUPS", "8")


class DaclVerilator(cocotb_tools.runner.Verilator):
    """Verilator runner with the project's build settings."""

    def __init__(self, ports_only=False, public=None, opt_fast=OPT_FAST):
        super().__init__()
        self.ports_only = ports_only
        self.public = public
        self.opt_fast = opt_fast
        self.cpu = {}

    def _build_command(self):
        verilate, compile_model = super()._build_command()

        # A testbench that touches only the top-level ports gets a build
        # without every internal signal made public, which compiles and runs
        # faster. One that reads a few internal signals names them in a
        # control file.
        if self.ports_only or self.public:
            verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
            verilate[1:1] = ["--public-depth", "1"] + ([str(self.public)] if self.public else [])

        # Sources are named relative to the build folder. Assertion messages
        # in the C++ carry the file name, so the same build in a mutant copy
        # or another checkout then gives the same C++ and hits the compiler
        # cache.
        verilate = [relative_source(arg, self.build_dir) for arg in verilate]

        # Under a shared jobserver the compile jobs come from its pool. A -j
        # of our own would make this make leave the pool.
        if joined_jobserver() and "-j" in compile_model:
            index = compile_model.index("-j")
            del compile_model[index:index + 2]

        if OUTPUT_SPLIT:
            verilate[1:1] = ["--output-split", OUTPUT_SPLIT]
        if OUTPUT_GROUPS:
            verilate[1:1] = ["--output-groups", OUTPUT_GROUPS]

        compile_model += [f"CXX={CXX}", f"LINK={CXX}", f"OPT_FAST={self.opt_fast}",
                          f"OPT_GLOBAL={OPT_GLOBAL}"]
        return [verilate, compile_model]

    def _execute_cmds(self, cmds, cwd, stdout=None):
        if len(cmds) == 2 and cmds[1][:1] == ["make"]:
            with conversion_slot():
                with self.timed("conversion"):
                    super()._execute_cmds(cmds[:1], cwd, stdout)
            with self.timed("compilation"):
                super()._execute_cmds(cmds[1:], cwd, stdout)
        else:
            super()._execute_cmds(cmds, cwd, stdout)

    @contextmanager
    def timed(self, step):
        start = children_cpu()
        yield
        self.cpu[step] = round(children_cpu() - start, 1)


# ============================================================================
# Shared compile jobs
# ============================================================================

def joined_jobserver():
    """True when MAKEFLAGS names a jobserver FIFO that exists."""
    flags = os.environ.get("MAKEFLAGS", "")
    for word in flags.split():
        if word.startswith(JOBSERVER_OPTION):
            return Path(word[len(JOBSERVER_OPTION):]).exists()
    return False


def make_has_fifo_jobserver():
    """GNU make takes a FIFO jobserver from version 4.4."""
    try:
        banner = subprocess.run(["make", "--version"], stdout=subprocess.PIPE,
                                stderr=subprocess.DEVNULL, text=True).stdout
    except OSError:
        return False
    version = re.match(r"GNU Make (\d+)\.(\d+)", banner)
    return bool(version) and tuple(map(int, version.groups())) >= (4, 4)


def start_jobserver(slots, folder):
    """Open a make jobserver of the given slots and name it in MAKEFLAGS, so
    that the model builds of this process and its children share one pool.
    Returns None when a pool is already joined or make is too old.

    The descriptor stays open until stop_jobserver, because a FIFO loses its
    tokens when the last descriptor closes. Note that every make also runs
    one job on its own implicit slot."""
    if joined_jobserver() or not make_has_fifo_jobserver():
        return None
    folder.mkdir(parents=True, exist_ok=True)
    fifo = folder / f"jobserver.{os.getpid()}"
    fifo.unlink(missing_ok=True)
    os.mkfifo(fifo)
    descriptor = os.open(fifo, os.O_RDWR)
    os.write(descriptor, b"+" * max(1, slots))
    os.environ["MAKEFLAGS"] = f"-j{max(1, slots)} {JOBSERVER_OPTION}{fifo}"
    return fifo, descriptor


def stop_jobserver(jobserver):
    if jobserver:
        fifo, descriptor = jobserver
        os.close(descriptor)
        fifo.unlink(missing_ok=True)
        os.environ.pop("MAKEFLAGS", None)


# ============================================================================
# Conversions at a time
# ============================================================================

def usable_cores():
    """Cores this process may run on. Under taskset os.cpu_count() still
    gives every core of the machine, as nproc does not."""
    return len(os.sched_getaffinity(0))


def available_mb():
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) // 1024
    return 0


def conversion_slots():
    """Conversions that may run at once, from DACL_CONVERSIONS or else from
    the memory available now."""
    slots = os.environ.get("DACL_CONVERSIONS")
    if slots:
        return max(1, int(slots))
    return max(1, min(usable_cores(), available_mb() // CONVERSION_MB))


@contextmanager
def conversion_slot():
    """Hold one of the conversion slots, which are lock files shared by
    every process that names the same DACL_CONVERSION_DIR."""
    folder = Path(os.environ.get("DACL_CONVERSION_DIR", BUILD))
    folder.mkdir(parents=True, exist_ok=True)
    slots = conversion_slots()
    while True:
        for index in range(slots):
            handle = open(folder / f"conversion.{index}.lock", "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            try:
                yield
            finally:
                handle.close()
            return
        time.sleep(2)


def children_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def relative_source(arg, build_dir):
    path = Path(arg)
    if path.suffix in SOURCE_SUFFIXES and path.is_absolute() and path.is_relative_to(ROOT):
        return os.path.relpath(path, build_dir)
    return arg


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


def build_key(toplevel, sources, parameters, build_args):
    digest = hashlib.sha256()
    for source in sources:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    return {"toplevel": toplevel, "parameters": {k: str(v) for k, v in parameters.items()},
            "build_args": build_args, "sources": digest.hexdigest()}


def coverage_stem():
    """Data file stem of one simulation, from the pytest test, the worker and
    a count, so that no two simulations of a run share a file."""
    global coverage_runs
    coverage_runs += 1
    test = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    name = re.sub(r"[^\w.-]+", "_", test).strip("_") or "run"
    COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
    return (COVERAGE_DATA / f"{name}.{os.getpid()}.{coverage_runs}").absolute()


def record_build(name, cpu, wall):
    """With DACL_CPU_RECORD set, one JSON line per build made, with the CPU
    time of its conversion and of its compilation"""
    record = os.environ.get("DACL_CPU_RECORD")
    if record:
        line = {"build": name, "wall": round(wall, 1), **cpu}
        with open(record, "a") as output:
            output.write(json.dumps(line) + "\n")


def build(toplevel, sources, parameters, build_dir, waves=False, ports_only=False, public=None):
    """Build toplevel into build_dir unless the same build is already there.
    Test processes on other pytest workers wait on the lock, so one build
    serves every test of a configuration."""
    build_args = BUILD_ARGS + (COVERAGE_ARGS if COVERAGE else []) + (WAVE_ARGS if waves else [])
    key = build_key(toplevel, sources, parameters, build_args)
    key["ports_only"] = ports_only
    if public:
        key["public"] = public.read_text()
    key["cxx"] = CXX
    name = (build_dir.relative_to(BUILD).as_posix() if build_dir.is_relative_to(BUILD)
            else build_dir.name)
    opt_fast = OPT_FAST if "DACL_OPT_FAST" in os.environ else OPT_FAST_BUILDS.get(name, OPT_FAST)
    key["opt_fast"] = opt_fast
    key["opt_global"] = OPT_GLOBAL
    key["output_split"] = OUTPUT_SPLIT
    if OUTPUT_GROUPS:
        key["output_groups"] = OUTPUT_GROUPS
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = build_dir / STAMP
        binary = build_dir / toplevel
        if binary.is_file() and stamp.is_file() and json.loads(stamp.read_text()) == key:
            return
        stamp.unlink(missing_ok=True)
        start = time.time()
        runner = DaclVerilator(ports_only, public, opt_fast)
        runner.build(
            sources=[str(s) for s in sources],
            hdl_toplevel=toplevel,
            build_dir=str(build_dir),
            parameters=parameters,
            build_args=build_args,
            timescale=("1ns", "1ps"),
            waves=waves,
        )
        stamp.write_text(json.dumps(key, indent=1) + "\n")
        record_build(name, runner.cpu, time.time() - start)


def run(toplevel, test_module, test_dir, sources=None, parameters=None,
        build_name=None, testcase=None, extra_env=None, waves=False, seed=None,
        ports_only=False, plusargs=None):
    """Build toplevel with assertions on, run one cocotb test module and
    fail unless at least one test ran and none failed."""
    test_dir = str(Path(test_dir).resolve())
    for path in (str(ROOT / "dv"), test_dir):
        if path not in sys.path:
            sys.path.insert(0, path)
    sources = sources if sources is not None else file_list()
    parameters = parameters or {}
    build_dir = BUILD / (build_name or toplevel)

    # Internal signals the testbench reads, named in <toplevel>.vlt beside it
    public = Path(test_dir) / f"{toplevel}.vlt"
    build(toplevel, sources, parameters, build_dir, waves, ports_only,
          public if public.is_file() else None)

    # Each pytest test writes its own results file into the shared build
    runner = get_runner("verilator")
    state_seed = reset_seed(test_module, testcase)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{state_seed}"] + list(plusargs or [])
    extra_env = dict(extra_env or {})
    if COVERAGE:
        data = coverage_stem()
        plusargs.append(f"+verilator+coverage+file+{data}.dat")
        extra_env["DACL_COVER_POINTS"] = f"{data}.xml"
    results_xml = runner.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=test_module,
        test_dir=str(build_dir),
        build_dir=str(build_dir),
        testcase=testcase,
        parameters=parameters,
        plusargs=plusargs,
        extra_env=extra_env,
        seed=seed if seed is not None else state_seed,
        timescale=("1ns", "1ps"),
        waves=waves,
    )
    tests, failed = get_results(results_xml)
    assert tests > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {tests} tests failed"
    return tests

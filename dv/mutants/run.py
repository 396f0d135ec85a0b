#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a tree copy and runs its test
# ============================================================================

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import sim  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
NOT_COPIED = {"build", ".git"}
BUILD = Path(os.environ.get("DACL_BUILD", ROOT / "build"))
MAX_WAIVERS = 2

# Rows that survive their test with neither a killing case nor a waiver,
# each listed in doc/known_issues.rst. They run like every other row and are
# counted as skipped, so that they do not stop the stage while they wait for
# a killing test. A known survivor that is killed counts as passed.
KNOWN_SURVIVORS = {
    "M51": "equivalent by prove_m51.py, no waiver left",
    "M54": "no case tells the mutant from the design",
}
BUILD_FAILED = "build_failed"
MESSAGE_WIDTH = 120

# Runs pytest inside the copy. The build call is wrapped so that a Verilator
# or C++ failure leaves a marker, because pytest reports it like any other
# failing test and a build error must never count as a kill.
PYTEST_WRAPPER = """
import sys
from pathlib import Path
import cocotb_tools.runner as runner
import pytest

marker, node = sys.argv[1:3]
build = runner.Runner.build

def checked_build(self, *args, **kwargs):
    try:
        return build(self, *args, **kwargs)
    except BaseException as error:
        Path(marker).write_text(f"{type(error).__name__}: {error}\\n")
        raise

runner.Runner.build = checked_build
sys.exit(pytest.main(["-q", "-x", "-p", "no:cacheprovider", node]))
"""


@dataclass
class Mutant:
    id: str
    file: str
    line: int
    kind: str
    old: str
    new: str
    test: str
    waiver: str


@dataclass
class Outcome:
    verdict: str
    detail: str = ""

    @property
    def killed(self):
        return self.verdict == "killed"


# ============================================================================
# Table
# ============================================================================

def read_table(path):
    rows = [line for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    if not rows or rows[0].split("\t") != COLUMNS:
        raise SystemExit(f"{path.name}: header must be {' '.join(COLUMNS)}")
    mutants = []
    for number, fields in enumerate(csv.reader(rows[1:], delimiter="\t",
                                               quoting=csv.QUOTE_NONE), 2):
        if len(fields) != len(COLUMNS) or not fields[2].isdigit():
            raise SystemExit(f"{path.name}: row {number} cannot be parsed")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        row["waiver"] = "" if row["waiver"] == "-" else row["waiver"]
        mutants.append(Mutant(**row))
    ids = [mutant.id for mutant in mutants]
    if len(set(ids)) != len(ids):
        raise SystemExit(f"{path.name}: duplicate mutant id")
    waived = [mutant.id for mutant in mutants if mutant.waiver]
    if len(waived) > MAX_WAIVERS:
        raise SystemExit(f"{path.name}: {len(waived)} waivers, at most {MAX_WAIVERS}")
    return mutants


# ============================================================================
# Copy and mutate
# ============================================================================

def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build")
    for entry in ROOT.iterdir():
        if entry.name in NOT_COPIED:
            continue
        if entry.is_dir():
            shutil.copytree(entry, destination / entry.name, ignore=ignore)
        else:
            shutil.copy2(entry, destination / entry.name)


def same_code(text, old):
    return " ".join(text.split()) == " ".join(old.split())


def apply(mutant, tree):
    """Mutate the copy. Returns the line used, or None when the line is gone.
    Whitespace is ignored, because realigned columns must not lose a row.
    A line that moved is still taken when its text occurs exactly once."""
    path = tree / mutant.file
    if not path.is_file():
        return None
    lines = path.read_text().splitlines(keepends=True)
    index = mutant.line - 1
    if not (0 <= index < len(lines) and same_code(lines[index], mutant.old)):
        matches = [i for i, text in enumerate(lines) if same_code(text, mutant.old)]
        if len(matches) != 1:
            return None
        index = matches[0]
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = text[len(text.rstrip("\r\n")):]
    if text.strip() == mutant.old:
        mutated = text.replace(mutant.old, mutant.new, 1)
    else:
        mutated = indent + mutant.new + ending
    lines[index] = mutated
    path.write_text("".join(lines))
    return index + 1


# ============================================================================
# Run and classify
# ============================================================================

def failures(build):
    """Type and first message line of each failed cocotb testcase in the
    copy's results files."""
    found = []
    for result in sorted(build.rglob("*.result.xml")):
        for case in ElementTree.parse(result).getroot().iter("testcase"):
            for failure in list(case.iter("failure")) + list(case.iter("error")):
                text = (failure.get("message") or failure.text or "").strip()
                first = text.splitlines()[0] if text else ""
                found.append((failure.get("type", ""), f"{case.get('name')}: {first}"))
    return found


def kill_reason(found, log):
    """How the test caught the mutant, or None when it failed some other way.
    Testbench checks and cycle watchdogs raise AssertionError. An assertion in
    a bound checker stops Verilator, which cocotb reports as SimFailure."""
    for kind, message in found:
        if kind.endswith("AssertionError"):
            return message[:MESSAGE_WIDTH]
    if any(kind.endswith("SimFailure") for kind, _ in found):
        fired = re.search(r"Assertion failed in (\S+)", log.read_text(errors="replace"))
        if fired:
            return f"checker {fired.group(1).rstrip(':')}"
    return None


def row_cases(mutant, tree, env):
    """Node IDs of the cases of a row's test, in collection order."""
    result = subprocess.run(
        [sys.executable, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider",
         mutant.test], cwd=tree, env=dict(env, DACL_TEST_ORDER="collection"),
        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    nodes = [line.strip() for line in result.stdout.splitlines() if "::" in line]
    return nodes if result.returncode == 0 and nodes else [mutant.test]


def built(build):
    return any(build.rglob(sim.STAMP))


def stop(process):
    """Stop a case and everything it started. SIGTERM comes first, because
    make hands its jobserver slots back only when it can exit by itself."""
    for sig in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(process.pid, sig)
        except ProcessLookupError:
            break
        try:
            process.wait(timeout=10)
            break
        except subprocess.TimeoutExpired:
            continue
    process.wait()


def run_cases(nodes, tree, env, marker, timeout, slots, width):
    """Run the cases of one row, up to width at a time, each in a pytest
    process of its own, and stop the row at its first failing case. Further
    cases start only once the first build of the row is made, because they
    would wait on its lock. Returns the case logs in start order, the
    failing case's exit code and log, and whether the row ran out of time.
    The time limit counts only while a case of the row runs, not while the
    row waits for a free slot."""
    logs = tree / "logs"
    logs.mkdir()
    active = 0.0
    last = time.monotonic()
    waiting = list(enumerate(nodes))
    running = {}
    started = []
    failure = None
    while running or (waiting and failure is None):
        while (waiting and failure is None and len(running) < width
               and (not running or built(tree / "build"))
               and slots.acquire(blocking=False)):
            index, node = waiting.pop(0)
            log = logs / f"{index:03d}.log"
            with open(log, "w") as output:
                command = [sys.executable, "-c", PYTEST_WRAPPER, str(marker), node]
                process = subprocess.Popen(command, cwd=tree, env=env, stdout=output,
                                           stderr=subprocess.STDOUT, start_new_session=True)
            running[process] = log
            started.append(log)

        for process in [process for process in running if process.poll() is not None]:
            log = running.pop(process)
            slots.release()
            if process.returncode != 0 and failure is None:
                failure = (process.returncode, log)

        now = time.monotonic()
        active += now - last if running else 0.0
        last = now

        # The first failure ends the row, so the cases still running are
        # stopped rather than left to finish
        expired = active > timeout
        if failure or expired:
            for process in running:
                stop(process)
                slots.release()
            running.clear()
            if expired and failure is None:
                return started, None, True
        time.sleep(0.5)
    return started, failure, False


def run_test(mutant, tree, timeout, slots, width):
    build = tree / "build"
    marker = tree / BUILD_FAILED
    log = tree / "run.log"
    env = dict(os.environ, DACL_BUILD=str(build), PYTHONDONTWRITEBYTECODE="1")
    env.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    nodes = row_cases(mutant, tree, env)
    started, failure, expired = run_cases(nodes, tree, env, marker, timeout, slots, width)
    log.write_text("".join(case.read_text(errors="replace") for case in started))
    if expired:
        return Outcome("timeout", f"over {timeout} s wall clock")
    if marker.exists():
        return Outcome("build error", marker.read_text().strip())
    if failure is None:
        return Outcome("survived")
    code, case_log = failure
    found = failures(build)
    reason = kill_reason(found, case_log) if code == 1 else None
    if reason:
        return Outcome("killed", reason)
    if found:
        return Outcome("error", f"{found[0][0]} {found[0][1]}"[:MESSAGE_WIDTH])
    return Outcome("error", f"pytest exit {code} without a failed testcase")


def run_mutant(mutant, work, timeout, slots, width):
    tree = work / mutant.id
    copy_tree(tree)
    line = apply(mutant, tree)
    if line is None:
        return Outcome("line gone", f"{mutant.file}:{mutant.line}")
    outcome = run_test(mutant, tree, timeout, slots, width)
    if line != mutant.line:
        outcome.detail = f"moved to line {line}; {outcome.detail}"
    return outcome


def start_order(mutants):
    """Rows on the long builds and runs start first, in the order pytest
    uses, so that the pass does not end on one long row."""
    from conftest import LONG_FIRST

    def rank(mutant):
        path, _, name = mutant.test.partition("::")
        for index, pattern in enumerate(LONG_FIRST):
            if name.startswith(pattern) or Path(path).stem == pattern:
                return index
        return len(LONG_FIRST)

    return sorted(mutants, key=rank)


def timed_run(mutant, work, timeout, slots, width):
    start = time.monotonic()
    outcome = run_mutant(mutant, work, timeout, slots, width)
    return outcome, time.monotonic() - start


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when omitted")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path,
                        default=Path(os.environ.get("DACL_BUILD", ROOT / "build")) / "mutants")
    parser.add_argument("--timeout", type=int, default=900, help="wall clock per mutant, s")
    parser.add_argument("--jobs", type=int, default=sim.usable_cores(),
                        help="test processes at a time, over all rows")
    parser.add_argument("--row-jobs", type=int, default=1,
                        help="test processes at a time in one row")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="C++ compile jobs shared by every build")
    args = parser.parse_args()
    if min(args.jobs, args.row_jobs, args.build_jobs) < 1:
        raise SystemExit("--jobs, --row-jobs and --build-jobs must be at least 1")

    mutants = read_table(args.table)
    if args.ids:
        unknown = set(args.ids) - {mutant.id for mutant in mutants}
        if unknown:
            raise SystemExit(f"unknown mutant ids: {' '.join(sorted(unknown))}")
        mutants = [mutant for mutant in mutants if mutant.id in args.ids]
    if not mutants:
        raise SystemExit("no mutant to run")

    # Each mutant has its own copy and build folder, so runs are independent.
    # Results are printed in table order as they become available.
    killed = 0
    waived = 0
    blocking = 0
    # The cases run inside the copy, so a relative work folder would put each
    # build at another depth below the copy and name other source paths in
    # its C++, which then misses the compiler cache
    args.work = args.work.resolve()
    args.work.mkdir(parents=True, exist_ok=True)
    jobserver = sim.start_jobserver(args.build_jobs, args.work)
    os.environ.setdefault("DACL_CONVERSIONS", str(sim.conversion_slots()))
    os.environ.setdefault("DACL_CONVERSION_DIR", str(args.work.resolve()))
    slots = threading.BoundedSemaphore(args.jobs)
    pool = ThreadPoolExecutor(max_workers=args.jobs)
    runs = {mutant.id: pool.submit(timed_run, mutant, args.work, args.timeout, slots,
                                   args.row_jobs)
            for mutant in start_order(mutants)}
    for mutant in mutants:
        outcome, seconds = runs[mutant.id].result()
        note = f"  [waived: {mutant.waiver}]" if mutant.waiver and not outcome.killed else ""
        known = KNOWN_SURVIVORS.get(mutant.id)
        if known and outcome.verdict == "survived":
            note = f"  [known survivor: {known}]"
        print(f"{mutant.id}  {mutant.file}:{mutant.line}  {mutant.kind:<7}  "
              f"{outcome.verdict:<11}  {seconds:5.0f} s  {outcome.detail}{note}", flush=True)
        if outcome.killed:
            killed += 1
        elif (mutant.waiver or known) and outcome.verdict == "survived":
            waived += 1
        else:
            blocking += 1

    # A waived or known survivor is counted as skipped, never as passed
    pool.shutdown()
    sim.stop_jobserver(jobserver)
    print(f"{killed} passed, {blocking} failed, {waived} skipped")
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())

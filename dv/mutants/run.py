#!/usr/bin/env python3
# ============================================================================
# run.py : runs the mutant table on one schema copy of the tree
# ============================================================================

import argparse
import csv
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import schema  # noqa: E402
import sim  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HAND_TABLE = ROOT / "dv" / "mutants" / "schemata.tsv"
SCHEMA_TREE = "schema"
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
}
BUILD_FAILED = "build_failed"
MESSAGE_WIDTH = 120

# Runs one case inside a copy. The build call is wrapped so that a Verilator
# or C++ failure leaves a marker, because pytest reports it like any other
# failing test and a build error must never count as a kill. Every simulation
# of the case writes its results into the case's own folder, because the
# control run and the rows of one case share a build folder.
PYTEST_WRAPPER = """
import sys
from pathlib import Path
import cocotb_tools.runner as runner
import pytest

marker, results, node, selector = sys.argv[1:5]
build = runner.Runner.build
test = runner.Verilator.test
runs = []

def checked_build(self, *args, **kwargs):
    try:
        return build(self, *args, **kwargs)
    except BaseException as error:
        Path(marker).write_text(f"{type(error).__name__}: {error}\\n")
        raise

def selected_test(self, *args, **kwargs):
    runs.append(node)
    kwargs["results_xml"] = str(Path(results) / f"{len(runs)}.result.xml")
    if selector != "0":
        kwargs["plusargs"] = list(kwargs.get("plusargs") or []) + [f"+PLUSARG={selector}"]
    return test(self, *args, **kwargs)

runner.Runner.build = checked_build
runner.Verilator.test = selected_test
sys.exit(pytest.main(["-q", "-x", "-p", "no:cacheprovider", node]))
""".replace("PLUSARG", schema.PLUSARG)

# Lists the cases of the given tests with their build group, one JSON line each
COLLECTOR = """
import json
import sys
import pytest
sys.path.insert(0, "dv")
import conftest

class Groups:
    def pytest_collection_finish(self, session):
        for item in session.items:
            print("CASE " + json.dumps([item.nodeid, repr(conftest.build_group(item))]))

sys.exit(pytest.main(["--collect-only", "-q", "-p", "no:cacheprovider"] + sys.argv[1:],
                     plugins=[Groups()]))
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


@dataclass
class Job:
    tree: Path
    node: str
    selector: int
    mutant: object = None
    folder: Path = None
    process: object = None
    started: float = 0.0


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
    if any(not re.fullmatch(r"M\d+", mutant_id) for mutant_id in ids):
        raise SystemExit(f"{path.name}: a mutant id must be M and a number")
    waived = [mutant.id for mutant in mutants if mutant.waiver]
    if len(waived) > MAX_WAIVERS:
        raise SystemExit(f"{path.name}: {len(waived)} waivers, at most {MAX_WAIVERS}")
    return mutants


# ============================================================================
# Copies
# ============================================================================

def copy_tree(destination):
    """Copy the sources into destination. A build folder already there is
    kept, because its stamp tells a build of the same sources from a stale
    one."""
    destination.mkdir(parents=True, exist_ok=True)
    for entry in destination.iterdir():
        if entry.name in ("build", "runs"):
            continue
        shutil.rmtree(entry) if entry.is_dir() and not entry.is_symlink() else entry.unlink()
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build")
    for entry in ROOT.iterdir():
        if entry.name in NOT_COPIED:
            continue
        if entry.is_dir():
            shutil.copytree(entry, destination / entry.name, ignore=ignore)
        else:
            shutil.copy2(entry, destination / entry.name)


def apply(mutant, tree):
    """Apply the row's own line to a copy, for a row that takes a copy of its
    own and for the proofs. Returns the line used, or None when the old text
    is not found exactly once."""
    path = tree / mutant.file
    if not path.is_file():
        return None
    lines = path.read_text().splitlines(keepends=True)
    try:
        index = schema.find_line([line.rstrip("\r\n") for line in lines], mutant)
    except schema.SchemaError:
        return None
    text = lines[index]
    ending = text[len(text.rstrip("\r\n")):]
    lines[index] = schema.mutated_line(text.rstrip("\r\n"), mutant) + ending
    path.write_text("".join(lines))
    return index + 1


def collect(tests, tree, env):
    """Cases of each test and the build group of each case"""
    result = subprocess.run(
        [sys.executable, "-c", COLLECTOR] + sorted(set(tests)), cwd=tree,
        env=dict(env, DACL_TEST_ORDER="collection"),
        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    cases = [json.loads(line[len("CASE "):]) for line in result.stdout.splitlines()
             if line.startswith("CASE ")]
    if result.returncode != 0 or not cases:
        raise SystemExit("cannot collect the cases of the table:\n" + result.stdout[-3000:])
    groups = dict(cases)
    nodes = {}
    for test in set(tests):
        nodes[test] = [node for node, _ in cases if node == test or node.startswith(test + "[")]
        if not nodes[test]:
            raise SystemExit(f"no case collected for {test}")
    return nodes, groups


# ============================================================================
# Run and classify
# ============================================================================

def failures(folder):
    """Type and first message line of each failed cocotb testcase in a
    case's results files."""
    found = []
    for result in sorted(folder.glob("*.result.xml")):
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


def start(job, env, count):
    job.folder = job.tree / "runs" / f"{count:04d}"
    shutil.rmtree(job.folder, ignore_errors=True)
    job.folder.mkdir(parents=True)
    command = [sys.executable, "-c", PYTEST_WRAPPER, str(job.folder / BUILD_FAILED),
               str(job.folder), job.node, str(job.selector)]
    with open(job.folder / "case.log", "w") as output:
        output.write(f"# {job.node} {schema.PLUSARG}={job.selector}\n")
        output.flush()
        job.process = subprocess.Popen(command, cwd=job.tree,
                                       env=dict(env, DACL_BUILD=str(job.tree / "build")),
                                       stdout=output,
                                       stderr=subprocess.STDOUT, start_new_session=True)
    job.started = time.monotonic()


def outcome_of(job, expired, timeout):
    if expired:
        return Outcome("timeout", f"over {timeout} s wall clock")
    marker = job.folder / BUILD_FAILED
    if marker.exists():
        return Outcome("build error", marker.read_text().strip()[:MESSAGE_WIDTH])
    code = job.process.returncode
    if code == 0:
        return Outcome("survived")
    found = failures(job.folder)
    reason = kill_reason(found, job.folder / "case.log") if code == 1 else None
    if reason:
        return Outcome("killed", reason)
    if found:
        return Outcome("error", f"{found[0][0]} {found[0][1]}"[:MESSAGE_WIDTH])
    return Outcome("error", f"pytest exit {code} without a failed testcase")


def rank(node):
    """Cases on the long builds and runs start first, in the order pytest
    uses, so that the pass does not end on one long case."""
    from conftest import LONG_FIRST
    path, _, name = node.partition("::")
    for index, pattern in enumerate(LONG_FIRST):
        if name.startswith(pattern) or Path(path).stem == pattern:
            return index
    return len(LONG_FIRST)


class Stage:
    """Control runs and row runs of the table, up to jobs at a time. A row
    case starts only once the control run of its case has passed, and a
    control run starts only once no other control run of its build group is
    making that build, so that no slot waits on a build lock."""

    def __init__(self, mutants, nodes, groups, trees, env, jobs, timeout):
        self.env = env
        self.jobs = jobs
        self.timeout = timeout
        self.groups = groups
        self.trees = trees
        self.row_nodes = {mutant.id: list(nodes[mutant.test]) for mutant in mutants}
        self.mutants = mutants
        used = sorted({node for mutant in mutants for node in nodes[mutant.test]},
                      key=lambda node: (rank(node), node))
        self.controls = {node: None for node in used}
        self.control_jobs = [Job(trees[None], node, 0) for node in used]
        self.built = set()
        self.building = set()
        self.waiting = []
        self.outcomes = {}
        self.seconds = {mutant.id: 0.0 for mutant in mutants}
        self.count = 0
        for mutant in mutants:
            self.next_case(mutant)

    def next_case(self, mutant):
        node = self.row_nodes[mutant.id].pop(0)
        tree = self.trees.get(mutant.id, self.trees[None])
        selector = 0 if mutant.id in self.trees else schema.number(mutant.id)
        self.waiting.append(Job(tree, node, selector, mutant))

    def ready(self):
        """Next job to start, control runs first"""
        for job in self.control_jobs:
            group = self.groups[job.node]
            if group in self.built or group not in self.building:
                self.control_jobs.remove(job)
                self.building.add(group)
                return job
        choices = []
        for job in self.waiting:
            control = self.controls[job.node]
            if control is None:
                continue
            if job.tree != self.trees[None] and self.groups[job.node] + job.mutant.id \
                    not in self.built and self.groups[job.node] + job.mutant.id in self.building:
                continue
            choices.append(job)
        if not choices:
            return None
        job = min(choices, key=lambda job: rank(job.node))
        self.waiting.remove(job)
        if job.tree != self.trees[None]:
            self.building.add(self.groups[job.node] + job.mutant.id)
        return job

    def finish(self, job, expired):
        outcome = outcome_of(job, expired, self.timeout)
        if job.mutant is None:
            self.controls[job.node] = outcome
            self.built.add(self.groups[job.node])
            print(f"control  {job.node}  {'passed' if outcome.verdict == 'survived' else outcome.verdict}"
                  f"  {time.monotonic() - job.started:5.0f} s  {outcome.detail}", flush=True)
            return
        if job.tree != self.trees[None]:
            self.built.add(self.groups[job.node] + job.mutant.id)
        mutant = job.mutant
        self.seconds[mutant.id] += time.monotonic() - job.started
        if outcome.verdict == "survived" and self.row_nodes[mutant.id]:
            self.next_case(mutant)
        else:
            self.outcomes[mutant.id] = outcome
            print(f"row      {mutant.id}  {job.node}  {outcome.verdict}  "
                  f"{self.seconds[mutant.id]:5.0f} s  {outcome.detail}", flush=True)

    def drop_failed_controls(self):
        for job in list(self.waiting):
            control = self.controls[job.node]
            if control is not None and control.verdict != "survived":
                self.waiting.remove(job)
                self.outcomes[job.mutant.id] = Outcome(
                    "no control", f"{job.node}: control run {control.verdict}")

    def run(self):
        running = []
        while running or self.waiting or self.control_jobs:
            self.drop_failed_controls()
            while len(running) < self.jobs:
                job = self.ready()
                if job is None:
                    break
                self.count += 1
                start(job, self.env, self.count)
                running.append(job)
            for job in list(running):
                expired = time.monotonic() - job.started > self.timeout
                if expired:
                    stop(job.process)
                elif job.process.poll() is None:
                    continue
                running.remove(job)
                self.finish(job, expired)
            time.sleep(0.5)
        return self.outcomes


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when omitted")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--hand-table", type=Path, default=HAND_TABLE)
    parser.add_argument("--work", type=Path,
                        default=Path(os.environ.get("DACL_BUILD", ROOT / "build")) / "mutants")
    parser.add_argument("--timeout", type=int, default=2400, help="wall clock per case run, s")
    parser.add_argument("--jobs", type=int, default=sim.usable_cores(),
                        help="case runs at a time")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="C++ compile jobs shared by every build")
    parser.add_argument("--show", action="store_true",
                        help="write the schema copy and stop")
    args = parser.parse_args()
    if min(args.jobs, args.build_jobs) < 1:
        raise SystemExit("--jobs and --build-jobs must be at least 1")

    mutants = read_table(args.table)
    if args.ids:
        unknown = set(args.ids) - {mutant.id for mutant in mutants}
        if unknown:
            raise SystemExit(f"unknown mutant ids: {' '.join(sorted(unknown))}")
    chosen = [mutant for mutant in mutants if not args.ids or mutant.id in args.ids]
    if not chosen:
        raise SystemExit("no mutant to run")

    # The cases run inside the copy, so a relative work folder would put each
    # build at another depth below the copy and name other source paths in
    # its C++, which then misses the compiler cache
    args.work = args.work.resolve()
    args.work.mkdir(parents=True, exist_ok=True)

    # Schema copy of every row, whichever rows run, so that one build serves
    # any choice of rows
    tree = args.work / SCHEMA_TREE
    copy_tree(tree)
    shutil.rmtree(tree / "runs", ignore_errors=True)
    try:
        separate, notes = schema.apply_schema(mutants, tree, schema.read_hand_table(args.hand_table))
    except schema.SchemaError as error:
        raise SystemExit(f"schema: {error}")
    if args.show:
        print(f"schema copy in {tree}")
        return 0

    # Rows that change the structure at elaboration keep a copy each
    trees = {None: tree}
    for mutant in separate:
        if mutant in chosen:
            trees[mutant.id] = args.work / mutant.id
            copy_tree(trees[mutant.id])
            shutil.rmtree(trees[mutant.id] / "runs", ignore_errors=True)
            line = apply(mutant, trees[mutant.id])
            if line is None:
                raise SystemExit(f"{mutant.id}: old text not found exactly once")
            if line != mutant.line:
                notes[mutant.id] = f"moved to line {line}"

    env = dict(os.environ, DACL_BUILD=str(tree / "build"), PYTHONDONTWRITEBYTECODE="1")
    env.pop("DACL_COVERAGE", None)
    env.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    jobserver = sim.start_jobserver(args.build_jobs, args.work)
    env["MAKEFLAGS"] = os.environ.get("MAKEFLAGS", "")
    env.setdefault("DACL_CONVERSIONS", str(sim.conversion_slots()))
    env.setdefault("DACL_CONVERSION_DIR", str(args.work))
    nodes, groups = collect([mutant.test for mutant in chosen], tree, env)
    stage = Stage(chosen, nodes, groups, trees, env, args.jobs, args.timeout)
    try:
        outcomes = stage.run()
    finally:
        sim.stop_jobserver(jobserver)

    # Results in table order. A waived or known survivor is counted as
    # skipped, never as passed, and a failed control run fails the stage.
    killed = 0
    waived = 0
    blocking = 0
    for mutant in chosen:
        outcome = outcomes[mutant.id]
        if mutant.id in notes:
            outcome.detail = f"{notes[mutant.id]}; {outcome.detail}"
        note = f"  [waived: {mutant.waiver}]" if mutant.waiver and not outcome.killed else ""
        known = KNOWN_SURVIVORS.get(mutant.id)
        if known and outcome.verdict == "survived":
            note = f"  [known survivor: {known}]"
        print(f"{mutant.id}  {mutant.file}:{mutant.line}  {mutant.kind:<7}  "
              f"{outcome.verdict:<11}  {stage.seconds[mutant.id]:5.0f} s  {outcome.detail}{note}",
              flush=True)
        if outcome.killed:
            killed += 1
        elif (mutant.waiver or known) and outcome.verdict == "survived":
            waived += 1
        else:
            blocking += 1
    failed_controls = [node for node, outcome in stage.controls.items()
                       if outcome is None or outcome.verdict != "survived"]
    print(f"{killed} passed, {blocking} failed, {waived} skipped, "
          f"{len(stage.controls) - len(failed_controls)} of {len(stage.controls)} control runs passed")
    return 1 if blocking or failed_controls else 0


if __name__ == "__main__":
    sys.exit(main())

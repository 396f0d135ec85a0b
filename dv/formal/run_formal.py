#!/usr/bin/env python3
# ============================================================================
# run_formal.py : run the SymbiYosys proofs and planted-bug checks
# ============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
RTL = ROOT / "rtl"

# ============================================================================
# Proof tasks
# ============================================================================

TASKS = [
    ("action_order.sby", "prove"),
    ("action_order.sby", "cover"),
    ("epoch_drain.sby", "drain"),
    ("epoch_drain.sby", "progress"),
    ("epoch_drain.sby", "cover"),
    ("lane_vectors.sby", "counts"),
    ("lane_vectors.sby", "vectors"),
    ("lane_vectors.sby", "fill"),
]

# ============================================================================
# Planted bugs
# ============================================================================

# Deliberate test bugs, each applied to a copy of one RTL file. Every proof
# task named must fail on the copy, or the properties are too weak.
MUTANTS = [
    ("queue_overfill", "dacl_action_format.sv",
     "action_unit_pipe_en <= queue_count_next < QueueCountW'(QueueSlots);",
     "action_unit_pipe_en <= queue_count_next <= QueueCountW'(QueueSlots);",
     "action_order.sby", "prove"),
    ("head_skip", "dacl_action_format.sv",
     "queue_head_q <= queue_head_q + QueuePtrW'(1);",
     "queue_head_q <= queue_head_q + QueuePtrW'(2);",
     "action_order.sby", "prove"),
    ("push_while_stalled", "dacl_action_format.sv",
     "assign push     = pipe_en && tag_p21.hdr_valid;",
     "assign push     = tag_p21.hdr_valid;",
     "action_order.sby", "prove"),
    ("resync_wrong_bank", "dacl_epoch_ctrl.sv",
     "assign old_bank         = ~active_q[0];",
     "assign old_bank         = active_q[0];",
     "epoch_drain.sby", "drain"),
    ("resync_not_awaited", "dacl_epoch_ctrl.sv",
     "if (engine_epoch_resync_done) begin",
     "if (1'b1) begin",
     "epoch_drain.sby", "drain"),
    ("drain_stuck", "dacl_epoch_ctrl.sv",
     "if (old_bank_drained) begin",
     "if (old_bank_drained && flip_q) begin",
     "epoch_drain.sby", "progress"),
]


# Deliberate test bugs in the update lane. Its metadata initialization takes
# 128 cycles, so these show up as a failed induction step (UNKNOWN) rather
# than as a trace from reset. The base case is left out for them, because
# within its depth the lane is still initializing and takes no command.
LANE_MUTANTS = [
    ("free_ignores_alloc", "dacl_update_lane.sv",
     "assign free_ids[id]   = !referenced[id] && !alloc_q[id];",
     "assign free_ids[id]   = !referenced[id];",
     "lane_vectors.sby", "vectors"),
    ("count_keeps_old", "dacl_update_lane.sv",
     "3'(count_change_q[1] && count_old_q[1] == Id) +",
     "3'(1'b0) +",
     "lane_vectors.sby", "counts"),
    ("reuse_while_pending", "dacl_update_lane.sv",
     "assign reuse_ids = reuse_en ? vacant & ~pending_set & ~pending_clear & upto_pair : '0;",
     "assign reuse_ids = reuse_en ? vacant & upto_pair : '0;",
     "lane_vectors.sby", "fill"),
    ("fill_drops_clear", "dacl_update_lane.sv",
     "touched_clear_q[id] <= deferred_clear_q[id];",
     "touched_clear_q[id] <= 1'b0;",
     "lane_vectors.sby", "fill"),
]


# Runs that start first, longest first by the run times of doc/formal.rst
# section 5.1, so that no long lane run starts last and ends the stage
# alone on one core. Every other run follows in table order.
LONGEST_FIRST = [
    ("lane_vectors.sby", "fill"),
    ("lane_vectors.sby", "counts"),
    ("lane_vectors.sby", "vectors"),
    "reuse_while_pending",
    "fill_drops_clear",
    "free_ignores_alloc",
    "count_keeps_old",
]


def start_rank(key):
    return LONGEST_FIRST.index(key) if key in LONGEST_FIRST else len(LONGEST_FIRST)


def run_sby(sby_file, task, workdir, cwd):
    """Run one sby task. Returns its status word, failed properties and seconds."""
    log = Path(f"{workdir}_{task}") / "logfile.txt"
    start = time.monotonic()
    result = subprocess.run(
        ["sby", "-f", "-j", "1", "--prefix", str(workdir), str(sby_file), task],
        cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    text = log.read_text() if log.exists() else result.stdout
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done.group(1) if done else "ERROR"
    failed = re.findall(r"failed assertion \S+\.(\w+) ", text)
    return status, sorted(set(failed)), time.monotonic() - start


def mutant_sby(sby_text, rtl_name, mutant_path, task, induction_only):
    """Point the [files] entry of one RTL file at the mutated copy."""
    lines = []
    for line in sby_text.splitlines():
        if line.strip() == f"../../rtl/{rtl_name}":
            line = f"{rtl_name} {mutant_path}"
        if induction_only and line.startswith(f"{task}: smtbmc "):
            line = line.replace("smtbmc ", "smtbmc --induction ", 1)
        lines.append(line)
    return "\n".join(lines) + "\n"


def planted_bug(build, name, rtl_name, old, new, sby_file, task):
    """Run one planted bug. Returns its report line and whether it was caught."""
    source = (RTL / rtl_name).read_text()
    if source.count(old) != 1:
        return f"mutant {name:20} line not found once in {rtl_name}", False
    folder = build / "mutants" / name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    mutant_path = folder / rtl_name
    mutant_path.write_text(source.replace(old, new))
    lane = sby_file.startswith("lane_vectors")
    sby_copy = folder / sby_file
    sby_copy.write_text(mutant_sby((HERE / sby_file).read_text(), rtl_name, mutant_path,
                                   task, lane))
    status, failed, seconds = run_sby(sby_copy, task, folder / "run", HERE)
    expected = ("FAIL", "UNKNOWN") if lane else ("FAIL",)
    caught = bool(status in expected and failed)
    return (f"mutant {name:20} {task:9} {status:8} {seconds:5.0f} s {' '.join(failed)}",
            caught)


def proof(build, sby_file, task):
    # SymbiYosys keeps one status database beside the work folders of a
    # prefix, so tasks of one file running together get prefixes of their own
    stem = Path(sby_file).stem
    workdir = build / f"{stem}_{task}" / stem
    workdir.parent.mkdir(parents=True, exist_ok=True)
    status, failed, seconds = run_sby(sby_file, task, workdir, HERE)
    return (f"{sby_file:18} {task:9} {status:8} {seconds:5.0f} s {' '.join(failed)}",
            status == "PASS")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.environ.get(
        "DACL_BUILD", str(ROOT / "build")) + "/formal")
    parser.add_argument("--no-mutants", action="store_true")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="SymbiYosys runs at a time")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Every proof, cover and planted bug is a separate single-threaded run,
    # started longest first and reported in table order
    runs = [((sby_file, task), proof, (build, sby_file, task)) for sby_file, task in TASKS]
    if not args.no_mutants:
        runs += [(mutant[0], planted_bug, (build, *mutant)) for mutant in MUTANTS + LANE_MUTANTS]
    errors = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        started = {index: pool.submit(function, *arguments) for index, (_, function, arguments)
                   in sorted(enumerate(runs), key=lambda item: start_rank(item[1][0]))}
        for index in range(len(runs)):
            result = started[index]
            line, passed = result.result()
            print(line, flush=True)
            errors += not passed

    print(f"formal: load average {os.getloadavg()[0]:.1f} at the end")
    print("formal: " + ("PASS" if errors == 0 else f"FAIL ({errors})"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

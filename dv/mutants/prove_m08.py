#!/usr/bin/env python3
# ============================================================================
# prove_m08.py : eqy proof that mutant M08 keeps the action RAM
# ============================================================================

import argparse
import os
import subprocess
import sys
from pathlib import Path

import run

MUTANT = "M08"
TOP = "dacl_ram_sp"
WIDTH = 39
SLOTS = 256

# NumTiles and TcamEntries of the builds whose action RAM changes arrangement
BUILDS = [(3, 16), (3, 64), (12, 16), (12, 64)]

# Under the mutant the action RAM macro sits in g_group[0] instead of
# g_group[1], so the macro state is paired across the two group names.
CONFIG = """\
[gold]
{read} gold/rtl/{top}.sv
prep -top {top}
memory -nomap
flatten

[gate]
{read} gate/rtl/{top}.sv
prep -top {top}
memory -nomap
flatten

[match {top}]
gold-match /g_macros\\.g_group\\[1\\]\\.(.*)/ /g_macros\\.g_group\\[0\\]\\.\\1/

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
"""


def prepare(work, depth):
    mutant = next(row for row in run.read_table(run.TABLE) if row.id == MUTANT)
    for side in ("gold", "gate"):
        folder = work / side / "rtl"
        folder.mkdir(parents=True, exist_ok=True)
        (folder / Path(mutant.file).name).write_text((run.ROOT / mutant.file).read_text())
    if run.apply(mutant, work / "gate") is None:
        raise SystemExit(f"{MUTANT}: line gone from {mutant.file}")
    models = " ".join(str(path) for path in sorted((run.ROOT / "rtl" / "asap7").glob("*.sv")))
    read = (f"read_slang -D DACL_ASAP7_MACROS -G Width={WIDTH} -G Depth={depth} "
            f"--top {TOP} {models}")
    config = work / "m08.eqy"
    config.write_text(CONFIG.format(read=read, top=TOP))
    return config


def main():
    parser = argparse.ArgumentParser(description="Prove mutant M08 equivalent with eqy.")
    parser.add_argument("--work", type=Path,
                        default=Path(os.environ.get("DACL_BUILD", run.ROOT / "build")) / "eqy_m08")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    failed = 0
    for tiles, entries in BUILDS:
        depth = tiles * SLOTS + entries
        work = args.work / f"tiles_{tiles}_tcam_{entries}"
        work.mkdir(parents=True, exist_ok=True)
        config = prepare(work, depth)
        log = work / "eqy.log"
        with open(log, "w") as output:
            code = subprocess.call(["eqy", "-f", "-j", str(args.jobs), config.name], cwd=work,
                                   stdout=output, stderr=subprocess.STDOUT)
        proved = code == 0 and "DONE (PASS" in log.read_text()
        verdict = "proved" if proved else "not proved"
        print(f"{MUTANT}  NumTiles {tiles:2d}  TcamEntries {entries:2d}  {WIDTH}x{depth}  {verdict}",
              flush=True)
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

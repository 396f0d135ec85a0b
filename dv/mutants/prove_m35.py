#!/usr/bin/env python3
# ============================================================================
# prove_m35.py : eqy proof that mutant M35 keeps the counter sum
# ============================================================================

import argparse
import os
import subprocess
import sys
from pathlib import Path

import run

MUTANT = "M35"
TOP = "dacl_counters"
SOURCES = ["dacl_pkg.sv", "dacl_secded_enc.sv", "dacl_secded_dec.sv", "dacl_ram_1r1w.sv",
           "dacl_counters.sv"]

# NumTiles and TcamEntries of the builds that are proved
BUILDS = [(1, 16), (3, 16)]

# The mutated constant is one in either width, so both sides fold to the same
# adder. The whole unit is one partition, because per-flop partitions number
# over twenty thousand.
CONFIG = """\
[gold]
{read_gold}
prep -top {top}
memory -nomap
flatten

[gate]
{read_gate}
prep -top {top}
memory -nomap
flatten

[collect *]
group *

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
"""


def prepare(work, tiles, entries):
    mutant = next(row for row in run.read_table(run.TABLE) if row.id == MUTANT)
    for side in ("gold", "gate"):
        folder = work / side / "rtl"
        folder.mkdir(parents=True, exist_ok=True)
        for name in SOURCES:
            (folder / name).write_text((run.ROOT / "rtl" / name).read_text())
    if run.apply(mutant, work / "gate") is None:
        raise SystemExit(f"{MUTANT}: line gone from {mutant.file}")
    models = " ".join(str(path) for path in sorted((run.ROOT / "rtl" / "asap7").glob("*.sv")))

    def read(side):
        files = " ".join(f"{side}/rtl/{name}" for name in SOURCES)
        return (f"read_slang -D DACL_ASAP7_MACROS -D SYNTHESIS --ignore-assertions "
                f"-G NumTiles={tiles} -G TcamEntries={entries} --top {TOP} {files} {models}")

    config = work / "m35.eqy"
    config.write_text(CONFIG.format(read_gold=read("gold"), read_gate=read("gate"), top=TOP))
    return config


def main():
    parser = argparse.ArgumentParser(description="Prove mutant M35 equivalent with eqy.")
    parser.add_argument("--work", type=Path,
                        default=Path(os.environ.get("DACL_BUILD", run.ROOT / "build")) / "eqy_m35")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    failed = 0
    for tiles, entries in BUILDS:
        work = args.work / f"tiles_{tiles}_tcam_{entries}"
        work.mkdir(parents=True, exist_ok=True)
        config = prepare(work, tiles, entries)
        log = work / "eqy.log"
        with open(log, "w") as output:
            code = subprocess.call(["eqy", "-f", "-j", str(args.jobs), config.name], cwd=work,
                                   stdout=output, stderr=subprocess.STDOUT)
        proved = code == 0 and "DONE (PASS" in log.read_text()
        verdict = "proved" if proved else "not proved"
        print(f"{MUTANT}  NumTiles {tiles:2d}  TcamEntries {entries:2d}  {verdict}", flush=True)
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

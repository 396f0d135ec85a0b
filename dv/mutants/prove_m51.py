#!/usr/bin/env python3
# ============================================================================
# prove_m51.py : eqy proof that mutant M51 keeps the SECDED encoder
# ============================================================================

import argparse
import os
import subprocess
import sys
from pathlib import Path

import run

MUTANT = "M51"
TOP = "dacl_secded_enc"
SOURCES = ["dacl_pkg.sv", "dacl_secded_enc.sv"]

# Data widths of the encoders in the design and in test_secded
WIDTHS = [6, 17, 39, 64, 266]

# The extra loop pass writes a row past the top of the cover table, which
# the language drops, so both sides fold to the same parity trees
CONFIG = """\
[gold]
{read_gold}
prep -top {top}
flatten

[gate]
{read_gate}
prep -top {top}
flatten

[collect *]
group *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
"""


def prepare(work, width):
    mutant = next(row for row in run.read_table(run.TABLE) if row.id == MUTANT)
    for side in ("gold", "gate"):
        folder = work / side / "rtl"
        folder.mkdir(parents=True, exist_ok=True)
        for name in SOURCES:
            (folder / name).write_text((run.ROOT / "rtl" / name).read_text())
    if run.apply(mutant, work / "gate") is None:
        raise SystemExit(f"{MUTANT}: line gone from {mutant.file}")

    def read(side):
        files = " ".join(f"{side}/rtl/{name}" for name in SOURCES)
        return f"read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob -G DataW={width} --top {TOP} {files}"

    config = work / "m51.eqy"
    config.write_text(CONFIG.format(read_gold=read("gold"), read_gate=read("gate"), top=TOP))
    return config


def main():
    parser = argparse.ArgumentParser(description="Prove mutant M51 equivalent with eqy.")
    parser.add_argument("--work", type=Path,
                        default=Path(os.environ.get("DACL_BUILD", run.ROOT / "build")) / "eqy_m51")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    failed = 0
    for width in WIDTHS:
        work = args.work / f"data_{width}"
        work.mkdir(parents=True, exist_ok=True)
        config = prepare(work, width)
        log = work / "eqy.log"
        with open(log, "w") as output:
            code = subprocess.call(["eqy", "-f", "-j", str(args.jobs), config.name], cwd=work,
                                   stdout=output, stderr=subprocess.STDOUT)
        proved = code == 0 and "DONE (PASS" in log.read_text()
        verdict = "proved" if proved else "not proved"
        print(f"{MUTANT}  DataW {width:3d}  {verdict}", flush=True)
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

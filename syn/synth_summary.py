#!/usr/bin/env python3
# ============================================================================
# synth_summary.py : cell, flop, macro and slack totals of a run
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CELL_LINE   = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)\s*$")
AREA_LINE   = re.compile(r"Chip area for (?:top )?module '\\?(\S+)':\s+([\d.]+)")
SLACK_LINE  = re.compile(r"^worst slack max\s+(-?[\d.]+)")
PATH_ROW    = re.compile(r"^1\s+(-?[\d.]+)\s+(\d+)\s+(\d+)\s+(.*)$")
INSTANCE    = re.compile(r"^\s+(dacl_\w+)\s+\S+\s*\(", re.M)


class SummaryError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise SummaryError(f"{path} is missing")
    return path.read_text()


# Cell counts of the module's own block in a Yosys stat report
def unit_stat(path, module, units):
    text = read(path)
    start = text.find(f"=== {module} ===")
    if start < 0:
        raise SummaryError(f"{path} has no statistics of {module}")
    block = text[start:]
    end = block.find("\n=== ", 1)
    if end > 0:
        block = block[:end]
    stat = {"cells": None, "flops": 0, "macros": 0, "area": None, "boxes": {}}
    for line in block.splitlines():
        match = CELL_LINE.match(line)
        if match:
            count, name = int(match.group(1)), match.group(3)
            if name == "cells":
                stat["cells"] = count
            elif name.startswith("DFF"):
                stat["flops"] += count
            elif name.startswith("fake"):
                stat["macros"] += count
            elif name in units:
                stat["boxes"][name] = count
        match = AREA_LINE.search(line)
        if match:
            stat["area"] = float(match.group(2))
    if stat["cells"] is None or stat["area"] is None:
        raise SummaryError(f"{path} has no cell count or area for {module}")
    return stat


# Slack after fanout buffering and the worst internal path
def unit_timing(path):
    text = read(path)
    after = text.find("\nafter fanout buffering")
    if after < 0:
        raise SummaryError(f"{path} has no slack after fanout buffering")
    match = None
    for line in text[after:].splitlines():
        match = SLACK_LINE.match(line)
        if match:
            break
    if not match:
        raise SummaryError(f"{path} has no worst slack line")
    timing = {"slack": float(match.group(1)), "internal": None}
    internal = text.find("\nworst internal setup paths")
    if internal >= 0:
        for line in text[internal:].splitlines():
            row = PATH_ROW.match(line)
            if row:
                timing["internal"] = (float(row.group(1)), int(row.group(2)))
                break
    return timing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("syn_dir", type=Path)
    parser.add_argument("top")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--sub", action="append", default=[],
                        help="PARENT:CHILD, a unit synthesized inside another")
    args = parser.parse_args()

    children = {}
    for pair in args.sub:
        parent, child = pair.split(":")
        children.setdefault(parent, []).append(child)
    every_unit = list(args.units) + [c for cs in children.values() for c in cs]

    rows = {}
    errors = []
    for unit in every_unit:
        folder = args.syn_dir / unit
        try:
            stat = unit_stat(folder / "stat.txt", unit, every_unit)
            stat.update(unit_timing(folder / "sta.txt"))
            rows[unit] = stat
        except SummaryError as error:
            errors.append(str(error))

    # Totals count every instance, and a black-box unit is counted once per
    # instance through its own row
    def total(unit):
        stat = rows[unit]
        cells, flops, macros, area = (stat["cells"], stat["flops"], stat["macros"],
                                      stat["area"])
        for box, count in stat["boxes"].items():
            if box not in rows:
                raise SummaryError(f"{unit} holds {box}, which has no results")
            cells -= count
            sub = total(box)
            cells += count * sub[0]
            flops += count * sub[1]
            macros += count * sub[2]
            area += count * sub[3]
        return cells, flops, macros, area

    try:
        glue = unit_stat(args.syn_dir / "full" / "stat.txt", args.top, every_unit)
        rows[args.top] = glue
    except SummaryError as error:
        errors.append(str(error))

    print(f"{'unit':<24} {'instances':>9} {'cells':>10} {'flops':>8} {'macros':>6} "
          f"{'slack_ps':>9} {'internal_ps':>11} {'unit_cells':>11} {'area_um2':>12}")
    instances = rows[args.top]["boxes"] if args.top in rows else {}
    for unit in every_unit:
        if unit not in rows:
            continue
        stat = rows[unit]
        count = instances.get(unit)
        if count is None:
            for parent, kids in children.items():
                if unit in kids and parent in rows:
                    count = rows[parent]["boxes"].get(unit, 0) * instances.get(parent, 0)
        try:
            cells, flops, macros, area = total(unit)
        except SummaryError as error:
            errors.append(str(error))
            continue
        internal = "-" if stat["internal"] is None else f"{stat['internal'][0]:.1f}"
        print(f"{unit:<24} {count if count is not None else '-':>9} {cells:>10} {flops:>8} "
              f"{macros:>6} {stat['slack']:>9.1f} {internal:>11} "
              f"{(count or 0) * cells:>11} {area:>12.1f}")

    if args.top in rows:
        try:
            cells, flops, macros, area = total(args.top)
            print(f"{'whole design':<24} {1:>9} {cells:>10} {flops:>8} {macros:>6} "
                  f"{'':>9} {'':>11} {cells:>11} {area:>12.1f}")
        except SummaryError as error:
            errors.append(str(error))

    for error in errors:
        print(f"error: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

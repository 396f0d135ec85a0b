#!/usr/bin/env python3
# ============================================================================
# cell_sources.py : generic cells of a unit by source line
# ============================================================================

import argparse
import collections
import json
import re
import sys
from pathlib import Path

SOURCE = re.compile(r"(?P<file>[^|:]+):(?P<line>\d+)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, help="generic.json written with SYN_GENERIC=1")
    parser.add_argument("--lines", type=int, default=40, help="source lines to list")
    args = parser.parse_args()

    modules = json.loads(args.netlist.read_text())["modules"]
    tops = [name for name, module in modules.items()
            if module.get("attributes", {}).get("top")]
    if len(tops) != 1:
        sys.exit(f"cell_sources: {len(tops)} top modules in {args.netlist}")
    cells = modules[tops[0]]["cells"]

    by_line = collections.Counter()
    by_file = collections.Counter()
    flops = 0
    for cell in cells.values():
        if "DFF" in cell["type"]:
            flops += 1
        match = SOURCE.search(cell.get("attributes", {}).get("src", ""))
        if match:
            name = Path(match.group("file")).name
            by_line[(name, int(match.group("line")))] += 1
            by_file[name] += 1
        else:
            by_line[("no source", 0)] += 1
            by_file["no source"] += 1

    print(f"{tops[0]}: {len(cells)} generic cells, {flops} flops")
    print("\ncells  file")
    for name, count in by_file.most_common():
        print(f"{count:6d}  {name}")
    print("\ncells  line")
    for (name, line), count in by_line.most_common(args.lines):
        print(f"{count:6d}  {name}:{line}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

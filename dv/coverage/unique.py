#!/usr/bin/env python3
# ============================================================================
# unique.py : coverage reached by some simulations alone
# ============================================================================

import argparse
import fnmatch
import sys
from pathlib import Path
from xml.etree import ElementTree

sys.path.insert(0, str(Path(__file__).resolve().parent))
import report  # noqa: E402


def design_points(dat):
    """Source points of one data file that were reached, after the
    exclusions of the report, keyed as the report keys them."""
    patterns = [pattern for pattern, _ in report.read_exclusions()]
    reached = set()
    for key, count in report.coverage_points(dat).items():
        if count and not any(fnmatch.fnmatch(key[0], pattern) for pattern in patterns):
            reached.add(key)
    return reached


def report_lines(points):
    """Lines the report counts as run, with a line that holds only branch
    points run when one of its branches was taken"""
    return {(source, line) for source, line, _, kind, _ in points if kind in ("line", "branch")}


def cover_bins(xml):
    """Cover-point bins hit at least as often as their point asks"""
    hit = set()
    for item in ElementTree.parse(xml).getroot().iter():
        if "at_least" not in item.attrib:
            continue
        at_least = int(item.attrib["at_least"])
        for element in item:
            if int(element.attrib["hits"]) >= at_least:
                hit.add((item.attrib["abs_name"], element.attrib["bin"]))
    return hit


def main():
    parser = argparse.ArgumentParser(
        description="List the line and branch points and cover-point bins that the "
                    "chosen simulations reach and no other simulation of the folder does.")
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--only", action="append", required=True,
                        help="file name pattern of the chosen simulations")
    args = parser.parse_args()

    def chosen(path):
        return any(fnmatch.fnmatch(path.name, pattern) for pattern in args.only)

    # Points and bins of each side
    sides = {True: [set(), set()], False: [set(), set()]}
    counts = {True: 0, False: 0}
    for dat in sorted(args.data.glob("*.dat")):
        sides[chosen(dat)][0] |= design_points(dat)
        counts[chosen(dat)] += 1
    for xml in sorted(args.data.glob("*.xml")):
        sides[chosen(xml)][1] |= cover_bins(xml)
    if not counts[True]:
        print("unique: no data file matches the chosen simulations")
        return 1

    # Set differences
    points = sides[True][0] - sides[False][0]
    lines = report_lines(sides[True][0]) - report_lines(sides[False][0])
    bins = sides[True][1] - sides[False][1]
    print(f"{counts[True]} chosen and {counts[False]} other simulations")
    print(f"chosen reach {len(sides[True][0])} points and {len(sides[True][1])} bins, "
          f"others {len(sides[False][0])} points and {len(sides[False][1])} bins")
    print(f"reached by the chosen alone: {len(points)} points, {len(lines)} lines, "
          f"{len(bins)} bins")
    for source, line, column, kind, name in sorted(points):
        print(f"  point {source}:{line} column {column} {kind} {name}")
    for source, line in sorted(lines):
        print(f"  line  {source}:{line}")
    for point, name in sorted(bins):
        print(f"  bin   {point} {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

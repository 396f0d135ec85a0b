#!/usr/bin/env python3
# ============================================================================
# reach.py : coverage points that only one test reaches
# ============================================================================

import argparse
import fnmatch
import re
import sys
from pathlib import Path
from xml.etree import ElementTree

import report

STEM = re.compile(r"^(?P<test>.+)\.\d+\.\d+\.(?P<kind>dat|xml)$")


def test_of(path):
    match = STEM.match(path.name)
    if match is None:
        raise report.CoverageError(f"unparsed data file name {path.name}")
    return match.group("test")


# ============================================================================
# Lines and branches
# ============================================================================

def rtl_points(path, exclusions):
    """Lines and branch points of the design that one data file reaches."""
    lines, branches = {}, {}
    for (source, line, column, kind, name), count in report.coverage_points(path).items():
        if any(fnmatch.fnmatch(source, pattern) for pattern, _ in exclusions):
            continue
        if kind == "line":
            lines[(source, line)] = lines.get((source, line), 0) + count
        else:
            branches[(source, line, column, name)] = count
            lines.setdefault((source, line), 0)
    for (source, line, _, _), count in branches.items():
        if count:
            lines[(source, line)] += count
    return ({key for key, count in lines.items() if count},
            {key for key, count in branches.items() if count})


# ============================================================================
# Cover-point bins
# ============================================================================

def bins(path):
    """{(cover point, bin): (hits, at_least)} of one cover-point database."""
    found = {}
    for item in ElementTree.parse(path).getroot().iter():
        if "at_least" not in item.attrib:
            continue
        for element in item:
            key = (item.attrib["abs_name"], element.attrib["bin"])
            found[key] = (int(element.attrib["hits"]), int(item.attrib["at_least"]))
    return found


def main():
    parser = argparse.ArgumentParser(description="Reach of each test that no other test of "
                                     "the folder has")
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--test", action="append", default=[],
                        help="part of a data file name; every test if not given")
    parser.add_argument("--leave-out", action="append", default=[],
                        help="part of a data file name of a test counted as gone")
    parser.add_argument("--list", action="store_true", help="list the points themselves")
    args = parser.parse_args()

    try:
        exclusions = report.read_exclusions()
        lines, branches, cover = {}, {}, {}
        for path in sorted(args.data.glob("*.dat")):
            hit_lines, hit_branches = rtl_points(path, exclusions)
            test = test_of(path)
            lines.setdefault(test, set()).update(hit_lines)
            branches.setdefault(test, set()).update(hit_branches)
        for path in sorted(args.data.glob("*.xml")):
            cover.setdefault(test_of(path), []).append(bins(path))
    except report.CoverageError as error:
        print(f"reach: {error}")
        return 1
    if not lines:
        print(f"reach: no coverage data in {args.data}")
        return 1

    def chosen(test, parts):
        return any(part in test for part in parts)

    tests = [test for test in sorted(lines) if not args.test or chosen(test, args.test)]
    if not tests:
        print("reach: no data file matches " + ", ".join(args.test))
        return 1
    for test in tests:
        others = [name for name in lines if name != test and not chosen(name, args.leave_out)]
        other_lines = set().union(*(lines[name] for name in others))
        other_branches = set().union(*(branches[name] for name in others))
        own_lines = sorted(lines[test] - other_lines)
        own_branches = sorted(branches[test] - other_branches)

        # A bin counts when the other databases together stay below its at_least
        own_bins = []
        totals = {}
        for name, databases in cover.items():
            if name != test and not chosen(name, args.leave_out):
                for database in databases:
                    for key, (hits, _) in database.items():
                        totals[key] = totals.get(key, 0) + hits
        for database in cover.get(test, []):
            for key, (hits, at_least) in database.items():
                if hits and totals.get(key, 0) < at_least <= hits + totals.get(key, 0):
                    own_bins.append(key)
        print(f"{test:72} {len(lines[test]):5} lines {len(own_lines):3} own  "
              f"{len(branches[test]):5} branches {len(own_branches):3} own  "
              f"{len(own_bins):3} own bins")
        if args.list:
            for source, line in own_lines:
                print(f"    line    {source}:{line}")
            for source, line, column, name in own_branches:
                print(f"    branch  {source}:{line} column {column} {name}")
            for point, name in sorted(set(own_bins)):
                print(f"    bin     {point} {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

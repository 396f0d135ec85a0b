#!/usr/bin/env python3
# ============================================================================
# report.py : merge and check RTL and cover-point coverage
# ============================================================================

import argparse
import re
import subprocess
import sys
import textwrap
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parent.parent.parent
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
TEST_PLAN = ROOT / "doc" / "testplan.rst"
DESIGN_LIST = ROOT / "rtl" / "dacl.f"
# Verilator can count a line as run while no branch on it was taken, which
# lcov rejects as inconsistent, so its consistency check is turned off
LCOV_RC = ["--rc", "branch_coverage=1", "--rc", "check_data_consistency=0"]

# Target, percent, row of the known-issues targets table that lists a miss
TARGETS = [
    ("lines", 90.0, "RTL line coverage"),
    ("branches", 90.0, "RTL branch coverage"),
]

LIST_HEADER = re.compile(r"^\s*\|Lines\s+\|Functions\s+\|Branches\s*$|^Filename\s+\|Rate")
LIST_RULE = re.compile(r"^=+$")
LIST_FOLDER = re.compile(r"^\[(?P<folder>[^\]]+)\]$")
LIST_ROW = re.compile(r"^\s*(?P<name>\S.*?)\s*\|\s*(?P<line_rate>\S+)\s+(?P<lines>\d+)\|"
                      r"\s*\S+\s+\d+\|\s*(?P<branch_rate>\S+)\s+(?P<branches>\d+)\s*$")
POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")
UNREACHABLE_HEADER = ["Cover point", "Unreachable bins", "Reason"]
SUMMARY = re.compile(r"^\s+(?P<kind>lines|branches)\.+: (?P<rate>[\d.]+)% "
                     r"\((?P<hit>\d+) of (?P<total>\d+) \w+\)$")


class CoverageError(Exception):
    pass


def run(command, cwd=ROOT):
    result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        raise CoverageError(f"{command[0]} exited {result.returncode}:\n{result.stdout}")
    return result.stdout


def read_exclusions():
    exclusions = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        pattern, _, reason = line.strip().partition(" ")
        if not reason.strip():
            raise CoverageError(f"{EXCLUSIONS.name}:{number}: {pattern} has no reason")
        exclusions.append((pattern, reason.strip()))
    return exclusions


def listed_targets():
    """First cells of the rows of the targets table in the known issues."""
    text = KNOWN_ISSUES.read_text()
    section = re.search(r"^\d+ Targets\n=+\n(.*?)(?=^\d+ [^\n]+\n=+\n|\Z)", text, re.M | re.S)
    if section is None:
        raise CoverageError(f"{KNOWN_ISSUES.name}: no targets section")
    return {cell.strip() for cell in re.findall(r"^\s*\* - (.+)$", section.group(1), re.M)}


# ============================================================================
# Lines and branches
# ============================================================================

def coverage_points(merged):
    """Counts of the merged Verilator data, summed over the instances and
    builds that hold each source point. A point is one column of one line,
    and the hierarchy is dropped, so every build counts the same points."""
    points = {}
    for text in merged.read_text().splitlines():
        if text.startswith("#"):
            continue
        match = POINT.match(text)
        if match is None:
            raise CoverageError(f"unparsed coverage data line: {text!r}")
        keys = dict(field.split("\x02", 1) for field in match.group("keys").split("\x01")[1:])
        source = re.sub(r"^(\.\./)+", "", keys["f"])
        key = (source, int(keys["l"]), int(keys["n"]), keys["t"], keys["o"])
        points[key] = points.get(key, 0) + int(match.group("count"))
    return points


def write_info(points, info):
    """One lcov record per source file, with a line count per line and a
    branch count per branch point of the line."""
    files = {}
    for (source, line, column, kind, name), count in points.items():
        lines, branches = files.setdefault(source, ({}, {}))
        if kind == "line":
            lines[line] = lines.get(line, 0) + count
        elif kind == "branch":
            branches[(line, column, name)] = count
        else:
            raise CoverageError(f"coverage point of unknown type {kind!r} in {source}")

    # A line that holds only branch points ran as often as its branches
    for lines, branches in files.values():
        taken = {}
        for (line, _, _), count in branches.items():
            taken[line] = taken.get(line, 0) + count
        for line, count in taken.items():
            lines.setdefault(line, count)
    with open(info, "w") as out:
        for source in sorted(files):
            lines, branches = files[source]
            out.write(f"SF:{source}\n")
            for (line, column, name), count in sorted(branches.items()):
                out.write(f"BRDA:{line},0,{name}_{column},{count}\n")
            for line in sorted(lines):
                out.write(f"DA:{line},{lines[line]}\n")
            out.write("end_of_record\n")


def merge_rtl(data, out):
    files = sorted(data.glob("*.dat"))
    if not files:
        raise CoverageError(f"no coverage data in {data}")
    print(f"RTL coverage from {len(files)} simulations")
    merged = out / "merged.dat"
    run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files])

    # Sources are named relative to each build folder and every instance has
    # its own points, so the points are summed per source point first
    named = out / "named.info"
    write_info(coverage_points(merged), named)

    # A pattern may match nothing in a run of part of the tests
    design = out / "design.info"
    command = ["lcov", "--quiet", "--ignore-errors", "unused", "--remove", str(named)]
    for pattern, reason in read_exclusions():
        print(f"  excluded {pattern:20} {reason}")
        command.append(pattern)
    run(command + ["--output-file", str(design)] + LCOV_RC)
    return design


def list_files(design):
    """Per-file rows of lcov --list. Every line of its output must parse."""
    rows = []
    folder = None
    output = run(["lcov", "--list", str(design)] + LCOV_RC)
    lines = iter(output.splitlines())
    for line in lines:
        if line.startswith("Message summary:"):
            rest = [text.strip() for text in lines if text.strip()]
            if rest != ["no messages were reported"]:
                raise CoverageError("lcov reported messages:\n" + "\n".join(rest))
            break
        if LIST_HEADER.match(line) or LIST_RULE.match(line):
            continue
        match = LIST_FOLDER.match(line)
        if match:
            folder = match.group("folder")
            continue
        match = LIST_ROW.match(line)
        if match and match.group("name") == "Total:":
            continue
        if match and folder is not None:
            rows.append((folder + match.group("name"), match.group("line_rate"),
                         int(match.group("lines")), match.group("branch_rate"),
                         int(match.group("branches"))))
            continue
        raise CoverageError(f"unparsed lcov --list line: {line!r}")
    if not rows:
        raise CoverageError("lcov --list gave no files")
    outside = [row[0] for row in rows if not row[0].startswith("rtl/")]
    if outside:
        raise CoverageError("files outside rtl/ are neither design nor excluded: "
                            + ", ".join(outside))
    return rows


def summarize(design):
    totals = {}
    output = run(["lcov", "--summary", str(design)] + LCOV_RC)
    for line in output.splitlines():
        match = SUMMARY.match(line)
        if match:
            totals[match.group("kind")] = (int(match.group("hit")), int(match.group("total")))
    for kind, _, _ in TARGETS:
        if kind not in totals or totals[kind][1] == 0:
            raise CoverageError(f"lcov --summary gave no {kind} figure:\n{output}")
    return totals


def check_rtl(data, out):
    design = merge_rtl(data, out)
    rows = list_files(design)
    totals = summarize(design)

    print()
    print(f"{'File':40} {'Lines':>8} {'of':>6} {'Branches':>9} {'of':>6}")
    for name, line_rate, lines, branch_rate, branches in rows:
        print(f"{name:40} {line_rate:>8} {lines:6} {branch_rate:>9} {branches:6}")

    # A package of types alone has no coverage point, and a unit that no
    # simulated build holds has none either, so both are named here
    design = [word for word in DESIGN_LIST.read_text().split() if word.endswith(".sv")]
    reported = {row[0] for row in rows}
    for name in design:
        if name not in reported:
            print(f"{name:40} no coverage point in any build")

    failures = 0
    listed = listed_targets()
    print()
    for kind, target, row in TARGETS:
        hit, total = totals[kind]
        percent = 100.0 * hit / total
        verdict = "meets"
        if percent < target:
            verdict = "below"
            if row in listed:
                verdict += f", listed as '{row}' in {KNOWN_ISSUES.name}"
            else:
                failures += 1
        print(f"RTL {kind:9} {percent:6.2f} % ({hit} of {total}), target {target:.0f} %, "
              f"{verdict}")
    return failures


# ============================================================================
# Cover points
# ============================================================================

def list_table_rows(text):
    """Rows of the first list-table of text, each a list of cell texts with
    their lines joined."""
    rows = []
    for line in text.splitlines():
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows and line.strip():
            rows[-1][-1] += " " + line.strip()
        elif line.strip() and not line.startswith("   :") and rows:
            break
    return rows


def unreachable_bins():
    """Bins the test plan marks unreachable, as {cover point: {bin: reason}}."""
    text = TEST_PLAN.read_text()
    section = re.search(r"^5\.1 Cover Points\n-+\n(.*?)(?=^\d+(\.\d+)* [^\n]+\n[-=]+\n)",
                        text, re.M | re.S)
    if section is None:
        raise CoverageError(f"{TEST_PLAN.name}: no section 5.1")
    for table in section.group(1).split(".. list-table::")[1:]:
        rows = list_table_rows(table)
        if rows and rows[0] == UNREACHABLE_HEADER:
            break
    else:
        raise CoverageError(f"{TEST_PLAN.name}: no table of unreachable bins in section 5.1")
    marked = {}
    for row in rows[1:]:
        if len(row) != 3:
            raise CoverageError(f"{TEST_PLAN.name}: unreachable-bin row {row!r} has "
                                f"{len(row)} cells")
        point = re.fullmatch(r"``([\w.]+)``", row[0])
        bins = re.findall(r"``([^`]+)``", row[1])
        if point is None or not bins or not row[2]:
            raise CoverageError(f"{TEST_PLAN.name}: unparsed unreachable-bin row {row!r}")
        for name in bins:
            marked.setdefault(point.group(1), {})[name] = row[2]
    return marked


def check_cover_points(data, out):
    from cocotb_coverage.coverage import merge_coverage

    files = sorted(str(f) for f in data.glob("*.xml"))
    if not files:
        raise CoverageError(f"no cover-point database in {data}")
    merged = out / "cover_points.xml"
    merge_coverage(lambda message: None, str(merged), *files)
    print(f"\nCover points from {len(files)} top-level simulations")

    items = [element for element in ElementTree.parse(merged).getroot().iter()
             if "at_least" in element.attrib]
    if not items:
        raise CoverageError(f"{merged.name} holds no cover points")
    marked = unreachable_bins()
    unknown = [f"{point} {name}" for point, names in marked.items() for name in names
               if point not in {item.attrib["abs_name"] for item in items}]
    failures = 0
    hit_bins = all_bins = unreachable = 0
    for item in items:
        point = item.attrib["abs_name"]
        at_least = int(item.attrib["at_least"])
        bins = [(element.attrib["bin"], int(element.attrib["hits"])) for element in item]
        names = {name for name, _ in bins}
        marks = marked.get(point, {})
        unknown += [f"{point} {name}" for name in marks if name not in names]
        missed = [name for name, hits in bins if hits < at_least and name not in marks]
        reached = [name for name, hits in bins if hits >= at_least and name in marks]
        hit_bins += sum(1 for _, hits in bins if hits >= at_least)
        all_bins += len(bins)
        unreachable += sum(1 for name in names if name in marks)
        reachable_hit = sum(1 for name, hits in bins if hits >= at_least and name not in marks)
        print(f"  {point:32} {reachable_hit:4} of {len(names - set(marks)):4} reachable bins "
              f"hit, {len(names & set(marks))} unreachable")
        if missed:
            failures += len(missed)
            print(textwrap.indent(textwrap.fill("missed: " + "  ".join(missed), 76),
                                  " " * 4))
        if reached:
            failures += len(reached)
            print(textwrap.indent(textwrap.fill("hit but marked unreachable: " +
                                                "  ".join(reached), 76), " " * 4))
    if unknown:
        raise CoverageError(f"{TEST_PLAN.name} marks bins that no cover point has: "
                            + ", ".join(unknown))
    print(f"Cover points {hit_bins} of {all_bins} bins hit, {unreachable} bins marked "
          f"unreachable in {TEST_PLAN.name}")
    if failures:
        print(f"Cover points fail: {failures} bins missed or hit against their mark")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    try:
        failures = check_rtl(args.data.resolve(), args.out.resolve())
        failures += check_cover_points(args.data.resolve(), args.out.resolve())
    except CoverageError as error:
        print(f"coverage: {error}")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

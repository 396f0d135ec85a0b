#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : pass or fail one unit layout from its reports
# ============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK_LINE = re.compile(
    r"slack (\w+)\s+(setup|hold)\s+(-?[\d.]+) ps\s+(\d+) violating")
UNROUTED_LINE = re.compile(r"unrouted nets (\d+)")
PORT_LATENCY_LINE = re.compile(r"port latency min (-?[\d.]+) ps max (-?[\d.]+) ps")
PORT_REFERENCE_LINE = re.compile(
    r"port reference (\w+)\s+(-?[\d.]+) ps allowance (-?[\d.]+) ps")
LATENCY_LINE = re.compile(r"latency (\w+)\s+min (-?[\d.]+) ps max (-?[\d.]+) ps")
NO_LATENCY_LINE = re.compile(r"latency (\w+)\s+none")
SYNTH_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
LIBERTY_CELL = re.compile(r"\n\s*cell\s*\(")
LIBERTY_TIME_UNIT = re.compile(r'time_unit\s*:\s*"1ps"\s*;')
LIBERTY_FLOP = re.compile(r"\n\s*ff\s*\(")
LIBERTY_TIMING = re.compile(r"timing\s*\(\)\s*\{")
LIBERTY_DELAY = re.compile(r"cell_(?:rise|fall)\s*\([^)]*\)\s*\{.*?values\s*\((.*?)\)\s*;", re.S)
NUMBER = re.compile(r"-?\d+(?:\.\d+)?(?:e-?\d+)?")
PORT_DELAY_LINE = re.compile(r"set_(input|output)_delay (-?[\d.]+) .* -(min|max) .*")
DRC_VIOLATION = re.compile(r"^violation type: ")
DRC_DETAIL = re.compile(r"^\s+\S")


class CheckError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise CheckError(f"missing report {path.name}")
    return path.read_text().splitlines()


def read_metrics(path):
    if not path.is_file():
        raise CheckError(f"missing metrics {path.name}")
    return json.loads(path.read_text())


def metric(metrics, key, source):
    if key not in metrics:
        raise CheckError(f"{source} has no {key}")
    return metrics[key]


# ============================================================================
# Report readers
# ============================================================================

def read_corners(path):
    slacks = {}
    unrouted = None
    port_latency = None
    references = {}
    latencies = {}
    for line in read_lines(path):
        if match := SLACK_LINE.fullmatch(line):
            corner, check, slack, violators = match.groups()
            slacks[corner, check] = (float(slack), int(violators))
        elif match := UNROUTED_LINE.fullmatch(line):
            unrouted = int(match.group(1))
        elif match := PORT_LATENCY_LINE.fullmatch(line):
            port_latency = (float(match.group(1)), float(match.group(2)))
        elif match := PORT_REFERENCE_LINE.fullmatch(line):
            references[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif match := LATENCY_LINE.fullmatch(line):
            latencies[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif match := NO_LATENCY_LINE.fullmatch(line):
            latencies[match.group(1)] = None
        else:
            raise CheckError(f"{path.name}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise CheckError(f"{path.name}: no {check} slack at {corner}")
    if unrouted is None:
        raise CheckError(f"{path.name}: no unrouted net count")
    if port_latency is None:
        raise CheckError(f"{path.name}: no port latency")
    for corner in CORNERS:
        if corner not in latencies:
            raise CheckError(f"{path.name}: no clock latency at {corner}")
    if references and set(references) != set(CORNERS):
        raise CheckError(f"{path.name}: reference sink arrival not at every corner")
    return slacks, unrouted, port_latency, references, latencies


def read_drc(path):
    count = 0
    for line in read_lines(path):
        if DRC_VIOLATION.match(line):
            count += 1
        elif line and not DRC_DETAIL.match(line):
            raise CheckError(f"{path.name}: cannot parse '{line}'")
    return count


def read_port_delays(path):
    """Minimum input and output delays of the constraints of the finished
    layout, in ps."""
    delays = {"input": [], "output": []}
    for line in read_lines(path):
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = PORT_DELAY_LINE.fullmatch(line)
        if not match:
            raise CheckError(f"{path.name}: cannot parse '{line}'")
        direction, delay, min_max = match.groups()
        if min_max == "min":
            delays[direction].append(float(delay))
    for direction, values in delays.items():
        if not values:
            raise CheckError(f"{path.name}: no minimum {direction} delay")
    return max(delays["input"]), min(delays["output"])


def group_body(text, start):
    """Text of a Liberty group from just after its opening brace."""
    depth = 1
    for index in range(start, len(text)):
        depth += {"{": 1, "}": -1}.get(text[index], 0)
        if depth == 0:
            return text[start:index]
    raise CheckError("unbalanced braces in a Liberty group")


def read_flop_clock_to_output(path):
    """Smallest clock-to-output delay of any flip-flop of a Liberty file, in
    ps: the least a driving unit holds its outputs after its clock."""
    if not path.is_file():
        raise CheckError(f"missing Liberty {path}")
    text = path.read_text()
    if not LIBERTY_TIME_UNIT.search(text):
        raise CheckError(f"{path.name}: time unit is not 1ps")
    delays = []
    for cell in LIBERTY_CELL.split(text)[1:]:
        if not LIBERTY_FLOP.search(cell):
            continue
        for start in LIBERTY_TIMING.finditer(cell):
            timing = group_body(cell, start.end())
            if re.search(r"timing_type\s*:\s*\"?(rising|falling)_edge", timing):
                for table in LIBERTY_DELAY.finditer(timing):
                    delays.extend(float(value) for value in NUMBER.findall(table.group(1)))
    if not delays:
        raise CheckError(f"{path.name}: no clock-to-output delay of a flip-flop")
    return min(delays)


def read_synth_cells(path):
    for line in read_lines(path):
        if match := SYNTH_CELLS.match(line):
            return int(match.group(1))
    raise CheckError(f"{path.name}: no cell count")


# ============================================================================
# One run
# ============================================================================

def check_run(work, name, flop_hold):
    logs = work / "logs" / "asap7" / "dacl" / name
    reports = work / "reports" / "asap7" / "dacl" / name
    results = work / "results" / "asap7" / "dacl" / name

    slacks, unrouted, port_latency, references, latencies = read_corners(reports / "6_corners.rpt")
    drc = read_drc(reports / "5_route_drc.rpt")
    synth_cells = read_synth_cells(reports / "synth_stat.txt")
    input_delay_min, output_delay_min = read_port_delays(results / "6_final.sdc")
    route = read_metrics(logs / "5_2_route.json")
    final = read_metrics(logs / "6_report.json")

    drc_metric = metric(route, "detailedroute__route__drc_errors", "5_2_route.json")
    if drc_metric != drc:
        raise CheckError(f"router counts {drc_metric} violations, report lists {drc}")

    result = {
        "name": name,
        "synth_cells": synth_cells,
        "cells": metric(final, "finish__design__instance__count__stdcell", "6_report.json"),
        "macros": metric(final, "finish__design__instance__count__macros", "6_report.json"),
        "area": metric(final, "finish__design__instance__area", "6_report.json"),
        "core_area": metric(final, "finish__design__core__area", "6_report.json"),
        "utilization": metric(final, "finish__design__instance__utilization", "6_report.json"),
        "wirelength": metric(route, "detailedroute__route__wirelength", "5_2_route.json"),
        "drc": drc,
        "unrouted": unrouted,
        "slacks": {f"{corner} {check}": slack
                   for (corner, check), (slack, _) in slacks.items()},
        "port_latency": port_latency,
        "port_reference": references,
        "input_delay_min": input_delay_min,
        "output_delay_min": output_delay_min,
        "latency": latencies,
    }

    failures = []
    for (corner, check), (slack, violators) in sorted(slacks.items()):
        if slack < 0 or violators:
            failures.append(f"{check} slack {slack:.2f} ps at {corner}, "
                            f"{violators} endpoints violating")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")

    # A driving unit holds its outputs for the clock-to-output delay of its
    # fastest flip-flop after its own clock, which launches the inputs, so no
    # input may take a larger minimum delay. The allowance of a reference
    # sink is checked against the tree below.
    allowance = max((allowance for _, allowance in references.values()), default=0.0)
    if input_delay_min + allowance > flop_hold:
        failures.append(f"minimum input delay {input_delay_min + allowance:.2f} ps exceeds "
                        f"the {flop_hold:.2f} ps that a driving flip-flop holds")
    if output_delay_min > 0:
        failures.append(f"minimum output delay {output_delay_min:.2f} ps asks the receiver "
                        "for hold time")

    # The hold relief at the inputs must not exceed the earliest sink of the
    # unit's own tree.
    sinks = [latency for latency in latencies.values() if latency is not None]
    earliest = min((latency[0] for latency in sinks), default=0.0)
    if port_latency[0] > earliest:
        failures.append(f"port latency minimum {port_latency[0]:.2f} ps is later "
                        f"than the earliest clock sink, {earliest:.2f} ps")
    if port_latency[0] > port_latency[1]:
        failures.append("port latency minimum exceeds its maximum")

    # A reference sink launches the inputs at its own arrival, less the
    # allowance, which must not be later than the earliest sink of the corner.
    for corner, (arrival, allowance) in sorted(references.items()):
        sinks = latencies[corner]
        if sinks is None:
            failures.append(f"reference sink given at {corner}, which has no clock sinks")
        elif arrival - allowance > sinks[0]:
            failures.append(f"reference sink at {arrival:.2f} ps less {allowance:.2f} ps "
                            f"is later than the earliest sink at {corner}, {sinks[0]:.2f} ps")
    return result, failures


def print_result(result):
    slacks = result["slacks"]
    print(f"{result['name']}: {result['synth_cells']} cells synthesized, "
          f"{result['cells']} placed, {result['macros']} macros, "
          f"area {result['area']:.1f} um2, utilization "
          f"{100 * result['utilization']:.1f} %, wire {result['wirelength']} um, "
          f"DRC {result['drc']}, unrouted {result['unrouted']}")
    print("  setup WC {WC setup:.1f} BC {BC setup:.1f} ps, "
          "hold WC {WC hold:.1f} BC {BC hold:.1f} ps".format(**slacks))
    latency = ("  input delay min {:.1f} ps, output delay min {:.1f} ps, port latency "
               "{:.1f} to {:.1f} ps, clock sinks").format(
        result["input_delay_min"], result["output_delay_min"], *result["port_latency"])
    for corner, sinks in result["latency"].items():
        latency += f" {corner} " + ("none" if sinks is None else "{:.1f} to {:.1f} ps".format(*sinks))
    for corner, (arrival, allowance) in sorted(result["port_reference"].items()):
        latency += f", reference sink {corner} {arrival:.1f} ps less {allowance:.1f} ps"
    print(latency)


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--flop-liberty", type=Path, required=True,
                        help="BC Liberty of the flip-flops")
    parser.add_argument("--name", action="append",
                        help="run to check, every run under --work if left out")
    args = parser.parse_args()

    names = args.name
    if not names:
        runs = args.work / "reports" / "asap7" / "dacl"
        names = sorted(path.name for path in runs.iterdir()) if runs.is_dir() else []
    if not names:
        print(f"pnr_check: no layout run under {args.work}")
        return 1

    try:
        flop_hold = read_flop_clock_to_output(args.flop_liberty)
    except (CheckError, ValueError, OSError) as error:
        print(f"pnr_check: {error}")
        return 1

    failed = 0
    for name in names:
        try:
            result, failures = check_run(args.work, name, flop_hold)
        except (CheckError, ValueError, OSError) as error:
            print(f"{name}: FAIL, {error}")
            failed += 1
            continue
        print_result(result)
        for failure in failures:
            print(f"  FAIL {failure}")
        if failures:
            failed += 1
        (args.work / f"{name}.result.json").write_text(json.dumps(result, indent=2))

    print(f"{len(names) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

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
DRC_VIOLATION = re.compile(r"violation type: .+")
DRC_SOURCES = re.compile(r"\tsrcs:.*")
DRC_BOX = re.compile(r"\tbbox = \(-?[\d.]+, -?[\d.]+\) - \(-?[\d.]+, -?[\d.]+\) on Layer \S+")
CONFIG_REFERENCE = re.compile(r"DACL_PORT_REFERENCE_(dacl_\w+)\s*=\s*(\S+)(?:\s+(-?[\d.]+))?\s*")
VERILOG_MODULE = re.compile(r"module (\S+) \((.*)")
VERILOG_PORT = re.compile(r"\s*(input|output|inout) (?:\[(\d+):(\d+)\] )?(\w+);")

# Commands of the final SDC, in the forms that write_sdc gives them
SDC_COMMENT = re.compile(r"#.*|")
SDC_DESIGN = re.compile(r"current_design (\w+)")
SDC_CLOCK = re.compile(r"create_clock -name (\w+) -period ([\d.]+) ?(?:\[get_ports \{(\S+)\}\])?")
SDC_PROPAGATED = re.compile(r"set_propagated_clock \[get_clocks \{\w+\}\]")
SDC_SOURCE_LATENCY = re.compile(
    r"set_clock_latency -source(?: -(min|max))? (-?[\d.]+) \[get_clocks \{(\w+)\}\]")
SDC_INPUT_DELAY = re.compile(
    r"set_input_delay (-?[\d.]+) -clock \[get_clocks \{(\w+)\}\] -(min|max) -add_delay"
    r"(?: -reference_pin \[get_pins \{(\S+)\}\])? \[get_ports \{(\S+)\}\]")
SDC_OUTPUT_DELAY = re.compile(
    r"set_output_delay (-?[\d.]+) -clock \[get_clocks \{(\w+)\}\] -(min|max) -add_delay"
    r" \[get_ports \{(\S+)\}\]")
SDC_LOAD = re.compile(r"set_load -pin_load [\d.]+ \[get_ports \{\S+\}\]")
SDC_DRIVE = re.compile(
    r"set_driving_cell -lib_cell \w+ -pin \{\w+\} -input_transition_rise [\d.]+ "
    r"-input_transition_fall [\d.]+ \[get_ports \{\S+\}\]")
SDC_UNUSED = (SDC_COMMENT, SDC_PROPAGATED, SDC_LOAD, SDC_DRIVE)

# Two figures agree when they round to the same hundredth of a ps
TOLERANCE = 0.005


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


def store(table, key, value, source, line):
    if key in table:
        raise CheckError(f"{source}: repeated line '{line}'")
    table[key] = value


# ============================================================================
# Report readers
# ============================================================================

def read_corners(path):
    slacks = {}
    single = {}
    references = {}
    latencies = {}
    for line in read_lines(path):
        if match := SLACK_LINE.fullmatch(line):
            corner, check, slack, violators = match.groups()
            store(slacks, (corner, check), (float(slack), int(violators)), path.name, line)
        elif match := UNROUTED_LINE.fullmatch(line):
            store(single, "unrouted", int(match.group(1)), path.name, line)
        elif match := PORT_LATENCY_LINE.fullmatch(line):
            store(single, "port latency", (float(match.group(1)), float(match.group(2))),
                  path.name, line)
        elif match := PORT_REFERENCE_LINE.fullmatch(line):
            store(references, match.group(1), (float(match.group(2)), float(match.group(3))),
                  path.name, line)
        elif match := LATENCY_LINE.fullmatch(line):
            store(latencies, match.group(1), (float(match.group(2)), float(match.group(3))),
                  path.name, line)
        elif match := NO_LATENCY_LINE.fullmatch(line):
            store(latencies, match.group(1), None, path.name, line)
        else:
            raise CheckError(f"{path.name}: cannot parse '{line}'")
    unrouted = single.get("unrouted")
    port_latency = single.get("port latency")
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
    return slacks, unrouted, port_latency, references, latencies


def read_drc(path):
    """Violations of the router's report, each a type, a source and a box
    line."""
    count = 0
    lines = read_lines(path)
    index = 0
    while index < len(lines):
        block = lines[index:index + 3]
        if not block[0]:
            index += 1
            continue
        if (len(block) < 3 or not DRC_VIOLATION.fullmatch(block[0])
                or not DRC_SOURCES.fullmatch(block[1]) or not DRC_BOX.fullmatch(block[2])):
            raise CheckError(f"{path.name}: cannot parse the violation at '{lines[index]}'")
        count += 1
        index += 3
    return count


def read_constraints(path):
    """Clocks, source latencies and port delays of the constraints of the
    finished layout, in ps. A command that is not read here fails the check."""
    sdc = {"design": None, "clocks": {}, "source_latency": {}, "input": {}, "output": {}}
    for line in read_lines(path):
        if any(command.fullmatch(line) for command in SDC_UNUSED):
            continue
        if match := SDC_DESIGN.fullmatch(line):
            if sdc["design"]:
                raise CheckError(f"{path.name}: repeated line '{line}'")
            sdc["design"] = match.group(1)
        elif match := SDC_CLOCK.fullmatch(line):
            name, _, port = match.groups()
            store(sdc["clocks"], name, port, path.name, line)
        elif match := SDC_SOURCE_LATENCY.fullmatch(line):
            min_max, latency, clock = match.groups()
            for key in [min_max] if min_max else ["min", "max"]:
                store(sdc["source_latency"], (clock, key), float(latency), path.name, line)
        elif match := SDC_INPUT_DELAY.fullmatch(line):
            delay, clock, min_max, reference, port = match.groups()
            store(sdc["input"], (port, min_max), (float(delay), clock, reference), path.name, line)
        elif match := SDC_OUTPUT_DELAY.fullmatch(line):
            delay, clock, min_max, port = match.groups()
            store(sdc["output"], (port, min_max), (float(delay), clock, None), path.name, line)
        else:
            raise CheckError(f"{path.name}: cannot parse '{line}'")
    if not sdc["design"]:
        raise CheckError(f"{path.name}: no current_design")
    return sdc


def read_netlist_ports(path):
    """Module name and port bits of the final netlist, from its header."""
    if not path.is_file():
        raise CheckError(f"missing netlist {path.name}")
    header = None
    ports = {}
    with path.open() as netlist:
        for line in netlist:
            line = line.rstrip("\n")
            if header is None:
                if match := VERILOG_MODULE.fullmatch(line):
                    module, header = match.group(1), match.group(2)
                continue
            if not header.endswith(");"):
                header += line
            elif match := VERILOG_PORT.fullmatch(line):
                direction, msb, lsb, name = match.groups()
                if msb is None:
                    store(ports, name, direction, path.name, line)
                else:
                    for bit in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1):
                        store(ports, f"{name}[{bit}]", direction, path.name, line)
            elif not line.strip():
                break
            else:
                raise CheckError(f"{path.name}: cannot parse port declaration '{line}'")
    if header is None or not header.endswith(");"):
        raise CheckError(f"{path.name}: no module header")
    names = {name.strip() for name in header[:-2].split(",") if name.strip()}
    declared = {port.split("[")[0] for port in ports}
    if names != declared:
        raise CheckError(f"{path.name}: header ports and port declarations differ")
    return module, ports


def read_port_references(path):
    """Reference sink table of the flow settings: the clock pin pattern and
    the allowance in ps for each unit."""
    references = {}
    for line in read_lines(path):
        if not line.startswith("DACL_PORT_REFERENCE_dacl_"):
            continue
        match = CONFIG_REFERENCE.fullmatch(line)
        if not match:
            raise CheckError(f"{path.name}: cannot parse '{line}'")
        unit, pin, allowance = match.groups()
        store(references, unit, (pin, float(allowance or 0)), path.name, line)
    return references


def reference_matches(pattern, pin):
    """A "?" of the table stands for the dollar sign of a flop name."""
    expression = "".join("." if char == "?" else re.escape(char) for char in pattern)
    return re.fullmatch(expression, pin) is not None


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
# Port constraints
# ============================================================================

def check_port_delays(sdc, ports, source):
    """Largest minimum input and output delay, once every data input carries
    both input delays and every output both output delays."""
    clock_ports = {port for port in sdc["clocks"].values() if port}
    for port in clock_ports:
        if ports.get(port) != "input":
            raise CheckError(f"{source}: clock port {port} is not an input of the netlist")

    for direction in ("input", "output"):
        for (port, _), (_, clock, _) in sdc[direction].items():
            if ports.get(port) != direction or port in clock_ports:
                raise CheckError(f"{source}: {direction} delay on {port}, "
                                 f"which is not a data {direction}")
            if clock not in sdc["clocks"]:
                raise CheckError(f"{source}: {direction} delay of {port} on unknown clock {clock}")

    missing = []
    for port, direction in sorted(ports.items()):
        if port in clock_ports:
            continue
        if direction == "inout":
            raise CheckError(f"{source}: no rule for the inout port {port}")
        for min_max in ("min", "max"):
            if (port, min_max) not in sdc[direction]:
                missing.append(f"{min_max}imum {direction} delay on {port}")
    if missing:
        raise CheckError(f"{source}: no {missing[0]}, {len(missing)} port delays missing in all")

    largest = {}
    for direction in ("input", "output"):
        delays = [delay for (_, min_max), (delay, _, _) in sdc[direction].items()
                  if min_max == "min"]
        if not delays:
            raise CheckError(f"{source}: no minimum {direction} delay")
        largest[direction] = max(delays)
    return largest["input"], largest["output"]


def check_input_launch(sdc, unit_reference, references, report_latency, source):
    """Port latency and reference sink allowance of the inputs. A unit in the
    reference sink table launches its inputs from the table's pin on
    core_clock, and any other unit from a virtual clock with a source
    latency. The port latency is None for the former."""
    launches = {(clock, pin) for _, clock, pin in sdc["input"].values()}
    if len(launches) != 1:
        raise CheckError(f"{source}: inputs launched from {len(launches)} clocks or pins, not one")
    ((clock, pin),) = launches

    if unit_reference:
        pattern, allowance = unit_reference
        if pin is None or not reference_matches(pattern, pin):
            raise CheckError(f"{source}: inputs launched from {pin or clock}, "
                             f"not the reference sink {pattern}")
        if sdc["clocks"][clock] is None:
            raise CheckError(f"{source}: reference sink on the virtual clock {clock}")
        for corner in CORNERS:
            if corner not in references:
                raise CheckError(f"6_corners.rpt: no reference sink arrival at {corner}")
            if abs(references[corner][1] - allowance) > TOLERANCE:
                raise CheckError(f"6_corners.rpt: allowance {references[corner][1]:.2f} ps at "
                                 f"{corner}, the reference sink table gives {allowance:.2f} ps")
        return None, allowance

    if pin is not None:
        raise CheckError(f"{source}: reference pin {pin} on a unit outside the "
                         "reference sink table")
    if references:
        raise CheckError("6_corners.rpt: reference sink arrival on a unit outside the "
                         "reference sink table")
    if sdc["clocks"][clock] is not None:
        raise CheckError(f"{source}: inputs launched from {clock}, not from a virtual clock")
    latency = tuple(sdc["source_latency"].get((clock, key)) for key in ("min", "max"))
    if None in latency:
        raise CheckError(f"{source}: no minimum and maximum source latency of {clock}")
    if any(abs(applied - echoed) > TOLERANCE for applied, echoed in zip(latency, report_latency)):
        raise CheckError(f"6_corners.rpt: port latency differs from that of {clock} in {source}")
    return latency, 0.0


# ============================================================================
# One run
# ============================================================================

def check_run(work, name, flop_hold, port_references):
    logs = work / "logs" / "asap7" / "dacl" / name
    reports = work / "reports" / "asap7" / "dacl" / name
    results = work / "results" / "asap7" / "dacl" / name

    corners = read_corners(reports / "6_corners.rpt")
    slacks, unrouted, report_latency, references, latencies = corners
    drc = read_drc(reports / "5_route_drc.rpt")
    synth_cells = read_synth_cells(reports / "synth_stat.txt")
    sdc = read_constraints(results / "6_final.sdc")
    module, ports = read_netlist_ports(results / "6_final.v")
    route = read_metrics(logs / "5_2_route.json")
    final = read_metrics(logs / "6_report.json")

    drc_metric = metric(route, "detailedroute__route__drc_errors", "5_2_route.json")
    if drc_metric != drc:
        raise CheckError(f"router counts {drc_metric} violations, report lists {drc}")

    unit = sdc["design"]
    if module != unit:
        raise CheckError(f"6_final.v holds {module}, 6_final.sdc constrains {unit}")
    input_delay_min, output_delay_min = check_port_delays(sdc, ports, "6_final.sdc")
    port_latency, allowance = check_input_launch(
        sdc, port_references.get(unit), references, report_latency, "6_final.sdc")

    result = {
        "name": name,
        "unit": unit,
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
    if port_latency and port_latency[0] > earliest:
        failures.append(f"port latency minimum {port_latency[0]:.2f} ps is later "
                        f"than the earliest clock sink, {earliest:.2f} ps")
    if port_latency and port_latency[0] > port_latency[1]:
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
    latency = "  input delay min {:.1f} ps, output delay min {:.1f} ps, ".format(
        result["input_delay_min"], result["output_delay_min"])
    if result["port_latency"]:
        latency += "port latency {:.1f} to {:.1f} ps, ".format(*result["port_latency"])
    latency += "clock sinks"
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
    parser.add_argument("--config", type=Path, default=Path(__file__).with_name("config.mk"),
                        help="flow settings with the reference sink table")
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
        port_references = read_port_references(args.config)
    except (CheckError, ValueError, OSError) as error:
        print(f"pnr_check: {error}")
        return 1

    failed = 0
    for name in names:
        result_file = args.work / f"{name}.result.json"
        result_file.unlink(missing_ok=True)
        try:
            result, failures = check_run(args.work, name, flop_hold, port_references)
        except (CheckError, ValueError, OSError) as error:
            print(f"{name}: FAIL, {error}")
            failed += 1
            continue
        print_result(result)
        for failure in failures:
            print(f"  FAIL {failure}")
        if failures:
            failed += 1
        result["failures"] = failures
        result_file.write_text(json.dumps(result, indent=2))

    print(f"{len(names) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

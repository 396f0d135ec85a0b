#!/usr/bin/env python3
# ============================================================================
# gate_netlist.py : join unit netlists into one for simulation
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
from collections import Counter
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MODULE = re.compile(r"^module (\S+)\(.*?\);\n(.*?)^endmodule\n", re.S | re.M)
INSTANCE = re.compile(r"^  ([A-Za-z_]\w*) (?:\\\S+|[A-Za-z_]\w*)\s+\(", re.M)
MACRO = re.compile(r"fake(ram|regfile)7?_")
FLOP = re.compile(r"^(DFF|ASYNC_DFF|DHL|DLL|SDF)")

LIB_DIR = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lib" / "NLDM"
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
MACROS = [
    "fakeram7_64x256", "fakeram7_64x21", "fakeram7_64x25", "fakeram7_64x28",
    "fakeram7_128x64", "fakeram7_256x32", "fakeram7_256x34", "fakeram7_256x256",
    "fakeram7_2048x39", "fakeregfile_128x64", "fakeregfile_64x64", "fakeregfile_32x46",
]

# Port widths of dacl_top that the testbenches take from dacl_pkg
WIDTHS = {
    "HdrW":      "s_axis_hdr_tdata",
    "HdrBytes":  "s_axis_hdr_tkeep",
    "HdrUserW":  "s_axis_hdr_tuser",
    "ResultW":   "m_axis_res_tdata",
    "AxilAddrW": "s_axil_awaddr",
    "AxilDataW": "s_axil_wdata",
}


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", type=Path, required=True,
                        help="synthesis folder of make synth")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--param", action="append", default=[],
                        help="NAME=VALUE of the top level as built")
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--pkg", type=Path, required=True,
                        help="package of the port widths, for the testbenches")
    parser.add_argument("--jobs", type=int, default=2)
    return parser.parse_args()


def read_modules(path):
    modules = {name: body for name, body in MODULE.findall(path.read_text())}
    if not modules:
        sys.exit(f"{path}: no module")
    return modules


def flat_counts(name, modules, cache):
    """Leaf cells under one module, every instance expanded."""
    if name in cache:
        return cache[name]
    counts = Counter()
    for child in INSTANCE.findall(modules[name]):
        if child in modules:
            counts.update(flat_counts(child, modules, cache))
        else:
            counts[child] += 1
    cache[name] = counts
    return counts


def report_size(modules):
    cells = flat_counts("dacl_top", modules, {})
    units = [name for name in cells if name.startswith("dacl_")]
    if units:
        sys.exit("instanced units without a netlist: " + " ".join(sorted(units)))

    instances = Counter()
    pending = [("dacl_top", 1)]
    while pending:
        name, copies = pending.pop()
        for child in INSTANCE.findall(modules[name]):
            if child in modules:
                instances[child] += copies
                pending.append((child, copies))

    print(f"{'unit':<24}{'instances':>10}{'cells each':>12}")
    for name in sorted(instances):
        unit_cells = sum(count for cell, count in flat_counts(name, modules, {}).items()
                         if not MACRO.match(cell))
        print(f"{name:<24}{instances[name]:>10}{unit_cells:>12,}")
    macros = sum(count for name, count in cells.items() if MACRO.match(name))
    flops = sum(count for name, count in cells.items() if FLOP.match(name))
    total = sum(cells.values()) - macros
    print(f"cells {total:,} flops {flops:,} macros {macros:,}")


# Each cell becomes the logic of its Liberty function, inlined into the unit,
# while the units stay modules so that repeated units are read once. The
# macros stay instances for their behavioural models.
def map_cells(source, module, work):
    out = work / source.name
    script = "; ".join([
        "read_liberty -ignore_miss_func " + " ".join(str(LIB_DIR / lib) for lib in CELL_LIBS),
        "read_liberty -lib " + " ".join(str(LIB_DIR / f"{macro}.lib") for macro in MACROS),
        f"read_verilog {source}",
        f"hierarchy -top {module}",
        "flatten",
        "opt_clean -purge",
        f"hierarchy -top {module}",
        f"write_verilog -noattr {out}",
    ])
    log = work / f"{source.stem}.log"
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
                            env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0:
        sys.exit(f"{source}: cell mapping failed, log in {log}")

    # Only units and macros may be left, so a cell without a function
    # cannot drop out of the simulation unnoticed
    text = out.read_text()
    for name, body in MODULE.findall(text):
        left = {child for child in INSTANCE.findall(body)
                if not child.startswith("dacl_") and not MACRO.match(child)}
        if left:
            sys.exit(f"{out}: cells without a model: " + " ".join(sorted(left)))
    return text


def width_package(glue):
    """dacl_pkg with only the port widths, taken from the glue netlist.
    Icarus cannot read the project's dacl_pkg, and the netlist does not use
    it."""
    lines = ["package dacl_pkg;\n"]
    for name, port in WIDTHS.items():
        match = re.search(rf"^  (?:input|output) \[(\d+):0\] {port};", glue, re.M)
        if not match:
            sys.exit(f"glue netlist: no port {port}")
        lines.append(f"  localparam int unsigned {name:<9} = {int(match.group(1)) + 1};\n")
    lines.append("endpackage\n")
    return "".join(lines)


def main():
    args = parse_args()

    # Glue first, then every unit once
    sources = [args.synth / "full" / "dacl_top.v"]
    sources += [args.synth / unit / f"{unit}.v" for unit in args.units]
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        sys.exit("missing netlists: " + " ".join(missing))

    modules = {}
    tops = []
    for path in sources:
        found = read_modules(path)
        for name in found:
            if name in modules:
                sys.exit(f"{path}: module {name} defined twice")
        modules.update(found)
        tops.append(next(iter(found)))
    report_size(modules)

    args.work.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        texts = list(pool.map(map_cells, sources, tops, [args.work] * len(sources)))

    # The harness sets the parameters of dacl_top, which the netlist has
    # lost. They are declared again with the values it was built for, and a
    # mismatch stops the simulation, because it would run a netlist of
    # another size.
    params = [assignment.split("=", 1) for assignment in args.param]
    declared = "".join(f"  parameter {name} = {value};\n" for name, value in params)
    if params:
        guard = " || ".join(f"{name} != {value}" for name, value in params)
        declared += (f"  initial if ({guard})\n"
                     f"    $fatal(1, \"netlist built for {' '.join(args.param)}\");\n")
    header = re.compile(r"^(module dacl_top\(.*?\);\n)", re.S | re.M)
    texts[0], replaced = header.subn(lambda match: match.group(1) + declared, texts[0], count=1)
    if replaced != 1:
        sys.exit("glue netlist: no dacl_top header")

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("".join(texts))
    args.pkg.write_text(width_package(texts[0]))
    print(f"netlist {args.out}")


if __name__ == "__main__":
    main()

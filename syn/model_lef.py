#!/usr/bin/env python3
# ============================================================================
# model_lef.py : LEF abstract of a Liberty timing model
# ============================================================================

import argparse
import re
import sys

PIN_PITCH  = 0.048
PIN_SIZE   = 0.024
MIN_SIDE   = 10.0
LAYER      = "M4"


def model_pins(text):
    cell = re.search(r'\bcell\s*\(\s*"?([\w$]+)"?\s*\)', text)
    if cell is None:
        sys.exit("model_lef: no cell in the model")
    pins = []
    for match in re.finditer(r'\bpin\s*\(\s*"?([^")]+?)"?\s*\)\s*\{\s*direction\s*:\s*(\w+)',
                             text):
        pins.append((match.group(1), match.group(2).upper()))
    if not pins:
        sys.exit("model_lef: no pins in the model")
    return cell.group(1), pins


def write_lef(cell, pins, out):
    height = max(MIN_SIDE, PIN_PITCH * (len(pins) + 2))
    out.write("VERSION 5.7 ;\nBUSBITCHARS \"[]\" ;\n")
    out.write(f"MACRO {cell}\n")
    out.write(f"  FOREIGN {cell} 0 0 ;\n")
    out.write(f"  SIZE {MIN_SIDE:.3f} BY {height:.3f} ;\n")
    out.write("  CLASS BLOCK ;\n")
    for index, (name, direction) in enumerate(pins):
        low = PIN_PITCH * (index + 1)
        out.write(f"  PIN {name}\n")
        out.write(f"    DIRECTION {direction} ;\n")
        out.write("    USE SIGNAL ;\n")
        out.write("    PORT\n")
        out.write(f"      LAYER {LAYER} ;\n")
        out.write(f"      RECT 0.000 {low:.3f} {PIN_SIZE:.3f} {low + PIN_SIZE:.3f} ;\n")
        out.write("    END\n")
        out.write(f"  END {name}\n")
    out.write(f"END {cell}\n\nEND LIBRARY\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("model", help="Liberty model written by write_timing_model")
    parser.add_argument("lef", help="LEF file to write")
    args = parser.parse_args()

    with open(args.model) as handle:
        cell, pins = model_pins(handle.read())
    with open(args.lef, "w") as handle:
        write_lef(cell, pins, handle)


if __name__ == "__main__":
    main()

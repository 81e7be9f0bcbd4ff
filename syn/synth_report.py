#!/usr/bin/env python3
"""Print standard-cell area, cell count and worst setup slack of a synthesis run."""

import re
import sys

AREA_TARGET_UM2 = 40000

TOTAL = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
CHIP_AREA = re.compile(r"^\s*Chip area for module '\\?(\S+)': ([0-9.]+)$")
SLACK = re.compile(r"^worst setup slack (-?[0-9.]+) ps$")
LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")
LIB_AREA = re.compile(r"^\s*area\s*:\s*([0-9.]+)\s*;")


def fail(message):
    sys.exit(f"error: {message}")


def only(matches, what, path):
    if len(matches) != 1:
        fail(f"expected one {what} in {path}, found {len(matches)}")
    return matches[0]


def read_macro(path):
    name = area = None
    for line in open(path):
        if name is None and LIB_CELL.match(line):
            name = LIB_CELL.match(line)[1]
        elif name is not None and LIB_AREA.match(line):
            area = float(LIB_AREA.match(line)[1])
            break
    if area is None:
        fail(f"no cell area in {path}")
    return name, area


def read_stat(path, macro):
    lines = [line.rstrip() for line in open(path)]
    if any(line.strip() == "=== design hierarchy ===" for line in lines):
        fail(f"{path} is hierarchical, expected one flat module")
    cells = int(only([TOTAL.match(line)[1] for line in lines if TOTAL.match(line)], "cell total", path))
    area = float(only([CHIP_AREA.match(line)[2] for line in lines if CHIP_AREA.match(line)],
                      "chip area", path))
    macro_rows = [line.split() for line in lines if line.strip().endswith(" " + macro)]
    macros = sum(int(row[0]) for row in macro_rows)
    return cells, area, macros


def read_slack(path):
    found = [SLACK.match(line.strip()) for line in open(path)]
    return float(only([match[1] for match in found if match], "'worst setup slack' line", path))


def main():
    if len(sys.argv) != 4:
        fail("usage: synth_report.py SYNTH_STAT TIMING_REPORT MACRO_LIB")
    macro, macro_area = read_macro(sys.argv[3])
    cells, area, macros = read_stat(sys.argv[1], macro)
    slack = read_slack(sys.argv[2])

    cell_area = area - macros * macro_area
    area_met = cell_area <= AREA_TARGET_UM2
    slack_met = slack >= 0
    print(f"area_um2 {cell_area:.1f} target <= {AREA_TARGET_UM2} {'PASS' if area_met else 'FAIL'}")
    print(f"cells {cells - macros}")
    print(f"macros {macros} {macro} ({macros * macro_area:.1f} um2, not in area_um2)")
    print(f"wns_ps {slack:.1f} target >= 0 {'PASS' if slack_met else 'FAIL'}")
    return 0 if area_met and slack_met else 1


if __name__ == "__main__":
    sys.exit(main())

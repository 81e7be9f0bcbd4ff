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


SECTION = re.compile(r"^=== (.+) ===$")
LOCAL_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
TOP_AREA = re.compile(r"^\s*Chip area for top module '\\?(\S+)': ([0-9.]+)$")


def read_stat(path, macro):
    """Return total cells, total area, macro count and per-module (cells, area) of a
    flat or hierarchical yosys stat report."""
    lines = [line.rstrip() for line in open(path)]
    modules = {}
    section = None
    for line in lines:
        if SECTION.match(line):
            section = SECTION.match(line)[1]
            if section != "design hierarchy":
                modules[section] = [None, None, 0]
            continue
        if section is None or section == "design hierarchy":
            continue
        if LOCAL_CELLS.match(line) and modules[section][0] is None:
            modules[section][0] = int(LOCAL_CELLS.match(line)[1])
        elif CHIP_AREA.match(line):
            modules[section][1] = float(CHIP_AREA.match(line)[2])
        elif line.strip().endswith(" " + macro):
            modules[section][2] += int(line.split()[0])
    if not modules:
        fail(f"no module statistics in {path}")
    for name, (cells, area, _) in modules.items():
        if cells is None or area is None:
            fail(f"module {name} has no cell count or chip area in {path}")

    top_areas = [float(TOP_AREA.match(line)[2]) for line in lines if TOP_AREA.match(line)]
    if len(modules) == 1:
        area = next(iter(modules.values()))[1]
    else:
        area = only(top_areas, "top module area", path)
    cells = sum(entry[0] for entry in modules.values())
    macros = sum(entry[2] for entry in modules.values())
    if abs(sum(entry[1] for entry in modules.values()) - area) > 1.0:
        fail(f"module areas in {path} do not add up to the total {area:.1f}")
    return cells, area, macros, modules


def read_slack(path):
    found = [SLACK.match(line.strip()) for line in open(path)]
    return float(only([match[1] for match in found if match], "'worst setup slack' line", path))


def main():
    if len(sys.argv) != 4:
        fail("usage: synth_report.py SYNTH_STAT TIMING_REPORT MACRO_LIB")
    macro, macro_area = read_macro(sys.argv[3])
    cells, area, macros, modules = read_stat(sys.argv[1], macro)
    slack = read_slack(sys.argv[2])

    cell_area = area - macros * macro_area
    area_met = cell_area <= AREA_TARGET_UM2
    slack_met = slack >= 0
    print(f"area_um2 {cell_area:.1f} target <= {AREA_TARGET_UM2} {'PASS' if area_met else 'FAIL'}")
    print(f"cells {cells - macros}")
    print(f"macros {macros} {macro} ({macros * macro_area:.1f} um2, not in area_um2)")
    print(f"wns_ps {slack:.1f} target >= 0 {'PASS' if slack_met else 'FAIL'}")

    # Units, each with its own cells and the glue left in the top
    if len(modules) > 1:
        for name in sorted(modules, key=lambda key: -modules[key][0]):
            unit_cells, unit_area, unit_macros = modules[name]
            unit = name.split("$")[0]
            print(f"unit {unit} cells {unit_cells - unit_macros} "
                  f"area_um2 {unit_area - unit_macros * macro_area:.1f}")
    return 0 if area_met and slack_met else 1


if __name__ == "__main__":
    sys.exit(main())

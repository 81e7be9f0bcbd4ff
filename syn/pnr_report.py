#!/usr/bin/env python3
"""Print the sign-off figures of one layout piece and check them."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

CELLS = re.compile(r"^signoff cells (\d+)$")
AREA = re.compile(r"^signoff area_um2 ([0-9.]+)$")
DESIGN_AREA = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
NETS = re.compile(r"^signoff nets routed (\d+) unrouted (\d+)$")
CORNER = re.compile(
    r"^signoff corner (\w+) setup_ws (-?[0-9.]+) setup_tns (-?[0-9.]+) "
    r"hold_ws (-?[0-9.]+) hold_tns (-?[0-9.]+) endpoints (\d+)$"
)
TOP_PORTS = re.compile(
    r"^signoff top_ports (\w+) outputs (\d+) timed (\d+) hold_ws (-?[0-9.]+|none) "
    r"inputs (\d+) timed (\d+) hold_ws (-?[0-9.]+|none)$"
)
MACRO = re.compile(r"^signoff macro (\S+)$")
DONE = re.compile(r"^signoff done$")
VIOLATION = re.compile(r"^\s*violation type:", re.IGNORECASE)


def fail(message):
    sys.exit(f"error: {message}")


def one(lines, pattern, what, path):
    found = [pattern.match(line) for line in lines]
    found = [match for match in found if match]
    if len(found) != 1:
        fail(f"expected one {what} line in {path}, found {len(found)}")
    return found[0]


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py PIECE WORK_DIR")
    piece, work = sys.argv[1], Path(sys.argv[2])
    design = f"asu_{piece}"

    signoff = work / "signoff.log"
    if not signoff.is_file():
        fail(f"{signoff} is missing")
    lines = [line.strip() for line in signoff.read_text().splitlines()]
    for line in lines:
        if line.startswith("signoff ") and not any(
            pattern.match(line) for pattern in (CELLS, AREA, NETS, CORNER, TOP_PORTS, MACRO, DONE)
        ):
            fail(f"cannot parse '{line}' in {signoff}")
    one(lines, DONE, "'signoff done'", signoff)
    cells = int(one(lines, CELLS, "cell count", signoff)[1])
    area = float(one(lines, AREA, "cell area", signoff)[1])
    utilization = float(one(lines, DESIGN_AREA, "design area", signoff)[2])
    nets = one(lines, NETS, "routed net", signoff)
    routed, unrouted = int(nets[1]), int(nets[2])
    macros = [MACRO.match(line)[1] for line in lines if MACRO.match(line)]
    corners = {}
    for line in lines:
        match = CORNER.match(line)
        if match:
            corners[match[1]] = [float(value) for value in match.groups()[1:5]]
    top_ports = {}
    for line in lines:
        match = TOP_PORTS.match(line)
        if match:
            if match[1] in top_ports:
                fail(f"two asu_top port lines of corner {match[1]} in {signoff}")
            top_ports[match[1]] = match.groups()[1:]
    for corner in CORNERS:
        if corner not in corners:
            fail(f"no timing of corner {corner} in {signoff}")
        if corner not in top_ports:
            fail(f"no hold at the asu_top ports of corner {corner} in {signoff}")

    # Router violations, from its report and its metrics
    reports = work / "reports" / "asap7" / design / "base"
    logs = work / "logs" / "asap7" / design / "base"
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        fail(f"{drc_report} is missing")
    drc = sum(1 for line in drc_report.read_text().splitlines() if VIOLATION.match(line))
    metrics_file = logs / "5_2_route.json"
    if not metrics_file.is_file():
        fail(f"{metrics_file} is missing")
    metrics = json.loads(metrics_file.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        fail(f"no {key} in {metrics_file}")
    if int(metrics[key]) != drc:
        fail(f"{drc_report} lists {drc} violations and {metrics_file} {metrics[key]}")

    checks = {
        "every net routed": unrouted == 0 and routed > 0,
        "no router DRC violation": drc == 0,
    }
    print(f"piece {piece} ({design})")
    print(f"cells {cells}")
    print(f"area_um2 {area:.1f}")
    print(f"macros {' '.join(macros) if macros else 'none'}")
    print(f"utilization_pct {utilization:.1f}")
    print(f"nets_routed {routed} unrouted {unrouted}")
    print(f"drc {drc}")
    for corner in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
        print(f"{corner} setup_ws_ps {setup_ws:.1f} setup_tns_ps {setup_tns:.1f} "
              f"hold_ws_ps {hold_ws:.1f} hold_tns_ps {hold_tns:.1f}")
        checks[f"setup met at {corner}"] = setup_ws >= 0
        checks[f"hold met at {corner}"] = hold_ws >= 0
    # Every output of asu_top has a hold path. An input bit that the piece
    # leaves unused has none.
    for corner in CORNERS:
        outputs, outputs_timed, outputs_ws, inputs, inputs_timed, inputs_ws = top_ports[corner]
        print(f"{corner} asu_top_outputs {outputs} timed {outputs_timed} hold_ws_ps {outputs_ws} "
              f"asu_top_inputs {inputs} timed {inputs_timed} hold_ws_ps {inputs_ws}")
        if int(outputs) > 0:
            checks[f"hold timed at every asu_top output at {corner}"] = outputs_timed == outputs
            checks[f"hold met at asu_top outputs at {corner}"] = (
                outputs_ws != "none" and float(outputs_ws) >= 0)
        if int(inputs) > 0:
            checks[f"hold timed at asu_top inputs at {corner}"] = int(inputs_timed) > 0
            checks[f"hold met at asu_top inputs at {corner}"] = (
                inputs_ws != "none" and float(inputs_ws) >= 0)
    for name, met in checks.items():
        print(f"{'PASS' if met else 'FAIL'} {name}")
    return 0 if all(checks.values()) else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Read the sign-off figures of one layout and check them."""

import argparse
import json
import re
import sys
from pathlib import Path

LINE = re.compile(
    r"^(?:slack (?P<check>max|min) (?P<corner>\w+) (?P<slack>-?[\d.]+)"
    r"|nets (?P<state>routed|unrouted) (?P<nets>\d+)"
    r"|cells (?P<cells>\d+)"
    r"|area_um2 (?P<area>[\d.]+)"
    r"|macros (?P<macros>\d+)"
    r"|macro_area_um2 (?P<macro_area>[\d.]+))$")

SLACKS = ["slack max slow", "slack min slow", "slack max fast", "slack min fast"]
NEEDED = SLACKS + ["nets routed", "nets unrouted", "cells", "area_um2",
          "macros", "macro_area_um2"]

VIOLATION = re.compile(r"^\s*violation type:")
ELAPSED = re.compile(r"^Elapsed time: (?P<time>[\d:.]+)\[h:\]min:sec\.", re.MULTILINE)

# Stages whose logs every finished layout has
STAGES = ["1_2_yosys", "2_1_floorplan", "3_3_place_gp", "3_5_place_dp", "4_1_cts", "5_1_grt",
          "5_2_route", "5_3_fillcell", "6_report"]


def fail(message):
    print(f"pnr: FAIL {message}")
    sys.exit(1)


def read_signoff(path):
    """Return the figures of the sign-off report, failing on an unparsed line."""
    if not path.is_file():
        fail(f"no sign-off report {path}")
    figures = {}
    for text in path.read_text().splitlines():
        match = LINE.match(text.strip())
        if not match:
            fail(f"unparsed line in {path}: {text!r}")
        if match["check"]:
            figures[f"slack {match['check']} {match['corner']}"] = float(match["slack"])
        elif match["state"]:
            figures[f"nets {match['state']}"] = int(match["nets"])
        elif match["cells"]:
            figures["cells"] = int(match["cells"])
        elif match["area"]:
            figures["area_um2"] = float(match["area"])
        elif match["macros"]:
            figures["macros"] = int(match["macros"])
        else:
            figures["macro_area_um2"] = float(match["macro_area"])
    missing = [key for key in NEEDED if key not in figures]
    if missing:
        fail(f"sign-off report {path} lacks {', '.join(missing)}")
    return figures


def read_drc(path):
    """Return the router's DRC count from the detailed-route metrics."""
    if not path.is_file():
        fail(f"no detailed-route metrics {path}")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        fail(f"{path} lacks {key}")
    return int(metrics[key])


def read_drc_report(path):
    """Return the number of violations listed in the router's DRC report."""
    if not path.is_file():
        fail(f"no router DRC report {path}")
    return sum(1 for text in path.read_text().splitlines() if VIOLATION.match(text))


def read_wall_time(folder):
    """Return the elapsed seconds summed over the stage logs of the flow."""
    logs = [log for log in sorted(folder.glob("[1-6]_*.log")) if not log.name.endswith(".tmp.log")]
    for stage in STAGES:
        if not any(log.name.startswith(stage) for log in logs):
            fail(f"no log of stage {stage} in {folder}")
    seconds = 0.0
    for log in logs:
        match = ELAPSED.search(log.read_text(errors="replace"))
        if not match:
            fail(f"no elapsed time in {log}")
        fields = [float(field) for field in match["time"].split(":")]
        seconds += sum(value * 60**power for power, value in enumerate(reversed(fields)))
    return seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path, help="flow work folder of the unit")
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    base = Path("ihp-sg13g2") / args.top / "base"
    print(f"pnr: reading the layout reports of {args.top} in {args.work}")
    figures = read_signoff(args.work / "reports" / base / "hm_signoff.rpt")
    drc = read_drc(args.work / "logs" / base / "5_2_route.json")
    listed = read_drc_report(args.work / "reports" / base / "5_route_drc.rpt")
    seconds = read_wall_time(args.work / "logs" / base)

    print(f"pnr: {args.top} standard cells {figures['cells']}, "
          f"area {figures['area_um2'] / 1e6:.3f} mm2")
    print(f"pnr: {args.top} macros {figures['macros']}, "
          f"area {figures['macro_area_um2'] / 1e6:.3f} mm2")
    for corner in ("slow", "fast"):
        print(f"pnr: worst setup slack at the {corner} corner {figures[f'slack max {corner}']:+.3f} ns, "
              f"worst hold slack {figures[f'slack min {corner}']:+.3f} ns")
    print(f"pnr: nets routed {figures['nets routed']}, unrouted {figures['nets unrouted']}, "
          f"router DRC violations {drc} ({listed} in the DRC report)")
    print(f"pnr: flow time {seconds / 60:.0f} minutes over all stages")

    faults = []
    for key in SLACKS:
        _, check, corner = key.split()
        if figures[key] < 0:
            faults.append(f"negative {'setup' if check == 'max' else 'hold'} slack at the {corner} corner")
    if figures["nets unrouted"]:
        faults.append("unrouted nets")
    if drc or listed:
        faults.append("router DRC violations")
    if faults:
        fail(", ".join(faults))
    print("pnr: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# pnr_summary.py : sign-off figures of every laid-out unit
# ============================================================================
import json
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(r"^corner (\S+) delay (max|min)$")
SLACK_LINE = re.compile(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)")


def metrics(base, stage):
    path = base / f"{stage}.json"
    return json.loads(path.read_text()) if path.exists() else {}


# Worst slack over the path groups of each corner and delay
def corner_slacks(report):
    slacks = {}
    key = None
    if not report.exists():
        return slacks
    for line in report.read_text().splitlines():
        match = CORNER_LINE.match(line)
        if match:
            key = match.groups()
            continue
        match = SLACK_LINE.match(line)
        if match and key:
            slack = float(match.group(1))
            slacks[key] = min(slack, slacks.get(key, slack))
    return slacks


def unit_line(build, unit):
    flow = build / unit / "flow"
    logs = flow / "logs" / "asap7" / unit / "base"
    reports = flow / "reports" / "asap7" / unit / "base"
    final = metrics(logs, "6_report")
    if not final:
        return f"{unit:<8} no finished layout", False

    route = metrics(logs, "5_2_route")
    grt = metrics(logs, "5_1_grt")
    slacks = corner_slacks(reports / "6_corners.rpt")
    timer = build / unit / "flow_seconds"
    seconds = timer.read_text().split()[0] if timer.exists() else "-"

    drc = route.get("detailedroute__route__drc_errors", -1)
    routed = route.get("detailedroute__route__net", 0) + route.get(
        "detailedroute__route__net__special", 0
    )
    nets = grt.get("globalroute__design__nets", -1)
    figures = [slacks.get((corner, delay)) for corner in ("WC", "BC") for delay in ("max", "min")]
    known = [value for value in figures if value is not None]
    passed = drc == 0 and routed == nets and len(known) == 4 and min(known) >= 0.0

    text = " ".join("-" if value is None else f"{value:8.1f}" for value in figures)
    line = (
        f"{unit:<8} {final['finish__design__instance__count__stdcell']:>7} "
        f"{final['finish__design__instance__area__stdcell']:>9.1f} {text} "
        f"{drc:>4} {routed:>6}/{nets:<6} {seconds:>6} {'pass' if passed else 'FAIL'}"
    )
    return line, passed


# A unit passes with every net routed, no violation, and no negative setup
# or hold slack at either corner.
def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    print(
        "unit       cells   area um2  WC setup  WC hold  BC setup  BC hold  drc  routed/nets"
        "      s  result"
    )
    all_passed = True
    for unit in units:
        line, passed = unit_line(build, unit)
        print(line)
        all_passed = all_passed and passed
    return 0 if all_passed else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Check a finished layout: routing, router DRC and slack at both corners."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def metric(metrics, name, faults):
    if name not in metrics:
        faults.append(f"metric {name} is missing")
        return None
    return metrics[name]


def check_metrics(logs, faults):
    try:
        finish = json.loads((logs / "6_report.json").read_text())
        route = json.loads((logs / "5_2_route.json").read_text())
    except (OSError, ValueError) as error:
        faults.append(f"no readable metrics: {error}")
        return

    # Slack over all corners
    for name in ("finish__timing__setup__ws", "finish__timing__hold__ws"):
        value = metric(finish, name, faults)
        if value is not None:
            print(f"{name} = {value} ps")
            if float(value) < 0:
                faults.append(f"{name} is negative ({value} ps)")
    for name in ("finish__timing__setup__tns", "finish__timing__hold__tns",
                 "finish__timing__drv__setup_violation_count",
                 "finish__timing__drv__hold_violation_count"):
        value = metric(finish, name, faults)
        if value is not None and float(value) != 0:
            faults.append(f"{name} is {value}")

    # Router DRC
    value = metric(route, "detailedroute__route__drc_errors", faults)
    if value is not None:
        print(f"detailedroute__route__drc_errors = {value}")
        if int(value) != 0:
            faults.append(f"{value} router DRC violations")


def check_corners(reports, faults):
    path = reports / "6_finish.rpt"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    text = path.read_text(errors="replace")
    for corner in CORNERS:
        if f"Corner: {corner}" not in text:
            faults.append(f"no timing report for corner {corner}")
    violated = len(re.findall(r"slack \(VIOLATED\)", text))
    if violated:
        faults.append(f"{violated} violated paths in {path.name}")


def check_routed(results, faults):
    path = results / "6_final.def"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    text = path.read_text(errors="replace")
    match = re.search(r"^NETS (\d+) ;(.*?)^END NETS", text, re.S | re.M)
    if not match:
        faults.append(f"no NETS section in {path.name}")
        return
    unrouted = []
    nets = match.group(2).split(";")
    for net in nets:
        words = net.split()
        if len(words) < 2 or words[0] != "-":
            continue
        pins = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net))
        if pins >= 2 and "ROUTED" not in net:
            unrouted.append(words[1])
    print(f"nets: {match.group(1)}, unrouted with two or more pins: {len(unrouted)}")
    if unrouted:
        faults.append(f"{len(unrouted)} nets not routed, first {unrouted[:5]}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()

    faults = []
    check_metrics(Path(args.logs), faults)
    check_corners(Path(args.reports), faults)
    check_routed(Path(args.results), faults)
    if faults:
        print("layout: FAIL")
        for fault in faults:
            print(f"  {fault}")
        return 1
    print("layout: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())

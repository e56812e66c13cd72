#!/usr/bin/env python3
"""Judge a routed unit: routing, router DRC and slack at both corners."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--unit", required=True)
    args = parser.parse_args()

    work = pathlib.Path(args.work)
    base = f"asap7/{args.unit}/base"
    problems = []
    fields = {}

    # Read the checks written by pnr_check.tcl
    report = work / "pnr_check.rpt"
    if report.exists():
        for line in report.read_text().splitlines():
            key, _, value = line.partition(" ")
            fields[key] = value
    else:
        problems.append("no pnr_check.rpt")
    if fields.get("parasitics") != "spef":
        problems.append("no extracted parasitics")

    # Read the router's last violation count
    route_log = work / "logs" / base / "5_2_route.log"
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text()) if route_log.exists() else []
    if counts:
        fields["drc_violations"] = counts[-1]
    else:
        problems.append("no violation count in the detailed-route log")

    # Judge each figure
    for key in ("unrouted_nets", "drc_violations"):
        if key not in fields:
            problems.append(f"no {key}")
        elif int(fields[key]) != 0:
            problems.append(f"{key} {fields[key]}")
    for corner in CORNERS:
        for check in CHECKS:
            key = f"slack_{check}_{corner}"
            if key not in fields:
                problems.append(f"no {key}")
                continue
            try:
                slack = float(fields[key])
            except ValueError:
                problems.append(f"{key} not a number: {fields[key]}")
                continue
            if slack < 0:
                problems.append(f"{key} {slack} ps")

    print(f"pnr: {args.unit}: {fields.get('instances', '?')} instances, "
          f"core {fields.get('core_area_um2', '?')} um2, {fields.get('signal_nets', '?')} signal nets")
    print(f"pnr: {args.unit}: unrouted nets {fields.get('unrouted_nets', '?')}, "
          f"router DRC violations {fields.get('drc_violations', '?')}")
    for corner in CORNERS:
        print(f"pnr: {args.unit}: {corner} setup slack {fields.get(f'slack_setup_{corner}', '?')} ps, "
              f"hold slack {fields.get(f'slack_hold_{corner}', '?')} ps")
    if problems:
        print(f"pnr: {args.unit}: FAILED ({'; '.join(problems)})")
        return 1
    print(f"pnr: {args.unit}: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())

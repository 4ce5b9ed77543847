#!/usr/bin/env python3

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--results", type=Path, required=True)
    args = parser.parse_args()

    failures = []
    figures = {}

    checks = args.reports / "6_checks.rpt"
    final = args.logs / "6_report.json"
    route = args.logs / "5_2_route.json"
    netlist = args.results / "6_final.v"
    for path in (checks, final, route, netlist):
        if not path.is_file():
            failures.append(f"missing {path}")

    if checks.is_file():
        for line in checks.read_text().splitlines():
            words = line.split()
            if len(words) == 3:
                figures[f"{words[0]} {words[1]}"] = float(words[2])
            elif len(words) == 2:
                figures[words[0]] = float(words[1])

    metrics = {}
    for path in (final, route):
        if path.is_file():
            metrics.update(json.loads(path.read_text()))
    figures["cells"] = metrics.get("finish__design__instance__count__stdcell")
    figures["macros"] = metrics.get("finish__design__instance__count__macros")
    figures["area um2"] = metrics.get("finish__design__instance__area")
    figures["utilization"] = metrics.get("finish__design__instance__utilization")
    figures["drc"] = metrics.get("detailedroute__route__drc_errors")

    for corner in CORNERS:
        for kind in ("setup_ws", "hold_ws"):
            key = f"{kind} {corner}"
            if key not in figures:
                failures.append(f"no {kind} at corner {corner}")
            elif figures[key] < 0:
                failures.append(f"{kind} {figures[key]:.1f} ps at corner {corner}")
    if figures.get("unrouted_nets") is None:
        failures.append("no count of unrouted nets")
    elif figures["unrouted_nets"] > 0:
        failures.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["drc"] is None:
        failures.append("no router DRC count")
    elif figures["drc"] > 0:
        failures.append(f"{figures['drc']} router DRC violations")
    drc_report = args.reports / "5_route_drc.rpt"
    if drc_report.is_file() and drc_report.stat().st_size > 0:
        failures.append(f"router DRC report not empty: {drc_report}")

    report(args.unit, figures, failures)
    return 1 if failures else 0


def report(unit, figures, failures):
    for key, value in figures.items():
        text = f"{value:.3f}" if isinstance(value, float) else str(value)
        print(f"{unit} {key}: {text}")
    for failure in failures:
        print(f"{unit} FAIL {failure}")
    print(f"{unit} {'FAIL' if failures else 'PASS'}")


if __name__ == "__main__":
    sys.exit(main())

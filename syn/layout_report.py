#!/usr/bin/env python3
"""Layout figures of one unit, from the reports of the stock flow."""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def parse_checks(text, path):
    slack = {}
    area = None
    nets = None
    for line in text.splitlines():
        if not line.strip():
            continue
        fields = line.split()
        match fields:
            case ["slack", corner, min_max, "worst", worst, "total", total]:
                slack[(corner, min_max)] = (float(worst), float(total))
            case ["area", "cells", cells, "macros", macros, "instances", instances,
                  "core", core, "utilization", utilization]:
                area = dict(cells=int(cells), macros=int(macros), area=float(instances),
                            core=float(core), utilization=float(utilization))
            case ["nets", count, "unrouted", unrouted]:
                nets = (int(count), int(unrouted))
            case _:
                raise ReportError(f"{path}: cannot parse '{line}'")
    for corner in CORNERS:
        for min_max in ("max", "min"):
            if (corner, min_max) not in slack:
                raise ReportError(f"{path}: no {min_max} slack at corner {corner}")
    if area is None:
        raise ReportError(f"{path}: no area line")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    return slack, area, nets


def count_drc(text):
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def route_drc(reports, logs):
    """Violations left by the router, from its report and its metrics, which must agree."""
    listed = count_drc(read(reports / "5_route_drc.rpt"))
    metrics_path = logs / "5_2_route.json"
    try:
        metrics = json.loads(read(metrics_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{metrics_path}: {error}")
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{metrics_path}: no {key}")
    if int(metrics[key]) != listed:
        raise ReportError(f"{metrics_path}: {metrics[key]} DRC errors, the report lists {listed}")
    return listed


def elapsed_seconds(log_dir):
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no logs in {log_dir}")
    total = 0.0
    for log in logs:
        times = re.findall(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec", read(log))
        if not times:
            raise ReportError(f"{log}: no elapsed time")
        seconds = 0.0
        for part in times[-1].split(":"):
            seconds = seconds * 60 + float(part)
        total += seconds
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--work", required=True, type=pathlib.Path,
                        help="the flow's WORK_HOME of the unit")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    reports = args.work / "reports" / args.platform / args.unit / args.variant
    logs = args.work / "logs" / args.platform / args.unit / args.variant
    try:
        checks_path = reports / "6_layout_checks.rpt"
        slack, area, nets = parse_checks(read(checks_path), checks_path)
        drc = route_drc(reports, logs)
        seconds = elapsed_seconds(logs)
    except (ReportError, ValueError) as error:
        print(f"layout report: {args.unit}: {error}", file=sys.stderr)
        return 1

    print(f"Layout of {args.unit}")
    print(f"  Cells                 {area['cells']:>12,}")
    print(f"  Macros                {area['macros']:>12,}")
    print(f"  Cell and macro area   {area['area']:>12,.1f} um2")
    print(f"  Core area             {area['core']:>12,.1f} um2")
    print(f"  Utilization           {area['utilization']:>12.1f} %")
    for corner in CORNERS:
        setup, setup_total = slack[(corner, "max")]
        hold, hold_total = slack[(corner, "min")]
        print(f"  {corner} setup slack         {setup:>12.1f} ps, total negative {setup_total:.1f} ps")
        print(f"  {corner} hold slack          {hold:>12.1f} ps, total negative {hold_total:.1f} ps")
    print(f"  Routed nets           {nets[0] - nets[1]:>12,} of {nets[0]:,}")
    print(f"  Router DRC errors     {drc:>12,}")
    print(f"  Run time              {seconds / 60:>12.1f} min")

    failures = []
    for (corner, min_max), (worst, _) in sorted(slack.items()):
        if worst < 0:
            failures.append(f"{'setup' if min_max == 'max' else 'hold'} slack {worst:.1f} ps at {corner}")
    if nets[1]:
        failures.append(f"{nets[1]} nets unrouted")
    if drc:
        failures.append(f"{drc} DRC errors")
    for failure in failures:
        print(f"layout report: {args.unit}: FAILED: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

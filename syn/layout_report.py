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


STAGES = (("1", "netlist import"), ("2", "floorplan"), ("3", "placement"), ("4", "clock tree"),
          ("5", "routing"), ("6", "finishing"))


def stage_usage(log_dir):
    """Run time in seconds and peak memory in MB of each stage of the flow."""
    logs = sorted(log_dir.glob("[0-9]_*.log"))
    if not logs:
        raise ReportError(f"no logs in {log_dir}")
    usage = {}
    for log in logs:
        steps = re.findall(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*?Peak memory: (\d+)KB", read(log))
        if not steps:
            raise ReportError(f"{log}: no elapsed time")
        elapsed, peak = steps[-1]
        seconds = 0.0
        for part in elapsed.split(":"):
            seconds = seconds * 60 + float(part)
        stage = log.name.split("_")[0]
        total, memory = usage.get(stage, (0.0, 0.0))
        usage[stage] = (total + seconds, max(memory, int(peak) / 1024))
    for stage, name in STAGES[1:]:
        if stage not in usage:
            raise ReportError(f"{log_dir}: no log of the {name} stage")
    return usage


def step_figures(log_dir):
    """Run time, peak memory and figures of each step that started, in order."""
    steps = []
    for log in sorted(log_dir.glob("[0-9]_*.log")):
        name = log.name.removesuffix(".log").removesuffix(".tmp")
        text = read(log)
        figures = dict(step=name, finished=False)
        elapsed = re.findall(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*?Peak memory: (\d+)KB", text)
        if elapsed:
            seconds = 0.0
            for part in elapsed[-1][0].split(":"):
                seconds = seconds * 60 + float(part)
            figures.update(finished=True, seconds=seconds, peak=int(elapsed[-1][1]) / 1024)
        else:
            # A stopped step has no summary line, so take the peak of its commands
            peaks = [int(peak) for peak in re.findall(r"LPN-0001\] .*, peak (\d+) MB", text)]
            if peaks:
                figures["peak"] = max(peaks)
        patterns = (("instances", r"IFP-0105\] Number of instances:\s+(\d+)"),
                    ("instances", r"Instance count before \d+, after (\d+)"),
                    ("macros", r"Found (\d+) macro blocks"),
                    ("utilization", r"Design area [\d.]+ um\^2 ([\d.]+)% utilization"),
                    ("utilization", r"DPL-0009\] Utilization:\s+([\d.]+)%"),
                    ("overflow", r"GPL-1019\] Final overflow:\s+([\d.]+)"),
                    ("wire", r"GPL-1018\] Final HPWL \(um\):\s+([\d.]+)"))
        for key, pattern in patterns:
            found = re.findall(pattern, text)
            if found:
                figures[key] = float(found[-1])
        steps.append(figures)
    if not steps:
        raise ReportError(f"no logs in {log_dir}")
    return steps


def print_steps(unit, steps, synth):
    """Figures of a flow that stopped before its final report."""
    print(f"Layout of {unit}, not finished")
    if synth:
        runs = f" in {len(synth)} runs, a repeated unit once" if len(synth) > 1 else ""
        print(f"  Synthesis             {sum(int(part['cells']) for part in synth):>12,} cells, "
              f"{sum(int(part['macros']) for part in synth):,} macros{runs}")
    print(f"  {'Step':<24}{'Minutes':>10}{'Peak MB':>9}{'Instances':>11}{'Macros':>8}{'Util. %':>9}")
    for step in steps:
        minutes = f"{step['seconds'] / 60:.1f}" if "seconds" in step else "unfinished"
        peak = f"{step['peak']:,.0f}" if "peak" in step else "-"
        instances = f"{step['instances']:,.0f}" if "instances" in step else "-"
        macros = f"{step['macros']:,.0f}" if "macros" in step else "-"
        utilization = f"{step['utilization']:.0f}" if "utilization" in step else "-"
        print(f"  {step['step']:<24}{minutes:>10}{peak:>9}{instances:>11}{macros:>8}{utilization:>9}")
        if "overflow" in step:
            print(f"  {'':<24}placement overflow {step['overflow']:.3f}, wire length {step['wire']:,.0f} um")
    finished = sum(step.get("seconds", 0.0) for step in steps)
    print(f"  Run time of the finished steps {finished / 60:.1f} min")
    last = steps[-1]
    state = "finished" if last["finished"] else "unfinished"
    print(f"layout report: {unit}: FAILED: the flow has no final report, last step {last['step']} ({state})")


def synth_figures(folder):
    """Cells, registers, CPU time and peak memory of the synthesis run."""
    path = folder / "results.txt"
    figures = {}
    for line in read(path).splitlines():
        match = re.match(r"^(cells|registers|cpu|peak memory)\s+(\S+)", line)
        if match:
            figures[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "cpu", "peak memory"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    usage = read(folder / "cell_usage.txt")
    figures["macros"] = sum(int(count) for count in re.findall(r"^\s*(\d+)\s+[\d.]+\s+fake\S+$", usage, re.MULTILINE))
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--work", required=True, type=pathlib.Path,
                        help="the flow's WORK_HOME of the unit")
    parser.add_argument("--synth", type=pathlib.Path, nargs="+",
                        help="the synthesis folders of the unit, one for each part it was built in")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    reports = args.work / "reports" / args.platform / args.unit / args.variant
    logs = args.work / "logs" / args.platform / args.unit / args.variant
    checks_path = reports / "6_layout_checks.rpt"
    try:
        synth = [synth_figures(folder) for folder in args.synth or []]
        if not checks_path.is_file():
            print_steps(args.unit, step_figures(logs), synth)
            return 1
        slack, area, nets = parse_checks(read(checks_path), checks_path)
        drc = route_drc(reports, logs)
        usage = stage_usage(logs)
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
    if synth:
        cells = sum(int(part["cells"]) for part in synth)
        flops = sum(int(part["registers"]) for part in synth)
        cpu = sum(float(part["cpu"]) for part in synth)
        peak = max(int(part["peak memory"]) for part in synth)
        runs = f" in {len(synth)} runs, a repeated unit once" if len(synth) > 1 else ""
        print(f"  Synthesis             {cells:>12,} cells, {flops:,} flops, "
              f"{cpu / 60:.1f} min of CPU{runs}, peak {peak:,} MB")
    for stage, name in STAGES:
        if stage in usage:
            seconds, memory = usage[stage]
            print(f"  {name.capitalize():<22}{seconds / 60:>12.1f} min, peak {memory:,.0f} MB")
    print(f"  Run time of the flow  {sum(seconds for seconds, _ in usage.values()) / 60:>12.1f} min")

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

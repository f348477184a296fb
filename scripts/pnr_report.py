#!/usr/bin/env python3
# Layout summary

import json
import pathlib
import re
import sys

TIMING_LINE = re.compile(r"(WC|BC) (max|min) (-?[\d.]+) (-?[\d.]+) (\d+)$")
ELAPSED_LINE = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
ROUTE_METRICS = {
    "drc": "detailedroute__route__drc_errors",
    "antenna_nets": "detailedroute__antenna__violating__nets",
    "antenna_pins": "detailedroute__antenna__violating__pins",
}
FINAL_METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "core_area": "finish__design__core__area",
    "utilization": "finish__design__instance__utilization",
    "macros": "finish__design__instance__count__macros",
}
PHYSICAL_CLASSES = ("tap_cell", "fill_cell", "endcap_cell")


def fail(message):
    print(f"pnr_report: {message}")
    sys.exit(1)


def read_metrics(path, names):
    if not path.is_file():
        fail(f"missing report {path}")
    metrics = json.loads(path.read_text())
    values = {}
    for key, name in names.items():
        if name not in metrics:
            fail(f"{path.name} has no {name}")
        values[key] = metrics[name]
    return values, metrics


def read_timing(path):
    if not path.is_file():
        fail(f"missing report {path}")
    timing = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = TIMING_LINE.match(line.strip())
        if not match:
            fail(f"{path.name}:{number}: unparsed line '{line}'")
        corner, delay, worst, total, count = match.groups()
        timing[corner, delay] = (float(worst), float(total), int(count))
    for key in (("WC", "max"), ("WC", "min"), ("BC", "max"), ("BC", "min")):
        if key not in timing:
            fail(f"{path.name} has no {key[1]} line for corner {key[0]}")
    return timing


def run_time(log_dir):
    # Add up the elapsed time of every flow step and keep the largest peak memory
    seconds = 0.0
    memory = 0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        fail(f"no step logs in {log_dir}")
    for log in logs:
        if ".tmp." in log.name:
            fail(f"step log {log.name} is unfinished")
        match = ELAPSED_LINE.search(log.read_text(errors="replace"))
        if not match:
            fail(f"{log.name} has no elapsed time")
        hours, minutes, secs, peak = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        memory = max(memory, int(peak))
    return seconds, memory


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py WORK_HOME TOP")
    work = pathlib.Path(sys.argv[1])
    flow = pathlib.Path("asap7") / sys.argv[2] / "base"
    print(f"pnr_report: reading {work / 'reports' / flow}")

    # Read timing, routing and final metrics
    timing = read_timing(work / "reports" / flow / "hr_pnr_timing.txt")
    route, _ = read_metrics(work / "logs" / flow / "5_2_route.json", ROUTE_METRICS)
    final, metrics = read_metrics(work / "logs" / flow / "6_report.json", FINAL_METRICS)

    # Leave taps and fillers out of the cell count
    physical = 0
    for cell_class in PHYSICAL_CLASSES:
        physical += metrics.get(f"finish__design__instance__count__class:{cell_class}", 0)
    cells = final["cells"] - physical

    # Print the figures
    for corner, delay, check in (("WC", "max", "setup"), ("WC", "min", "hold"),
                                 ("BC", "max", "setup"), ("BC", "min", "hold")):
        worst, total, count = timing[corner, delay]
        print(f"{check} at {corner}: worst slack {worst:.1f} ps, "
              f"total negative slack {total:.1f} ps, {count} failing endpoints")
    print(f"cells: {cells:,} ({physical:,} taps and fillers besides)")
    print(f"core area: {final['core_area']:,.1f} um^2")
    print(f"utilization: {100 * final['utilization']:.1f} %")
    print(f"macros: {final['macros']}")
    print(f"DRC violations: {route['drc']}")
    print(f"antenna violations: {route['antenna_nets']} nets, {route['antenna_pins']} pins")
    seconds, memory = run_time(work / "logs" / flow)
    print(f"run time: {seconds / 60:.1f} min, peak memory {memory / 2**20:.1f} GB")

    # Fail on any miss
    misses = [f"{corner} {delay}" for (corner, delay), (worst, _, _) in timing.items() if worst < 0]
    if route["drc"] or route["antenna_nets"]:
        misses.append("routing")
    if misses:
        print(f"pnr_report: {sys.argv[2]} misses {', '.join(misses)}")
        return 1
    print(f"pnr_report: {sys.argv[2]} meets timing at both corners with no DRC or antenna violation")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Layout summary

import json
import pathlib
import re
import sys

SUMMARY_LINES = {
    "timing": re.compile(r"(WC|BC) (max|min) (-?[\d.]+) (-?[\d.]+) (\d+)$"),
    "cells": re.compile(r"cells (\d+)$"),
    "macros": re.compile(r"macros (\d+)$"),
    "core_area": re.compile(r"core_area ([\d.]+)$"),
    "utilization": re.compile(r"utilization ([\d.]+)$"),
}
ROUTE_METRICS = {
    "drc": "detailedroute__route__drc_errors",
    "antenna_nets": "detailedroute__antenna__violating__nets",
    "antenna_pins": "detailedroute__antenna__violating__pins",
}
VIOLATION_LINE = re.compile(r"violation type: (.+)$")
SOURCE_LINE = re.compile(r"srcs:")
LAYER_LINE = re.compile(r"bbox = .* on Layer (\S+)$")
ELAPSED_LINE = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


def fail(message):
    print(f"pnr_report: {message}")
    sys.exit(1)


def read_summary(path):
    if not path.is_file():
        fail(f"missing report {path}")
    found = {"timing": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SUMMARY_LINES.items():
            match = pattern.match(line.strip())
            if match:
                break
        else:
            fail(f"{path.name}:{number}: unparsed line '{line}'")
        if key == "timing":
            corner, delay, worst, total, count = match.groups()
            found["timing"][corner, delay] = (float(worst), float(total), int(count))
        else:
            found[key] = float(match.group(1))
    for key in SUMMARY_LINES:
        if key not in found:
            fail(f"{path.name} has no '{key}' line")
    if len(found["timing"]) != 4:
        fail(f"{path.name} has {len(found['timing'])} timing lines, expected 4")
    return found


def read_route(path):
    if not path.is_file():
        fail(f"missing report {path}")
    metrics = json.loads(path.read_text())
    for name in ROUTE_METRICS.values():
        if name not in metrics:
            fail(f"{path.name} has no {name}")
    return {key: int(metrics[name]) for key, name in ROUTE_METRICS.items()}


def violation_types(path):
    # Count the router's violations by type and layer
    if not path.is_file():
        fail(f"missing report {path}")
    counts = {}
    kind = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        violation = VIOLATION_LINE.match(line.strip())
        layer = LAYER_LINE.match(line.strip())
        if violation:
            kind = violation.group(1)
        elif layer and kind is not None:
            counts[kind, layer.group(1)] = counts.get((kind, layer.group(1)), 0) + 1
            kind = None
        elif line.strip() and not SOURCE_LINE.match(line.strip()):
            fail(f"{path.name}:{number}: unparsed line '{line}'")
    return counts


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
    if len(sys.argv) not in (3, 4):
        fail("usage: pnr_report.py WORK_HOME TOP [VARIANT]")
    work = pathlib.Path(sys.argv[1])
    variant = sys.argv[3] if len(sys.argv) == 4 else "base"
    flow = pathlib.Path("asap7") / sys.argv[2] / variant
    print(f"pnr_report: reading the reports of {sys.argv[2]}")

    # Read the final reports
    if not (work / "logs" / flow / "6_report.json").is_file():
        fail("the flow has not written its final report")
    summary = read_summary(work / "reports" / flow / "hr_pnr_summary.txt")
    route = read_route(work / "logs" / flow / "5_2_route.json")
    seconds, memory = run_time(work / "logs" / flow)

    # Print the figures
    timing = summary["timing"]
    for corner, delay, check in (("WC", "max", "setup"), ("BC", "min", "hold"),
                                 ("WC", "min", "hold"), ("BC", "max", "setup")):
        worst, total, count = timing[corner, delay]
        print(f"{check} at {corner}: worst slack {worst:.1f} ps, "
              f"total negative slack {total:.1f} ps, {count} failing endpoints")
    print(f"cells: {int(summary['cells']):,} without taps and fillers")
    print(f"core area: {summary['core_area']:,.1f} um^2")
    print(f"utilization: {100 * summary['utilization']:.1f} %")
    print(f"macros: {int(summary['macros'])}")
    print(f"DRC violations: {route['drc']}")
    if route["drc"]:
        counts = violation_types(work / "reports" / flow / "5_route_drc.rpt")
        if sum(counts.values()) != route["drc"]:
            fail(f"5_route_drc.rpt lists {sum(counts.values())} violations, "
                 f"the router counted {route['drc']}")
        for (kind, layer), count in sorted(counts.items(), key=lambda item: -item[1]):
            print(f"  {count:6d}  {kind} on {layer}")
    print(f"antenna violations: {route['antenna_nets']} nets, {route['antenna_pins']} pins")
    print(f"run time: {seconds / 60:.1f} min, peak memory {memory / 2**20:.1f} GB")

    # Fail on negative slack or a routing violation
    misses = [f"{delay} at {corner}" for (corner, delay), (worst, _, _) in timing.items()
              if worst < 0]
    if route["drc"] or route["antenna_nets"] or route["antenna_pins"]:
        misses.append("routing")
    if misses:
        print(f"pnr_report: {sys.argv[2]} FAILED: {', '.join(misses)}")
        return 1
    print(f"pnr_report: {sys.argv[2]} meets timing at both corners, no DRC or antenna violation")
    return 0


if __name__ == "__main__":
    sys.exit(main())

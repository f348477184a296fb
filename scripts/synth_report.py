#!/usr/bin/env python3
# Synthesis summary

import collections
import json
import pathlib
import re
import sys

SUMMARY_LINES = {
    "macro": re.compile(r"macro (\S+) (fake(?:ram7?|regfile)_(\d+)x(\d+))$"),
    "unit": re.compile(r"unit (\S+) cells (\d+) flops (\d+) area ([\d.]+)$"),
    "cells": re.compile(r"cells (\d+)$"),
    "flops": re.compile(r"flops (\d+)$"),
    "area": re.compile(r"area ([\d.]+)$"),
    "stage": re.compile(r"netlist (synthesized|buffered)$"),
    "wns": re.compile(r"worst slack max (-?[\d.]+)$"),
    "tns": re.compile(r"tns max (-?[\d.]+)$"),
}
ROM_NAMES = ("proc_rom", "bmux2rom")
# On-chip RAM budget of the full build (Microarchitecture, Memories)
RAM_BUDGET_KB = 1004


def fail(message):
    print(f"synth_report: {message}")
    sys.exit(1)


def unit_of(path):
    # Name the unit after its first instance below the top, without a generate prefix
    for part in re.split(r"[./]", re.sub(r"^\$flatten", "", path).replace("\\", "")):
        if part.startswith("u_"):
            return part[2:]
    return "glue"


def read_summary(path):
    if not path.is_file():
        fail(f"missing report {path}")
    found = collections.defaultdict(list)
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        for key, pattern in SUMMARY_LINES.items():
            match = pattern.match(line.strip())
            if match:
                found[key].append(match.groups())
                break
        else:
            fail(f"{path.name}:{number}: unparsed line '{line}'")
    for key, count in (("cells", 1), ("flops", 1), ("area", 1)):
        if len(found[key]) != count:
            fail(f"{path.name} has {len(found[key])} '{key}' lines, expected {count}")
    if not 1 <= len(found["stage"]) <= 2 or found["stage"][0] != ("synthesized",):
        fail(f"{path.name} does not time the synthesized netlist first")
    for key in ("wns", "tns"):
        if len(found[key]) != len(found["stage"]):
            fail(f"{path.name} has {len(found[key])} '{key}' lines for {len(found['stage'])} stages")
    return found


def read_paths(path):
    if not path.is_file():
        fail(f"missing report {path}")
    checks = json.loads(path.read_text()).get("checks")
    if checks is None:
        fail(f"{path.name} has no path list")
    paths = []
    for check in checks:
        try:
            paths.append((float(check["slack"]) * 1e12, check["startpoint"], check["endpoint"]))
        except (KeyError, TypeError, ValueError):
            fail(f"{path.name}: unparsed path {str(check)[:80]}")
    return paths


def flop_arrays(path):
    # Take the memories that synthesis left in flops, without the constant tables
    if not path.is_file():
        fail(f"missing memory list {path}")
    arrays = []
    for module_name, module in json.loads(path.read_text())["modules"].items():
        # A module kept by hierarchical synthesis is named after its instance path
        prefix = module_name.split("$", 1)[1] + "." if "$" in module_name else ""
        for name, cell in module["cells"].items():
            if cell["type"].startswith("$mem") and not any(rom in name for rom in ROM_NAMES):
                bits = int(cell["parameters"]["SIZE"], 2) * int(cell["parameters"]["WIDTH"], 2)
                arrays.append((prefix + name, bits))
    return arrays


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py WORK_HOME TOP")
    work = pathlib.Path(sys.argv[1])
    flow = pathlib.Path("asap7") / sys.argv[2] / "base"
    summary = read_summary(work / "reports" / flow / "hr_synth_summary.txt")
    arrays = flop_arrays(work / "results" / flow / "mem.json")
    stages = [stage for stage, in summary["stage"]]
    paths = {stage: read_paths(work / "reports" / flow / f"hr_synth_paths_{stage}.json")
             for stage in stages}

    # Print size and macros
    print(f"cells: {int(summary['cells'][0][0]):,}")
    print(f"flops: {int(summary['flops'][0][0]):,}")
    print(f"area: {float(summary['area'][0][0]):,.0f} um^2")
    print(f"macros: {len(summary['macro'])}")
    masters = collections.Counter(master for _, master, _, _ in summary["macro"])
    for master, count in sorted(masters.items()):
        print(f"  {count:4d} x {master}")

    # Sum cells, flops, area, macros and RAM bits per unit
    sizes = collections.defaultdict(lambda: [0, 0, 0.0])
    for name, cells, flops, area in summary["unit"]:
        size = sizes[unit_of(name)]
        size[0] += int(cells)
        size[1] += int(flops)
        size[2] += float(area)
    for key, index in (("cells", 0), ("flops", 1)):
        if sum(size[index] for size in sizes.values()) != int(summary[key][0][0]):
            fail(f"unit {key} do not add up to the total")
    macro_count = collections.Counter()
    macro_bits = collections.Counter()
    for instance, _, depth, width in summary["macro"]:
        macro_count[unit_of(instance)] += 1
        macro_bits[unit_of(instance)] += int(depth) * int(width)
    flop_bits = collections.Counter()
    for name, bits in arrays:
        if bits > 4096:
            fail(f"flop array {name} holds {bits} bits, more than the flow allows")
        flop_bits[unit_of(name)] += bits
    print(f"{'unit':<14} {'cells':>10} {'flops':>9} {'area um^2':>11} {'macros':>7} "
          f"{'macro bits':>11} {'array bits':>10}")
    for unit in sorted(set(sizes) | set(macro_bits) | set(flop_bits)):
        cells, flops, area = sizes[unit]
        print(f"{unit:<14} {cells:>10,} {flops:>9,} {area:>11,.0f} {macro_count[unit]:>7} "
              f"{macro_bits[unit]:>11,} {flop_bits[unit]:>10,}")
    total_bits = sum(macro_bits.values()) + sum(flop_bits.values())
    print(f"on-chip RAM: {sum(macro_bits.values()):,} bits in macros, {sum(flop_bits.values()):,} "
          f"bits in flop arrays, {total_bits / 8192:,.1f} KB against the budget of "
          f"{RAM_BUDGET_KB:,} KB")

    # List the worst setup paths at the slow corner
    for (stage,), (wns,), (tns,) in zip(summary["stage"], summary["wns"], summary["tns"]):
        print(f"worst setup slack, netlist {stage}: {float(wns):.1f} ps, "
              f"total negative slack: {float(tns):.1f} ps")
    if len(stages) == 1:
        print("netlist not buffered (HR_BUFFERING=none)")
    for stage in stages:
        print(f"worst setup paths, netlist {stage} (full paths in hr_synth_paths_{stage}.txt):")
        for slack, start, end in paths[stage][:20]:
            print(f"  {slack:9.1f} ps  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

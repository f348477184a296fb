#!/usr/bin/env python3
# Synthesis summary

import collections
import json
import pathlib
import re
import sys

SUMMARY_LINES = {
    "macro": re.compile(r"macro (\S+) (fake(?:ram7?|regfile)_(\d+)x(\d+))$"),
    "cells": re.compile(r"cells (\d+)$"),
    "area": re.compile(r"area ([\d.]+)$"),
    "stage": re.compile(r"netlist (synthesized|buffered)$"),
    "wns": re.compile(r"worst slack max (-?[\d.]+)$"),
    "tns": re.compile(r"tns max (-?[\d.]+)$"),
}
ROM_NAMES = ("proc_rom", "bmux2rom")


def fail(message):
    print(f"synth_report: {message}")
    sys.exit(1)


def unit_of(path):
    # Name the unit after the first level of the flattened instance path
    return re.sub(r"^\$flatten", "", path).replace("\\", "").split(".")[0]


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
    for key, count in (("cells", 1), ("area", 1), ("stage", 2), ("wns", 2), ("tns", 2)):
        if len(found[key]) != count:
            fail(f"{path.name} has {len(found[key])} '{key}' lines, expected {count}")
    return found


def flop_arrays(path):
    # Take the memories that synthesis left in flops, without the constant tables
    if not path.is_file():
        fail(f"missing memory list {path}")
    arrays = []
    for module in json.loads(path.read_text())["modules"].values():
        for name, cell in module["cells"].items():
            if cell["type"].startswith("$mem") and not any(rom in name for rom in ROM_NAMES):
                bits = int(cell["parameters"]["SIZE"], 2) * int(cell["parameters"]["WIDTH"], 2)
                arrays.append((name, bits))
    return arrays


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py WORK_HOME TOP")
    work = pathlib.Path(sys.argv[1])
    flow = pathlib.Path("asap7") / sys.argv[2] / "base"
    summary = read_summary(work / "reports" / flow / "hr_synth_summary.txt")
    arrays = flop_arrays(work / "results" / flow / "mem.json")
    paths_file = work / "reports" / flow / "hr_synth_paths.json"
    if not paths_file.is_file():
        fail(f"missing report {paths_file}")
    checks = json.loads(paths_file.read_text()).get("checks")
    if checks is None:
        fail(f"{paths_file.name} has no path list")

    # Print size and macros
    print(f"cells: {int(summary['cells'][0][0]):,}")
    print(f"area: {float(summary['area'][0][0]):,.0f} um^2")
    print(f"macros: {len(summary['macro'])}")
    masters = collections.Counter(master for _, master, _, _ in summary["macro"])
    for master, count in sorted(masters.items()):
        print(f"  {count:4d} x {master}")

    # Sum RAM bits per unit, macros and flop arrays apart
    macro_bits = collections.Counter()
    for instance, _, depth, width in summary["macro"]:
        macro_bits[unit_of(instance)] += int(depth) * int(width)
    flop_bits = collections.Counter()
    for name, bits in arrays:
        if bits > 4096:
            fail(f"flop array {name} holds {bits} bits, more than the flow allows")
        flop_bits[unit_of(name)] += bits
    print(f"{'unit':<18} {'macro bits':>12} {'flop bits':>10}")
    for unit in sorted(set(macro_bits) | set(flop_bits)):
        print(f"{unit:<18} {macro_bits[unit]:>12,} {flop_bits[unit]:>10,}")
    print(f"{'total':<18} {sum(macro_bits.values()):>12,} {sum(flop_bits.values()):>10,}")

    # List the worst setup paths at the slow corner
    for (stage,), (wns,), (tns,) in zip(summary["stage"], summary["wns"], summary["tns"]):
        print(f"worst setup slack, netlist {stage}: {float(wns):.1f} ps, "
              f"total negative slack: {float(tns):.1f} ps")
    print("worst setup paths, netlist buffered:")
    for check in checks:
        try:
            slack = float(check["slack"]) * 1e12
            print(f"  {slack:9.1f} ps  {check['startpoint']} -> {check['endpoint']}")
        except (KeyError, TypeError, ValueError):
            fail(f"{paths_file.name}: unparsed path {str(check)[:80]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Coverage figures of the RTL

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_KINDS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


def read_exclusions(path):
    exclusions = []
    with open(path) as file:
        for number, text in enumerate(file, 1):
            if not text.strip() or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)", text.strip())
            if not match:
                fail(f"{path}:{number}: expected a file or line range and a reason")
            first, last = (int(match[2]), int(match[3] or match[2])) if match[2] else (0, sys.maxsize)
            exclusions.append({"pattern": match[1], "first": first, "last": last, "used": False})
    return exclusions


def excluded(exclusions, name, line):
    for exclusion in exclusions:
        if fnmatch.fnmatch(name, exclusion["pattern"]) and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] = True
            return True
    return False


def read_not_reached(path):
    # Take the cover points of the list-table under the heading "Cover points not reached"
    with open(path) as file:
        text = file.read()
    match = re.search(r"\nCover points not reached\n~+\n(.*?)(?:\n[^\n]+\n[~=-]{3,}\n|\Z)", text, re.S)
    if not match:
        fail(f"{path}: no section Cover points not reached")
    rows = re.findall(r"^\s*\* - ``([\w.]+)``\n\s+- (\S.*)$", match[1], re.M)
    if not rows:
        fail(f"{path}: no rows under Cover points not reached")
    return {label for label, _ in rows}


def span_lines(point):
    lines = {int(point["l"])}
    for part in filter(None, point.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--not-reached", required=True)
    parser.add_argument("dats", nargs="+")
    args = parser.parse_args()

    # Merge the runs, each of which must have written its counts
    missing = [dat for dat in args.dats if not os.path.isfile(dat)]
    if missing:
        print("\n".join(f"coverage: missing {dat}" for dat in missing))
        fail(f"{len(missing)} of {len(args.dats)} runs wrote no counts")
    print(f"coverage: merging {len(args.dats)} runs into {args.merged}")
    tool = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    if subprocess.run([tool, "--write", args.merged] + args.dats).returncode != 0:
        fail("verilator_coverage could not merge the runs")

    # Read every point, keyed without its instance so that all builds and instances add up
    lines, branches, covers, bins = defaultdict(int), defaultdict(int), defaultdict(int), defaultdict(int)
    with open(args.merged, encoding="utf-8", errors="replace") as file:
        for number, text in enumerate(file, 1):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if number == 1 and text.startswith("# SystemC::Coverage-3"):
                continue
            if not match:
                fail(f"{args.merged}:{number}: unparsed line")
            point = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
            if point.get("t") == "covergroup":
                if not {"f", "h", "bin"} <= point.keys() or point["h"].count(".") != 2:
                    fail(f"{args.merged}:{number}: unexpected covergroup bin {point}")
            elif not {"f", "l", "t", "o"} <= point.keys() or point["t"] not in ("line", "branch", "user") or \
                    point["t"] != "user" and point["o"] not in BRANCH_KINDS + ("block",):
                fail(f"{args.merged}:{number}: unexpected point {point}")
            name = os.path.relpath(point["f"]).replace(os.sep, "/")
            count = int(match[2])
            if not name.startswith("rtl/"):
                continue
            if point["t"] == "covergroup":
                bins[(name, point["h"])] += count
                continue
            if point["t"] == "user":
                covers[(name, point["o"])] += count
                continue
            for line in span_lines(point):
                lines[(name, line)] += count
            if point["o"] in BRANCH_KINDS:
                branches[(name, int(point["l"]), point.get("n"), point["o"])] += count

    # Drop the excluded lines and branches, and require counts in every other listed file
    exclusions = read_exclusions(args.exclusions)
    lines = {key: count for key, count in lines.items() if not excluded(exclusions, *key[:2])}
    branches = {key: count for key, count in branches.items() if not excluded(exclusions, *key[:2])}
    with open("rtl/hr.f") as file:
        listed = [text.strip() for text in file if text.strip().endswith(".sv")]
    measured = {key[0] for key in list(lines) + list(branches)}
    unmeasured = [name for name in listed if name not in measured and not excluded(exclusions, name, 0)]

    # Print the figures per unit folder and per file
    figures = defaultdict(lambda: [0, 0, 0, 0])
    for column, points in ((0, lines), (2, branches)):
        for key, count in points.items():
            for scope in (key[0], os.path.dirname(key[0]) + "/", "total"):
                figures[scope][column] += count > 0
                figures[scope][column + 1] += 1
    print(f"{'':40} {'lines':>20} {'branches':>20}")
    folder = lambda scope: scope if scope.endswith("/") else os.path.dirname(scope) + "/"
    for scope in sorted(figures, key=lambda scope: (scope == "total", folder(scope), scope != folder(scope), scope)):
        line_hit, line_total, branch_hit, branch_total = figures[scope]
        label = scope if scope.endswith("/") or scope == "total" else "  " + os.path.basename(scope)
        print(f"{label:40} {line_hit:6} /{line_total:6} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:6} /{branch_total:6} {percent(branch_hit, branch_total):5.1f}%")

    # List the cover points and covergroup bins, with the misses that the test plan gives a reason for
    not_reached = read_not_reached(args.not_reached)
    for title, points in (("cover points", covers), ("covergroup bins", bins)):
        print(f"{title}:")
        for (name, label), count in sorted(points.items()):
            state = "hit" if count else "not reached, listed" if label in not_reached else "MISSED"
            print(f"  {label:48} {os.path.basename(name):28} {count:10} {state}")
        hit = sum(1 for count in points.values() if count)
        listed = sum(1 for (_, label), count in points.items() if not count and label in not_reached)
        print(f"{title}: {hit} of {len(points)} hit, {listed} listed as not reached")

    # Judge the totals, the cover points and the exclusion list
    errors = [f"exclusion {item['pattern']} matches nothing" for item in exclusions if not item["used"]]
    errors += [f"no counts in {name}" for name in unmeasured]
    points = {**covers, **bins}
    errors += [f"cover point {label} missed" for (_, label), count in sorted(points.items())
               if not count and label not in not_reached]
    errors += [f"cover point {label} listed as not reached but hit" for (_, label), count in sorted(points.items())
               if count and label in not_reached]
    errors += [f"cover point {label} listed as not reached but unknown" for label in sorted(not_reached)
               if label not in {label for _, label in points}]
    errors += [] if covers else ["no cover points found"]
    errors += [] if bins else ["no covergroup bins found"]
    line_hit, line_total, branch_hit, branch_total = figures["total"]
    for kind, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
        if percent(hit, total) < TARGET:
            errors.append(f"{kind} {percent(hit, total):.2f}% below {TARGET:.0f}%")
    if errors:
        print("\n".join(f"coverage: {error}" for error in errors))
        fail(f"{len(errors)} shortfalls")
    print("coverage: PASS")


if __name__ == "__main__":
    main()

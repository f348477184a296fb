#!/usr/bin/env python3
# Unit netlists cut from a hierarchical hr_top netlist

import argparse
import os
import re
import subprocess
import sys

TOP = "hr_top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--liberty", nargs="+", default=[])
    parser.add_argument("--macro-liberty", nargs="+", default=[])
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--cut-only", action="store_true")
    parser.add_argument("instances", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Sort each module of the netlist to the unit instance it lies in
    print(f"gate_units: cutting {', '.join(args.instances)} from {args.netlist}", flush=True)
    pieces = {instance: open(os.path.join(args.out, f"{instance}.v"), "w") for instance in args.instances}
    units = {}
    copies = {}
    module_name = re.compile(r"module \\?(\S+)")
    current = None
    with open(args.netlist) as netlist:
        for line in netlist:
            if line.startswith("module "):
                name = module_name.match(line).group(1)
                base = name.split("$")[0]
                copies[base] = copies.get(base, 0) + 1
                current = None
                for instance in args.instances:
                    path = f"${TOP}.{instance}"
                    if name.endswith(path):
                        units[instance] = name[:-len(path)]
                        current = instance
                        line = line.replace(f"\\{name} ", f"{units[instance]} ", 1)
                    elif path + "." in name:
                        current = instance
            if current is not None:
                pieces[current].write(line)
            if line.startswith("endmodule"):
                current = None
    for piece in pieces.values():
        piece.close()
    missing = [instance for instance in args.instances if instance not in units]
    if missing:
        print(f"gate_units: no kept module for {', '.join(missing)} in the netlist")
        return 1

    # Refuse a module with other instances, which would bind to the same netlist
    shared = [f"{instance} ({units[instance]})" for instance in args.instances if copies[units[instance]] > 1]
    if shared:
        print(f"gate_units: {', '.join(shared)} has other instances in the netlist")
        return 1

    if args.cut_only:
        print(f"gate_units: {len(units)} units cut, not flattened", flush=True)
        return 0

    # Flatten each unit onto the Liberty cell functions
    for instance, unit in units.items():
        print(f"gate_units: flattening {instance} ({unit})", flush=True)
        commands = [f"read_liberty -overwrite -ignore_miss_func {lib}" for lib in args.liberty]
        commands += [f"read_liberty -lib {lib}" for lib in args.macro_liberty]
        commands += [f"read_verilog {os.path.join(args.out, instance + '.v')}",
                     f"hierarchy -check -top {unit}", "flatten", "opt_clean",
                     f"write_verilog -noattr {os.path.join(args.out, instance + '_flat.v')}"]
        log = os.path.join(args.out, f"{instance}_flatten.log")
        result = subprocess.run([args.yosys, "-q", "-l", log, "-p", "; ".join(commands)],
                                stdout=subprocess.DEVNULL, env=dict(os.environ, TMPDIR="/tmp"))
        if result.returncode != 0:
            print(f"gate_units: flattening {instance} failed, see {log}")
            return 1

    # List the RTL without the files of the units taken from the netlist
    replaced = {f"{unit}.sv" for unit in units.values()}
    kept = []
    dropped = []
    for line in open(args.rtl_list):
        entry = line.strip()
        if entry and os.path.basename(entry) in replaced:
            dropped.append(entry)
        elif entry:
            kept.append(entry)
    if len(dropped) != len(replaced):
        print(f"gate_units: the RTL list names {len(dropped)} of the {len(replaced)} unit files")
        return 1
    with open(os.path.join(args.out, "rtl.f"), "w") as rtl:
        rtl.write("\n".join(kept) + "\n")
    print(f"gate_units: {len(units)} units from the netlist, {len(kept)} RTL files", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Netlist ports for the reset check

import json
import re
import sys

# Clock and reset are driven by the testbench itself
DRIVEN = ("clk", "rst_n")
# Handshake, strobe, interrupt-set and counter-step vectors count as control outputs beside every
# one-bit output
CONTROL_NAME = re.compile(r".*(valid|ready|pulse|irq_set|counter_step)$")
WIDTH_MAX = 4096


def identifier(name):
    # Escape a name that is not a plain identifier
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"\\{name} "


def main():
    if len(sys.argv) != 3:
        print("gate_ports: usage: gate_ports.py PORTS_JSON TOP")
        return 1
    modules = json.load(open(sys.argv[1]))["modules"]
    top = sys.argv[2]
    if top not in modules:
        print(f"gate_ports: no module {top} in {sys.argv[1]}")
        return 1
    ports = modules[top]["ports"]
    for name in DRIVEN:
        if ports.get(name, {}).get("direction") != "input":
            print(f"gate_ports: {top} has no input {name}")
            return 1

    # Declare the signals, every input tied low
    lines = []
    controls = []
    data = []
    for port_name, port in ports.items():
        name = identifier(port_name)
        width = len(port["bits"])
        if width > WIDTH_MAX:
            print(f"gate_ports: port {port_name} of {top} is wider than {WIDTH_MAX} bits")
            return 1
        if port["direction"] == "input":
            if port_name not in DRIVEN:
                lines.append(f"  logic [{width - 1}:0] {name} = '0;")
        elif port["direction"] == "output":
            lines.append(f"  wire [{width - 1}:0] {name};")
            control = width == 1 or CONTROL_NAME.match(port_name)
            (controls if control else data).append((name, width))
        else:
            print(f"gate_ports: port {port_name} of {top} is {port['direction']}")
            return 1

    # Connect every port by name
    connections = ",\n".join(f"      .{identifier(name)}({identifier(name)})" for name in ports)
    lines.append(f"  {top} u_dut (\n{connections}\n  );")

    # Check every one-bit output, count the bits of the wider ones
    lines.append(f"  localparam int unsigned ControlOutputs = {len(controls)};")
    lines.append("  task automatic check_controls();")
    for index, (name, width) in enumerate(controls):
        lines.append(f'    check_control({index}, "{name.strip()}", 4096\'({name}), {width});')
    lines.append("  endtask")
    lines.append("  task automatic count_data_outputs();")
    for name, width in data:
        lines.append(f'    count_data("{name.strip()}", 4096\'({name}), {width});')
    lines.append("  endtask")
    print("\n".join(lines))
    print(f"gate_ports: {top} has {len(controls)} control and {len(data)} data outputs",
          file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())

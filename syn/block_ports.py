#!/usr/bin/env python3
"""Check that the pins of a block abstract (LEF) are exactly the ports of its Verilog module."""

import argparse
import re
import sys

SUPPLY_USES = {"POWER", "GROUND"}


def lef_pins(path, macro):
    text = open(path, encoding="utf-8").read()
    found = re.search(rf"^\s*MACRO\s+{re.escape(macro)}\s*$(.*?)^\s*END\s+{re.escape(macro)}\s*$",
                      text, re.S | re.M)
    if not found:
        sys.exit(f"block_ports: no macro {macro} in {path}")
    pins = {}
    for pin in re.finditer(r"^\s*PIN\s+(\S+)\s*$(.*?)^\s*END\s+\1\s*$", found.group(1), re.S | re.M):
        name, body = pin.group(1), pin.group(2)
        use = re.search(r"\bUSE\s+(\w+)", body)
        if use and use.group(1).upper() in SUPPLY_USES:
            continue
        direction = re.search(r"\bDIRECTION\s+(\w+)", body)
        if not direction:
            sys.exit(f"block_ports: pin {name} of {macro} has no direction")
        pins[name.replace("\\", "")] = direction.group(1).lower()
    return pins


def module_ports(path, module):
    text = open(path, encoding="utf-8").read()
    found = re.search(rf"^\s*module\s+{re.escape(module)}\b(.*?)^\s*endmodule", text, re.S | re.M)
    if not found:
        sys.exit(f"block_ports: no module {module} in {path}")
    ports = {}
    declaration = re.compile(r"^\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*(\w+)\s*;\s*$")
    for line in found.group(1).splitlines():
        if not re.match(r"^\s*(input|output|inout)\b", line):
            continue
        parsed = declaration.match(line)
        if not parsed:
            sys.exit(f"block_ports: cannot read the port line '{line.strip()}'")
        direction, left, right, name = parsed.groups()
        if left is None:
            ports[name] = direction
            continue
        for bit in range(min(int(left), int(right)), max(int(left), int(right)) + 1):
            ports[f"{name}[{bit}]"] = direction
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lef")
    parser.add_argument("verilog", help="a file that declares the module's ports, one per line")
    parser.add_argument("module")
    args = parser.parse_args()

    pins = lef_pins(args.lef, args.module)
    ports = module_ports(args.verilog, args.module)
    faults = [f"port {p} has no pin" for p in sorted(ports) if p not in pins]
    faults += [f"pin {p} is no port" for p in sorted(pins) if p not in ports]
    faults += [f"pin {p} is {pins[p]}, the port {ports[p]}" for p in sorted(ports)
               if p in pins and pins[p] != ports[p]]
    for fault in faults[:20]:
        print(f"block_ports: {args.module}: {fault}")
    if faults:
        print(f"block_ports: {args.module}: {len(faults)} differences between abstract and module")
        return 1
    print(f"block_ports: {args.module}: {len(pins)} pins match the module's port bits")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Wrap a unit netlist in the RTL ports of the unit: gate_wrapper.py RTL.sv MODULE NETLIST.v OUT.sv"""

import re
import sys


def header(rtl_text, module):
    match = re.search(rf"^module\s+{module}\b.*?^\);", rtl_text, re.S | re.M)
    if not match:
        sys.exit(f"gate_wrapper: no module {module} in the RTL")
    return match.group(0)


def ports(text):
    found = []
    for line in text.splitlines():
        line = line.split("//")[0].strip()
        match = re.match(r"(input|output)\b.*?(\w+)\s*(\[[^\]]*\])?\s*,?$", line)
        if match:
            found.append((match.group(1), match.group(2), match.group(3) is not None))
    return found


def main():
    if len(sys.argv) != 5:
        sys.exit(__doc__)
    rtl_path, module, netlist_path, out_path = sys.argv[1:]
    head = header(open(rtl_path).read(), module)
    netlist = open(netlist_path).read()

    # The netlist top becomes <module>_gates, the wrapper takes its name
    netlist, count = re.subn(rf"^module\s+{module}\b", f"module {module}_gates", netlist, flags=re.M)
    if count != 1:
        sys.exit(f"gate_wrapper: expected one module {module} in the netlist, found {count}")

    # Unpacked array ports are flat in the netlist, element 0 in the top bits
    body = []
    connections = []
    for direction, name, unpacked in ports(head):
        if not unpacked:
            connections.append(f"      .{name}({name})")
            continue
        body.append(f"  logic [$bits({name})-1:0] {name}_flat;")
        if direction == "input":
            body.append(f"  assign {name}_flat = {{>>{{{name}}}}};")
        else:
            body.append(f"  assign {{>>{{{name}}}}} = {name}_flat;")
        connections.append(f"      .{name}({name}_flat)")
    if not connections:
        sys.exit("gate_wrapper: no ports found")

    with open(out_path, "w") as out:
        out.write(netlist.rstrip() + "\n\n")
        out.write(head + "\n\n")
        out.write("\n".join(body) + "\n\n")
        out.write(f"  {module}_gates u_gates (\n" + ",\n".join(connections) + "\n  );\n\nendmodule\n")


if __name__ == "__main__":
    main()

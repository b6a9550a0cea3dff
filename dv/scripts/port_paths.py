#!/usr/bin/env python3
"""Combinational paths from the input ports to the output ports of one unit."""

import argparse
import json
import pathlib
import re
import subprocess
import sys

# Cells that end a path: flops, and the RAM wrappers, whose read data is registered
STATE_CELLS = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
    "$dffsr", "$dffsre", "$ff",
}
RAM_WRAPPERS = ("lm_ram_sp", "lm_ram_1r1w")

# Cells whose output bit i depends only on bit i of each data input
BITWISE_CELLS = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$bwmux", "$mux", "$pmux"}
IGNORED_CELLS = {"$scopeinfo", "$print", "$check", "$assert", "$assume", "$cover", "$live", "$fair"}


def write_stubs(rtl, path, names):
    """Empty copies of the RAM wrappers, which the reader then keeps as black boxes."""
    text = []
    for name in names:
        source = (rtl / f"{name}.sv").read_text()
        match = re.search(r"^module\s+" + name + r"\b.*?^\);", source, re.S | re.M)
        if not match:
            sys.exit(f"port_paths: no port list found in {name}.sv")
        text.append(match.group(0) + "\nendmodule\n")
    path.write_text("\n".join(text))


def read_netlist(unit, rtl, work, yosys):
    stubs = work / f"{unit}_stubs.sv"
    write_stubs(rtl, stubs, RAM_WRAPPERS)
    packages = [str(rtl / "lm_pkg.sv")] + sorted(
        str(p) for p in rtl.glob("*_pkg.sv") if p.name != "lm_pkg.sv")
    netlist = work / f"{unit}.json"
    script = "; ".join([
        "read_slang -DSYNTHESIS --ignore-assertions --no-implicit-memories --empty-blackboxes "
        f"--top {unit} {' '.join(packages)} {stubs} {rtl / (unit + '.sv')} -y {rtl}",
        f"hierarchy -top {unit}",
        "proc",
        "flatten",
        "opt_clean",
        f"write_json {netlist}",
    ])
    log = work / f"{unit}.yosys.log"
    try:
        with open(log, "w") as out:
            status = subprocess.run([yosys, "-q", "-p", script], stdout=out,
                                    stderr=subprocess.STDOUT)
    except OSError as error:
        sys.exit(f"port_paths: {yosys} could not be run: {error}")
    if status.returncode != 0 or not netlist.is_file():
        print(log.read_text()[-4000:])
        sys.exit(f"port_paths: the netlist of {unit} could not be read")
    return json.loads(netlist.read_text())


def cell_arcs(cell, blackboxes):
    """Pairs (output bits, input bits) that one cell joins combinationally."""
    kind = cell["type"]
    if kind in STATE_CELLS or kind in IGNORED_CELLS:
        return []
    if not kind.startswith("$") or kind in blackboxes:
        return []
    if kind in ("$dlatch", "$adlatch", "$dlatchsr"):
        return None
    connections = cell["connections"]
    directions = cell.get("port_directions", {})
    outputs = [p for p, d in directions.items() if d == "output"]
    inputs = [p for p, d in directions.items() if d == "input"]
    if not outputs:
        return []
    if kind in BITWISE_CELLS:
        result = connections[outputs[0]]
        width = len(result)
        arcs = []
        for port in inputs:
            bits = connections[port]
            if kind == "$pmux" and port == "B":
                arcs.extend(([result[i % width]], [b]) for i, b in enumerate(bits))
            elif len(bits) == width and not (port == "S" and kind != "$bwmux"):
                arcs.extend(([out], [inp]) for out, inp in zip(result, bits))
            else:
                arcs.append((result, bits))
        return arcs
    sources = [b for p in inputs for b in connections[p]]
    return [(connections[p], sources) for p in outputs]


def find_paths(unit, module, blackboxes):
    ports = module["ports"]
    inputs = [n for n, p in ports.items() if p["direction"] == "input" and n != "i_clk"]
    outputs = [n for n, p in ports.items() if p["direction"] == "output"]
    port_bit = {}
    for index, name in enumerate(inputs):
        for bit in ports[name]["bits"]:
            if isinstance(bit, int):
                port_bit[bit] = 1 << index

    # Each driven bit, with the bits that reach it through one cell. A wide arc goes through a node
    # of its own (a negative number), so it costs its inputs plus its outputs, not their product.
    fanin = {}
    node = 0
    for name, cell in module["cells"].items():
        arcs = cell_arcs(cell, blackboxes)
        if arcs is None:
            sys.exit(f"port_paths: {unit} holds a latch ({name})")
        for outs, ins in arcs:
            sources = [b for b in ins if isinstance(b, int)]
            if len(sources) > 1 and len(outs) > 1:
                node -= 1
                fanin[node] = sources
                sources = [node]
            for bit in outs:
                if isinstance(bit, int):
                    fanin.setdefault(bit, []).extend(sources)

    # Input ports behind each bit, found depth first without recursion
    reach = {}
    for bit, mask in port_bit.items():
        reach[bit] = mask

    def resolve(start):
        stack = [start]
        visiting = set()
        while stack:
            bit = stack[-1]
            if bit in reach:
                stack.pop()
                continue
            pending = [b for b in fanin.get(bit, ()) if b not in reach]
            if pending and bit not in visiting:
                visiting.add(bit)
                for b in pending:
                    if b in visiting:
                        sys.exit(f"port_paths: {unit} holds a combinational loop")
                    stack.append(b)
                continue
            mask = 0
            for b in fanin.get(bit, ()):
                mask |= reach.get(b, 0)
            reach[bit] = mask
            visiting.discard(bit)
            stack.pop()
        return reach[start]

    # Outputs that leave combinational logic, even when no input reaches it. An inverter right
    # behind a flop counts as the flop.
    driver = {}
    for cell in module["cells"].values():
        for port, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(port) == "output":
                for bit in bits:
                    driver[bit] = cell

    def registered(bit):
        cell = driver.get(bit)
        if cell is None or not cell["type"].startswith("$") or cell["type"] in STATE_CELLS:
            return True
        if cell["type"] in ("$not", "$logic_not", "$pos", "$buf"):
            if cell["type"] == "$logic_not" and len(cell["connections"]["A"]) != 1:
                return False
            inputs = [b for b in cell["connections"]["A"] if isinstance(b, int)]
            return all(driver.get(b) is not None and driver[b]["type"] in STATE_CELLS
                       for b in inputs)
        return False

    unregistered = [n for n in outputs
                    if not all(registered(b) for b in ports[n]["bits"] if isinstance(b, int))]

    paths = []
    for name in outputs:
        mask = 0
        for bit in ports[name]["bits"]:
            if isinstance(bit, int):
                mask |= resolve(bit)
        paths.extend((inputs[i], name) for i in range(len(inputs)) if mask >> i & 1)
    return paths, unregistered


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--work", required=True)
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    design = read_netlist(args.unit, pathlib.Path(args.rtl).resolve(), work, args.yosys)
    modules = design["modules"]
    blackboxes = {n for n, m in modules.items() if m.get("attributes", {}).get("blackbox")}
    if args.unit not in modules:
        sys.exit(f"port_paths: {args.unit} is not in the netlist")

    paths, unregistered = find_paths(args.unit, modules[args.unit], blackboxes)
    report = work / f"{args.unit}.paths"
    report.write_text("".join(f"{a} -> {b}\n" for a, b in paths) +
                      "".join(f"not from a flop: {n}\n" for n in unregistered))
    for name in unregistered:
        print(f"  {args.unit}: {name} is not driven by a flop", flush=True)
    for source, sink in paths:
        print(f"  {args.unit}: {source} -> {sink}", flush=True)
    if paths:
        sys.exit(f"portpaths FAILED: {args.unit} has {len(paths)} input-to-output paths")
    print(f"portpaths passed: {args.unit}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Netlists for gate-level runs: wrap a unit netlist in its RTL ports, or check and list a top with its blocks"""

import argparse
import os
import re
import sys


# Wrapper

def header(rtl_text, module):
    match = re.search(rf"^module\s+{module}\b.*?^\);", rtl_text, re.S | re.M)
    if not match:
        sys.exit(f"gate_wrapper: no module {module} in the RTL")
    return match.group(0)


def rtl_ports(text):
    found = []
    for line in text.splitlines():
        line = line.split("//")[0].strip()
        match = re.match(r"(input|output)\b.*?(\w+)\s*(\[[^\]]*\])?\s*,?$", line)
        if match:
            found.append((match.group(1), match.group(2), match.group(3) is not None))
    return found


def wrap(rtl_path, module, netlist_path, out_path):
    head = header(open(rtl_path).read(), module)
    netlist = open(netlist_path).read()

    # The netlist top becomes <module>_gates, the wrapper takes its name
    netlist, count = re.subn(rf"^module\s+{module}\b", f"module {module}_gates", netlist, flags=re.M)
    if count != 1:
        sys.exit(f"gate_wrapper: expected one module {module} in the netlist, found {count}")

    # Unpacked array ports are flat in the netlist, element 0 in the top bits
    body = []
    connections = []
    for direction, name, unpacked in rtl_ports(head):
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


# Netlist reading

TOKEN = re.compile(
    r"\s*(?:(\\\S+)|([A-Za-z_][\w$]*)|(\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)|(\d+)|(\S))", re.S)
MODULE = re.compile(r"^\s*(?:module|macromodule|primitive)\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|tri|reg|logic)\b([^;]*);", re.M)
RANGE = re.compile(r"\s*(?:wire|reg|logic|signed)?\s*(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\])?\s*(.*)", re.S)


class AssemblyError(Exception):
    pass


def name_of(token):
    return token[1:] if token.startswith("\\") else token


def tokens(text, start=0):
    position = start
    while True:
        match = TOKEN.match(text, position)
        if not match or match.end() == position:
            return
        position = match.end()
        escaped, word, sized, number, mark = match.groups()
        if escaped is not None:
            yield "id", name_of(escaped), position
        elif word is not None:
            yield "id", word, position
        elif sized is not None:
            yield "const", sized, position
        elif number is not None:
            yield "num", number, position
        else:
            yield "mark", mark, position


def modules(text):
    """Modules of a netlist, each with its text span"""
    found = []
    for match in MODULE.finditer(text):
        found.append((name_of(match.group(1)), match.start()))
    spans = []
    for index, (name, start) in enumerate(found):
        end = found[index + 1][1] if index + 1 < len(found) else len(text)
        spans.append((name, start, end))
    return spans


def declarations(text):
    """Directions and widths of the ports and nets declared in one module"""
    ports = {}
    nets = {}
    for match in DECLARATION.finditer(text):
        kind = match.group(1)
        ranged = RANGE.match(match.group(2))
        width = 1
        if ranged.group(1) is not None:
            width = abs(int(ranged.group(1)) - int(ranged.group(2))) + 1
        for item in ranged.group(3).split(","):
            item = item.strip()
            if not item:
                continue
            name = name_of(item.split()[0])
            nets[name] = width
            if kind in ("input", "output", "inout"):
                ports[name] = (kind, width)
    return ports, nets


def header_ports(text):
    """Names in the port list of the module statement at the start of text"""
    stream = tokens(text)
    names = []
    for kind, value, _ in stream:
        if kind == "mark" and value == "(":
            break
    depth = 1
    for kind, value, _ in stream:
        if kind == "mark" and value == "(":
            depth += 1
        elif kind == "mark" and value == ")":
            depth -= 1
            if depth == 0:
                return names
        elif kind == "id" and depth == 1:
            names.append(value)
    raise AssemblyError("unterminated port list")


def constant_width(text):
    size = text.split("'")[0].strip()
    if not size:
        raise AssemblyError(f"unsized constant {text}")
    return int(size)


def expression_width(items, nets):
    """Width of one connection, given as a list of tokens"""
    position = 0

    def term():
        nonlocal position
        kind, value = items[position]
        position += 1
        if kind == "const":
            return constant_width(value)
        if kind == "num":
            raise AssemblyError(f"unsized number {value}")
        if kind == "mark" and value == "{":
            # Replication: a count and a concatenation
            if items[position][0] == "num" and items[position + 1] == ("mark", "{"):
                count = int(items[position][1])
                position += 2
                inner = concatenation()
                if items[position] != ("mark", "}"):
                    raise AssemblyError("replication not closed")
                position += 1
                return count * inner
            return concatenation()
        if kind == "id":
            if position < len(items) and items[position] == ("mark", "["):
                high = int(items[position + 1][1])
                if items[position + 2] == ("mark", "]"):
                    position += 3
                    return 1
                if items[position + 2] == ("mark", ":") and items[position + 4] == ("mark", "]"):
                    low = int(items[position + 3][1])
                    position += 5
                    return abs(high - low) + 1
                raise AssemblyError(f"cannot read the select of {value}")
            if value not in nets:
                raise AssemblyError(f"net {value} is not declared")
            return nets[value]
        raise AssemblyError(f"cannot read {value}")

    def concatenation():
        nonlocal position
        width = 0
        while True:
            width += term()
            kind, value = items[position]
            position += 1
            if (kind, value) == ("mark", "}"):
                return width
            if (kind, value) != ("mark", ","):
                raise AssemblyError(f"unexpected {value} in a concatenation")

    width = term()
    if position != len(items):
        raise AssemblyError("trailing tokens in a connection")
    return width


def instance_connections(text, start):
    """Named connections of the instance whose cell name starts at start"""
    stream = tokens(text, start)
    cell = next(stream)
    instance = next(stream)
    opening = next(stream)
    if opening[:2] == ("mark", "#"):
        raise AssemblyError(f"instance {instance[1]} of {cell[1]} has parameters")
    if opening[:2] != ("mark", "("):
        raise AssemblyError(f"cannot read the instance {instance[1]} of {cell[1]}")

    connections = {}
    depth = 1
    pin = None
    items = []
    for kind, value, _ in stream:
        if kind == "mark" and value == "." and depth == 1:
            kind, pin, _ = next(stream)
            if kind != "id":
                raise AssemblyError(f"instance {instance[1]}: bad pin name")
            if next(stream)[:2] != ("mark", "("):
                raise AssemblyError(f"instance {instance[1]}: pin {pin} has no parenthesis")
            depth = 2
            items = []
            continue
        if kind == "mark" and value == "(":
            depth += 1
        elif kind == "mark" and value == ")":
            depth -= 1
            if depth == 1:
                if pin in connections:
                    raise AssemblyError(f"instance {instance[1]}: pin {pin} connected twice")
                connections[pin] = items
                pin = None
                continue
            if depth == 0:
                break
        if depth >= 2:
            items.append((kind, value))
        elif depth == 1 and not (kind == "mark" and value == ","):
            raise AssemblyError(f"instance {instance[1]}: connections must be by name")
    return instance[1], connections


def library_modules(libs_path):
    names = set()
    for line in open(libs_path):
        parts = line.split()
        if not parts:
            continue
        path = parts[-1]
        with open(path, errors="replace") as library:
            for match in MODULE.finditer(library.read()):
                names.add(name_of(match.group(1)))
    return names


def assemble(args):
    blocks = {}
    for entry in args.block:
        name, _, path = entry.partition("=")
        if not path:
            raise AssemblyError(f"--block {entry} must be NAME=NETLIST")
        if name in blocks:
            raise AssemblyError(f"block {name} given twice")
        blocks[name] = path

    library = library_modules(args.libs)
    defined = {}
    block_ports = {}
    texts = {}
    for label, path in [("top", args.netlist)] + sorted(blocks.items()):
        if not os.path.isfile(path):
            raise AssemblyError(f"no netlist {path} for {label}")
        if path in texts:
            raise AssemblyError(f"the netlist {path} is given twice")
        text = texts[path] = open(path, errors="replace").read()
        for name, start, end in modules(text):
            if name in defined:
                raise AssemblyError(f"module {name} is defined in {defined[name]} and in {path}")
            if name in library:
                raise AssemblyError(f"module {name} of {path} is also a library cell")
            defined[name] = (path, start, end)
            if name in blocks and path == blocks[name]:
                ports, _ = declarations(text[start:end])
                listed = header_ports(text[start:end])
                if sorted(listed) != sorted(ports):
                    raise AssemblyError(f"{name} in {path}: the port list and the declarations differ")
                block_ports[name] = ports
    for name, path in blocks.items():
        if name not in block_ports:
            raise AssemblyError(f"the netlist {path} does not define block {name}")
    if defined.get(args.top, (None,))[0] != args.netlist:
        raise AssemblyError(f"the netlist {args.netlist} does not define {args.top}")

    # Every block instance, in the top or inside another block, connects each port of its block by
    # name at its full width
    pattern = re.compile(r"^\s*(" + "|".join(map(re.escape, sorted(blocks))) + r")\s+(?=[\\A-Za-z_])", re.M)
    counts = dict.fromkeys(blocks, 0)
    pins = 0
    open_outputs = 0
    for parent, (path, start, end) in sorted(defined.items()) if blocks else []:
        text = texts[path][start:end]
        if not any(block in text for block in blocks):
            continue
        nets = None
        for match in pattern.finditer(text):
            if nets is None:
                _, nets = declarations(text)
            block = match.group(1)
            instance, connections = instance_connections(text, match.start(1))
            instance = f"{parent}.{instance}"
            ports = block_ports[block]
            for pin in sorted(set(connections) - set(ports)):
                raise AssemblyError(f"{instance}: {block} has no port {pin}")
            for port in sorted(ports):
                direction, width = ports[port]
                items = connections.get(port)
                if not items:
                    if direction == "output":
                        open_outputs += 1
                        continue
                    raise AssemblyError(f"{instance}: {direction} {port} of {block} is not connected")
                try:
                    got = expression_width(items, nets)
                except (AssemblyError, IndexError, ValueError) as error:
                    raise AssemblyError(f"{instance}: cannot size the connection of {port}: {error}")
                if got != width:
                    raise AssemblyError(f"{instance}: {port} of {block} has {width} bits, connected to {got}")
                pins += width
            counts[block] += 1
    for block, count in sorted(counts.items()):
        if count == 0:
            raise AssemblyError(f"no netlist of the assembly has an instance of block {block}")

    with open(args.out, "w") as out:
        for path in [args.netlist] + [blocks[name] for name in sorted(blocks)]:
            out.write(os.path.abspath(path) + "\n")
    instances = sum(counts.values())
    print(f"assembly of {args.top}: {len(defined)} modules, {instances} block instances of "
          f"{len(blocks)} blocks, {pins} pin bits checked, {open_outputs} outputs left open")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    wrap_parser = commands.add_parser("wrap")
    wrap_parser.add_argument("rtl")
    wrap_parser.add_argument("module")
    wrap_parser.add_argument("netlist")
    wrap_parser.add_argument("out")
    assemble_parser = commands.add_parser("assemble")
    assemble_parser.add_argument("--top", required=True)
    assemble_parser.add_argument("--netlist", required=True)
    assemble_parser.add_argument("--block", action="append", default=[])
    assemble_parser.add_argument("--libs", required=True)
    assemble_parser.add_argument("out")
    args = parser.parse_args()

    if args.command == "wrap":
        wrap(args.rtl, args.module, args.netlist, args.out)
        return
    try:
        assemble(args)
    except (AssemblyError, OSError) as error:
        if os.path.exists(args.out):
            os.remove(args.out)
        sys.exit(f"gate_wrapper: {error}")


if __name__ == "__main__":
    main()

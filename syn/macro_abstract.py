#!/usr/bin/env python3
"""Write a copy of a macro abstract with its supply rects kept clear of its signal pins."""

import argparse
import re
import sys
from pathlib import Path

RECT = re.compile(r"^(\s*RECT\s+)(\S+)\s+(\S+)\s+(\S+)\s+(\S+)(\s*;.*)$")


class AbstractError(Exception):
    pass


def to_nm(text):
    return round(float(text) * 1000)


def to_um(value):
    return f"{value / 1000:.3f}"


def distance(a, b):
    dx = max(0, b[0] - a[2], a[0] - b[2])
    dy = max(0, b[1] - a[3], a[1] - b[3])
    return (dx * dx + dy * dy) ** 0.5


def scan(lines, layer):
    """Return the line numbers and boxes of the signal and supply rects of the pins on layer."""
    signal, supply = [], []
    pin = None
    use = None
    current_layer = None
    for number, line in enumerate(lines):
        words = line.split()
        if not words:
            continue
        if words[0] == "PIN":
            pin, use, current_layer = words[1], None, None
        elif words[0] == "END" and pin is not None and words[1:2] == [pin]:
            pin = None
        elif pin is None:
            continue
        elif words[0] == "USE":
            use = words[1]
        elif words[0] == "LAYER":
            current_layer = words[1]
        elif words[0] == "RECT" and current_layer == layer:
            match = RECT.match(line)
            if not match:
                raise AbstractError(f"unparsed rect on line {number + 1}: {line.strip()}")
            box = [to_nm(match.group(i)) for i in range(2, 6)]
            if use in ("POWER", "GROUND"):
                supply.append((number, box))
            elif use in (None, "SIGNAL", "CLOCK"):
                signal.append((number, box))
            else:
                raise AbstractError(f"pin {pin} has an unexpected use {use}")
    return signal, supply


def trim(box, pins, spacing):
    """Pull the ends of a horizontal supply rect back until every pin is spacing away."""
    x1, y1, x2, y2 = box
    changed = True
    while changed:
        changed = False
        for pin in pins:
            if distance((x1, y1, x2, y2), pin) >= spacing:
                continue
            if (pin[0] + pin[2]) / 2 <= (x1 + x2) / 2:
                x1 = pin[2] + spacing
            else:
                x2 = pin[0] - spacing
            changed = True
            if x2 <= x1:
                raise AbstractError(f"supply rect {box} has no room left beside the pins")
    return [x1, y1, x2, y2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source", type=Path)
    parser.add_argument("target", type=Path)
    parser.add_argument("--layer", default="M4")
    parser.add_argument("--spacing", type=float, default=0.072, help="um between supply and pin")
    args = parser.parse_args()

    lines = args.source.read_text().splitlines(keepends=True)
    spacing = to_nm(str(args.spacing))
    signal, supply = scan(lines, args.layer)
    if not signal or not supply:
        raise AbstractError(f"no signal pins or no supply rects on {args.layer} in {args.source}")

    pins = [box for _, box in signal]
    moved = 0
    for number, box in supply:
        new_box = trim(box, pins, spacing)
        if new_box != box:
            match = RECT.match(lines[number])
            coordinates = " ".join(to_um(value) for value in new_box)
            lines[number] = f"{match.group(1)}{coordinates}{match.group(6)}\n"
            moved += 1

    # Every supply rect must now keep its distance
    for _, box in scan(lines, args.layer)[1]:
        if any(distance(box, pin) < spacing for pin in pins):
            raise AbstractError(f"supply rect {box} is still closer than {args.spacing} um to a pin")

    args.target.parent.mkdir(parents=True, exist_ok=True)
    args.target.write_text("".join(lines))
    print(f"{args.target.name}: {moved} of {len(supply)} supply rects on {args.layer} trimmed "
          f"to {args.spacing} um from {len(pins)} signal pins")


if __name__ == "__main__":
    try:
        main()
    except AbstractError as error:
        print(f"macro_abstract: {error}", file=sys.stderr)
        sys.exit(1)

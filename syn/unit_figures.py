#!/usr/bin/env python3
"""Print cells, flops, RAM macros and area of a unit synthesized alone."""

import json
import re
import sys

FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")


def main():
    if len(sys.argv) != 4:
        sys.exit("unit_figures: usage: unit_figures.py STAT_JSON MODULE RAM_SHAPES")
    path, module, shapes_path = sys.argv[1], sys.argv[2], sys.argv[3]
    try:
        with open(path, encoding="ascii") as handle:
            stat = json.load(handle)
    except (OSError, ValueError) as error:
        sys.exit(f"unit_figures: {path}: {error}")
    figures = stat["modules"].get(f"\\{module}")
    if figures is None:
        sys.exit(f"unit_figures: {path}: no module {module}")
    cells = figures["num_cells_by_type"]
    flops = sum(count for name, count in cells.items() if FLOP.match(name.lstrip("\\")))
    macros = sum(count for name, count in cells.items()
                 if name.lstrip("\\").startswith("cbtm_macro_"))

    # The read step writes one line per RAM instance, or no file at all
    bits = 0
    shapes = 0
    try:
        with open(shapes_path, encoding="ascii") as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 3:
                    sys.exit(f"unit_figures: {shapes_path}: unparsed line {line!r}")
                bits += int(fields[1]) * int(fields[2])
                shapes += 1
    except FileNotFoundError:
        pass
    if shapes != macros:
        sys.exit(f"unit_figures: {macros} macro cells in the netlist, {shapes} RAMs read")
    print(f"{module}: cells {figures['num_cells']:,}, flops {flops:,}, "
          f"RAM macros {macros}, RAM bits {bits:,}, area {figures['area']:.1f} um2")


if __name__ == "__main__":
    main()

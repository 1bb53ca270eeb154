#!/usr/bin/env python3
"""Print cells, flops and area of a unit synthesized alone."""

import json
import re
import sys

FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")


def main():
    if len(sys.argv) != 3:
        sys.exit("unit_figures: usage: unit_figures.py STAT_JSON MODULE")
    path, module = sys.argv[1], sys.argv[2]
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
    print(f"{module}: cells {figures['num_cells']:,}, flops {flops:,}, "
          f"area {figures['area']:.1f} um2")


if __name__ == "__main__":
    main()

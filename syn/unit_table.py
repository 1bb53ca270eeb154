#!/usr/bin/env python3
"""Print cells, flops, RAM bits, area and worst slack for every unit."""

import json
import re
import sys

FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")

# Cells of one layout run: about 18 GB on ASAP7 and two hours of routing
LAYOUT_LIMIT = 60_000


def fail(message):
    sys.exit(f"unit_table: {message}")


def read_lines(path):
    try:
        with open(path, encoding="ascii") as handle:
            return [line.split() for line in handle if line.strip()]
    except OSError as error:
        fail(str(error))


def part_figures(folder, part, macros, parts):
    path = f"{folder}/parts/{part}/stat.json"
    try:
        with open(path, encoding="ascii") as handle:
            stat = json.load(handle)
    except (OSError, ValueError) as error:
        fail(f"{path}: {error}")
    module = stat["modules"].get(f"\\cbtm_{part}")
    if module is None:
        fail(f"{path}: no module cbtm_{part}")

    figures = {"cells": 0, "flops": 0, "macros": 0, "ram_bits": 0, "area": module["area"]}
    below = []
    for cell_type, count in module["num_cells_by_type"].items():
        name = cell_type.lstrip("\\")
        if name.startswith("cbtm_") and name[5:] in parts:
            below.extend([name[5:]] * count)
            continue
        figures["cells"] += count
        if FLOP.match(name):
            figures["flops"] += count
        if name in macros:
            figures["macros"] += count
            figures["ram_bits"] += count * macros[name]
    return figures, below


def main():
    if len(sys.argv) != 2:
        fail("usage: unit_table.py SYNTH_DIR")
    folder = sys.argv[1]

    macros = {}
    for fields in read_lines(f"{folder}/ram_cells.txt"):
        if len(fields) != 4:
            fail(f"ram_cells.txt: cannot parse {' '.join(fields)}")
        macros[fields[0]] = int(fields[2]) * int(fields[3])

    parts = [fields[0] for fields in read_lines(f"{folder}/parts.txt")]
    own = {}
    below = {}
    for part in parts:
        own[part], below[part] = part_figures(folder, part, macros, parts)

    # A part contains the parts below it
    def total(part):
        figures = dict(own[part])
        for child in below[part]:
            for key, value in total(child).items():
                figures[key] += value
        return figures

    slack = {}
    for fields in read_lines(f"{folder}/unit_slack.txt"):
        if len(fields) != 4:
            fail(f"unit_slack.txt: cannot parse {' '.join(fields)}")
        slack[fields[0]] = fields[1]

    # UNITS AND THE PARTS BELOW THEM
    units = sorted(set(below["top"]))
    rows = [("top", own["top"], slack.get("top", "-"))]
    for unit in units:
        if unit not in slack:
            fail(f"no worst slack for unit {unit}")
        rows.append((unit, total(unit), slack[unit]))
        if below[unit]:
            rows.append((f"  {unit} alone", own[unit], "-"))
            for child in sorted(set(below[unit])):
                rows.append((f"  {child}", total(child), "-"))
    rows.append(("total", total("top"), f"{min(float(value) for value in slack.values()):.1f}"))

    print(f"{'unit':<18} {'cells':>9} {'flops':>8} {'macros':>6} {'RAM bits':>10} "
          f"{'area um2':>10} {'slack ps':>9}")
    for name, figures, worst in rows:
        print(f"{name:<18} {figures['cells']:>9,} {figures['flops']:>8,} {figures['macros']:>6} "
              f"{figures['ram_bits']:>10,} {figures['area']:>10.1f} {worst:>9}")

    block_slack = {}
    for fields in read_lines(f"{folder}/block_slack.txt"):
        if len(fields) != 5 or fields[0] not in ("block", "remainder"):
            fail(f"block_slack.txt: cannot parse {' '.join(fields)}")
        block_slack[(fields[0], fields[1])] = (fields[2], fields[3])

    # LAYOUT BLOCKS
    # A unit over the limit is laid out as the parts below it and its own
    # remainder, which holds those parts as macros. A unit with no part below
    # it stays one block whatever its size.
    # Slack and failing endpoints of a remainder or sub-block come from
    # block_slack.txt, those of a whole unit from unit_slack.txt.
    def measured(key):
        if key not in block_slack:
            fail(f"no worst slack for the {key[0]} {key[1]}")
        return block_slack[key]

    unit_failing = {}
    for fields in read_lines(f"{folder}/unit_slack.txt"):
        unit_failing[fields[0]] = fields[2]
    blocks = [("top", "top level", own["top"], (slack.get("top", "-"), unit_failing.get("top", "-")))]
    for unit in units:
        figures = total(unit)
        if figures["cells"] < LAYOUT_LIMIT or not below[unit]:
            blocks.append((unit, "unit", figures, (slack[unit], unit_failing[unit])))
            continue
        blocks.append((unit, "remainder", own[unit], measured(("remainder", unit))))
        for child in sorted(set(below[unit])):
            blocks.append((child, f"block of {unit}", total(child), measured(("block", child))))

    print()
    print(f"layout blocks, limit {LAYOUT_LIMIT:,} cells")
    print(f"{'block':<18} {'laid out as':<18} {'cells':>9} {'flops':>8} {'macros':>6} "
          f"{'RAM bits':>10} {'under limit':>11} {'slack ps':>9} {'failing':>7}")
    for name, kind, figures, (worst, failing) in blocks:
        under = "yes" if figures["cells"] < LAYOUT_LIMIT else "NO"
        print(f"{name:<18} {kind:<18} {figures['cells']:>9,} {figures['flops']:>8,} "
              f"{figures['macros']:>6} {figures['ram_bits']:>10,} {under:>11} {worst:>9} "
              f"{failing:>7}")


if __name__ == "__main__":
    main()

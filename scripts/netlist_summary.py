#!/usr/bin/env python3
"""Count the SRAM macros and the flop arrays of a flat gate netlist."""

import argparse
import gzip
import re
import sys
from collections import Counter, defaultdict

FLOP_CELL = re.compile(r"^(ASYNC_)?DFF|^DFH|^DHL|^DLL")
MACRO_SHAPE = re.compile(r"_(\d+)x(\d+)$")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
LIBERTY_CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
LIBERTY_AREA = re.compile(r"^\s*area\s*:\s*([\d.eE+-]+)")
KIBIT = 1024
FLOP_ARRAY_LIMIT = 1024
GROUP_LISTED_BITS = 256


def read_areas(files):
    """Read the area of every cell of the Liberty files."""
    areas = {}
    for name in files:
        opener = gzip.open if name.endswith(".gz") else open
        cell = None
        with opener(name, "rt", encoding="utf-8") as liberty:
            for line in liberty:
                match = LIBERTY_CELL.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = LIBERTY_AREA.match(line)
                if match and cell and cell not in areas:
                    areas[cell] = float(match.group(1))
    return areas


def unit_of(name):
    """Name the unit by the first instance of the path, or the top level."""
    name = name.lstrip("\\")
    first = re.split(r"[./]", name, maxsplit=1)[0]
    return first if first.startswith("u_") and first != name else "top"


def register_stem(name):
    """Strip the cell suffix and the register's own indexes, keeping those of generate blocks."""
    name = name.lstrip("\\")
    name = name.split("$", 1)[0]
    scope, _, register = name.rpartition(".")
    register = re.sub(r"\[\d+\]", "", register)
    return f"{scope}.{register}" if scope else register


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--macros", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--liberty", nargs="*", default=[], help="Liberty files for the cell areas")
    args = parser.parse_args()
    areas = read_areas(args.liberty)

    # Read the instances of the top module
    print(f"netlist summary: reading {args.netlist}")
    cells = Counter()
    flops = defaultdict(int)
    unit_cells = Counter()
    unit_flops = Counter()
    unit_area = defaultdict(float)
    unit_macros = Counter()
    unit_macro_area = defaultdict(float)
    in_top = False
    with open(args.netlist, encoding="utf-8") as netlist:
        for line in netlist:
            if line.startswith("module "):
                in_top = line.split()[1].split("(")[0] == args.top
                continue
            if not in_top:
                continue
            match = INSTANCE.match(line)
            if not match or match.group(1) in ("module", "input", "output", "wire", "assign"):
                continue
            cell, instance = match.groups()
            cells[cell] += 1
            unit = unit_of(instance)
            unit_cells[unit] += 1
            unit_area[unit] += areas.get(cell, 0.0)
            if cell.startswith("fake"):
                unit_macros[unit] += 1
                unit_macro_area[unit] += areas.get(cell, 0.0)
            if FLOP_CELL.match(cell):
                flops[register_stem(instance)] += 1
                unit_flops[unit] += 1
    if not cells:
        print(f"netlist summary: no instances of {args.top} found")
        return 1

    lines = []
    total_cells = sum(cells.values())
    lines.append(f"cells {total_cells}")
    lines.append(f"flops {sum(flops.values())} in {len(flops)} registers")

    # Count the macros and their bits
    total_bits = 0
    for macro in args.macros:
        shape = MACRO_SHAPE.search(macro)
        if not shape:
            print(f"netlist summary: no shape in the macro name {macro}")
            return 1
        words, width = int(shape.group(1)), int(shape.group(2))
        count = cells.get(macro, 0)
        bits = count * words * width
        total_bits += bits
        lines.append(f"macro {macro} count {count} bits {bits}")
    unknown = [cell for cell in cells if cell.startswith("fake") and cell not in args.macros]
    for cell in unknown:
        lines.append(f"macro {cell} count {cells[cell]} not in the macro list")
    lines.append(f"macro total {total_bits} bits {total_bits / 8 / KIBIT:.2f} KiB")

    # List registers by name stem, largest first
    large = sorted(
        ((bits, stem) for stem, bits in flops.items() if bits > FLOP_ARRAY_LIMIT), reverse=True
    )
    lines.append(f"flop arrays over {FLOP_ARRAY_LIMIT} bits {len(large)}")
    for bits, stem in large:
        lines.append(f"flop array {stem} bits {bits}")
    # Count cells, flops and area per unit
    missing = sorted(cell for cell in cells if areas and cell not in areas)
    for cell in missing:
        lines.append(f"cell {cell} has no area in the Liberty files")
    if areas:
        lines.append(f"area {sum(unit_area.values()):.1f}")
    for unit in sorted(unit_cells, key=lambda name: -unit_area[name] if areas else name):
        line = f"unit {unit} cells {unit_cells[unit]} flops {unit_flops[unit]}"
        line += f" macros {unit_macros[unit]}"
        if areas:
            line += f" area {unit_area[unit]:.1f} macro_area {unit_macro_area[unit]:.1f}"
        lines.append(line)

    lines.append("largest registers")
    for stem, bits in sorted(flops.items(), key=lambda item: -item[1])[:10]:
        lines.append(f"  {stem} bits {bits}")

    # List the register groups of each unit that hold the listed bits or more
    groups = defaultdict(list)
    for stem, bits in flops.items():
        if bits >= GROUP_LISTED_BITS:
            groups[unit_of(stem)].append((bits, stem))
    listed = sum(len(members) for members in groups.values())
    lines.append(f"register groups of {GROUP_LISTED_BITS} bits or more {listed}")
    for unit in sorted(groups, key=lambda name: (-unit_flops[name], name)):
        members = sorted(groups[unit], key=lambda member: (-member[0], member[1]))
        unit_bits = sum(bits for bits, _ in members)
        lines.append(f"group unit {unit} groups {len(members)} bits {unit_bits} "
                     f"of {unit_flops[unit]} flops")
        for bits, stem in members:
            lines.append(f"group {unit} {stem} bits {bits}")

    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))

    # Fail on a budget that is broken
    status = 0
    if total_bits > 128 * KIBIT * 8:
        print("netlist summary: the macros hold more than 128 KiB")
        status = 1
    if missing:
        print("netlist summary: cells without an area found")
        status = 1
    if not flops:
        print("netlist summary: no flops found, so no register groups can be listed")
        status = 1
    if large or unknown:
        print("netlist summary: flop arrays over the limit or unknown macros found")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Count the SRAM macros and the flop arrays of a flat gate netlist."""

import argparse
import re
import sys
from collections import Counter, defaultdict

FLOP_CELL = re.compile(r"^(ASYNC_)?DFF|^DFH|^DHL|^DLL")
MACRO_SHAPE = re.compile(r"_(\d+)x(\d+)$")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KIBIT = 1024
FLOP_ARRAY_LIMIT = 1024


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
    args = parser.parse_args()

    # Read the instances of the top module
    print(f"netlist summary: reading {args.netlist}")
    cells = Counter()
    flops = defaultdict(int)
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
            if FLOP_CELL.match(cell):
                flops[register_stem(instance)] += 1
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
    lines.append("largest registers")
    for stem, bits in sorted(flops.items(), key=lambda item: -item[1])[:10]:
        lines.append(f"  {stem} bits {bits}")

    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))

    # Fail on a budget that is broken
    status = 0
    if total_bits > 128 * KIBIT * 8:
        print("netlist summary: the macros hold more than 128 KiB")
        status = 1
    if large or unknown:
        print("netlist summary: flop arrays over the limit or unknown macros found")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

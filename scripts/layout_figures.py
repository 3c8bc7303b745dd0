#!/usr/bin/env python3
"""Layout figures"""

import argparse
import re
import sys
from pathlib import Path

CORNER_KEYS = ("clock_period_ps", "setup_wns_ps", "setup_tns_ps", "hold_wns_ps", "hold_tns_ps",
               "reset_recovery_ps", "reset_removal_ps",
               "power_w")
AREA_KEYS = ("core_um2", "cell_um2", "macro_um2", "macro_count", "utilisation")
DRC_START = re.compile(r"^violation type:")
DRC_DETAIL = re.compile(r"^\s+(srcs|comment|bbox|congestion information)\b|^\s*$")
ANTENNA_COUNT = re.compile(r"\[INFO ANT-0002\] Found (\d+) net violations\.")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def parse_figures(path, reset_timed=True):
    """Read the per-corner figures written after the final report."""
    corners = {}
    area = {}
    section = None
    for number, line in enumerate(read(path).splitlines(), start=1):
        if not line.strip():
            continue
        words = line.split()
        if line.startswith("corner ") and len(words) == 2:
            section = corners.setdefault(words[1], {})
        elif line == "area":
            section = area
        elif line.startswith("  ") and len(words) == 2 and section is not None:
            try:
                section[words[0]] = float(words[1])
            except ValueError:
                raise ReportError(f"{path}:{number}: value does not parse: {line!r}")
        else:
            raise ReportError(f"{path}:{number}: line does not parse: {line!r}")
    for corner, figures in corners.items():
        required = [key for key in CORNER_KEYS if reset_timed or not key.startswith("reset_")]
        missing = [key for key in required if key not in figures]
        if missing:
            raise ReportError(f"{path}: corner {corner} lacks {', '.join(missing)}")
    missing = [key for key in AREA_KEYS if key not in area]
    if missing:
        raise ReportError(f"{path}: area section lacks {', '.join(missing)}")
    return corners, area


def count_drc(path):
    """Count the violations of the router's DRC report."""
    count = 0
    for number, line in enumerate(read(path).splitlines(), start=1):
        if DRC_START.match(line):
            count += 1
        elif not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: line does not parse: {line!r}")
    return count


def count_unrouted(path):
    """Count the signal nets of the final DEF with two or more pins, and those without wires."""
    nets = 0
    unrouted = 0
    inside = False
    statement = []
    for number, line in enumerate(read(path).splitlines(), start=1):
        if line.startswith("NETS "):
            inside = True
            continue
        if line.startswith("END NETS"):
            if statement:
                raise ReportError(f"{path}:{number}: net statement not closed")
            return nets, unrouted
        if not inside or not line.strip():
            continue
        if not statement and not line.lstrip().startswith("- "):
            raise ReportError(f"{path}:{number}: line does not parse: {line!r}")
        statement.append(line)
        if not line.rstrip().endswith(";"):
            continue
        text = " ".join(statement)
        statement = []
        head, _, options = text.partition(" + ")
        if " + USE POWER" in text or " + USE GROUND" in text:
            continue
        pins = head.count("(")
        if pins >= 2:
            nets += 1
            if "ROUTED" not in options:
                unrouted += 1
    raise ReportError(f"{path}: no NETS section")


def count_antennas(path):
    """Take the last antenna count of the detailed route log."""
    counts = ANTENNA_COUNT.findall(read(path))
    if not counts:
        raise ReportError(f"{path}: no antenna check found")
    return int(counts[-1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", default="the block", help="name printed in the progress lines")
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--results", type=Path, required=True)
    parser.add_argument("--sdc", type=Path, required=True, help="layout constraints")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--reset-untimed", action="store_true",
                        help="the design's only reset pins take the raw reset port, whose paths "
                             "are excluded, so the reset figures may be absent")
    args = parser.parse_args()

    # Take the target period from the constraints
    period = re.search(r"^set clock_period (\d+)", args.sdc.read_text(), re.MULTILINE)
    if not period:
        print(f"layout figures: no clock period in {args.sdc}")
        return 1
    target_period = float(period.group(1))

    print(f"layout figures: reading the reports of {args.design}")

    # Read every report first, so that a missing one fails before any figure is printed
    try:
        read(args.reports / "6_finish.rpt")
        corners, area = parse_figures(args.reports / "6_corners.rpt",
                                     reset_timed=not args.reset_untimed)
        drc = count_drc(args.reports / "5_route_drc.rpt")
        antennas = count_antennas(args.logs / "5_2_route.log")
        nets, unrouted = count_unrouted(args.results / "6_final.def")
        for corner in args.corners:
            if corner not in corners:
                raise ReportError(f"corner {corner} is missing from the figures")
    except ReportError as error:
        print(f"layout figures: {error}")
        return 1

    # Print the table
    print(f"{'figure':<24}" + "".join(f"{corner:>14}" for corner in args.corners))
    for key in CORNER_KEYS:
        values = [corners[c].get(key) for c in args.corners]
        print(f"{key:<24}" + "".join(f"{value:>14.6g}" if value is not None else f"{'untimed':>14}"
                                     for value in values))
    for key in AREA_KEYS:
        print(f"{key:<24}{area[key]:>14.6g}")
    print(f"{'signal_nets':<24}{nets:>14}")
    print(f"{'unrouted_nets':<24}{unrouted:>14}")
    print(f"{'drc_violations':<24}{drc:>14}")
    print(f"{'antenna_violations':<24}{antennas:>14}")

    # Judge against the targets
    misses = []
    for corner in args.corners:
        figures = corners[corner]
        if figures["clock_period_ps"] != target_period:
            misses.append(f"{corner} clock period {figures['clock_period_ps']:g} ps")
        for check in ("setup", "hold"):
            if figures[f"{check}_wns_ps"] < 0:
                misses.append(f"{corner} {check} slack {figures[f'{check}_wns_ps']:.1f} ps")
        for check in ("reset_recovery", "reset_removal"):
            if f"{check}_ps" in figures and figures[f"{check}_ps"] < 0:
                misses.append(f"{corner} {check.replace('_', ' ')} slack {figures[f'{check}_ps']:.1f} ps")
    if unrouted:
        misses.append(f"{unrouted} nets not routed")
    if drc:
        misses.append(f"{drc} DRC violations")
    if antennas:
        misses.append(f"{antennas} antenna violations")
    for miss in misses:
        print(f"layout figures: missed, {miss}")
    print("layout figures: " + ("targets not met" if misses else "every target met"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())

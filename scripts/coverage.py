#!/usr/bin/env python3
"""Merge the Verilator coverage of the coverage runs and write doc/coverage.rst."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import parse_manifest  # noqa: E402

UNITS = ("front", "mapc", "alloc", "parity", "sched", "meta", "gc", "recon", "rebuild", "regs",
         "lib", "top")
# Shared package functions count with the library
UNIT_OF_FOLDER = {"pkg": "lib"}
# Simulation models of the SRAM macros, not taped out
SKIPPED_FOLDERS = ("macro", "cfg", "lint")
CLASSES = {
    "unreachable": "unreachable in this build",
    "defensive": "defensive",
    "missing-test": "missing test",
}
EXCLUDED_CLASSES = ("unreachable", "defensive")
BENCH_COVER_FILE = "dv/tb/mdn_tb_cover.sv"
RECORD = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")


def parse_coverage(path):
    """Return the points of one coverage file as (keys, count); stop at a line that does not parse."""
    points = []
    lines = Path(path).read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        sys.exit(f"{path}: no coverage header")
    for number, line in enumerate(lines[1:], start=2):
        match = RECORD.match(line)
        if not match:
            sys.exit(f"{path}:{number}: line does not parse: {line[:80]!r}")
        keys = {}
        for field in match.group(1).split("\x01")[1:]:
            key, value = field.split("\x02", 1)
            keys[key] = value
        for key in ("t", "f", "l"):
            if key not in keys:
                sys.exit(f"{path}:{number}: point without '{key}'")
        points.append((keys, int(match.group(2))))
    return points


def span_lines(text, first):
    """Expand a span such as 170-172,174 into line numbers."""
    if not text:
        return [first]
    lines = []
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines += range(int(low), int(high) + 1)
        else:
            lines.append(int(part))
    return lines


def unit_of(path):
    parts = Path(path).parts
    if len(parts) < 3 or parts[0] != "rtl" or parts[1] in SKIPPED_FOLDERS:
        return None
    return UNIT_OF_FOLDER.get(parts[1], parts[1])


def parse_reasons(path, sources, move=False):
    """Read the reasons file: file | lines | text of the first line | class | reason. An entry
    whose text has left its first line stops the script, unless move is set and the text is
    on exactly one line of the file now, in which case the entry is moved there."""
    entries = []
    errors = []
    moved = {}
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|")]
        if len(fields) != 5:
            sys.exit(f"{path}:{number}: expected five fields separated by '|'")
        where, lines, text, kind, reason = fields
        if kind not in CLASSES:
            sys.exit(f"{path}:{number}: unknown class '{kind}'")
        if not reason:
            sys.exit(f"{path}:{number}: no reason given")
        entry = {"where": where, "kind": kind, "reason": reason, "line": number, "used": False}
        if where == "cover":
            entry["name"] = lines
        else:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            if not match:
                sys.exit(f"{path}:{number}: bad line range '{lines}'")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            source = sources.get(where)
            if source is None:
                source = Path(where).read_text().splitlines() if Path(where).is_file() else None
                sources[where] = source
            if source is None:
                sys.exit(f"{path}:{number}: {where} is missing")
            # The quoted text guards against line numbers that moved
            if first > len(source) or text not in source[first - 1]:
                found = [index + 1 for index, line in enumerate(source) if text in line]
                if move and len(found) == 1:
                    shift = found[0] - first
                    first, last = first + shift, last + shift
                    span = f"{first}" if first == last else f"{first}-{last}"
                    moved[number] = raw.replace(f"| {lines} |", f"| {span} |", 1)
                    print(f"{path}:{number}: {where} {lines} moved to {span}", flush=True)
                else:
                    where_now = ", ".join(str(line) for line in found) or "no line"
                    errors.append(f"{path}:{number}: line {first} of {where} no longer reads "
                                  f"'{text}' (found on {where_now})")
            entry["lines"] = set(range(first, last + 1))
        entries.append(entry)
    if moved:
        text = Path(path).read_text().splitlines()
        for number, raw in moved.items():
            if raw == text[number - 1]:
                errors.append(f"{path}:{number}: could not rewrite the line range")
            text[number - 1] = raw
        Path(path).write_text("\n".join(text) + "\n")
    if errors:
        print("\n".join(errors), flush=True)
        sys.exit(f"{len(errors)} reasons no longer match their lines")
    return entries


def reason_for(entries, path, line):
    for entry in entries:
        if entry["where"] == path and line in entry.get("lines", ()):
            entry["used"] = True
            return entry
    return None


def expected_bench_covers():
    """Names of the bench's cover points, outside the bodies of macro definitions."""
    names = []
    in_macro = False
    for line in Path(BENCH_COVER_FILE).read_text().splitlines():
        if not in_macro:
            match = re.match(r"^\s*(?:`MDN_TB_COVER(?:_ERR)?\(\s*(\w+)|(\w+):\s*cover property)",
                             line)
            if match and not line.lstrip().startswith("`define"):
                names.append(match.group(1) or match.group(2))
        in_macro = line.rstrip().endswith("\\")
    if not names:
        sys.exit(f"{BENCH_COVER_FILE} names no cover points")
    return names


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return [f"{low}" if low == high else f"{low}-{high}" for low, high in groups]


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "n/a"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest")
    parser.add_argument("--runs", help="folder of the runs, one folder a run")
    parser.add_argument("--reasons", required=True)
    parser.add_argument("--out")
    parser.add_argument("--merged")
    parser.add_argument("--annotate")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--pool", help="manifest that the runs were chosen from")
    parser.add_argument("--move-reasons", action="store_true",
                        help="only move reasons whose text is now on one other line, and stop")
    args = parser.parse_args()

    if args.move_reasons:
        entries = parse_reasons(args.reasons, {}, move=True)
        print(f"coverage: {len(entries)} reasons match their lines", flush=True)
        return 0
    for name in ("manifest", "runs", "out", "merged", "annotate"):
        if getattr(args, name) is None:
            parser.error(f"--{name} is needed")

    # Every run of the manifest must have left its coverage file
    tests = parse_manifest(args.manifest)
    if not tests:
        sys.exit(f"{args.manifest} lists no run")
    files = []
    for test in tests:
        if test.simulator != "verilator":
            sys.exit(f"{args.manifest}:{test.line}: {test.name} does not run in Verilator")
        path = Path(args.runs) / test.run_name / "coverage.dat"
        if not path.is_file():
            sys.exit(f"coverage file of {test.run_name} is missing ({path})")
        files.append((test.run_name, path))
    print(f"coverage: merging {len(files)} coverage files", flush=True)

    merged = Path(args.merged)
    merged.parent.mkdir(parents=True, exist_ok=True)
    command = ["verilator_coverage", "--write", str(merged)] + [str(path) for _, path in files]
    if subprocess.run(command).returncode != 0:
        sys.exit("verilator_coverage could not merge the coverage files")
    command = ["verilator_coverage", "--annotate", args.annotate, str(merged)]
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
        sys.exit("verilator_coverage could not annotate the sources")

    # Line and branch points of the RTL, merged over instances and builds
    line_points = defaultdict(int)
    line_spans = {}
    branch_points = defaultdict(int)
    user_points = defaultdict(int)
    for keys, count in parse_coverage(merged):
        kind = keys["t"]
        path = keys["f"]
        if kind in ("line", "branch") and unit_of(path):
            point = (path, int(keys["l"]), keys.get("n", ""), keys.get("o", ""))
            if kind == "line":
                line_points[point] += count
                line_spans[point] = span_lines(keys.get("S", ""), int(keys["l"]))
            else:
                branch_points[point] += count
                # The statements under an arm are lines too
                if keys.get("S"):
                    line_points[point] += count
                    line_spans[point] = span_lines(keys["S"], int(keys["l"]))
        elif kind == "user":
            user_points[(path, keys.get("o", ""))] += count
        elif kind == "covergroup":
            user_points[(path, keys.get("h", ""))] += count
        elif kind not in ("line", "branch"):
            sys.exit(f"{merged}: unexpected point type '{kind}'")

    # Which runs reached each bench cover point
    reached_by = defaultdict(list)
    for run_name, path in files:
        for keys, count in parse_coverage(path):
            if keys["t"] == "user" and keys["f"] == BENCH_COVER_FILE and count:
                reached_by[keys.get("o", "")].append(run_name)

    sources = {}
    entries = parse_reasons(args.reasons, sources)

    # A line counts as hit when every point that spans it was hit
    line_state = defaultdict(lambda: True)
    for point, lines in line_spans.items():
        for line in lines:
            key = (point[0], line)
            line_state[key] = line_state[key] and line_points[point] > 0
    branch_state = defaultdict(lambda: True)
    for point, count in branch_points.items():
        key = (point[0], point[1])
        branch_state[key] = branch_state[key] and count > 0

    totals = {unit: {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0,
                     "lines_excluded": 0, "branches_excluded": 0} for unit in UNITS}
    uncovered = defaultdict(lambda: defaultdict(set))
    for (path, line), hit in line_state.items():
        unit = unit_of(path)
        if unit not in totals:
            sys.exit(f"{path}: RTL folder of no known unit")
        entry = None if hit else reason_for(entries, path, line)
        if entry and entry["kind"] in EXCLUDED_CLASSES:
            totals[unit]["lines_excluded"] += 1
            continue
        totals[unit]["lines"] += 1
        totals[unit]["lines_hit"] += hit
        if not hit:
            uncovered[path][line].add("line")
    for point, count in branch_points.items():
        path, line = point[0], point[1]
        unit = unit_of(path)
        entry = None if count else reason_for(entries, path, line)
        if entry and entry["kind"] in EXCLUDED_CLASSES:
            totals[unit]["branches_excluded"] += 1
            continue
        totals[unit]["branches"] += 1
        totals[unit]["branches_hit"] += count > 0
        if not count:
            uncovered[path][line].add(point[3] or "branch")

    missing_units = [unit for unit in UNITS if totals[unit]["lines"] + totals[unit]["lines_excluded"] == 0]
    if missing_units:
        sys.exit(f"no coverage points for the units {', '.join(missing_units)}")

    # Bench and design cover points
    bench_names = expected_bench_covers()
    bench_hits = {name: user_points.get((BENCH_COVER_FILE, name)) for name in bench_names}
    absent = [name for name, hits in bench_hits.items() if hits is None]
    if absent:
        sys.exit(f"cover points missing from the coverage data: {', '.join(absent)}")
    design_covers = {}
    for (path, name), hits in user_points.items():
        if unit_of(path):
            design_covers[(unit_of(path), name)] = design_covers.get((unit_of(path), name), 0) + hits
    for entry in entries:
        if entry["where"] == "cover":
            known = entry["name"] in bench_hits or any(name == entry["name"] for _, name in design_covers)
            if not known:
                sys.exit(f"{args.reasons}:{entry['line']}: no cover point named {entry['name']}")

    def cover_reason(name):
        for entry in entries:
            if entry["where"] == "cover" and entry["name"] == name:
                entry["used"] = True
                return f"{CLASSES[entry['kind']]}: {entry['reason']}"
        return "no reason recorded yet"

    # Group the uncovered lines of each file into ranges with their reason
    uncovered_rows = []
    for path in sorted(uncovered):
        groups = defaultdict(list)
        for line in sorted(uncovered[path]):
            entry = reason_for(entries, path, line)
            reason = f"{CLASSES[entry['kind']]}: {entry['reason']}" if entry else \
                "no reason recorded yet"
            groups[reason].append(line)
        for reason, lines in groups.items():
            what = sorted(set().union(*(uncovered[path][line] for line in lines)))
            uncovered_rows.append((path, ", ".join(ranges(lines)), " ".join(what), reason))
    unreached_names = {name for name, hits in bench_hits.items() if not hits}
    unreached_names |= {name for (_, name), hits in design_covers.items() if not hits}
    for entry in entries:
        if entry["where"] == "cover" and entry["name"] in unreached_names:
            entry["used"] = True
    stale = [entry for entry in entries if not entry["used"]]

    failures = []
    for unit in UNITS:
        row = totals[unit]
        for kind in ("lines", "branches"):
            if row[kind] and 100.0 * row[kind + "_hit"] / row[kind] < args.target:
                failures.append(f"{unit} {kind} below {args.target:.0f} %")
    unexplained = sum(1 for row in uncovered_rows if row[3] == "no reason recorded yet")
    if unexplained:
        failures.append(f"{unexplained} groups of uncovered lines have no reason")
    unreached = [name for name, hits in bench_hits.items() if not hits]
    unexplained_points = [name for name in unreached
                          if not any(entry["where"] == "cover" and entry["name"] == name
                                     for entry in entries)]
    unexplained_points += [name for (_, name), hits in design_covers.items() if not hits and
                           not any(entry["where"] == "cover" and entry["name"] == name
                                   for entry in entries)]
    if unexplained_points:
        failures.append(f"{len(unexplained_points)} cover points not reached have no reason")
    for entry in stale:
        failures.append(f"{args.reasons}:{entry['line']}: entry matches nothing uncovered")

    write_document(args, tests, totals, uncovered_rows, bench_hits, reached_by, design_covers,
                   cover_reason)
    print(f"coverage: wrote {args.out}", flush=True)
    for unit in UNITS:
        row = totals[unit]
        print(f"coverage: {unit:8s} lines {percent(row['lines_hit'], row['lines']):>5s} %  "
              f"branches {percent(row['branches_hit'], row['branches']):>5s} %", flush=True)
    print(f"coverage: {len(bench_names) - len(unreached)} of {len(bench_names)} bench cover points "
          "reached", flush=True)
    for failure in failures:
        print(f"coverage: {failure}", flush=True)
    return 1 if failures else 0


def table(header, rows):
    widths = [max(len(str(row[index])) for row in [header] + rows) for index in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip(),
             rule]
    for row in rows:
        lines.append(" ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def list_table(header, rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        for index, cell in enumerate(row):
            lines.append(("   * - " if index == 0 else "     - ") + (str(cell) or " "))
    return "\n".join(lines)


def write_document(args, tests, totals, uncovered_rows, bench_hits, reached_by, design_covers,
                   cover_reason):
    rows = []
    for unit in UNITS:
        row = totals[unit]
        rows.append((unit, f"{row['lines_hit']}/{row['lines']}", percent(row["lines_hit"], row["lines"]),
                     f"{row['branches_hit']}/{row['branches']}",
                     percent(row["branches_hit"], row["branches"]),
                     f"{row['lines_excluded']}/{row['branches_excluded']}"))
    runs = sorted({test.name for test in tests})
    bench_rows = []
    for name, hits in bench_hits.items():
        runs_hit = reached_by.get(name, [])
        where = ", ".join(sorted(runs_hit)[:3]) + (" and more" if len(runs_hit) > 3 else "")
        bench_rows.append((f"``{name}``", hits, where if hits else cover_reason(name)))
    design_rows = []
    for (unit, name), hits in sorted(design_covers.items()):
        design_rows.append((unit, f"``{name}``", hits, "" if hits else cover_reason(name)))

    text = [
        ".. Generated by scripts/coverage.py from the Verilator coverage of make coverage",
        ".. and the reasons in dv/coverage/reasons.txt. Edit those, not this file.",
        "",
        "Coverage",
        "========",
        "",
        "Line and branch coverage is measured by Verilator over the unit and top-level",
        f"runs of ``{args.manifest}`` ({len(tests)} runs of {len(runs)} tests). Verilator counts",
        "the lines of procedural code (always blocks and functions), so continuous",
        "assignments have no line of their own, and its branches are the arms of each",
        "if, case and conditional operator. Points are merged over every instance and",
        "build, and a line counts as hit when every block or arm that spans it ran. The macro",
        "models and the testbench are not counted. Lines whose",
        "reason is *unreachable in this build* or *defensive* are excluded, and the last",
        "column gives their number (lines/branches). You regenerate this page with",
        "``make coverage``.",
        "",
    ]
    if args.pool:
        pool_runs = len(parse_manifest(args.pool))
        text += [
            f"The runs were chosen by ``make coverage-select`` from the {pool_runs} runs of",
            f"``{args.pool}``. When they were chosen, their models held every",
            "line, branch and cover point of the pool's models, and they reached every",
            "one that the whole pool reached, so the totals below were those of the pool.",
            "",
        ]
    text += [
        "Lines and branches per unit",
        "---------------------------",
        "",
        table(("Unit", "Lines hit", "Line %", "Branches hit", "Branch %", "Excluded"), rows),
        "",
        f"The target is {args.target:.0f} % of lines and branches in every unit.",
        "",
        "Functional cover points",
        "-----------------------",
        "",
        "The testbench's cover points (``dv/tb/mdn_tb_cover.sv``), with the number of",
        "cycles in which each held and the runs that reached it, or the reason it was",
        "not reached.",
        "",
        list_table(("Cover point", "Hits", "Reached by, or reason"), bench_rows),
        "",
        "Design cover properties",
        "-----------------------",
        "",
        "The cover properties written in the RTL units.",
        "",
        list_table(("Unit", "Cover property", "Hits", "Reason when not reached"), design_rows),
        "",
        "Uncovered lines",
        "---------------",
        "",
        "Each group of lines that no run reaches, with what is missed there (a block,",
        "or an if, else or case arm) and the reason.",
        "",
        list_table(("File", "Lines", "Missed", "Reason"),
                   [(f"``{path}``", lines, what, reason) for path, lines, what, reason in uncovered_rows])
        if uncovered_rows else "No line is left uncovered.",
        "",
    ]
    Path(args.out).write_text("\n".join(text))


if __name__ == "__main__":
    sys.exit(main())

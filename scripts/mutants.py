#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs) against the unit tests."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

UNITS = ("front", "mapc", "alloc", "parity", "sched", "meta", "regs", "gc", "recon", "rebuild")
TABLE_FIELDS = ("id", "unit", "kind", "file", "line", "old", "new", "test", "waiver")

# Fixed operator list, tried in this order on each drawn line
OPERATORS = (
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("'1", "'0"),
    ("'0", "'1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
)

SKIP = re.compile(
    r"^\s*(//|`|logic\b|localparam\b|parameter\b|typedef\b|input\b|output\b|import\b|"
    r"module\b|endmodule\b|end\b|begin\b|else\s*begin\b|default\s*:\s*begin|\.|\)|\(|genvar\b|"
    r"function\b|endfunction\b|return\b|case\b|endcase\b|unique\b|for\b|initial\b|"
    r"always|assert|cover|\$)"
)
CONTROL = re.compile(
    r"\bif\s*\(|valid|ready|state|busy|full|empty|grant|gnt|\breq|take|want|done|stall|"
    r"hold|fire|pending|_en\b|enable"
)


def code_part(line):
    return line.split("//", 1)[0]


def mutate(line):
    code = code_part(line)
    for old, new in OPERATORS:
        if old == "!" and "!=" in code:
            position = next((i for i, char in enumerate(code)
                             if char == "!" and code[i:i + 2] != "!="), -1)
        else:
            position = code.find(old)
        if position < 0:
            continue
        return line[:position] + new + line[position + len(old):]
    return None


# Starts of assertion statements, whose lines a draw never takes
ASSERTION = re.compile(
    r"^\s*(`MDN_(ASSERT|ASSUME|COVER)\w*\b|(\w+\s*:\s*)?(assert|assume|cover)\b|"
    r"property\b|sequence\b)"
)
DECLARATION = re.compile(
    r"^\s*(wire|bit|int|integer|byte|shortint|longint)\b|"
    r"^\s*(\w+::)?\w+_(t|e)\s*(\[[^]]*\]\s*)*\w+\s*(\[[^]]*\]\s*)*[;,]\s*$"
)


def assertion_lines(lines):
    """Line numbers that belong to an assertion, cover or property, continuations included."""
    inside = set()
    depth = 0
    kind = None
    for number, raw in enumerate(lines, start=1):
        code = code_part(raw)
        if kind is None:
            match = ASSERTION.match(code)
            if not match:
                continue
            word = match.group(1).strip()
            kind = ("macro" if word.startswith("`") else
                    "block" if word in ("property", "sequence") else "statement")
            depth = 0
        inside.add(number)
        depth += code.count("(") - code.count(")")
        stripped = code.strip()
        if kind == "macro" and depth <= 0 and "(" in "".join(
                code_part(text) for text in lines[min(inside) - 1:number]):
            kind = None
        elif kind == "statement" and depth <= 0 and stripped.endswith(";"):
            kind = None
        elif kind == "block" and re.match(r"^(endproperty|endsequence)\b", stripped):
            kind = None
    return inside


# Conditional compilation, and the guard macros whose blocks hold checkers
CONDITIONAL = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
CHECKER_GUARD = re.compile(r"ASSERT|CHECK|COVER|FORMAL")


def checker_lines(lines):
    """Line numbers inside a block compiled only with the checkers, such as `ifdef
    MDN_ASSERTIONS_ON, or in the `else branch of an `ifndef of such a macro."""
    inside = set()
    stack = []
    for number, raw in enumerate(lines, start=1):
        match = CONDITIONAL.match(code_part(raw))
        if match:
            directive, macro = match.groups()
            guard = bool(CHECKER_GUARD.search(macro))
            if directive in ("ifdef", "ifndef"):
                stack.append({"guard": guard, "when": directive == "ifdef",
                              "branch": directive == "ifdef"})
            elif directive == "elsif" and stack:
                stack[-1].update(guard=guard, when=True, branch=True)
            elif directive == "else" and stack:
                stack[-1]["branch"] = not stack[-1]["when"]
            elif directive == "endif" and stack:
                stack.pop()
            inside.add(number)
            continue
        if any(level["guard"] and level["branch"] for level in stack):
            inside.add(number)
    return inside


def candidates(path):
    """Lines of logic that an operator of the fixed list changes."""
    rows = []
    lines = Path(path).read_text().splitlines()
    in_assertion = assertion_lines(lines) | checker_lines(lines)
    in_comment = False
    for number, raw in enumerate(lines, start=1):
        code = code_part(raw).rstrip()
        if in_comment:
            in_comment = "*/" not in code
            continue
        if code.strip().startswith("/*"):
            in_comment = "*/" not in code
            continue
        if number in in_assertion or not code.strip() or SKIP.match(code):
            continue
        if DECLARATION.match(code):
            continue
        if "MDN_" in code or "$error" in code or "$fatal" in code:
            continue
        mutated = mutate(raw)
        if mutated is None or mutated == raw:
            continue
        kind = "control" if CONTROL.search(code) else "data"
        rows.append((number, raw, mutated, kind))
    return rows


def unit_tests(unit):
    manifest = Path("dv/tests/manifest.txt")
    names = []
    for raw in manifest.read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if len(words) >= 5 and words[0].startswith(unit + "_"):
            names.append(words[0])
    return names


def read_table(path):
    if not Path(path).exists():
        return []
    lines = [line for line in Path(path).read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(path, rows):
    header = ("# One-line RTL mutants. These are deliberate test bugs, applied only to a copy of\n"
              "# the tree by scripts/mutants.py; the design itself never contains them.\n")
    with open(path, "w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, fieldnames=TABLE_FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def logic_lines(unit):
    """Lines of a unit's RTL that are neither blank nor comments."""
    count = 0
    for path in sorted(Path("rtl", unit).glob("*.sv")):
        in_comment = False
        for raw in path.read_text().splitlines():
            code = raw.strip()
            if in_comment:
                in_comment = "*/" not in code
                continue
            if code.startswith("/*"):
                in_comment = "*/" not in code
                continue
            if code and not code.startswith("//"):
                count += 1
    return count


def changed_lines(path, revision):
    """Line numbers of a file that were added or changed since a commit."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", revision, "--", str(path)],
                            capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(match.group(1))
        length = int(match.group(2)) if match.group(2) is not None else 1
        numbers.update(range(start, start + length))
    return numbers


def unit_counts(args):
    """Control and data rows to take from each unit."""
    counts = {}
    if args.per_lines:
        odd = 0
        for unit in args.units:
            lines = logic_lines(unit)
            total = max(1, round(lines / args.per_lines))
            # Give the odd row of a unit to control and data in turn
            control = total // 2 + (total % 2 if odd % 2 == 0 else 0)
            odd += total % 2
            counts[unit] = {"control": control, "data": total - control}
            print(f"{unit}: {lines} lines of logic, {total} rows", flush=True)
    return counts


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    salt = f"-since-{args.changed_since}" if args.changed_since else ""
    per_unit = {}
    for unit in args.units:
        files = sorted(Path("rtl", unit).glob("*.sv"))
        control, data = [], []
        for path in files:
            allowed = changed_lines(path, args.changed_since) if args.changed_since else None
            for number, old, new, kind in candidates(path):
                if (str(path), str(number)) in taken:
                    continue
                if allowed is not None and number not in allowed:
                    continue
                entry = (str(path), number, old, new, kind)
                (control if kind == "control" else data).append(entry)
        print(f"{unit}: {len(control)} control and {len(data)} data candidates", flush=True)
        # Shuffle with shuf and a fixed random source so the draw can be repeated
        per_unit[unit] = {kind: shuffled(entries, args.seed, unit + kind + salt)
                          for kind, entries in (("control", control), ("data", data))}
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    added = []

    def take(unit, kind):
        nonlocal next_id
        path, number, old, new, _ = per_unit[unit][kind].pop(0)
        tests = unit_tests(unit)
        added.append({"id": str(next_id), "unit": unit, "kind": kind, "file": path,
                      "line": str(number), "old": old.strip(), "new": new.strip(),
                      "test": tests[0] if tests else "", "waiver": ""})
        next_id += 1

    counts = unit_counts(args)
    if counts:
        # Take each unit's own share, control first, and fill a short kind from the other
        for unit in args.units:
            for kind, other in (("control", "data"), ("data", "control")):
                for _ in range(counts[unit][kind]):
                    if per_unit[unit][kind]:
                        take(unit, kind)
                    elif per_unit[unit][other]:
                        take(unit, other)
    else:
        for kind, count in (("control", args.count // 2),
                            ("data", args.count - args.count // 2)):
            picked = 0
            while picked < count and any(per_unit[unit][kind] for unit in args.units):
                for unit in args.units:
                    if picked == count:
                        break
                    if not per_unit[unit][kind]:
                        continue
                    take(unit, kind)
                    picked += 1
    write_table(args.table, rows + added)
    print(f"drew {len(added)} mutants into {args.table}")


def shuffled(entries, seed, salt):
    if not entries:
        return []
    text = "\n".join(f"{index}" for index in range(len(entries))) + "\n"
    source = Path("build/mutants")
    source.mkdir(parents=True, exist_ok=True)
    random_file = source / f"random_{salt}"
    generator = random.Random(f"{seed}-{salt}")
    random_file.write_bytes(bytes(generator.getrandbits(8) for _ in range(65536)))
    result = subprocess.run(["shuf", f"--random-source={random_file}"], input=text,
                            capture_output=True, text=True, check=True)
    return [entries[int(index)] for index in result.stdout.split()]


def manifest_line(test):
    for raw in Path("dv/tests/manifest.txt").read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if words and words[0] == test:
            return words
    return None


def run_timed(command, cwd, log_path, timeout=None, environment=None):
    """Run a command into a log; return its exit code (None after a time-out), its output and
    the processor time (user plus system) of the command and its children, in seconds."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True,
                                   env=environment)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop) if timeout else None
        if timer:
            timer.start()
        try:
            # Reap the command here, not through Popen, to read its resource usage
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            if timer:
                timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    output = Path(log_path).read_text(errors="replace")
    code = None if expired.is_set() else process.returncode
    return code, output, usage.ru_utime + usage.ru_stime


def run_row(row, args):
    start = time.monotonic()
    row, verdict, detail, processor = apply_and_run(row, args)

    # Prove a waived survivor in the same worker, so that the proofs run side by side
    proved = False
    if verdict == "survived" and row.get("waiver", "").strip().startswith("equivalent:"):
        proved, proof_processor = proof_passes(row, args)
        processor += proof_processor

    # Drop the compiled copy of a settled row to keep the build folder small. An unproved
    # survivor keeps its copy for a rerun by hand.
    if verdict != "survived" or proved:
        work = Path(args.build_dir, f"m{int(row['id']):03d}").resolve()
        for item in ("cache", "rtl", "dv", "scripts"):
            shutil.rmtree(work / item, ignore_errors=True)
        shutil.rmtree(Path(args.build_dir, "equiv", f"m{row['id']}"), ignore_errors=True)
    return row, verdict, detail, proved, time.monotonic() - start, processor


def apply_and_run(row, args):
    work = Path(args.build_dir, f"m{int(row['id']):03d}").resolve()
    processor = 0.0
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts"):
        shutil.copytree(item, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Follow a line that edits above it have moved, if it is still there exactly once
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "gone", "line no longer matches the table", processor
        number = matches[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    words = manifest_line(row["test"])
    if words is None:
        return row, "no-test", f"test {row['test']} is not in the manifest", processor
    _, build, file_list, top, seeds = words[:5]
    plusargs = [word for word in words[5:] if word.startswith("+")]
    # Keep the compiled test in the row's own copy, where the seeds after the first reuse it
    values = {"build": build, "files": file_list, "top": top, "cache": str(work / "cache")}
    elab = shlex.split(args.elab_command.format(**values))
    code, output, spent = run_timed(elab, work, work / "elab.log")
    processor += spent
    if code != 0:
        return row, "no-build", output[-800:], processor
    for seed in seeds.split(","):
        command = shlex.split(args.command.format(seed=seed, **values)) + plusargs
        code, log, spent = run_timed(command, work, work / f"sim_{seed}.log", args.timeout)
        processor += spent
        if code is None:
            return row, "timeout", f"seed {seed} ran past {args.timeout} s", processor
        # A simulator stopped by a signal has crashed, which catches no fault
        if code < 0:
            return row, "crash", f"seed {seed} ended on signal {-code}", processor
        passed = re.search(r"^\s*TEST PASSED\b", log, re.MULTILINE)
        failed = re.search(r"TEST FAILED|\$error|assertion .* failed", log)
        if code != 0 or failed or not passed:
            return row, "killed", f"seed {seed}", processor
    return row, "survived", "every seed passed", processor


def known_mutants(path):
    """Mutant ids listed in the known-issues document, in a table with a 'mutant' column."""
    if not path or not Path(path).is_file():
        return set()
    sys.path.insert(0, str(Path(__file__).parent))
    from run_tests import table_column
    return set(table_column(Path(path).read_text().splitlines(), "mutant"))


def proof_passes(row, args):
    """Run the equivalence proof that an 'equivalent:' waiver names; only a pass counts.
    Return the verdict and the processor time of the proof."""
    paths = re.findall(r"dv/mutants/equiv/\S+\.(?:eqy|sby)", row["waiver"])
    if not paths or not all(Path(path).is_file() for path in paths):
        return False, 0.0
    log = Path(args.build_dir, f"m{int(row['id']):03d}", "proof.log").resolve()
    log.parent.mkdir(parents=True, exist_ok=True)
    # Give each proof one solver, since the other rows already take a core each
    environment = dict(os.environ)
    environment.setdefault("EQY_JOBS", "1")
    code, _, processor = run_timed(["bash", "dv/mutants/equiv/run.sh", row["id"],
                                    str(Path(args.build_dir, "equiv"))], Path.cwd(), log,
                                   environment=environment)
    return code == 0, processor


def run(args):
    rows = read_table(args.table)
    enabled = [line.split("#", 1)[0].strip() for line in Path(args.units_file).read_text()
               .splitlines()]
    enabled = [unit for unit in enabled if unit]
    selected = [row for row in rows if row["unit"] in enabled]
    if args.ids:
        wanted = set()
        for item in args.ids.split(","):
            low, _, high = item.partition("-")
            wanted.update(str(number) for number in range(int(low), int(high or low) + 1))
        selected = [row for row in selected if row["id"] in wanted]
    print(f"running {len(selected)} mutants of units: {' '.join(enabled) or 'none'}")
    started = time.monotonic()
    known = known_mutants(args.known)
    bad = 0
    waived = 0
    killed = 0
    proved_count = 0
    total_processor = 0.0
    done = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Start the rows with equivalence proofs first, because they take longest
        ordered = sorted(selected, key=lambda row: not row.get("waiver", "").strip()
                         .startswith("equivalent:"))
        for row, verdict, detail, proved, seconds, processor in pool.map(
                lambda row: run_row(row, args), ordered):
            done += 1
            total_processor += processor
            waiver = row.get("waiver", "").strip()
            listed = row["id"] in known
            ok = False
            if verdict == "killed":
                killed += 1
                ok = True
            elif verdict == "survived" and proved:
                proved_count += 1
                ok = True
            elif verdict == "survived" and waiver.startswith("equivalent:"):
                detail = "the equivalence proof named in the waiver did not pass"
            elif verdict == "survived" and (waiver or listed):
                # Count every survivor with a reason but no kill or proof against the limit
                waived += 1
                ok = True
                if listed:
                    verdict += ", listed as a known issue"
            elif verdict == "survived":
                detail = "no test kills it, and it has no proof and no reason"
            if not ok:
                bad += 1
            print(f"[{done}/{len(ordered)}] mutant {row['id']:>3} {row['unit']:<7} "
                  f"{row['file']}:{row['line']} {verdict} ({row['test']}, {seconds:.0f} s, "
                  f"{processor:.0f} s processor) "
                  f"{detail.splitlines()[0] if detail else ''}",
                  flush=True)
    if waived > 2:
        print(f"{waived} survivors are waived or listed as known issues, at most two may be")
        bad += 1
    print(f"{killed} killed, {proved_count} proved equivalent, {waived} waived, "
          f"{bad} failures, in {time.monotonic() - started:.0f} s")
    print(f"processor time {total_processor / 60:.1f} min in {len(ordered)} mutants", flush=True)
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="action", required=True)
    draw_parser = sub.add_parser("draw", help="add rows to the mutant table")
    draw_parser.add_argument("--table", default="dv/mutants/table.tsv")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="medan")
    draw_parser.add_argument("--units", nargs="+", default=list(UNITS))
    draw_parser.add_argument("--per-lines", type=int, default=0,
                             help="take one row per this many lines of logic of each unit")
    draw_parser.add_argument("--changed-since", default="",
                             help="take only lines added or changed since this commit")
    run_parser = sub.add_parser("run", help="run the mutants of the enabled units")
    run_parser.add_argument("--table", default="dv/mutants/table.tsv")
    run_parser.add_argument("--units-file", default="dv/mutants/units.txt")
    run_parser.add_argument("--build-dir", default="build/mutants")
    run_parser.add_argument("--command", required=True)
    run_parser.add_argument("--elab-command", required=True)
    run_parser.add_argument("--timeout", type=int, default=300)
    run_parser.add_argument("--known", default="doc/known_issues.rst")
    run_parser.add_argument("--ids", default="",
                            help="run only these rows, such as 45-80,92")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    if args.action == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

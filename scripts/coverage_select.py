#!/usr/bin/env python3
"""Choose the runs of the coverage pool that reach every point the whole pool reaches."""

import argparse
import csv
import re
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from coverage import parse_coverage, unit_of  # noqa: E402
from run_tests import parse_manifest  # noqa: E402


def point_key(keys):
    """Key of a point as scripts/coverage.py merges it, or None for a point it does not count."""
    kind = keys["t"]
    if kind in ("line", "branch"):
        if not unit_of(keys["f"]):
            return None
        return (kind, keys["f"], keys["l"], keys.get("n", ""), keys.get("o", ""))
    if kind == "user":
        return (kind, keys["f"], keys.get("o", ""))
    if kind == "covergroup":
        return (kind, keys["f"], keys.get("h", ""))
    sys.exit(f"unexpected point type '{kind}'")


def read_costs(path, key_columns):
    costs = {}
    with open(path) as table:
        for row in csv.DictReader(table, delimiter="\t"):
            costs[tuple(row[column] for column in key_columns)] = float(row["processor_s"])
    return costs


def options_of(test):
    words = list(test.plusargs)
    if test.random_module:
        words.append(f"random={test.random_module}")
    if test.timeout:
        words.append(f"timeout={test.timeout}")
    words.append(f"sim={test.simulator}")
    return " ".join(words)


def total_cost(chosen, runs, build_costs):
    builds = {runs[name]["build"] for name in chosen}
    return (sum(runs[name]["cost"] for name in chosen)
            + sum(build_costs[build] for build in builds))


def cover(universe, runs, build_costs, chosen, allowed):
    """Add runs of the allowed ones to chosen, cheapest per new point first, until the
    universe is reached; return None when it cannot be."""
    chosen = set(chosen)
    reached = set().union(*(runs[name]["points"] for name in chosen)) if chosen else set()
    builds = {runs[name]["build"] for name in chosen}
    while reached != universe:
        best = None
        for name in allowed:
            if name in chosen:
                continue
            gain = len(runs[name]["points"] - reached)
            if not gain:
                continue
            cost = runs[name]["cost"] + (0.0 if runs[name]["build"] in builds
                                         else build_costs[runs[name]["build"]])
            ratio = gain / max(cost, 0.1)
            if best is None or ratio > best[0]:
                best = (ratio, name)
        if best is None:
            return None
        chosen.add(best[1])
        builds.add(runs[best[1]]["build"])
        reached |= runs[best[1]]["points"]
    return chosen


def prune(universe, runs, chosen, kept):
    """Drop chosen runs, dearest first, while the rest still reach the universe."""
    chosen = set(chosen)
    changed = True
    while changed:
        changed = False
        for name in sorted(chosen - kept, key=lambda item: -runs[item]["cost"]):
            rest = chosen - {name}
            if set().union(*(runs[other]["points"] for other in rest)) >= universe:
                chosen = rest
                changed = True
                break
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pool", required=True, help="manifest of every candidate run")
    parser.add_argument("--runs", required=True, help="folder of the pool's runs")
    parser.add_argument("--keep", default="", help="regular expression of runs to keep")
    parser.add_argument("--out", required=True, help="manifest of the chosen runs")
    args = parser.parse_args()

    # Read each run's reached points and the processor time of each run and model build
    print(f"select: reading the runs of {args.pool}", flush=True)
    tests = parse_manifest(args.pool)
    run_costs = read_costs(Path(args.runs) / "times.tsv", ("run",))
    build_costs = read_costs(Path(args.runs) / "builds.tsv", ("build", "file_list", "top"))
    ids = {}
    runs = {}
    for test in tests:
        path = Path(args.runs) / test.run_name / "coverage.dat"
        if not path.is_file():
            sys.exit(f"coverage file of {test.run_name} is missing ({path})")
        if (test.run_name,) not in run_costs:
            sys.exit(f"{test.run_name} has no processor time in times.tsv")
        if test.shared_build not in build_costs:
            sys.exit(f"the model of {test.run_name} has no processor time in builds.tsv")
        # A run brings each point that its model has, and each point that it reaches, so that
        # the chosen runs leave the totals as they are as well as the points reached
        points = set()
        for keys, count in parse_coverage(path):
            key = point_key(keys)
            if key is not None:
                points.add(ids.setdefault(("has",) + key, len(ids)))
                if count:
                    points.add(ids.setdefault(("hit",) + key, len(ids)))
        runs[test.run_name] = {"test": test, "points": points, "build": test.shared_build,
                               "cost": run_costs[(test.run_name,)]}
    universe = set().union(*(run["points"] for run in runs.values()))
    reached_count = sum(1 for key in ids if key[0] == "hit")
    print(f"select: {len(runs)} runs have {len(ids) - reached_count} points and reach "
          f"{reached_count}", flush=True)

    # Keep the named runs, then cover the rest greedily and drop what became redundant
    pattern = re.compile(args.keep) if args.keep else None
    kept = {name for name in runs if pattern and pattern.search(name)}
    if pattern and not kept:
        sys.exit(f"select: no run of {args.pool} matches '{args.keep}'")
    chosen = prune(universe, runs, cover(universe, runs, build_costs, kept, runs), kept)

    # Try to do without each model, covering its points from the other models
    improved = True
    while improved:
        improved = False
        for build in sorted({runs[name]["build"] for name in chosen}):
            if any(runs[name]["build"] == build for name in kept):
                continue
            others = [name for name in runs if runs[name]["build"] != build]
            base = {name for name in chosen if runs[name]["build"] != build}
            trial = cover(universe, runs, build_costs, base, others)
            if trial is None:
                continue
            trial = prune(universe, runs, trial, kept)
            if total_cost(trial, runs, build_costs) < total_cost(chosen, runs, build_costs):
                print(f"select: models without {build[0]} {build[1]} cost less", flush=True)
                chosen = trial
                improved = True
                break

    reached = set().union(*(runs[name]["points"] for name in chosen))
    if reached != universe:
        sys.exit("select: the chosen runs miss points of the pool")

    # Write the chosen runs in the order of the pool, one seed a line
    lines = ["# Runs of make coverage, chosen by scripts/coverage_select.py from",
             f"# {args.pool}: together they reach every line, branch and cover",
             "# point that the whole list reached when they were chosen. Regenerate it",
             "# with make coverage-select after make coverage-pool, rather than editing it.",
             ""]
    rows = []
    for test in tests:
        if test.run_name in chosen:
            rows.append((test.name, test.build, test.file_list, test.top, str(test.seed),
                         options_of(test)))
    widths = [max(len(row[index]) for row in rows) for index in range(5)]
    for row in rows:
        lines.append(" ".join(cell.ljust(width) for cell, width in zip(row, widths)) + " " + row[5])
    Path(args.out).write_text("\n".join(lines) + "\n")

    pool_cost = total_cost(set(runs), runs, build_costs)
    chosen_cost = total_cost(chosen, runs, build_costs)
    chosen_builds = {runs[name]["build"] for name in chosen}
    print(f"select: {len(chosen)} of {len(runs)} runs on {len(chosen_builds)} of "
          f"{len(build_costs)} models, {chosen_cost / 60:.1f} of {pool_cost / 60:.1f} "
          f"processor-minutes as measured", flush=True)
    for build in sorted(set(build_costs) - chosen_builds):
        print(f"select: model {build[0]} {build[1]} {build[2]} left out", flush=True)
    print(f"select: wrote {args.out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Check that the mutant equivalence proofs can fail, with the controls of dv/mutants/equiv/controls.tsv."""

import argparse
import concurrent.futures
import csv
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CONTROLS = ROOT / "dv" / "mutants" / "equiv" / "controls.tsv"
EQUIV = ROOT / "dv" / "mutants" / "equiv"

# Timed runs come from the mutant runner
sys.path.insert(0, str(ROOT / "scripts"))
from mutants import run_timed  # noqa: E402

# Results that meet each expectation of controls.tsv
WANTED = {"fail": ("counterexample",), "pass": ("pass",),
          "unproved": ("counterexample", "induction fails")}


def read_controls(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def patch_line(path, number, old, new):
    """Replace one line, found by its number or, failing that, as the one line with its text."""
    text = path.read_text().splitlines(keepends=True)
    index = None
    if number != "-" and int(number) <= len(text) and text[int(number) - 1].strip() == old:
        index = int(number) - 1
    else:
        matches = [i for i, line in enumerate(text) if line.strip() == old]
        if len(matches) != 1:
            raise ValueError(f"{path.name}: '{old}' found {len(matches)} times")
        index = matches[0]
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + new + "\n"
    path.write_text("".join(text))
    return index + 1


def verdict(run, proof_id, code):
    """Read the verdict of an sby or eqy run: pass, counterexample, fail or error."""
    if code is None:
        return "time-out"
    work = run / proof_id
    log_name = "sby.log" if (run / f"{proof_id}.sby").exists() else "eqy.log"
    log = (run / log_name).read_text(errors="replace") if (run / log_name).exists() else ""
    if code == 0 and (work / "PASS").exists():
        return "pass"
    if (work / "FAIL").exists() or "DONE (FAIL" in log:
        traced = ("counterexample trace" in log or "failed assertion" in log
                  or "Assert failed" in log or any(work.glob("strategies/*/*/trace.vcd")))
        return "counterexample" if traced else "fail"
    if "DONE (UNKNOWN" in log and "returned FAIL for induction" in log:
        return "induction fails"
    return "error"


def run_proof(run, proof_id, timeout):
    """Run the proof file that run.sh copied into a run folder."""
    if (run / f"{proof_id}.sby").exists():
        command = ["sby", "-f", f"{proof_id}.sby"]
        log = run / "sby.log"
    else:
        command = ["eqy", "-f", "-j", "2", f"{proof_id}.eqy"]
        log = run / "eqy.log"
    shutil.rmtree(run / proof_id, ignore_errors=True)
    code, _, seconds = run_timed(command, run, log, timeout)
    return verdict(run, proof_id, code), seconds


def check_proof(proof_id, controls, build, timeout):
    """Run the real mutant proof, then each control on a copy of its run folder."""
    results = []
    log = build / f"m{proof_id}.run.log"
    print(f"mutant {proof_id}: running the proof", flush=True)
    code, _, seconds = run_timed(["bash", str(EQUIV / "run.sh"), proof_id, str(build)], ROOT, log,
                              timeout)
    real = build / f"m{proof_id}"
    result = verdict(real, proof_id, code) if code is not None else "time-out"
    results.append((proof_id, "mutant as in the table", "pass", result, seconds, real))
    print(f"mutant {proof_id}: {result} ({seconds:.1f} s)", flush=True)

    # Rows of one id with the same change text make one control
    changes = list(dict.fromkeys(row["change"] for row in controls))
    for number, change in enumerate(changes, start=1):
        edits = [row for row in controls if row["change"] == change]
        control = edits[0]
        run = build / f"c{proof_id}_{number}"
        shutil.rmtree(run, ignore_errors=True)
        try:
            if not (real / "gate").is_dir():
                raise ValueError("run.sh prepared no run folder")
            shutil.copytree(real, run, symlinks=True,
                            ignore=lambda folder, names: [proof_id] if Path(folder) == real else [])
            for edit in edits:
                if edit["file"].startswith("dv/mutants/equiv/"):
                    target = run / Path(edit["file"]).name
                else:
                    target = run / "gate" / edit["file"]
                patch_line(target, edit["line"], edit["old"], edit["new"])
        except (OSError, ValueError) as error:
            print(f"mutant {proof_id} control {number}: not applied ({error})", flush=True)
            results.append((proof_id, control["change"], control["expect"], "error", 0.0, run))
            continue
        result, seconds = run_proof(run, proof_id, timeout)
        print(f"mutant {proof_id} control {number} ({control['change']}): {result} "
              f"({seconds:.1f} s)", flush=True)
        results.append((proof_id, control["change"], control["expect"], result, seconds, run))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids (all of controls.tsv if none)")
    parser.add_argument("--build-dir", default="build/equiv-controls")
    parser.add_argument("--jobs", type=int, default=2, help="proofs at a time (at most 4)")
    parser.add_argument("--timeout", type=float, default=900, help="seconds per proof run")
    parser.add_argument("--keep", action="store_true",
                        help="keep the run folders of the runs that came out as expected")
    args = parser.parse_args()

    controls = read_controls(CONTROLS)
    proofs = sorted({path.stem for path in EQUIV.glob("*.sby")} |
                    {path.stem for path in EQUIV.glob("*.eqy")}, key=int)
    ids = args.ids or proofs
    build = Path(args.build_dir).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Every proof file present needs a control
    missing = [i for i in ids if not any(row["id"] == i for row in controls)]
    for proof_id in missing:
        print(f"mutant {proof_id}: no control in {CONTROLS.name}")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(args.jobs, 4))) as pool:
        futures = [pool.submit(check_proof, i, [r for r in controls if r["id"] == i], build,
                               args.timeout) for i in ids if i not in missing]
        for future in futures:
            results.extend(future.result())

    # A fail control passes only with a counterexample, a pass control only with a pass
    bad = len(missing)
    print(f"\n{'row':>4}  {'result':<15} {'CPU s':>7}  change")
    for proof_id, change, expect, result, seconds, run in results:
        wanted = WANTED[expect]
        good = result in wanted
        bad += not good
        mark = "" if good else f"   <-- expected {' or '.join(wanted)}"
        print(f"{proof_id:>4}  {result:<15} {seconds:7.1f}  {change}{mark}")
        if not good:
            print(f"      run folder {run}")

    # Remove the run folders of the runs that came out as expected, once every control has run
    if not args.keep:
        expected = {}
        for proof_id, change, expect, result, seconds, run in results:
            expected[proof_id] = expected.get(proof_id, True) and result in WANTED[expect]
        for proof_id, change, expect, result, seconds, run in results:
            if expected[proof_id]:
                shutil.rmtree(run, ignore_errors=True)
    print(f"\n{len(results) - bad} of {len(results)} runs as expected")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

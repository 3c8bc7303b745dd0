#!/usr/bin/env python3
"""Run the simulation tests of the test manifest in parallel."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

PASS_LINE = re.compile(r"^\s*TEST PASSED\b", re.MULTILINE)
FAIL_TEXT = re.compile(r"TEST FAILED|\$error|^\s*%?(Error|ERROR|Fatal|FATAL)\b", re.MULTILINE)
BUILDS = ("default", "proof", "wide", "narrow", "deep")


class Test:
    def __init__(self, name, build, file_list, top, seed, plusargs, random_module, timeout, line):
        self.name = name
        self.build = build
        self.file_list = file_list
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.random_module = random_module
        self.timeout = timeout
        self.line = line

    @property
    def run_name(self):
        return f"{self.name}_{self.seed}"


def parse_manifest(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split()
        if len(words) < 5:
            sys.exit(f"{path}:{number}: expected name, build, file list, top and seeds")
        name, build, file_list, top, seeds = words[:5]
        if build not in BUILDS:
            sys.exit(f"{path}:{number}: unknown build '{build}'")
        if not Path(file_list).is_file():
            sys.exit(f"{path}:{number}: file list {file_list} is missing")
        plusargs = []
        random_module = None
        timeout = None
        for option in words[5:]:
            if option.startswith("+"):
                plusargs.append(option)
            elif option.startswith("random="):
                random_module = option.split("=", 1)[1]
            elif option.startswith("timeout=") and option.split("=", 1)[1].isdigit():
                timeout = int(option.split("=", 1)[1])
            else:
                sys.exit(f"{path}:{number}: unknown option '{option}'")
        for seed in seeds.split(","):
            if not seed.isdigit():
                sys.exit(f"{path}:{number}: seed '{seed}' is not a number")
            tests.append(Test(name, build, file_list, top, int(seed), plusargs, random_module,
                              timeout, number))
    return tests


def table_column(lines, column):
    """Return the cells of one column from the simple and grid tables in lines."""
    cells = []
    index = 0
    while index < len(lines):
        line = lines[index]
        # Grid table
        if re.match(r"^\s*\+[-=+]+\+\s*$", line):
            rows = []
            while index < len(lines) and lines[index].strip().startswith(("+", "|")):
                if lines[index].strip().startswith("|"):
                    rows.append([cell.strip() for cell in lines[index].strip().strip("|").split("|")])
                index += 1
            if rows:
                header = [cell.lower() for cell in rows[0]]
                if column in header:
                    position = header.index(column)
                    cells += [row[position] for row in rows[1:] if position < len(row)]
            continue
        # Simple table
        if re.match(r"^\s*=+(\s+=+)+\s*$", line):
            spans = [match.span() for match in re.finditer(r"=+", line)]
            block = []
            index += 1
            while index < len(lines) and lines[index].strip():
                block.append(lines[index])
                index += 1
            if not block:
                continue
            borders = [number for number, text in enumerate(block) if re.match(r"^\s*=+(\s+=+)+\s*$", text)]
            header_rows = block[:borders[0]] if borders else block[:1]
            body = [text for number, text in enumerate(block)
                    if (not borders or number > borders[0]) and number not in borders]
            header = [header_rows[0][start:end if slot < len(spans) - 1 else None].strip().lower()
                      for slot, (start, end) in enumerate(spans)]
            if column in header:
                start, end = spans[header.index(column)]
                last = header.index(column) == len(spans) - 1
                cells += [text[start:None if last else end].strip() for text in body]
            continue
        index += 1
    return [cell.strip("`* ") for cell in cells if cell.strip()]


def known_tests(path):
    if not path or not Path(path).is_file():
        return set()
    return set(table_column(Path(path).read_text().splitlines(), "test"))


def fill(template, **values):
    return [word.format(**values) for word in shlex.split(template)]


def run_one(test, args, root):
    folder = Path(args.build_dir) / test.run_name
    folder.mkdir(parents=True, exist_ok=True)
    log_path = folder / "sim.log"
    values = dict(build=test.build, files=test.file_list, top=test.top, seed=test.seed,
                  module=test.random_module or "")
    command = fill(args.command, **values)
    if test.random_module:
        command += fill(args.random_state, **values) + ["+mdn_ram_random"]
    command += test.plusargs
    (folder / "command.txt").write_text(shlex.join(command) + "\n")

    environment = dict(os.environ, TMPDIR=str(folder.resolve()))
    timeout = test.timeout or args.timeout
    start = time.monotonic()
    reason = None
    code = None
    with open(log_path, "w") as log:
        try:
            process = subprocess.Popen(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=environment,
                                       start_new_session=True)
        except OSError as error:
            reason = f"could not start: {error}"
        else:
            try:
                code = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                # Stop the whole process group, since the simulator may have children
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                reason = f"timed out after {timeout} s"
    elapsed = time.monotonic() - start

    text = log_path.read_text(errors="replace")
    if reason is None:
        if code != 0:
            reason = f"exit code {code}"
        elif FAIL_TEXT.search(text):
            reason = "error in log"
        elif not PASS_LINE.search(text):
            reason = "no TEST PASSED line"
    return test, reason, elapsed, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", default="dv/tests/manifest.txt")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--command", required=True,
                        help="simulator command with {build} {files} {top} {seed}")
    parser.add_argument("--random-state", required=True,
                        help="options for a random start of {module} with {seed}")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    root = Path.cwd()
    tests = parse_manifest(args.manifest)
    if args.filter:
        pattern = re.compile(args.filter)
        tests = [test for test in tests if pattern.search(test.name) or pattern.search(test.run_name)]
    if not tests:
        print("no test matches")
        print("0 passed, 0 failed")
        return 1
    known = known_tests(args.known)

    print(f"running {len(tests)} tests on {args.jobs} jobs", flush=True)
    passed = failed = known_failed = known_passed = 0
    lock = threading.Lock()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, test, args, root) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, reason, elapsed, log_path = future.result()
            is_known = test.name in known or test.run_name in known
            with lock:
                if reason is None:
                    if is_known:
                        known_passed += 1
                        print(f"PASS  {test.run_name} ({elapsed:.1f} s), listed as a known issue",
                              flush=True)
                    else:
                        passed += 1
                        print(f"PASS  {test.run_name} ({elapsed:.1f} s)", flush=True)
                elif is_known:
                    known_failed += 1
                    print(f"KNOWN {test.run_name}: {reason} ({log_path})", flush=True)
                else:
                    failed += 1
                    print(f"FAIL  {test.run_name}: {reason} ({log_path})", flush=True)

    if known_failed or known_passed:
        print(f"{known_failed + known_passed} known ({known_passed} of them passed)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

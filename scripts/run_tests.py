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


SIMULATORS = ("default", "verilator")


class Test:
    def __init__(self, name, build, file_list, top, seed, plusargs, random_module, timeout, line,
                 simulator="default"):
        self.name = name
        self.build = build
        self.file_list = file_list
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.random_module = random_module
        self.timeout = timeout
        self.line = line
        self.simulator = simulator

    @property
    def run_name(self):
        return f"{self.name}_{self.seed}"

    @property
    def shared_build(self):
        """Key of the Verilator build that every test of one file list, build and top shares."""
        return (self.build, self.file_list, self.top)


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
        simulator = "default"
        for option in words[5:]:
            if option.startswith("+"):
                plusargs.append(option)
            elif option.startswith("random="):
                random_module = option.split("=", 1)[1]
            elif option.startswith("timeout=") and option.split("=", 1)[1].isdigit():
                timeout = int(option.split("=", 1)[1])
            elif option.startswith("sim=") and option.split("=", 1)[1] in SIMULATORS:
                simulator = option.split("=", 1)[1]
            else:
                sys.exit(f"{path}:{number}: unknown option '{option}'")
        for seed in seeds.split(","):
            if not seed.isdigit():
                sys.exit(f"{path}:{number}: seed '{seed}' is not a number")
            tests.append(Test(name, build, file_list, top, int(seed), plusargs, random_module,
                              timeout, number, simulator))
    return tests


def parse_seeds(text):
    """Return the seeds of a list such as 4-20 or 4,7,9-12."""
    seeds = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            sys.exit(f"seed list '{text}' is not numbers and ranges")
        seeds += range(int(first), int(last or first) + 1)
    return seeds


def with_seeds(tests, seeds):
    """Run each test line once with each of the given seeds instead of its own, every line at
    one seed before the next seed, so that a sweep cut short covers the lines evenly."""
    lines = []
    taken = set()
    for test in tests:
        if test.line not in taken:
            taken.add(test.line)
            lines.append(test)
    return [Test(test.name, test.build, test.file_list, test.top, seed, test.plusargs,
                 test.random_module, test.timeout, test.line, test.simulator)
            for seed in seeds for test in lines]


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


def run_command(command, root, folder, log_path, timeout):
    """Run one command into its log; return the exit code, the reason it did not finish and
    the processor time (user plus system) of the command and its children, in seconds."""
    environment = dict(os.environ, TMPDIR=str(folder.resolve()))
    reason = None
    code = None
    processor = 0.0
    with open(log_path, "w") as log:
        try:
            process = subprocess.Popen(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=environment,
                                       start_new_session=True)
        except OSError as error:
            reason = f"could not start: {error}"
        else:
            # Stop the whole process group on time-out, since the simulator may have children
            expired = threading.Event()

            def stop():
                expired.set()
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

            timer = threading.Timer(timeout, stop)
            timer.start()
            try:
                # Reap the run here, not through Popen, to read its resource usage
                _, status, usage = os.wait4(process.pid, 0)
            finally:
                timer.cancel()
            process.returncode = os.waitstatus_to_exitcode(status)
            processor = usage.ru_utime + usage.ru_stime
            code = process.returncode
            if expired.is_set():
                reason = f"timed out after {timeout} s"
    return code, reason, processor


def build_folder(args, key):
    build, file_list, top = key
    return Path(args.build_dir) / "verilator" / f"{build}_{Path(file_list).stem}_{top}"


def verilator_build(key, args, root):
    """Build one Verilator model; return the reason it did not build (None when it did) and the
    processor time of the build."""
    folder = build_folder(args, key).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    build, file_list, top = key
    command = fill(args.verilator_build, build=build, files=file_list, top=top, dir=str(folder))
    (folder / "command.txt").write_text(shlex.join(command) + "\n")
    print(f"BUILD {build} {file_list} {top} with Verilator", flush=True)
    start = time.monotonic()
    code, reason, processor = run_command(command, root, folder, folder / "build.log",
                                          args.build_timeout)
    if reason is None and code != 0:
        reason = f"Verilator build ended with {code} ({folder / 'build.log'})"
    elif reason is None and not (folder / "sim").is_file():
        reason = f"Verilator build left no model ({folder / 'build.log'})"
    print(f"BUILT {build} {file_list} {top} in {time.monotonic() - start:.1f} s, "
          f"{processor:.1f} s processor" + (f": {reason}" if reason else ""), flush=True)
    return reason, processor


def cached(test):
    """Whether the simulator keeps the build of this run for later runs of the same build, file
    list and top; it keeps none of a run with a random start."""
    return test.simulator != "verilator" and not test.random_module


def run_one(test, args, root, builds, first_runs):
    folder = Path(args.build_dir) / test.run_name
    folder.mkdir(parents=True, exist_ok=True)
    log_path = folder / "sim.log"
    values = dict(build=test.build, files=test.file_list, top=test.top, seed=test.seed,
                  module=test.random_module or "",
                  cache=str((Path(args.build_dir) / "cache").resolve()))
    start = time.monotonic()
    if test.simulator == "verilator":
        # Wait for the shared model; its build was queued ahead of every test
        build_reason, _ = builds[test.shared_build].result()
        if build_reason:
            return test, build_reason, time.monotonic() - start, 0.0, log_path
        values["dir"] = str(build_folder(args, test.shared_build).resolve())
        values["run"] = str(folder.resolve())
        command = fill(args.verilator_run, **values)
        if test.random_module:
            command += fill(args.verilator_random_state, **values) + ["+mdn_ram_random"]
    else:
        command = fill(args.command, **values)
        if test.random_module:
            command += fill(args.random_state, **values) + ["+mdn_ram_random"]
    command += test.plusargs
    (folder / "command.txt").write_text(shlex.join(command) + "\n")

    # Let the first run of a shared build fill the cache before the others start
    first = first_runs.get(test.shared_build) if cached(test) else None
    if first is not None and first[0] is not test:
        first[1].wait()

    timeout = test.timeout or args.timeout
    code, reason, processor = run_command(command, root, folder, log_path, timeout)
    elapsed = time.monotonic() - start

    text = log_path.read_text(errors="replace")
    if reason is None:
        if code != 0:
            reason = f"exit code {code}"
        elif FAIL_TEXT.search(text):
            reason = "error in log"
        elif not PASS_LINE.search(text):
            reason = "no TEST PASSED line"
    return test, reason, elapsed, processor, log_path


def run_and_release(test, args, root, builds, first_runs):
    """Run one test, and if it is the first run of its build, release the runs that wait for
    it, whatever happened to it."""
    try:
        return run_one(test, args, root, builds, first_runs)
    finally:
        first = first_runs.get(test.shared_build)
        if first is not None and first[0] is test:
            first[1].set()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", default="dv/tests/manifest.txt")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--command", required=True,
                        help="simulator command with {build} {files} {top} {seed}, and {cache}, "
                             "a folder that every run shares")
    parser.add_argument("--random-state", required=True,
                        help="options for a random start of {module} with {seed}")
    parser.add_argument("--verilator-build", default="",
                        help="Verilator build command with {build} {files} {top} {dir}")
    parser.add_argument("--verilator-run", default="{dir}/sim",
                        help="Verilator model run with {dir} {seed} {run}")
    parser.add_argument("--verilator-random-state", default="",
                        help="Verilator run options for a random start")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per model build")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--seeds", default="",
                        help="seeds that replace the manifest's, such as 4-20 or 4,7,9-12")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    root = Path.cwd()
    tests = parse_manifest(args.manifest)
    if args.seeds:
        tests = with_seeds(tests, parse_seeds(args.seeds))
    if args.filter:
        pattern = re.compile(args.filter)
        tests = [test for test in tests if pattern.search(test.name) or pattern.search(test.run_name)]
    if not tests:
        print("no test matches")
        print("0 passed, 0 failed")
        return 1
    known = known_tests(args.known)

    # Start the models that most tests wait for first
    wanted = {}
    for test in tests:
        if test.simulator == "verilator":
            wanted[test.shared_build] = wanted.get(test.shared_build, 0) + 1
    shared = sorted(wanted, key=lambda key: (-wanted[key], key))
    if shared and not args.verilator_build:
        sys.exit("a test asks for Verilator, but no --verilator-build command was given")

    print(f"running {len(tests)} tests on {args.jobs} jobs, {len(shared)} Verilator builds",
          flush=True)
    passed = failed = known_failed = known_passed = 0
    total_processor = 0.0
    done = 0
    times = []
    lock = threading.Lock()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Queue the slow model builds first and their tests last, so that the builds overlap
        # the other tests and no worker waits on a build that has not started
        builds = {key: pool.submit(verilator_build, key, args, root) for key in shared}

        # Start the first cached run of each build next, so that its cache is ready for the
        # rest of that build's runs, which wait for it
        first_runs = {}
        for test in tests:
            if cached(test) and test.shared_build not in first_runs:
                first_runs[test.shared_build] = (test, threading.Event())
        leaders = [first for first, _ in first_runs.values()]
        ordered = (leaders
                   + [test for test in tests if test.simulator != "verilator"
                      and all(test is not leader for leader in leaders)]
                   + [test for test in tests if test.simulator == "verilator"])
        futures = [pool.submit(run_and_release, test, args, root, builds, first_runs)
                   for test in ordered]
        for future in concurrent.futures.as_completed(futures):
            test, reason, elapsed, processor, log_path = future.result()
            is_known = test.name in known or test.run_name in known
            with lock:
                done += 1
                total_processor += processor
                count = f"[{done}/{len(tests)}]"
                spent = f"{elapsed:.1f} s, {processor:.1f} s processor"
                if reason is None:
                    result = "pass"
                    if is_known:
                        known_passed += 1
                        print(f"PASS  {count} {test.run_name} ({spent}), listed as a known issue",
                              flush=True)
                    else:
                        passed += 1
                        print(f"PASS  {count} {test.run_name} ({spent})", flush=True)
                elif is_known:
                    result = "known"
                    known_failed += 1
                    print(f"KNOWN {count} {test.run_name}: {reason} ({spent}, {log_path})",
                          flush=True)
                else:
                    result = "fail"
                    failed += 1
                    print(f"FAIL  {count} {test.run_name}: {reason} ({spent}, {log_path})",
                          flush=True)
                times.append((test.run_name, test.build, test.line, processor, elapsed, result))

    # Add the model builds, which no single test owns, and keep their processor time too
    build_processor = sum(future.result()[1] for future in builds.values())
    if builds:
        with open(Path(args.build_dir) / "builds.tsv", "w") as table:
            table.write("build\tfile_list\ttop\tprocessor_s\tresult\n")
            for (build, file_list, top), future in builds.items():
                reason, processor = future.result()
                table.write(f"{build}\t{file_list}\t{top}\t{processor:.1f}\t"
                            f"{'fail' if reason else 'pass'}\n")

    # Keep each run's processor time beside the logs
    times_path = Path(args.build_dir) / "times.tsv"
    with open(times_path, "w") as table:
        table.write("run\tbuild\tline\tprocessor_s\twall_s\tresult\n")
        for run_name, build, line, processor, elapsed, result in sorted(
                times, key=lambda row: -row[3]):
            table.write(f"{run_name}\t{build}\t{line}\t{processor:.1f}\t{elapsed:.1f}\t"
                        f"{result}\n")

    if known_failed or known_passed:
        print(f"{known_failed + known_passed} known ({known_passed} of them passed)")
    print(f"processor time {(total_processor + build_processor) / 60:.1f} min "
          f"({total_processor / 60:.1f} in {len(tests)} runs, {build_processor / 60:.1f} in "
          f"{len(builds)} Verilator builds), per run in {times_path}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Verilator test runner"""

import argparse
import heapq
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

DESIGN_LISTS = {
    "large": ["rtl/szp_large.f", "rtl/szp_sva.f"],
    "small": ["rtl/szp_small.f", "rtl/szp_sva.f"],
    "unit": [],
}
STATUSES = ("expect-pass", "known-issue")
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 3600
TARGET_LATENCY = 20

# Every build carries assertions and line, branch and user coverage, so one
# binary serves make test, make coverage and the mutant runs, and the mutant
# builds find the unchanged objects in the compiler cache. The configuration
# file turns line coverage off outside the RTL.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-initial", "unique", "--x-assign", "unique",
    "--coverage-line", "--coverage-user", "dv/coverage.vlt",
]

# Split the generated C++ so that a build compiles on every core. With
# --build-jobs Verilator groups the files into one translation unit per job by
# default, which left the second core idle and let the compiler cache hit only
# on the whole unit. A unit testbench that a mutant row names compiles every
# file on its own, so that a mutant build finds each unchanged file in the
# cache. Every other testbench goes into a few groups, because each small file
# costs most of a second to load the precompiled header (the RAM macro view has
# over 300 of them).
SPLIT_FLAGS = ["--output-split", "20000", "--output-split-cfuncs", "20000"]
OUTPUT_GROUPS = {"large": 8, "small": 8, "unit": 4}
MUTANT_TABLE = Path("dv") / "mutants.tsv"

# C++ optimization by build group. -O2 took 1.7 to 2.2 times as long as -O1 to
# compile with coverage on, and ran a unit test only 1.27 times as fast.
OPT_LEVELS = {"large": "-O1", "small": "-O1", "unit": "-O1"}

# Unit testbenches whose tests together run for a few seconds compile at -O0,
# which halved the audit and configuration builds. Their runs took 8 to 20 times
# as long, so a testbench with longer runs (exposure took 40 times as long)
# stays at -O1. The simulator's own library stays at the common level, so that
# it is compiled once for every build.
QUICK_BUILDS = {
    ("tb_szp_audit", "dv/unit/audit/audit.f"),
    ("tb_szp_kill", "dv/unit/kill/kill_large.f"),
    ("tb_config", "dv/unit/config/config.f"),
    ("tb_config_tiny", "dv/unit/config/config.f"),
    ("tb_config_small", "dv/unit/config/config.f"),
    ("tb_config_large", "dv/unit/config/config.f"),
}

FAILURE_LINE = re.compile(r"ERROR|%Error|Assertion failed")
LATENCY_LINE = re.compile(r"LATENCY min=(\d+) max=(\d+)")


@dataclass
class Test:
    name: str
    build: str
    top: str
    filelist: str
    plusargs: list
    timeout: int
    status: str
    reason: str
    outcome: str = "not run"
    detail: str = ""
    check: str = ""
    seconds: float = 0.0
    cpu: float = 0.0
    latency: list = field(default_factory=list)

    @property
    def key(self):
        return (self.top, self.filelist, self.build)


def parse_list(path):
    """Read the test list: name build top filelist plusargs timeout status [reason]."""
    tests = []
    errors = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        where = f"{path}:{number}"
        if len(words) < 7:
            errors.append(f"{where}: expected at least 7 columns")
            continue
        name, build, top, filelist, plusargs, timeout, status = words[:7]
        reason = " ".join(words[7:])
        if build not in DESIGN_LISTS:
            errors.append(f"{where}: build must be one of {', '.join(DESIGN_LISTS)}")
        if status not in STATUSES:
            errors.append(f"{where}: status must be one of {', '.join(STATUSES)}")
        if status == "known-issue" and not reason:
            errors.append(f"{where}: a known-issue test needs a reason")
        if timeout != "-" and not timeout.isdigit():
            errors.append(f"{where}: timeout must be seconds or -")
        if any(test.name == name for test in tests):
            errors.append(f"{where}: duplicate test name {name}")
        tests.append(Test(
            name=name, build=build, top=top, filelist=filelist,
            plusargs=[] if plusargs == "-" else plusargs.split(","),
            timeout=DEFAULT_TIMEOUT if timeout == "-" else int(timeout),
            status=status, reason=reason))
    return tests, errors


BUILD_TIMES = {}


def build_label(key):
    top, filelist, build = key
    return f"{build}-{top}-{Path(filelist).with_suffix('').as_posix().replace('/', '_')}"


def default_seed(name):
    return zlib.crc32(name.encode()) % 1000000 + 1


def prune(obj, keep):
    """Delete the generated sources and objects of a finished build, keeping the named files."""
    for path in obj.iterdir():
        if path.name in keep:
            continue
        if path.is_dir():
            shutil.rmtree(path)
        else:
            path.unlink()


def kill_group(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_child(command, cwd, log, time_limit, stop_line=None):
    """Run a command into a log file and return (exit code, CPU seconds, stop line).

    The exit code is None when the time limit ends the run. With stop_line the
    run ends at the first output line that matches it, and that line is returned.
    """
    expired = []
    stopped = []
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, start_new_session=True,
                                   text=True, errors="replace")
        timer = threading.Timer(time_limit, lambda: (expired.append(True), kill_group(process)))
        timer.start()
        try:
            for line in process.stdout:
                handle.write(line)
                if stop_line and not stopped and stop_line.search(line):
                    stopped.append(line.strip())
                    handle.write("runner: stopped at the first failing check\n")
                    kill_group(process)
        finally:
            timer.cancel()
            process.stdout.close()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if expired and not stopped:
        return None, cpu, None
    return process.returncode, cpu, (stopped[0] if stopped else None)


def mutant_keys(root, tests):
    """Return the binaries whose tests a row of the mutant table names."""
    table = root / MUTANT_TABLE
    if not table.exists():
        return set()
    named = {line.split("\t")[8].strip() for line in table.read_text().splitlines()[1:]
             if line.count("\t") >= 8}
    return {test.key for test in tests if test.name in named}


def build_binary(key, root, build_dir, jobs, log_lock, keep_objects, per_file=False):
    """Verilate one (top, file list, build) and return the binary path or None."""
    top, filelist, build = key
    label = build_label(key)
    obj = build_dir / label
    obj.mkdir(parents=True, exist_ok=True)
    binary = obj / top
    binary.unlink(missing_ok=True)
    log = obj / "build.log"
    level = OPT_LEVELS[build]
    fast_level = "-O0" if build == "unit" and (top, filelist) in QUICK_BUILDS else level
    groups = 0 if per_file else OUTPUT_GROUPS[build]
    command = ["verilator", *VERILATOR_FLAGS, *SPLIT_FLAGS,
               "--output-groups", str(groups), "-MAKEFLAGS", f"OPT_FAST={fast_level}",
               "-MAKEFLAGS", f"OPT_GLOBAL={level}", "--build-jobs", str(jobs),
               "--top-module", top, "-Mdir", str(obj), "-o", top]
    for design_list in DESIGN_LISTS[build]:
        command += ["-f", design_list]
    command += ["-f", filelist]

    with log_lock:
        print(f"build: {label}", flush=True)
    start = time.monotonic()
    code, cpu, _ = run_child(command, root, log, BUILD_TIMEOUT)
    seconds = time.monotonic() - start
    BUILD_TIMES[label] = (seconds, cpu)
    if code != 0 or not binary.exists():
        if not keep_objects:
            prune(obj, {log.name})
        with log_lock:
            print(f"build: {label} FAILED ({code}) after {seconds:.0f} s, log {log}")
            print("".join(log.read_text(errors="replace").splitlines(True)[-20:]), flush=True)
        return None

    # Keep only the binary, because the compiler cache holds what a rebuild
    # needs and one testbench's objects fill hundreds of megabytes
    if not keep_objects:
        prune(obj, {top, log.name})
    with log_lock:
        print(f"build: {label} done in {seconds:.0f} s ({cpu:.0f} s of CPU)", flush=True)
    return binary


def judge(test, returncode, output):
    """Set the outcome from the exit code and the output lines."""
    lines = output.splitlines()
    for line in lines:
        match = LATENCY_LINE.search(line)
        if match:
            test.latency.append((int(match.group(1)), int(match.group(2))))
    failures = [line for line in lines if FAILURE_LINE.search(line)]
    test.check = failures[0].strip()[:160] if failures else ""
    own_lines = [line for line in lines if line.strip() and not line.startswith("- ")]
    pass_line = f"TEST PASSED {test.name}"
    off_target = [pair for pair in test.latency if pair != (TARGET_LATENCY, TARGET_LATENCY)]

    if returncode != 0 and not failures:
        test.outcome, test.detail = "failed", f"exit code {returncode}"
    elif failures:
        test.outcome, test.detail = "failed", failures[0].strip()[:160]
    elif not own_lines or own_lines[-1].strip() != pass_line:
        test.outcome, test.detail = "failed", f"no final '{pass_line}' line"
    elif off_target:
        low = min(pair[0] for pair in off_target)
        high = max(pair[1] for pair in off_target)
        test.outcome = "failed"
        test.detail = f"latency min={low} max={high}, target exactly {TARGET_LATENCY}"
    else:
        test.outcome, test.detail = "passed", ""


def keep_point(line):
    """Keep the RTL's line and branch points and every user and covergroup point."""
    if not line.startswith("C '"):
        return True
    fields = dict(part.split("\x02", 1) for part in line[3:].rsplit("'", 1)[0].split("\x01")
                  if "\x02" in part)
    kind = fields.get("t", "")
    if kind in ("user", "covergroup"):
        return True
    path = fields.get("f", "")
    return path.startswith("rtl/") and not path.startswith("rtl/sva/")


def trim_coverage(path):
    """Drop the testbench's and the simulator library's line and branch points."""
    if not path.exists():
        return
    lines = path.read_text(errors="replace").splitlines()
    path.write_text("".join(line + "\n" for line in lines if keep_point(line)))


def run_test(test, binary, root, build_dir, stop_early):
    """Run one test binary with its plusargs and a fixed seed."""
    run_dir = build_dir / "runs" / test.name
    run_dir.mkdir(parents=True, exist_ok=True)
    log = run_dir / "run.log"
    coverage_file = run_dir / "coverage.dat"
    coverage_file.unlink(missing_ok=True)
    seeds = [arg.split("=", 1)[1] for arg in test.plusargs if arg.startswith("+seed=")]
    seed = seeds[0] if seeds else str(default_seed(test.name))
    # Line-buffer the output of a run that stops at its first failing check,
    # because the simulator's printf output is otherwise flushed only in blocks
    prefix = ["stdbuf", "-oL"] if stop_early else []
    command = [*prefix, str(binary), f"+test={test.name}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", "+szp_ram_random_init",
               f"+verilator+coverage+file+{coverage_file}"]
    if not seeds:
        command.append(f"+seed={seed}")
    command += test.plusargs
    (run_dir / "command").write_text(" ".join(command) + "\n")

    start = time.monotonic()
    returncode, test.cpu, stop = run_child(command, root, log, test.timeout,
                                           FAILURE_LINE if stop_early else None)
    test.seconds = time.monotonic() - start
    trim_coverage(coverage_file)
    output = log.read_text(errors="replace")
    if stop:
        test.outcome, test.detail, test.check = "failed", stop[:160], stop[:160]
    elif returncode is None:
        test.outcome, test.detail = "timeout", f"no end within {test.timeout} s"
    else:
        judge(test, returncode, output)
    return output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=str(ROOT), help="source tree to build from")
    parser.add_argument("--list", help="test list (default ROOT/dv/tests.list)")
    parser.add_argument("--build-dir", default=None, help="default ROOT/build/tests")
    parser.add_argument("--only", action="append", default=[], help="run only this test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="compile jobs and parallel test runs")
    parser.add_argument("--results", help="write name, outcome, seconds and detail here")
    parser.add_argument("--keep-objects", action="store_true",
                        help="keep the generated sources and objects of each build")
    parser.add_argument("--stop-at-first-failure", action="store_true",
                        help="end each run at its first failing check (mutant runs)")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    test_list = Path(args.list).resolve() if args.list else root / "dv" / "tests.list"
    build_dir = Path(args.build_dir).resolve() if args.build_dir else root / "build" / "tests"

    # Read the list
    if not test_list.exists():
        print(f"tests: FAILED, no test list at {test_list}")
        return 1
    tests, errors = parse_list(test_list)
    for error in errors:
        print(f"tests: {error}")
    if errors:
        print("tests: FAILED, the test list has errors")
        return 1
    per_file = mutant_keys(root, tests)
    if args.only:
        unknown = sorted(set(args.only) - {test.name for test in tests})
        if unknown:
            print(f"tests: FAILED, not in the list: {', '.join(unknown)}")
            return 1
        tests = [test for test in tests if test.name in args.only]
    if not tests:
        print("tests: FAILED, the test list holds no test")
        return 1

    # Order the builds by their tests' time limits, longest first
    lock = threading.Lock()
    weight = {}
    for test in tests:
        weight[test.key] = weight.get(test.key, 0) + test.timeout
    keys = sorted(dict.fromkeys(test.key for test in tests), key=lambda key: -weight[key])
    top_keys = [key for key in keys if key[2] != "unit"]
    unit_keys = [key for key in keys if key[2] == "unit"]
    # Build at least two unit testbenches at a time. The unit builds take
    # three quarters of the build CPU time, and one at a time they form a chain
    # whose single-threaded steps (verilating, linking) leave a core to the
    # test runs alone.
    unit_builders = max(2, args.jobs // 2)
    binaries = {}
    total = len(tests)
    done = [0]

    def run_one(test):
        binary = binaries[test.key]
        output = ""
        if binary is None:
            test.outcome, test.detail = "build-error", "the binary did not build"
        elif not binary.exists():
            test.outcome, test.detail = "failed", f"missing binary {binary}"
        else:
            output = run_test(test, binary, root, build_dir, args.stop_at_first_failure)
        with lock:
            done[0] += 1
            note = f" ({test.detail})" if test.detail else ""
            print(f"[{done[0]}/{total}] {test.name} {test.outcome} in {test.seconds:.1f} s"
                  f"{note}", flush=True)
            if test.outcome != "passed" and output:
                tail = [line for line in output.splitlines() if line.strip()][-15:]
                for line in tail:
                    print(f"    {line}")

    # Build the top-level testbenches one at a time with every compile job,
    # because one of their files takes over 4 GB to compile, and the unit
    # testbenches beside them. Queue the tests of each binary as soon as it
    # links, the longest time limit first.
    ready = []
    waiting = threading.Condition()
    unbuilt = [len(keys)]

    def build_and_queue(key):
        try:
            jobs_each = args.jobs if key[2] != "unit" else max(1, args.jobs // unit_builders)
            binaries[key] = build_binary(key, root, build_dir, jobs_each, lock,
                                         args.keep_objects, key in per_file)
        finally:
            with waiting:
                binaries.setdefault(key, None)
                for index, test in enumerate(tests):
                    if test.key == key:
                        heapq.heappush(ready, (-test.timeout, index))
                unbuilt[0] -= 1
                waiting.notify_all()

    def run_queue():
        while True:
            with waiting:
                while not ready and unbuilt[0] > 0:
                    waiting.wait()
                if not ready:
                    return
                _, index = heapq.heappop(ready)
            run_one(tests[index])

    runners = [threading.Thread(target=run_queue) for _ in range(max(1, args.jobs))]
    for runner in runners:
        runner.start()
    with ThreadPoolExecutor(max_workers=1) as top_pool, \
            ThreadPoolExecutor(max_workers=unit_builders) as unit_pool:
        builds = [top_pool.submit(build_and_queue, key) for key in top_keys]
        builds += [unit_pool.submit(build_and_queue, key) for key in unit_keys]
        for build in builds:
            build.result()
    for runner in runners:
        runner.join()

    # Summarize
    print("\nsummary:")
    width = max(len(test.name) for test in tests)
    for test in tests:
        print(f"  {test.name:<{width}}  {test.status:<11}  {test.outcome:<11}  "
              f"{test.seconds:7.1f} s  {test.detail}")
    known = [test for test in tests if test.status == "known-issue"]
    for test in known:
        if test.outcome == "passed":
            print(f"known issue now passes: {test.name} ({test.reason})")
        else:
            print(f"known issue: {test.name} {test.outcome} ({test.reason})")

    figures = [pair for test in tests for pair in test.latency]
    if figures:
        print(f"latency: min={min(pair[0] for pair in figures)} "
              f"max={max(pair[1] for pair in figures)} over {len(figures)} reports, "
              f"target exactly {TARGET_LATENCY}")
    else:
        print("latency: no test reported a figure")

    # List the longest builds and runs
    print("\nbuild times (wall and CPU seconds), longest first:")
    for label, (seconds, cpu) in sorted(BUILD_TIMES.items(), key=lambda item: -item[1][1]):
        print(f"  {label:<48} {seconds:7.0f} {cpu:7.0f}")
    print(f"  {'total':<48} {sum(item[0] for item in BUILD_TIMES.values()):7.0f} "
          f"{sum(item[1] for item in BUILD_TIMES.values()):7.0f}")
    print("run times (wall and CPU seconds), longest first:")
    for test in sorted(tests, key=lambda test: -test.cpu)[:10]:
        print(f"  {test.name:<48} {test.seconds:7.0f} {test.cpu:7.0f}")
    print(f"  {'total of ' + str(total) + ' runs':<48} {sum(test.seconds for test in tests):7.0f} "
          f"{sum(test.cpu for test in tests):7.0f}")

    # Add each binary's runs to its build, the figure that a two-core run divides by two
    print("CPU seconds per binary (build, runs, both), largest first:")
    costs = {}
    for test in tests:
        label = build_label(test.key)
        build_cpu = BUILD_TIMES.get(label, (0.0, 0.0))[1]
        count, runs = costs.get(label, (0, 0.0, 0.0))[:2]
        costs[label] = (count + 1, runs + test.cpu, build_cpu)
    for label, (count, runs, build_cpu) in sorted(costs.items(),
                                                  key=lambda item: -(item[1][1] + item[1][2])):
        print(f"  {label:<48} {build_cpu:7.0f} {runs:7.0f} {build_cpu + runs:7.0f}  {count} test{'s' if count > 1 else ''}")
    build_total = sum(item[2] for item in costs.values())
    run_total = sum(item[1] for item in costs.values())
    print(f"  {'total':<48} {build_total:7.0f} {run_total:7.0f} {build_total + run_total:7.0f}")

    if args.results:
        with open(args.results, "w") as handle:
            for test in tests:
                handle.write(f"{test.name}\t{test.outcome}\t{test.seconds:.1f}\t{test.cpu:.1f}\t"
                             f"{test.detail}\t{test.check}\n")
        with open(Path(args.results).with_suffix(".builds.tsv"), "w") as handle:
            for label, (seconds, cpu) in BUILD_TIMES.items():
                handle.write(f"{label}\t{seconds:.1f}\t{cpu:.1f}\n")

    passed = sum(test.outcome == "passed" for test in tests)
    print(f"{passed} passed, {total - passed} failed")
    blocking = [test for test in tests if test.status == "expect-pass" and test.outcome != "passed"]
    if blocking:
        print(f"tests: FAILED, {len(blocking)} expected to pass did not: "
              f"{', '.join(test.name for test in blocking)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

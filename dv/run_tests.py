#!/usr/bin/env python3
"""Build and run the Verilator tests listed in dv/tests.txt."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
BUILDS_FILE = REPO / "dv" / "builds.txt"
TESTS_FILE = REPO / "dv" / "tests.txt"
KNOWN_FAILURES_FILE = REPO / "dv" / "known_failures.txt"

DEFAULT_SEED = 1
TAIL_LINES = 30

# Verilator puts the simulation time in front of assertion messages
FAILURE_LINE = re.compile(r"^(\[\d+\] )?(TEST FAILED|%Error|%Fatal)")

# Every build gets a random initial state, so tests catch state that is
# never reset. The runtime half of this is in run_test.
VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wno-fatal",
    "--quiet",
    "--timescale",
    "1ns/1ps",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    # Large functions cost the C++ compiler far more than many small ones
    "--output-split-cfuncs",
    "1000",
    "--output-groups",
    "32",
    str(REPO / "dv" / "sim.vlt"),
]


@dataclass
class Build:
    name: str
    top: str
    sources: list
    flags: list

    def binary(self, build_dir):
        return build_dir / self.name / f"V{self.top}"


@dataclass
class Test:
    name: str
    build: str
    timeout: int
    plusargs: list = field(default_factory=list)


class ListError(Exception):
    pass


def cores():
    """Cores this process may run on, which is what nproc counts under taskset."""
    return len(os.sched_getaffinity(0)) or 1


def list_lines(path):
    """Yield (line number, fields) for each line that is not blank or a comment."""
    if not path.is_file():
        raise ListError(f"{path.relative_to(REPO)} not found")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            yield number, line.split()


def read_builds():
    builds = {}
    for number, fields in list_lines(BUILDS_FILE):
        where = f"dv/builds.txt:{number}"
        if len(fields) < 3:
            raise ListError(f"{where}: expected name, top module and file lists")
        name, top, lists = fields[0], fields[1], fields[2]
        if name in builds:
            raise ListError(f"{where}: build {name} listed twice")
        sources = []
        for entry in lists.split(","):
            path = REPO / entry
            if not path.is_file():
                raise ListError(f"{where}: {entry} not found")
            sources += ["-F", str(path)] if entry.endswith(".f") else [str(path)]
        builds[name] = Build(name, top, sources, fields[3:])
    return builds


def read_tests(builds, path=TESTS_FILE):
    tests = {}
    for number, fields in list_lines(path):
        where = f"{path.relative_to(REPO)}:{number}"
        if len(fields) < 3:
            raise ListError(f"{where}: expected name, build and timeout")
        name, build, timeout = fields[0], fields[1], fields[2]
        if name in tests:
            raise ListError(f"{where}: test {name} listed twice")
        if build not in builds:
            raise ListError(f"{where}: unknown build {build}")
        if not timeout.isdigit() or int(timeout) == 0:
            raise ListError(f"{where}: timeout must be a positive number of seconds")
        tests[name] = Test(name, build, int(timeout), fields[3:])
    return tests


def read_known_failures(tests):
    known = {}
    for number, fields in list_lines(KNOWN_FAILURES_FILE):
        where = f"dv/known_failures.txt:{number}"
        if fields[0] not in tests:
            raise ListError(f"{where}: unknown test {fields[0]}")
        if len(fields) < 2:
            raise ListError(f"{where}: {fields[0]} has no reason")
        known[fields[0]] = " ".join(fields[1:])
    return known


def tail(text, count=TAIL_LINES):
    return "\n".join(text.splitlines()[-count:])


def run_logged(command, log_path, timeout=None, env=None, cwd=REPO):
    """Run command in its own process group, writing its output to log_path.

    Return (exit status or None on time-out, output, processor seconds). The
    processor time is that of the command and every child it waited for.
    """
    timed_out = threading.Event()

    def kill(process):
        if process.returncode is None:
            timed_out.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

    with open(log_path, "w") as log:
        log.write("$ " + shlex.join(str(part) for part in command) + "\n")
        log.flush()
        process = subprocess.Popen(
            [str(part) for part in command],
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            cwd=cwd,
            env=env,
            start_new_session=True,
        )
        timer = threading.Timer(timeout, kill, [process]) if timeout else None
        if timer:
            timer.start()
        _, wait_status, usage = os.wait4(process.pid, 0)
        if timer:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(wait_status)
    status = None if timed_out.is_set() else process.returncode
    processor = usage.ru_utime + usage.ru_stime
    return status, Path(log_path).read_text(errors="replace"), processor


def verilator_env(cache=None):
    """Build environment, with ccache in the folder cache or with no compiler cache."""
    env = dict(os.environ)
    env["OBJCACHE"] = ""
    if cache:
        env.pop("CCACHE_DISABLE", None)
        env.update(ccache_env(cache))
        env["OBJCACHE"] = "ccache"
    return env


def ccache_env(cache):
    # Every mutant compiles in a folder of its own, so paths below the cache's
    # parent are hashed relative to the compiler's folder. The precompiled
    # header and the freshly written headers need the sloppiness.
    return {
        "CCACHE_DIR": str(cache),
        "CCACHE_BASEDIR": str(Path(cache).parent),
        "CCACHE_NOHASHDIR": "1",
        "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
        "CCACHE_MAXSIZE": "20G",
        "CCACHE_TEMPDIR": str(Path(cache) / "tmp"),
    }


def is_block(build):
    return any(source.endswith("cmb_top.f") for source in build.sources)


# Line coverage gives a point for every branch of an if or case as well.
# Counting slows a simulation down, so the time limits are stretched.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_TIMEOUT_SCALE = 3


def build_one(build, build_dir, jobs, coverage=False, cache=None):
    out = build_dir / build.name
    out.mkdir(parents=True, exist_ok=True)
    # Unit builds give way to the block build, which sets the length of the run
    command = (
        ([] if is_block(build) else ["nice", "-n", "10"])
        + ["verilator"]
        + VERILATOR_FLAGS
        + (COVERAGE_FLAGS if coverage else [])
        + ["-j", str(jobs), "--top-module", build.top, "-Mdir", out]
        + build.sources
        + build.flags
    )
    status, output, processor = run_logged(command, out / "build.log", env=verilator_env(cache))
    if status == 0 and not build.binary(build_dir).is_file():
        return False, output + "\nbuild produced no binary", processor
    return status == 0, output, processor


def judge(status, output):
    """Return None if the test passed, or the reason it failed."""
    if status is None:
        return "timed out"
    lines = [line.strip() for line in output.splitlines()]
    for line in lines:
        if FAILURE_LINE.match(line):
            return line
    if status != 0:
        return f"exit status {status}"
    if not any(line == "TEST PASSED" or line.startswith("TEST PASSED ") for line in lines):
        return "no TEST PASSED line"
    return None


def coverage_file(build_dir, test):
    return build_dir / "coverage" / f"{test.name}.dat"


def run_test(test, build, build_dir, seed_override, coverage=False):
    seed = DEFAULT_SEED
    plusargs = []
    for plusarg in test.plusargs:
        if plusarg.startswith("+seed="):
            seed = int(plusarg.split("=", 1)[1])
        else:
            plusargs.append(plusarg)
    if seed_override is not None:
        seed = seed_override
    command = [
        build.binary(build_dir),
        f"+seed={seed}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
    ] + plusargs
    if coverage:
        data = coverage_file(build_dir, test)
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")
    log_dir = build_dir / "logs"
    started = time.monotonic()
    timeout = test.timeout * (COVERAGE_TIMEOUT_SCALE if coverage else 1)
    status, output, processor = run_logged(command, log_dir / f"{test.name}.log", timeout)
    reason = judge(status, output)
    if reason is None and coverage and not data.is_file():
        reason = f"no coverage data in {data.name}"
    return reason, output, seed, time.monotonic() - started, processor


def select_tests(tests, patterns):
    if not patterns:
        return list(tests.values())
    return [
        test
        for test in tests.values()
        if any(fnmatch.fnmatchcase(test.name, pattern) for pattern in patterns)
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", metavar="TEST", help="test names or shell patterns")
    parser.add_argument("-j", "--jobs", type=int, default=cores())
    parser.add_argument("--seed", type=int, help="seed for every selected test")
    parser.add_argument("--list", action="store_true", help="list the selected tests and exit")
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "sim")
    parser.add_argument("--tests-file", type=Path, default=TESTS_FILE, help="test list")
    parser.add_argument(
        "--coverage",
        action="store_true",
        help="build with line and user coverage and keep one data file a test",
    )
    args = parser.parse_args()
    jobs = max(1, args.jobs)
    build_dir = args.build_dir if args.build_dir.is_absolute() else REPO / args.build_dir

    try:
        builds = read_builds()
        tests_file = args.tests_file if args.tests_file.is_absolute() else REPO / args.tests_file
        tests = read_tests(builds, tests_file)
        # Known failures may name tests of the main list as well
        known = read_known_failures({**read_tests(builds), **tests})
    except ListError as error:
        print(f"error: {error}")
        print("0 passed, 0 failed")
        return 2

    selected = select_tests(tests, args.patterns)
    if args.list:
        for test in selected:
            print(f"{test.name}  {test.build}  {test.timeout}  {' '.join(test.plusargs)}".rstrip())
        return 0
    if not selected:
        print("error: no test selected")
        print("0 passed, 0 failed")
        return 1

    # Builds of the whole block start first and share the cores between
    # them, because they take far longer than any unit build. The tests of a
    # build start as soon as it is done, so a long unit test does not wait
    # for the whole block.
    needed = sorted({test.build for test in selected}, key=lambda name: (not is_block(builds[name]), name))
    (build_dir / "logs").mkdir(parents=True, exist_ok=True)
    if args.coverage:
        (build_dir / "coverage").mkdir(parents=True, exist_ok=True)
    parallel_builds = min(jobs, len(needed))
    block_builds = sum(1 for name in needed if is_block(builds[name]))
    block_jobs = max(1, jobs // max(1, block_builds))
    small_jobs = max(1, jobs // parallel_builds)
    print_lock = threading.Lock()
    counts = {"passed": 0, "failed": 0, "known": 0, "built": 0}
    processor = {"builds": 0.0, "tests": 0.0}

    # One line a test, which the mutant runner takes as its clean-RTL
    # baseline, and one a build, both with wall and processor seconds
    results_path = build_dir / "results.tsv"
    results_path.unlink(missing_ok=True)
    builds_path = build_dir / "builds.tsv"
    builds_path.unlink(missing_ok=True)

    def report(test, reason, output, seed, seconds, test_processor):
        timing = f"seed {seed}, {seconds:.1f} s"
        with print_lock:
            processor["tests"] += test_processor
            with results_path.open("a") as results:
                verdict = "passed" if reason is None else "failed"
                results.write(f"{test.name}\t{verdict}\t{seconds:.1f}\t{test_processor:.1f}\n")
            if reason is None:
                counts["passed"] += 1
                if test.name in known:
                    print(f"UNEXPECTED-PASS {test.name} ({timing}): listed as {known[test.name]}")
                else:
                    print(f"PASS {test.name} ({timing})")
                for line in output.splitlines():
                    if line.startswith("RESULT "):
                        print(f"  {line[len('RESULT '):]}")
            elif test.name in known:
                counts["known"] += 1
                print(f"KNOWN-FAIL {test.name}: {known[test.name]}")
            else:
                counts["failed"] += 1
                print(f"FAIL {test.name} ({timing}): {reason}")
                print(f"  log {build_dir / 'logs' / (test.name + '.log')}, last {TAIL_LINES} lines:")
                print(tail(output))
            sys.stdout.flush()

    def do_test(test):
        reason, output, seed, seconds, test_processor = run_test(
            test, builds[test.build], build_dir, args.seed, args.coverage
        )
        report(test, reason, output, seed, seconds, test_processor)

    with concurrent.futures.ThreadPoolExecutor(jobs) as test_pool:
        test_runs = []

        def do_build(name):
            started = time.monotonic()
            ok, output, build_processor = build_one(
                builds[name],
                build_dir,
                block_jobs if is_block(builds[name]) else small_jobs,
                args.coverage,
            )
            seconds = time.monotonic() - started
            with print_lock:
                processor["builds"] += build_processor
                with builds_path.open("a") as listing:
                    listing.write(f"{name}\t{'built' if ok else 'failed'}\t{seconds:.1f}\t{build_processor:.1f}\n")
                if ok:
                    counts["built"] += 1
                    print(f"BUILT {name} ({seconds:.0f} s, processor {build_processor:.0f} s)", flush=True)
                else:
                    print(f"BUILD FAILED {name}, log in {build_dir / name / 'build.log'}")
                    print(tail(output), flush=True)
                    for test in selected:
                        if test.build == name:
                            counts["failed"] += 1
                            print(f"FAIL {test.name}: build {name} failed", flush=True)
            # Longest time limit first, so the longest tests do not start last
            if ok:
                ready = sorted((test for test in selected if test.build == name), key=lambda test: -test.timeout)
                test_runs.extend(test_pool.submit(do_test, test) for test in ready)

        with concurrent.futures.ThreadPoolExecutor(parallel_builds) as build_pool:
            list(build_pool.map(do_build, needed))
        for run in test_runs:
            run.result()

    passed = counts["passed"]
    failed = counts["failed"]
    known_failed = counts["known"]
    print(f"processor time: builds {processor['builds']:.0f} s, tests {processor['tests']:.0f} s")
    if known_failed:
        print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    ran = passed + failed + known_failed > 0
    return 0 if failed == 0 and counts["built"] == len(needed) and ran else 1


if __name__ == "__main__":
    sys.exit(main())

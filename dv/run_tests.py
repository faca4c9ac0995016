#!/usr/bin/env python3
"""Build and run the Verilator tests listed in dv/tests.txt."""

import argparse
import fnmatch
import math
import os
import re
import shlex
import shutil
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
COSTS_FILE = REPO / "dv" / "costs.txt"
CACHE_DIR = REPO / "build" / "ccache"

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
    # The runtime library at -O2 rather than -Os, because every assertion
    # evaluation calls into it. The top-level tests ran about 7% faster.
    "-MAKEFLAGS",
    "OPT_GLOBAL=-O2",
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


def run_logged(command, log_path, timeout=None, env=None, cwd=REPO, niceness=0):
    """Run command in its own process group, writing its output to log_path.

    Return (exit status or None on time-out, output, processor seconds). The
    processor time is that of the command and every child it waited for.
    """
    # Each command runs in a session of its own, which the kernel's autogroup
    # scheduling weighs as one task against the other sessions, so a nice
    # value alone would only rank the command against its own children. The
    # session's autogroup is lowered too, by the command's own shell, because
    # a preexec_fn is not safe in this threaded runner.
    if niceness:
        command = [
            "sh",
            "-c",
            'echo "$0" 2> /dev/null > /proc/self/autogroup; exec nice -n "$0" "$@"',
            str(niceness),
            *command,
        ]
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
    command = (
        ["verilator"]
        + VERILATOR_FLAGS
        + (COVERAGE_FLAGS if coverage else [])
        + ["-j", str(jobs), "--top-module", build.top, "-Mdir", out]
        + build.sources
        + build.flags
    )
    # Unit builds give way to the block build, which sets the length of the run
    status, output, processor = run_logged(
        command, out / "build.log", env=verilator_env(cache), niceness=0 if is_block(build) else 10
    )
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


def read_costs(path=COSTS_FILE):
    """Processor seconds by (kind, name), kind being build or test."""
    costs = {}
    if not path.is_file():
        return costs
    for number, fields in list_lines(path):
        where = f"{path.relative_to(REPO)}:{number}"
        if len(fields) != 3 or fields[0] not in ("build", "test"):
            raise ListError(f"{where}: expected build or test, name and seconds")
        try:
            costs[fields[0], fields[1]] = float(fields[2])
        except ValueError:
            raise ListError(f"{where}: {fields[2]} is not a number of seconds") from None
    return costs


def write_costs(run_dir, builds, tests, path=COSTS_FILE):
    """Take the processor seconds of a run into the table, keeping the rest."""
    costs = read_costs(path)
    for kind, listing in (("build", "builds.tsv"), ("test", "results.tsv")):
        if not (run_dir / listing).is_file():
            raise ListError(f"{listing} not found in {run_dir}")
        for line in (run_dir / listing).read_text().splitlines():
            fields = line.split("\t")
            costs[kind, fields[0]] = float(fields[3])
    lines = [
        "# Processor seconds of each build and test in make test COVERAGE=1, written",
        "# from its results by python3 dv/run_tests.py --write-costs build/sim.",
        "# The longest work starts first, and what is missing here counts as long.",
    ]
    width = max(len(name) for name in [*builds, *tests])
    for kind, names in (("build", builds), ("test", tests)):
        lines.append("")
        lines += [f"{kind:5}  {name:{width}}  {costs[kind, name]:.0f}" for name in names if (kind, name) in costs]
    path.write_text("\n".join(lines) + "\n")


def cache_counts(cache):
    """Hits and compilations so far in the compiler cache."""
    result = subprocess.run(
        ["ccache", "--print-stats"], env=verilator_env(cache), capture_output=True, text=True, check=False
    )
    counters = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    hits = sum(int(counters.get(name, 0)) for name in ("direct_cache_hit", "preprocessed_cache_hit"))
    return hits, hits + int(counters.get("cache_miss", 0))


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
    parser.add_argument("--cache", type=Path, default=CACHE_DIR, help="ccache folder for the builds")
    parser.add_argument("--no-cache", action="store_true", help="compile without ccache")
    parser.add_argument(
        "--write-costs",
        type=Path,
        metavar="BUILD_DIR",
        help=f"write {COSTS_FILE.relative_to(REPO)} from the results of a run in BUILD_DIR and exit",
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
        costs = read_costs()
    except ListError as error:
        print(f"error: {error}")
        print("0 passed, 0 failed")
        return 2

    if args.write_costs:
        run_dir = args.write_costs if args.write_costs.is_absolute() else REPO / args.write_costs
        try:
            write_costs(run_dir, builds, read_tests(builds))
        except ListError as error:
            print(f"error: {error}")
            return 2
        print(f"wrote {COSTS_FILE.relative_to(REPO)}")
        return 0

    selected = select_tests(tests, args.patterns)
    if args.list:
        for test in selected:
            print(f"{test.name}  {test.build}  {test.timeout}  {' '.join(test.plusargs)}".rstrip())
        return 0
    if not selected:
        print("error: no test selected")
        print("0 passed, 0 failed")
        return 1

    cache = None
    if not args.no_cache:
        if shutil.which("ccache"):
            cache = args.cache if args.cache.is_absolute() else REPO / args.cache
            (cache / "tmp").mkdir(parents=True, exist_ok=True)
        else:
            print("ccache is not on PATH, so every build compiles in full")
    cache_before = cache_counts(cache) if cache else None

    needed = [name for name in builds if any(test.build == name for test in selected)]
    (build_dir / "logs").mkdir(parents=True, exist_ok=True)
    if args.coverage:
        (build_dir / "coverage").mkdir(parents=True, exist_ok=True)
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
        return True

    def do_build(name):
        # A build of the whole block, or the only build, may use every core.
        # The others keep to one and give way to the tests.
        build_jobs = jobs if is_block(builds[name]) or len(needed) == 1 else 1
        started = time.monotonic()
        ok, output, build_processor = build_one(builds[name], build_dir, build_jobs, args.coverage, cache)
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
        return ok

    # List scheduling on the cores. Each step takes one core, and the ready
    # step that heads the longest remaining chain goes first: a build counts
    # its own cost and that of its longest test. The longest tests therefore
    # start early and the run ends on short ones, and the unit builds fill
    # the cores while the block builds.
    def cost(kind, name):
        return costs.get((kind, name), math.inf)

    order = {name: index for index, name in enumerate([*needed, *(test.name for test in selected)])}
    tests_of = {name: [test for test in selected if test.build == name] for name in needed}
    chain = {
        name: cost("build", name) + max(cost("test", test.name) for test in tests_of[name]) for name in needed
    }
    ready = [("build", name, chain[name]) for name in needed]
    state = {"builds_left": len(needed)}
    errors = []
    changed = threading.Condition()

    def worker():
        while True:
            with changed:
                while not ready and state["builds_left"]:
                    changed.wait()
                if not ready:
                    changed.notify_all()
                    return
                step = min(ready, key=lambda item: (-item[2], order[item[1]]))
                ready.remove(step)
            kind, name, _ = step
            ok = False
            try:
                ok = do_build(name) if kind == "build" else do_test(tests[name])
            except Exception as error:
                errors.append(error)
                raise
            finally:
                with changed:
                    if kind == "build":
                        state["builds_left"] -= 1
                        if ok:
                            ready.extend(("test", test.name, cost("test", test.name)) for test in tests_of[name])
                    changed.notify_all()

    workers = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    if errors:
        raise errors[0]

    passed = counts["passed"]
    failed = counts["failed"]
    known_failed = counts["known"]
    print(f"processor time: builds {processor['builds']:.0f} s, tests {processor['tests']:.0f} s")
    if cache:
        hits, compilations = (after - before for after, before in zip(cache_counts(cache), cache_before))
        print(f"compiler cache: {hits} of {compilations} compilations were hits")
    if known_failed:
        print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    ran = passed + failed + known_failed > 0
    return 0 if failed == 0 and counts["built"] == len(needed) and ran else 1


if __name__ == "__main__":
    sys.exit(main())

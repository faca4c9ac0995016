#!/usr/bin/env python3
"""Run the mutants of dv/mutants/mutants.tsv, each on its own copy of rtl/."""

import argparse
import concurrent.futures
import dataclasses
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
RTL = REPO / "rtl"
sys.path.insert(0, str(REPO / "dv"))

import run_tests  # noqa: E402

TABLE_FILE = HERE / "mutants.tsv"
WAIVERS_FILE = HERE / "waivers.txt"
KNOWN_FILE = HERE / "known_survivors.txt"
PROOFS_FILE = HERE / "proofs.txt"
BENCHES_FILE = HERE / "benches.txt"
MAX_WAIVERS = 2
PROOF_TIMEOUT = 600
# Proofs take a second to a minute, and are ordered as if they took a minute
PROOF_ESTIMATE = 60.0
PROOF_TOOLS = {".sby": "sby", ".ys": "yosys"}
COLUMNS = ("id", "file", "line", "class", "old", "new", "test")


@dataclasses.dataclass
class Mutant:
    id: str
    file: str
    line: int
    kind: str
    old: str
    new: str
    test: str


@dataclasses.dataclass
class Outcome:
    verdict: str
    detail: str = ""
    build_seconds: float = 0.0
    test_seconds: float = 0.0
    proof_seconds: float = 0.0
    processor: float = 0.0


class TableError(Exception):
    pass


def read_table(path):
    mutants = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        where = f"{path.name}:{number}"
        if len(fields) != len(COLUMNS):
            raise TableError(f"{where}: expected {len(COLUMNS)} tab-separated columns")
        mutant_id, file, line, kind, old, new, test = fields
        if mutant_id in mutants:
            raise TableError(f"{where}: {mutant_id} listed twice")
        if not line.isdigit() or int(line) == 0:
            raise TableError(f"{where}: bad line number {line}")
        if kind not in ("control", "data"):
            raise TableError(f"{where}: class must be control or data")
        if not file.startswith("rtl/") or old == new:
            raise TableError(f"{where}: a mutant changes one line of a file under rtl/")
        mutants[mutant_id] = Mutant(mutant_id, file, int(line), kind, old, new, test)
    return mutants


def read_reasons(path, mutants):
    """Lines of "id reason" naming rows of the table, as a dictionary."""
    reasons = {}
    if not path.is_file():
        return reasons
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        where = f"{path.name}:{number}"
        if fields[0] not in mutants:
            raise TableError(f"{where}: unknown mutant {fields[0]}")
        if len(fields) < 2:
            raise TableError(f"{where}: {fields[0]} has no reason")
        reasons[fields[0]] = fields[1]
    return reasons


def read_waivers(path, mutants):
    waivers = read_reasons(path, mutants)
    if len(waivers) > MAX_WAIVERS:
        raise TableError(f"{path.name}: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    return waivers


def read_proofs(path, mutants):
    """Lines of "id proof" naming rows of the table and proof files under the repository."""
    proofs = {}
    for mutant_id, text in read_reasons(path, mutants).items():
        where = f"{path.name}: {mutant_id}"
        proof = REPO / text.strip()
        if len(text.split()) != 1 or proof.suffix not in PROOF_TOOLS:
            raise TableError(f"{where}: the proof must be one .sby or .ys file")
        if not proof.is_file():
            raise TableError(f"{where}: {text.strip()} not found")
        proofs[mutant_id] = proof
    return proofs


def read_benches(path, mutants, builds):
    """Lines of "build-or-id flags" as {key: extra Verilator flags}."""
    benches = {}
    if not path.is_file():
        return benches
    for number, fields in run_tests.list_lines(path):
        where = f"{path.name}:{number}"
        if fields[0] not in builds and fields[0] not in mutants:
            raise TableError(f"{where}: {fields[0]} is neither a build nor a mutant")
        if len(fields) < 2 or fields[0] in benches:
            raise TableError(f"{where}: expected one line a key with its flags")
        benches[fields[0]] = fields[1:]
    return benches


def bench_for(mutant, test, builds, benches):
    """The build that a mutant is compiled in, the test's own unless benches.txt narrows it."""
    build = builds[test.build]
    flags = benches.get(mutant.id, benches.get(test.build))
    if flags is None:
        return build
    # Named by its flags, so mutants on the same bench share one baseline
    suffix = "".join(character if character.isalnum() else "_" for character in "".join(flags))
    return dataclasses.replace(build, name=f"{build.name}_{suffix}", flags=build.flags + flags)


def cache_counters(cache):
    """ccache's counters for the folder cache, as {name: count}."""
    result = subprocess.run(["ccache", "--print-stats"], env=run_tests.verilator_env(cache),
                            capture_output=True, text=True, check=False)
    counters = {}
    for line in result.stdout.splitlines():
        name, _, value = line.partition("\t")
        if value.strip().isdigit():
            counters[name] = int(value)
    return counters


def cache_hits(before, after):
    """Hits and compilations between two readings of the counters."""
    def count(*names):
        return sum(after.get(name, 0) - before.get(name, 0) for name in names)

    hits = count("direct_cache_hit", "preprocessed_cache_hit")
    misses = count("cache_miss")
    without_header = count("could_not_use_precompiled_header")
    return f"{hits} hits of {hits + misses} compilations, {without_header} refused for the precompiled header"


def read_seconds(path):
    """{first field: seconds of the third} from a results, builds or rows file."""
    seconds = {}
    if path and path.is_file():
        for text in path.read_text().splitlines():
            fields = text.split("\t")
            try:
                seconds[fields[0]] = float(fields[2])
            except (IndexError, ValueError):
                pass
    return seconds


def relocate(path, rtl_copy):
    path = Path(os.path.normpath(path))
    return rtl_copy / path.relative_to(RTL) if path.is_relative_to(RTL) else path


def rewrite_filelist(path, base, rtl_copy, out_dir):
    """Write a copy of a file list with absolute paths, files under rtl/ taken from rtl_copy.

    Testbench file lists can reach rtl/ by relative paths, so every list is
    rewritten, not only those under rtl/.
    """
    out_dir.mkdir(parents=True, exist_ok=True)
    target = out_dir / f"{len(list(out_dir.iterdir()))}_{path.name}"
    tokens = []
    for text in path.read_text().splitlines():
        tokens += text.split("//", 1)[0].split()
    entries = []
    while tokens:
        token = tokens.pop(0)
        if token.startswith("+incdir+"):
            folders = [str(relocate(base / name, rtl_copy)) for name in token[8:].split("+") if name]
            entries.append("+incdir+" + "+".join(folders))
        elif token in ("-F", "-f") and tokens:
            nested = Path(os.path.normpath(base / tokens.pop(0)))
            nested_base = nested.parent if token == "-F" else REPO
            entries.append(f"-f {rewrite_filelist(nested, nested_base, rtl_copy, out_dir)}")
        elif token in ("-v", "-y") and tokens:
            entries.append(f"{token} {relocate(base / tokens.pop(0), rtl_copy)}")
        elif token.startswith(("+", "-")):
            entries.append(token)
        else:
            entries.append(str(relocate(base / token, rtl_copy)))
    target.write_text("\n".join(entries) + "\n")
    return target


def on_copy(build, rtl_copy, out_dir):
    """The same build with every file under rtl/ taken from rtl_copy."""
    sources = []
    parts = list(build.sources)
    while parts:
        part = parts.pop(0)
        if part == "-F" and parts:
            listing = Path(parts.pop(0))
            sources += ["-f", str(rewrite_filelist(listing, listing.parent, rtl_copy, out_dir))]
        else:
            sources.append(str(relocate(Path(part), rtl_copy)) if Path(part).is_absolute() else part)
    return dataclasses.replace(build, sources=sources)


def sources_read(build, build_dir):
    """Files that Verilator read for a build, from its dependency list."""
    listing = build_dir / build.name / f"V{build.top}__verFiles.dat"
    if not listing.is_file():
        return set()
    files = set()
    for text in listing.read_text().splitlines():
        if text.startswith("S ") and text.endswith('"'):
            files.add(text.rsplit('"', 2)[1])
    return files


def build_and_run(test, build, build_dir, jobs, cache, on_built=None):
    """Return (verdict, detail, build seconds, test seconds, processor seconds) for one test build."""
    (build_dir / "logs").mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    built, output, build_processor = run_tests.build_one(build, build_dir, jobs, cache=cache)
    build_seconds = time.monotonic() - started
    if on_built:
        on_built()
    if not built:
        lines = [line for line in output.splitlines() if line.startswith("%Error")]
        return "build-error", (lines or ["see build.log"])[0], build_seconds, 0.0, build_processor
    reason, _, _, test_seconds, test_processor = run_tests.run_test(test, build, build_dir, None)
    processor = build_processor + test_processor
    if reason is None:
        return "passed", "", build_seconds, test_seconds, processor
    if reason == "timed out":
        return "timeout", f"no result within {test.timeout} s", build_seconds, test_seconds, processor
    return "failed", reason, build_seconds, test_seconds, processor


def run_baseline(build, names, tests, build_dir, jobs, cache):
    """Build once on the clean RTL and return ({test: (verdict, detail)}, processor seconds)."""
    build_dir = build_dir / "baseline"
    (build_dir / "logs").mkdir(parents=True, exist_ok=True)
    built, output, processor = run_tests.build_one(build, build_dir, jobs, cache=cache)
    if not built:
        failed = ("build-error", f"see {build_dir / build.name / 'build.log'}")
        return {name: failed for name in names}, processor
    results = {}
    for name in names:
        reason, _, _, _, test_processor = run_tests.run_test(tests[name], build, build_dir, None)
        processor += test_processor
        results[name] = ("passed", "") if reason is None else ("failed", reason)
    return results, processor


def git(*arguments):
    result = subprocess.run(["git", "-C", str(REPO), *arguments], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def traced_line(mutant):
    """The row's line carried through the edits of its file since the row was drawn.

    Returns None when git cannot tell or an edit touched the line itself.
    """
    added = git("log", "--format=%H", "--reverse", "-S", f"{mutant.id}\t{mutant.file}\t",
                "--", str(TABLE_FILE.relative_to(REPO)))
    if not added:
        return None
    diff = git("diff", "-U0", added.split()[0], "--", mutant.file)
    if diff is None:
        return None
    line = mutant.line
    shift = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff, re.M):
        old_start = int(match.group(1))
        old_count = int(match.group(2) or 1)
        new_count = int(match.group(3) or 1)
        if old_count == 0:
            if old_start < line:
                shift += new_count
        elif old_start + old_count - 1 < line:
            shift += new_count - old_count
        elif old_start <= line:
            return None
    return line + shift


def apply_mutant(mutant, rtl_copy):
    """Copy rtl/ to rtl_copy with the row's line replaced; return the changed file or an Outcome."""
    shutil.copytree(RTL, rtl_copy)
    target = rtl_copy / Path(mutant.file).relative_to("rtl")
    if not target.is_file():
        return Outcome("line-gone", f"{mutant.file} not found")
    lines = target.read_text().splitlines(keepends=True)
    line = mutant.line
    if line > len(lines) or lines[line - 1].strip() != mutant.old:
        # Edits above the row move its line; git traces it, or its text stands once
        matches = [number for number, text in enumerate(lines, 1) if text.strip() == mutant.old]
        traced = traced_line(mutant)
        if traced in matches:
            line = traced
        elif len(matches) == 1:
            line = matches[0]
        else:
            return Outcome("line-gone", f"the table's old text stands {len(matches)} times in the file")
    original = lines[line - 1]
    indent = original[: len(original) - len(original.lstrip())]
    ending = original[len(original.rstrip("\r\n")) :]
    lines[line - 1] = indent + mutant.new + ending
    target.write_text("".join(lines))
    return target


def run_proof(mutant, proof, build_dir, jobs):
    """Run an equivalence proof of the clean RTL (gold/) against the mutated copy (gate/).

    The proof file is copied next to both trees and reads them by those names.
    """
    work = build_dir / mutant.id
    shutil.rmtree(work, ignore_errors=True)
    target = apply_mutant(mutant, work / "gate")
    if isinstance(target, Outcome):
        return target
    shutil.copytree(RTL, work / "gold")
    shutil.copy(proof, work / proof.name)
    tool = PROOF_TOOLS[proof.suffix]
    if tool == "yosys":
        command = [tool, "-q", "-l", "proof/yosys.log", "-s", proof.name]
        (work / "proof").mkdir()
    else:
        # sby names each task's folder proof_<task>
        command = [tool, "-f", "-j", str(jobs), "--prefix", "proof", proof.name]
    started = time.monotonic()
    status, output, processor = run_tests.run_logged(command, work / "proof.log", PROOF_TIMEOUT, cwd=work)
    seconds = time.monotonic() - started
    if status is None:
        return Outcome("timeout", f"{tool} gave no result within {PROOF_TIMEOUT} s",
                       proof_seconds=seconds, processor=processor)

    # The proof must read the mutated file, itself or through a file list under gate/
    changed = target.relative_to(work / "gate").as_posix()
    script = proof.read_text()
    listed = [work / name for name in re.findall(r"-F\s+(gate/\S+\.f)", script)]
    if f"gate/{changed}" not in script and not any(
            path.is_file() and changed in path.read_text().split() for path in listed):
        return Outcome("not-applied", f"{proof.name} does not read gate/{changed}",
                       proof_seconds=seconds, processor=processor)

    # Every task of an sby file must pass
    # The log's first line is the command
    lines = [line.strip() for line in output.splitlines()[1:] if line.strip()]
    if tool == "sby":
        done = [line for line in lines if " DONE (" in line]
        proved = bool(done) and all(line.endswith("DONE (PASS, rc=0)") for line in done)
    else:
        log = (work / "proof" / "yosys.log").read_text(errors="replace")
        proved = "Equivalence successfully proven!" in log
    if status != 0 or not proved:
        last = lines[-1] if lines else "no output"
        return Outcome("not-proved", f"{tool} exit {status}: {last}",
                       proof_seconds=seconds, processor=processor)
    return Outcome("proved-equivalent", f"{proof.relative_to(REPO)}",
                       proof_seconds=seconds, processor=processor)


def run_mutant(mutant, test, build, build_dir, jobs, cache, on_built=None):
    work = build_dir / mutant.id
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    target = apply_mutant(mutant, rtl_copy)
    if isinstance(target, Outcome):
        return target

    mutated = on_copy(build, rtl_copy, work / "filelists")
    verdict, detail, build_seconds, test_seconds, processor = build_and_run(
        test, mutated, work, jobs, cache, on_built)
    if verdict != "build-error":
        # Any file still read from rtl/ means the clean RTL was tested
        read = sources_read(mutated, work)
        stray = sorted(name for name in read if name.startswith(f"{RTL}{os.sep}"))
        if str(target) not in read or stray:
            where = stray[0] if stray else f"{mutant.file} was not compiled"
            return Outcome("not-applied", where, build_seconds, test_seconds, processor=processor)

    if verdict == "failed":
        # Keep the logs and the mutated copy, drop the compiled model
        for entry in (work / build.name).iterdir():
            if entry.name != "build.log":
                entry.unlink()
        return Outcome("killed", detail, build_seconds, test_seconds, processor=processor)
    if verdict == "passed":
        return Outcome("survived", "test passed", build_seconds, test_seconds, processor=processor)
    return Outcome(verdict, detail, build_seconds, test_seconds, processor=processor)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when none is given")
    parser.add_argument("-j", "--jobs", type=int, default=run_tests.cores())
    parser.add_argument("--table", type=Path, default=TABLE_FILE)
    parser.add_argument("--waivers", type=Path, default=WAIVERS_FILE)
    parser.add_argument("--known", type=Path, default=KNOWN_FILE)
    parser.add_argument("--proofs", type=Path, default=PROOFS_FILE)
    parser.add_argument("--benches", type=Path, default=BENCHES_FILE)
    parser.add_argument("--no-cache", action="store_true", help="compile without ccache")
    parser.add_argument("--cache", type=Path,
                        help="ccache folder, by default the test run's (build/ccache)")
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "mutants")
    parser.add_argument("--baseline-results", type=Path,
                        help="results.tsv of a test run on this same RTL; its passed tests need no baseline build")
    args = parser.parse_args()
    build_dir = args.build_dir if args.build_dir.is_absolute() else REPO / args.build_dir

    try:
        builds = run_tests.read_builds()
        tests = run_tests.read_tests(builds)
        if not args.table.is_file():
            raise TableError(f"{args.table} not found")
        mutants = read_table(args.table)
        waivers = read_waivers(args.waivers, mutants)
        # Survivors that still need a test or a proof
        known = read_reasons(args.known, mutants)
        proofs = read_proofs(args.proofs, mutants) if args.proofs.is_file() else {}
        benches = read_benches(args.benches, mutants, builds)
        for name in proofs:
            if name in known or name in waivers:
                raise TableError(f"{name} has a proof, so it is neither waived nor a known survivor")
        unknown = [name for name in args.ids if name not in mutants]
        if unknown:
            raise TableError(f"unknown mutant {unknown[0]}")
    except (run_tests.ListError, TableError) as error:
        print(f"error: {error}")
        print("0 passed, 0 failed")
        return 2

    selected = [mutants[name] for name in args.ids] if args.ids else list(mutants.values())
    if not selected:
        print("error: no mutant selected")
        print("0 passed, 0 failed")
        return 1

    build_dir.mkdir(parents=True, exist_ok=True)
    print_lock = threading.Lock()

    # The cache is shared with the test run and never emptied here, so its
    # counters are read before and after
    cache = None
    if not args.no_cache:
        if not shutil.which("ccache"):
            print("error: ccache is not on PATH (or run with --no-cache)")
            print("0 passed, 0 failed")
            return 2
        cache = (args.cache or run_tests.CACHE_DIR).resolve()
        (cache / "tmp").mkdir(parents=True, exist_ok=True)
        counters = cache_counters(cache)
    outcomes = {}

    # A mutant only counts as killed by a test that passes on the clean RTL
    # in the same bench. The baseline results cover the benches of dv/builds.txt.
    benched = {}
    needed = {}
    for mutant in selected:
        if mutant.id not in proofs and mutant.test in tests:
            bench = bench_for(mutant, tests[mutant.test], builds, benches)
            benched[mutant.id] = bench
            needed.setdefault(bench.name, (bench, set()))[1].add(mutant.test)
    baseline = {}
    baseline_processor = []
    if args.baseline_results and args.baseline_results.is_file():
        for text in args.baseline_results.read_text().splitlines():
            fields = text.split("\t")
            if len(fields) >= 2 and fields[1] == "passed" and fields[0] in tests:
                baseline[(tests[fields[0]].build, fields[0])] = ("passed", "")
        for name in list(needed):
            needed[name][1].difference_update(test for bench, test in baseline if bench == name)
            if not needed[name][1]:
                del needed[name]

    # Longest rows first, so that no long row starts near the end. The
    # seconds come from this folder's last run, or else from the test run's
    # build and test times.
    rows_file = build_dir / "rows.tsv"
    last_run = read_seconds(rows_file)
    test_seconds = read_seconds(args.baseline_results)
    build_seconds = read_seconds(args.baseline_results.parent / "builds.tsv") if args.baseline_results else {}

    def estimate(mutant):
        if mutant.id in last_run:
            return last_run[mutant.id]
        if mutant.id in proofs:
            return PROOF_ESTIMATE
        if mutant.test not in tests:
            return 0.0
        return build_seconds.get(tests[mutant.test].build, 0.0) + test_seconds.get(mutant.test, 0.0)

    # Baselines start first, because rows on their benches wait for them
    def baseline_estimate(name):
        return build_seconds.get(tests[min(needed[name][1])].build, 0.0)

    queue = [("baseline", name) for name in sorted(needed, key=lambda name: -baseline_estimate(name))]
    queue += [("mutant", mutant) for mutant in sorted(selected, key=lambda mutant: -estimate(mutant))]

    # The other rows of a bench wait for its baseline, or else for the build
    # of its first row, so that they find in the cache what their own
    # mutant leaves unchanged
    blocker = {}
    for kind, item in queue:
        if kind == "baseline":
            blocker[item] = item
        elif item.id in benched:
            blocker.setdefault(benched[item.id].name, item.id)
    ready = threading.Condition()

    jobs = max(1, args.jobs)
    parallel = min(jobs, len(queue))
    build_jobs = max(1, run_tests.cores() // parallel)

    # A build of the whole block gets half the cores, as in the test runner
    def jobs_for(build):
        return max(build_jobs, run_tests.cores() // 2) if run_tests.is_block(build) else build_jobs

    def do_baseline(name):
        bench, names = needed[name]
        results, processor = run_baseline(bench, sorted(names), tests, build_dir, jobs_for(bench), cache)
        baseline.update({(name, test_name): result for test_name, result in results.items()})
        baseline_processor.append(processor)
        with print_lock:
            for test_name, (verdict, detail) in sorted(results.items()):
                if verdict != "passed":
                    print(f"BASELINE {test_name} in {name}: {verdict}, {detail}", flush=True)

    def do_mutant(mutant):
        if mutant.id in proofs:
            outcome = run_proof(mutant, proofs[mutant.id], build_dir, build_jobs)
        elif mutant.test not in tests:
            outcome = Outcome("no-test", f"{mutant.test} is not in dv/tests.txt")
        elif baseline[(benched[mutant.id].name, mutant.test)][0] != "passed":
            outcome = Outcome("baseline-fails",
                              f"{mutant.test} fails on the clean RTL in {benched[mutant.id].name}")
        else:
            bench = benched[mutant.id]
            outcome = run_mutant(mutant, tests[mutant.test], bench, build_dir, jobs_for(bench), cache,
                                 lambda: release(mutant.id))
        if outcome.verdict == "survived" and mutant.id in waivers:
            outcome = dataclasses.replace(outcome, verdict="waived", detail=waivers[mutant.id])
        elif outcome.verdict == "survived" and mutant.id in known:
            outcome = dataclasses.replace(outcome, verdict="known-survivor", detail=known[mutant.id])
        elif outcome.verdict == "killed" and mutant.id in known:
            outcome = dataclasses.replace(outcome, verdict="unexpected-kill",
                                          detail=f"listed as a known survivor: {known[mutant.id]}")
        outcomes[mutant.id] = outcome
        timing = (f"build {outcome.build_seconds:.0f} s, test {outcome.test_seconds:.1f} s, "
                  f"processor {outcome.processor:.0f} s")
        if mutant.id in proofs:
            timing = f"proof {outcome.proof_seconds:.0f} s, processor {outcome.processor:.0f} s"
        with print_lock:
            print(
                f"{outcome.verdict.upper()} {mutant.id} {mutant.file}:{mutant.line} "
                f"{mutant.kind} {mutant.test} ({timing}): {outcome.detail}",
                flush=True,
            )

    def release(key):
        with ready:
            for name in [name for name, waited in blocker.items() if waited == key]:
                del blocker[name]
            ready.notify_all()

    def startable(task):
        kind, item = task
        if kind == "baseline" or item.id not in benched:
            return True
        return blocker.get(benched[item.id].name, item.id) == item.id

    def worker():
        while True:
            with ready:
                task = next((task for task in queue if startable(task)), None)
                while queue and task is None:
                    ready.wait()
                    task = next((task for task in queue if startable(task)), None)
                if task is None:
                    return
                queue.remove(task)
            kind, item = task
            try:
                if kind == "baseline":
                    do_baseline(item)
                else:
                    do_mutant(item)
            finally:
                release(item if kind == "baseline" else item.id)

    with concurrent.futures.ThreadPoolExecutor(parallel) as pool:
        for done in [pool.submit(worker) for _ in range(parallel)]:
            done.result()

    # Rows that did not run keep their last line
    lines = {}
    if rows_file.is_file():
        lines = {text.split("\t", 1)[0]: text for text in rows_file.read_text().splitlines()}
    for name, outcome in outcomes.items():
        seconds = outcome.build_seconds + outcome.test_seconds + outcome.proof_seconds
        lines[name] = f"{name}\t{outcome.verdict}\t{seconds:.1f}\t{outcome.processor:.1f}"
    rows_file.write_text("".join(f"{lines[name]}\n" for name in mutants if name in lines))

    passed = sum(1 for outcome in outcomes.values()
                 if outcome.verdict in ("killed", "waived", "unexpected-kill", "proved-equivalent"))
    survivors = sum(1 for outcome in outcomes.values() if outcome.verdict == "known-survivor")
    failed = len(outcomes) - passed - survivors
    print(f"processor time: baseline builds {sum(baseline_processor):.0f} s, "
          f"mutants {sum(outcome.processor for outcome in outcomes.values()):.0f} s")
    if cache:
        print(f"ccache: {cache_hits(counters, cache_counters(cache))}")
    if survivors:
        print(f"{survivors} known survivors")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

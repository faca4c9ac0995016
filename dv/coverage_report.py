#!/usr/bin/env python3
"""Merge the per-test coverage data and report RTL lines, branches and cover points."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

REPO = run_tests.REPO
RTL = REPO / "rtl"
CHECKERS = REPO / "dv" / "checkers"
EXCLUSIONS_FILE = REPO / "dv" / "coverage_exclusions.txt"
TARGET = 90.0

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*(?:\n\s*)?cover\s+property\b", re.M)
LINE_RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")

# Every point but a plain block is one arm of an if, else if, case or ?:
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
KINDS = BRANCH_KINDS | {"block"}


class ReportError(Exception):
    pass


def parse_lines(spec, where):
    lines = set()
    for part in spec.split(","):
        match = LINE_RANGE.match(part)
        if not match:
            raise ReportError(f"{where}: line list {spec!r} not understood")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_points(path):
    """Yield (fields, count) for each point of a verilator_coverage data file."""
    text = path.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: not a coverage data file")
    for number, line in enumerate(text[1:], 2):
        match = POINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{path}:{number}: unparsed field {item[:40]!r}")
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: point without field {key}")
        yield fields, int(match.group(2))


def read_exclusions():
    """Return {(file, first line, last line, kind): reason} from the exclusion file."""
    exclusions = {}
    for number, raw in enumerate(EXCLUSIONS_FILE.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        where = f"{EXCLUSIONS_FILE.relative_to(REPO)}:{number}"
        fields = line.split(None, 2)
        if len(fields) < 3:
            raise ReportError(f"{where}: expected file:line, kind and a reason")
        location, kind, reason = fields
        file_name, _, lines = location.rpartition(":")
        match = LINE_RANGE.match(lines)
        if not match or not (REPO / file_name).is_file():
            raise ReportError(f"{where}: {location} is not a file and line")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if (kind == "all") != (last != first):
            raise ReportError(f"{where}: a range takes kind all, a single line any other kind")
        if kind not in KINDS | {"all"}:
            raise ReportError(f"{where}: kind {kind} is none of {', '.join(sorted(KINDS))} or all")
        key = (file_name, first, last, kind)
        if key in exclusions:
            raise ReportError(f"{where}: {location} {kind} listed twice")
        exclusions[key] = reason
    return exclusions


def find_exclusion(exclusions, name, line, kind):
    for key in exclusions:
        if key[0] == name and key[1] <= line <= key[2] and key[3] in (kind, "all"):
            return key
    return None


def cover_labels():
    """Return {(checker file, label)} of every cover property in the checkers."""
    labels = set()
    for path in sorted(CHECKERS.glob("*.sv")):
        for match in COVER_LABEL.finditer(path.read_text()):
            labels.add((str(path.relative_to(REPO)), match.group(1)))
    return labels


def rtl_modules():
    names = set()
    for path in RTL.rglob("*.v"):
        names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def blocks(lines):
    """Group sorted line numbers into (first, last) runs."""
    runs = []
    for line in sorted(lines):
        if runs and line == runs[-1][1] + 1:
            runs[-1][1] = line
        else:
            runs.append([line, line])
    return runs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", metavar="TEST", help="test names or shell patterns")
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "cov")
    parser.add_argument("--tests-file", type=Path, default=run_tests.TESTS_FILE)
    args = parser.parse_args()
    build_dir = args.build_dir if args.build_dir.is_absolute() else REPO / args.build_dir
    tests_file = args.tests_file if args.tests_file.is_absolute() else REPO / args.tests_file

    try:
        builds = run_tests.read_builds()
        tests = run_tests.select_tests(run_tests.read_tests(builds, tests_file), args.patterns)
        if not tests:
            raise ReportError("no test selected")
        data = [run_tests.coverage_file(build_dir, test) for test in tests]
        missing = [path.name for path in data if not path.is_file()]
        if missing:
            raise ReportError(f"no coverage data for {len(missing)} tests: {' '.join(missing)}")

        merged = build_dir / "merged.dat"
        merged.unlink(missing_ok=True)
        merge = subprocess.run(
            ["verilator_coverage", "--write", str(merged)] + [str(path) for path in data],
            capture_output=True,
            text=True,
        )
        if merge.returncode != 0 or not merged.is_file():
            raise ReportError(f"verilator_coverage failed:\n{merge.stdout}{merge.stderr}")

        exclusions = read_exclusions()
        labels = cover_labels()
        modules = rtl_modules()
        if not labels:
            raise ReportError("no cover property in dv/checkers")

        # RTL points merged over instances and parameter values
        branch_counts = defaultdict(int)
        line_counts = defaultdict(dict)
        excluded_lines = defaultdict(set)
        excluded_seen = defaultdict(int)
        cover_counts = defaultdict(int)
        for fields, count in read_points(merged):
            # Unit file lists reach the sources through dv/unit/<unit>/../..
            path = Path(os.path.normpath(fields["f"]))
            if path.is_relative_to(CHECKERS) and fields["t"] == "user":
                cover_counts[(str(path.relative_to(REPO)), fields["o"])] += count
                continue
            if not path.is_relative_to(RTL):
                continue
            # The testbench includes cmb_memory_map.vh too, and its calls must
            # not count. The page names the module, with any parameters after
            # a double underscore.
            module = fields.get("page", "").partition("/")[2].partition("__")[0]
            if module not in modules:
                continue
            name = str(path.relative_to(REPO))
            kind = fields["o"]
            if fields["t"] not in ("line", "branch") or kind not in KINDS:
                raise ReportError(f"{name}:{fields['l']}: unknown point {fields['t']} {kind}")
            where = f"{name}:{fields['l']}"
            lines = parse_lines(fields["S"], where) if fields.get("S") else set()
            key = find_exclusion(exclusions, name, int(fields["l"]), kind)
            if key:
                excluded_seen[key] += count
                excluded_lines[name] |= lines
                continue
            if kind in BRANCH_KINDS:
                branch = (name, int(fields["l"]), int(fields.get("n", 0)), kind)
                branch_counts[branch] += count
            for line in lines:
                line_counts[name][line] = line_counts[name].get(line, 0) + count
    except (ReportError, run_tests.ListError, OSError) as error:
        print(f"coverage error: {error}")
        return 2

    errors = []
    for key, reason in exclusions.items():
        location = f"{key[0]}:{key[1]}" + (f"-{key[2]}" if key[2] != key[1] else "")
        if key not in excluded_seen:
            errors.append(f"exclusion {location} {key[3]} matches no point")
        elif excluded_seen[key]:
            hits = excluded_seen[key]
            errors.append(f"exclusion {location} {key[3]} was hit {hits} times ({reason})")
    for label in sorted(set(cover_counts) - labels):
        errors.append(f"cover point {label[0]} {label[1]} not found in the source")

    # Every file of the shipped build must have been seen
    files = sorted(set(line_counts) | {branch[0] for branch in branch_counts})
    shipped = {
        f"rtl/{entry}"
        for entry in (RTL / "cmb_top.f").read_text().split()
        if not entry.startswith("+")
    }
    # Continuous assignments and instances carry no point, so only a file
    # without an always block may be missing
    structural = []
    for name in sorted(shipped - set(files) - set(excluded_lines)):
        if re.search(r"\balways\b", (REPO / name).read_text()):
            errors.append(f"{name} has no coverage point")
        else:
            structural.append(name)

    # Files and total
    print(f"RTL coverage over {len(tests)} tests, target {TARGET:.0f}% of lines and of branches")
    header = f"{'File':<36} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}"
    print(header)
    print("-" * len(header))
    totals = [0, 0, 0, 0]
    short = []
    uncovered = []
    for name in files:
        lines = line_counts[name]
        line_hit = sum(1 for count in lines.values() if count)
        arms = [count for branch, count in branch_counts.items() if branch[0] == name]
        arm_hit = sum(1 for count in arms if count)
        for index, value in enumerate((line_hit, len(lines), arm_hit, len(arms))):
            totals[index] += value
        line_percent = percent(line_hit, len(lines))
        arm_percent = percent(arm_hit, len(arms))
        mark = ""
        if line_percent < TARGET or arm_percent < TARGET:
            mark = "  short"
            short.append(name)
        print(
            f"{name[4:]:<36} {line_hit:>6}/{len(lines):<6} {line_percent:>6.1f}"
            f" {arm_hit:>6}/{len(arms):<6} {arm_percent:>6.1f}{mark}"
        )
        for first, last in blocks(line for line, count in lines.items() if not count):
            uncovered.append((last - first + 1, name, first, last))
    print("-" * len(header))
    line_total = percent(totals[0], totals[1])
    arm_total = percent(totals[2], totals[3])
    print(
        f"{'Total':<36} {totals[0]:>6}/{totals[1]:<6} {line_total:>6.1f}"
        f" {totals[2]:>6}/{totals[3]:<6} {arm_total:>6.1f}"
    )
    print(f"{len(exclusions)} exclusions in {EXCLUSIONS_FILE.relative_to(REPO)}")
    if structural:
        print(f"No always block, so no point: {' '.join(name[4:] for name in structural)}")

    # Largest runs of missed lines, for writing tests
    listing = build_dir / "uncovered.txt"
    with listing.open("w") as out:
        for size, name, first, last in sorted(uncovered, key=lambda item: (-item[0], item[1:])):
            out.write(f"{name}:{first}-{last}\t{size}\n")
        for name, line, _, kind in sorted(branch for branch, count in branch_counts.items() if not count):
            out.write(f"{name}:{line}\t{kind} arm\n")
    print(f"Missed lines, largest runs first, then missed arms: {listing}")

    # Cover points
    print()
    print("Cover points")
    unhit = []
    for checker, label in sorted(labels):
        key = (checker, label)
        if key not in cover_counts:
            state = "not built"
            unhit.append(key)
        elif cover_counts[key] == 0:
            state = "not hit"
            unhit.append(key)
        else:
            state = f"{cover_counts[key]}"
        print(f"  {Path(checker).stem:<34} {label:<40} {state}")

    print()
    failed = False
    if line_total < TARGET or arm_total < TARGET:
        failed = True
        print(f"FAIL: total {line_total:.1f}% of lines and {arm_total:.1f}% of branches")
        print(f"Files short of {TARGET:.0f}%: {' '.join(name[4:] for name in short)}")
    if unhit:
        failed = True
        print(f"FAIL: {len(unhit)} of {len(labels)} cover points not hit")
    for error in errors:
        print(f"coverage error: {error}")
    if errors:
        return 2
    if failed:
        return 1
    print(f"PASS: {line_total:.1f}% of lines, {arm_total:.1f}% of branches, every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())

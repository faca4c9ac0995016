#!/usr/bin/env python3
"""Merge the coverage data of a test run and report the RTL lines, branches and cover points."""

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
EXCLUSIONS_FILE = REPO / "dv" / "coverage_exclusions.txt"
TARGET = 90.0
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*(?:\n\s*)?cover\s+property\b", re.M)
# Every point but a plain block is one arm of an if, else if, case or ?:
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
ReportError = run_tests.ListError


def coverage_tool(*arguments):
    result = subprocess.run(["verilator_coverage", *map(str, arguments)], capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage {arguments[0]} failed:\n{result.stdout}{result.stderr}")


def repo_path(name):
    return os.path.relpath(os.path.normpath(REPO / name), REPO)


def read_exclusions():
    """Return {(file, first line, last line, kind): reason}."""
    exclusions = {}
    for number, fields in run_tests.list_lines(EXCLUSIONS_FILE):
        match = re.match(r"^(rtl/.+):(\d+)(?:-(\d+))?$", fields[0])
        if len(fields) < 3 or not match or not (REPO / match.group(1)).is_file():
            raise ReportError(f"coverage_exclusions.txt:{number}: expected an RTL file:line, a kind and a reason")
        first, last = int(match.group(2)), int(match.group(3) or match.group(2))
        if (fields[1] == "all") != (last != first):
            raise ReportError(f"coverage_exclusions.txt:{number}: a range takes kind all, a line any other kind")
        exclusions[(match.group(1), first, last, fields[1])] = " ".join(fields[2:])
    return exclusions


def split_points(merged, kept, exclusions, files):
    """Copy the unexcluded RTL points to kept, count their arms, and return cover and exclusion hits."""
    # The testbench includes cmb_memory_map.vh too, so only RTL modules count
    modules = {name for path in REPO.glob("rtl/**/*.v")
               for name in re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M)}
    covers, branches, excluded = defaultdict(int), defaultdict(int), defaultdict(int)
    lines = merged.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{merged}: not a coverage data file")
    with kept.open("w") as out:
        out.write(lines[0] + "\n")
        for text in lines[1:]:
            match = re.match(r"^C '\x01(.*)' (\d+)$", text)
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")) if match else {}
            if not all(key in fields for key in "flto"):
                raise ReportError(f"{merged.name}: unparsed line {text[:80]!r}")
            name, line, count = repo_path(fields["f"]), int(fields["l"]), int(match.group(2))
            if fields["t"] == "user":
                covers[(name, fields["o"])] += count
            elif name.startswith("rtl/") and re.sub(r"^.*/|__.*$", "", fields.get("page", "")) in modules:
                key = next((key for key in exclusions if key[0] == name and key[1] <= line <= key[2]
                            and key[3] in (fields["o"], "all")), None)
                if key:
                    excluded[key] += count
                    continue
                out.write(text + "\n")
                if fields["o"] in BRANCH_KINDS:
                    branches[(name, line, fields.get("n"), fields["o"])] += count
    # Verilator's lcov output takes each point of a line that holds several as a
    # branch, each parameter value apart, so the arms are counted here instead
    for (name, *arm), count in branches.items():
        files[name][3].add(tuple(arm))
        if count:
            files[name][2].add(tuple(arm))
    return covers, excluded


def read_lines(info, files):
    """Count the lines of each file of an lcov file in files."""
    for text in info.read_text().splitlines():
        match = re.match(r"^DA:(\d+),(\d+)$", text)
        if text.startswith("SF:"):
            counts = files[repo_path(text[3:])]
        elif match:
            counts[1].add(match.group(1))
            if int(match.group(2)):
                counts[0].add(match.group(1))
        elif not re.match(r"^(TN:|BRDA:|BRF:|BRH:|LF:|LH:|end_of_record$)", text):
            raise ReportError(f"{info.name}: unparsed line {text[:80]!r}")


def row(name, sizes):
    """Return a report line and the line and branch shares of sizes (lines hit and all, arms taken and all)."""
    shares = [100.0 * hit / total if total else 100.0 for hit, total in (sizes[:2], sizes[2:])]
    text = f"{name:<36} {sizes[0]:>6}/{sizes[1]:<6} {shares[0]:>6.1f} {sizes[2]:>6}/{sizes[3]:<6} {shares[1]:>6.1f}"
    return text, *shares


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", metavar="TEST", help="test names or shell patterns")
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "sim")
    parser.add_argument("--tests-file", type=Path, default=run_tests.TESTS_FILE)
    args = parser.parse_args()
    build_dir = REPO / args.build_dir
    labels = {(repo_path(path), label) for path in REPO.glob("dv/checkers/*.sv")
              for label in COVER_LABEL.findall(path.read_text())}
    # Lines hit, all lines, arms taken, all arms
    files = defaultdict(lambda: [set(), set(), set(), set()])
    try:
        tests = run_tests.select_tests(run_tests.read_tests(run_tests.read_builds(), REPO / args.tests_file),
                                       args.patterns)
        data = [run_tests.coverage_file(build_dir, test) for test in tests]
        missing = [path.stem for path in data if not path.is_file()]
        if not labels or not tests or missing:
            raise ReportError(f"no coverage data for {' '.join(missing)}" if missing else "no cover point or test")
        merged, kept, info = build_dir / "merged.dat", build_dir / "rtl.dat", build_dir / "rtl.info"
        coverage_tool("--write", merged, *data)
        covers, excluded = split_points(merged, kept, exclusions := read_exclusions(), files)
        coverage_tool("--write-info", info, kept)
        coverage_tool("--annotate", build_dir / "annotated", kept)
        read_lines(info, files)
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage error: {error}")
        return 2

    errors = []
    for key, reason in exclusions.items():
        location = f"{key[0]}:{key[1]}" + (f"-{key[2]}" if key[2] != key[1] else "")
        if key not in excluded:
            errors.append(f"exclusion {location} {key[3]} matches no point")
        elif excluded[key]:
            errors.append(f"exclusion {location} {key[3]} was hit {excluded[key]} times ({reason})")
    errors += [f"cover point {file} {label} is not in the source" for file, label in sorted(set(covers) - labels)]
    # Continuous assignments and instances carry no point
    shipped = {f"rtl/{entry}" for entry in (REPO / "rtl" / "cmb_top.f").read_text().split() if entry[0] != "+"}
    unseen = sorted(shipped - set(files) - {key[0] for key in excluded})
    errors += [f"{name} has no coverage point" for name in unseen
               if re.search(r"\balways\b", (REPO / name).read_text())]

    print(f"RTL coverage over {len(tests)} tests, target {TARGET:.0f}% of lines and of branches")
    print(f"{'File':<36} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for name, counts in sorted(files.items()):
        text, *shares = row(name[4:], [len(item) for item in counts])
        print(text + ("  short" if min(shares) < TARGET else ""))
    text, line_total, branch_total = row("Total", [sum(len(counts[index]) for counts in files.values())
                                                   for index in range(4)])
    print(text)
    print(f"{len(exclusions)} exclusions. Missed points are marked in {build_dir / 'annotated'}")

    print("\nCover points")
    for file, label in sorted(labels):
        hits = covers.get((file, label))
        print(f"  {Path(file).stem:<34} {label:<40} {'not built' if hits is None else hits or 'not hit'}")
    hit = sum(1 for key in labels if covers.get(key))

    failed = line_total < TARGET or branch_total < TARGET or hit < len(labels)
    print(f"\n{'FAIL' if failed else 'PASS'}: {line_total:.1f}% of lines, {branch_total:.1f}% of branches, "
          f"{hit} of {len(labels)} cover points hit")
    for error in errors:
        print(f"coverage error: {error}")
    return 2 if errors else 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

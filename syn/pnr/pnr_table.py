#!/usr/bin/env python3
"""Table of make pnr results, or the pass or fail of one unit with --check."""

import argparse
import pathlib
import re
import sys

CHECKS = ("setup_WC", "hold_WC", "setup_BC", "hold_BC")

# ASCII digits only, and a slack with its sign and at most one point
COUNT = re.compile(r"[0-9]+")
SLACK = re.compile(r"[-+]?[0-9]+(\.[0-9]+)?")


def read_summary(pnr_dir, unit):
    """Figures of one unit, or None without a summary. A key given twice is kept as a failure."""
    summary = pnr_dir / unit / "reports" / "asap7" / unit / "base" / "pnr_summary.txt"
    if not summary.exists():
        return None
    figures = {}
    for line in summary.read_text().splitlines():
        if line.startswith(" "):
            continue
        key, _, value = line.partition(" ")
        if key in figures:
            figures.setdefault("duplicated", []).append(key)
        figures[key] = value
    commit = pnr_dir / unit / "rtl_commit.txt"
    if commit.exists():
        figures["rtl"] = commit.read_text().strip()
    timing = pnr_dir / unit / "time.txt"
    if timing.exists():
        # One line per flow run, as a kept flow resumes
        runs = [line.split() for line in timing.read_text().splitlines() if len(line.split()) == 2]
        if runs:
            figures["wall"] = sum(float(run[0]) for run in runs)
            figures["memory"] = max(int(run[1]) for run in runs)
    return figures


def slack(figures, key):
    """Slack in ps, or None when the report has no path or no number."""
    text = figures.get(key, "none").split(" ")[0]
    if not SLACK.fullmatch(text):
        return None
    return float(text)


def failures(figures):
    """Names of the checks that the unit does not meet."""
    if figures is None:
        return ["no summary"]
    failed = [f"{key} given twice" for key in figures.get("duplicated", [])]
    cells = figures.get("cells", "missing")
    if not COUNT.fullmatch(cells) or int(cells) == 0:
        failed.append(f"cells {cells}")
    for key in ("unrouted_nets", "drc", "ports_without_delay", "partially_annotated_drivers"):
        value = figures.get(key, "missing")
        if not COUNT.fullmatch(value) or int(value) != 0:
            failed.append(f"{key} {value}")
    for key in CHECKS:
        text = figures.get(key, "none").split(" ")[0]
        value = slack(figures, key)
        if value is None:
            failed.append(f"{key} {text or 'empty'}")
        elif text.startswith("-"):
            failed.append(f"{key} {text} ps")
    return failed


def unit_names(units_file):
    """Unit name to its top module and parameters."""
    names = {}
    for line in pathlib.Path(units_file).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        names[fields[0]] = (fields[1], fields[2])
    return names


def cell_count(figures):
    text = figures.get("cells", "")
    return f"{int(text):,}" if COUNT.fullmatch(text) else text


def format_slack(figures, key):
    value = slack(figures, key)
    return "none" if value is None else f"{value:+,.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true")
    parser.add_argument("units_file")
    parser.add_argument("pnr_dir", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    known = unit_names(args.units_file)

    if args.check:
        unit = args.units[0]
        figures = read_summary(args.pnr_dir, unit)
        failed = failures(figures)
        if failed:
            print(f"pnr {unit}: FAIL ({', '.join(failed)})")
            return 1
        print(f"pnr {unit}: pass, {figures['cells']} cells, setup WC {format_slack(figures, 'setup_WC')} ps, "
              f"hold BC {format_slack(figures, 'hold_BC')} ps")
        return 0

    print("| Unit | Top | RTL | Cells | Utilization | Unrouted | DRC | Setup WC | Hold WC | Setup BC | Hold BC "
          "| Wall | Peak memory | Result |")
    print("| --- | --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |")
    for unit in args.units:
        top = known.get(unit, ("?", "-"))[0]
        figures = read_summary(args.pnr_dir, unit)
        failed = failures(figures)
        if figures is None:
            print(f"| {unit} | {top} | | | | | | | | | | | | no result |")
            continue
        wall = f"{figures['wall'] / 60:.0f} min" if "wall" in figures else ""
        memory = f"{figures['memory'] / 1e6:.1f} GB" if "memory" in figures else ""
        result = "pass" if not failed else "fail: " + ", ".join(failed)
        print(f"| {unit} | {top} | {figures.get('rtl', '')} | {cell_count(figures)} | {figures.get('utilization', '')}% "
              f"| {figures.get('unrouted_nets', '')} | {figures.get('drc', '')} "
              f"| {format_slack(figures, 'setup_WC')} | {format_slack(figures, 'hold_WC')} "
              f"| {format_slack(figures, 'setup_BC')} | {format_slack(figures, 'hold_BC')} "
              f"| {wall} | {memory} | {result} |")
    return 0


if __name__ == "__main__":
    sys.exit(main())

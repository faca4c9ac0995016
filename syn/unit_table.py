#!/usr/bin/env python3
"""Table of the per-unit synthesis summaries that make synth-units writes."""

import re
import sys
from pathlib import Path

SIZE = re.compile(r"^\S+: (\d+) cells, (\d+) flops, area ([0-9.]+) um2$")
CLOCK = re.compile(r"^\S+: clock (\S+) period \d+ ps, setup slack (\S+(?: ps)?), hold slack")


def read_summary(path):
    size = None
    slack = {}
    for line in path.read_text().splitlines():
        match = SIZE.match(line)
        if match:
            size = (int(match[1]), int(match[2]), float(match[3]))
        match = CLOCK.match(line)
        if match:
            slack[match[1]] = match[2]
    if size is None:
        sys.exit(f"unit_table: no cell count in {path}")
    return size, slack


def main():
    units_file, synth_dir = Path(sys.argv[1]), Path(sys.argv[2])
    rows = []
    totals = [0, 0, 0.0]
    for line in units_file.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, _top, _params, count = line.split("\t")[:4]
        count = int(count)
        summary = synth_dir / name / "summary.txt"
        if not summary.exists():
            sys.exit(f"unit_table: {summary} not found")
        (cells, flops, area), slack = read_summary(summary)
        totals[0] += cells * count
        totals[1] += flops * count
        totals[2] += area * count
        rows.append((name, count, cells, flops, area, slack.get("clk", "none"),
                     slack.get("tck", "-")))

    print("| Unit | Instances | Cells | Flops | Area (µm²) | Setup slack clk | Setup slack TCK |")
    print("| --- | ---: | ---: | ---: | ---: | ---: | ---: |")
    for name, count, cells, flops, area, clk, tck in rows:
        print(f"| {name} | {count} | {cells:,} | {flops:,} | {area:,.1f} | {clk} | {tck} |")
    print(f"| all instances | | {totals[0]:,} | {totals[1]:,} | {totals[2]:,.1f} | | |")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Write random type B fault maps with the exhaustive solver's verdict."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ra_solver  # noqa: E402
from ra_solver import IOS, MUX, ROWS  # noqa: E402

DEFAULT_SEED = 2026
DEFAULT_COUNT = 2000
KINDS = ["cells", "rows", "columns", "cluster", "spares", "heavy"]


def add_cell(fault_map, row, col, io, value):
    fault_map.main[(row, col, io)] = value
    fault_map.lines.append(f"cell {row} {col} {io} {value}")


def add_row(fault_map, row, value):
    for col in range(MUX):
        for io in range(IOS):
            fault_map.main[(row, col, io)] = value
    fault_map.lines.append(f"row {row} {value}")


def add_column(fault_map, io, col, value):
    # col is one bit line of the I/O, or -1 for all four
    cols = range(MUX) if col < 0 else [col]
    for row in range(ROWS):
        for line in cols:
            fault_map.main[(row, line, io)] = value
    fault_map.lines.append(f"column {io} {col} {value}")


def random_cells(rng, fault_map, count):
    for _ in range(count):
        add_cell(fault_map, rng.randrange(ROWS), rng.randrange(MUX), rng.randrange(IOS), rng.randrange(2))


def cluster(rng, fault_map):
    row = rng.randrange(ROWS - 4)
    io = rng.randrange(IOS - 4)
    for _ in range(rng.randint(2, 8)):
        add_cell(
            fault_map,
            row + rng.randrange(rng.choice([1, 2, 3])),
            rng.randrange(MUX),
            io + rng.randrange(rng.choice([1, 2, 3])),
            rng.randrange(2),
        )


def apply_spares(rng, fault_map, with_faults):
    rows = rng.sample(range(ROWS), 2)
    ios = rng.sample(range(IOS), 2)
    for spare in range(2):
        if rng.random() < 0.5:
            fault_map.spare_row[spare] = rows[spare]
        if rng.random() < 0.5:
            fault_map.spare_col[spare] = ios[spare]
    fault_map.lines.append(
        "applied "
        + " ".join("-" if row is None else str(row) for row in fault_map.spare_row)
        + " "
        + " ".join("-" if io is None else str(io) for io in fault_map.spare_col)
    )
    if not with_faults:
        return
    for _ in range(rng.randint(1, 2)):
        choice = rng.randrange(3)
        value = rng.randrange(2)
        col = rng.randrange(MUX)
        if choice == 0 and any(row is not None for row in fault_map.spare_row):
            spare = rng.choice([s for s in range(2) if fault_map.spare_row[s] is not None])
            io = rng.randrange(IOS)
            fault_map.row_cells[(spare, col, io)] = value
            fault_map.lines.append(f"spare_row {spare} {col} {io} {value}")
        elif choice == 1 and any(io is not None for io in fault_map.spare_col):
            spare = rng.choice([s for s in range(2) if fault_map.spare_col[s] is not None])
            row = rng.randrange(ROWS)
            fault_map.col_cells[(spare, row, col)] = value
            fault_map.lines.append(f"spare_col {spare} {row} {col} {value}")
        elif (choice == 2 and any(row is not None for row in fault_map.spare_row)
              and any(io is not None for io in fault_map.spare_col) and rng.random() < 0.3):
            row_spare = rng.choice([s for s in range(2) if fault_map.spare_row[s] is not None])
            col_spare = rng.choice([s for s in range(2) if fault_map.spare_col[s] is not None])
            fault_map.cross_cells[(row_spare, col_spare, col)] = value
            fault_map.lines.append(f"cross {row_spare} {col_spare} {col} {value}")


def make_map(rng, kind):
    fault_map = ra_solver.FaultMap()
    if kind == "spares" or rng.random() < 0.15:
        apply_spares(rng, fault_map, kind == "spares")
    if kind == "cells":
        random_cells(rng, fault_map, rng.randint(1, 6))
    elif kind == "rows":
        for _ in range(rng.randint(1, 2)):
            add_row(fault_map, rng.randrange(ROWS), rng.randrange(2))
        random_cells(rng, fault_map, rng.randint(0, 3))
    elif kind == "columns":
        for _ in range(rng.randint(1, 2)):
            add_column(fault_map, rng.randrange(IOS), rng.choice([-1, rng.randrange(MUX)]), rng.randrange(2))
        random_cells(rng, fault_map, rng.randint(0, 3))
    elif kind == "cluster":
        cluster(rng, fault_map)
        random_cells(rng, fault_map, rng.randint(0, 2))
    elif kind == "spares":
        random_cells(rng, fault_map, rng.randint(0, 3))
    else:
        if rng.random() < 0.5:
            for _ in range(rng.randint(2, 3)):
                add_row(fault_map, rng.randrange(ROWS), rng.randrange(2))
            for _ in range(rng.randint(2, 3)):
                add_column(fault_map, rng.randrange(IOS), -1, rng.randrange(2))
        else:
            random_cells(rng, fault_map, rng.randint(6, 14))
    return fault_map


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", type=Path)
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--count", type=int, default=DEFAULT_COUNT)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = [
        f"# Generated by dv/ra/ra_maps.py --seed {args.seed} --count {args.count}, do not edit",
        "# map <index> <kind> <solver verdict: R repairable, U unrepairable>",
    ]
    verdicts = {"R": 0, "U": 0}
    for index in range(args.count):
        kind = KINDS[index % len(KINDS)]
        fault_map = make_map(rng, kind)
        verdict = "R" if ra_solver.repairable(fault_map) else "U"
        verdicts[verdict] += 1
        lines.append(f"map {index} {kind} {verdict}")
        lines += fault_map.lines
        lines.append("end")
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text("\n".join(lines) + "\n")
    print(f"{args.count} maps, {verdicts['R']} repairable and {verdicts['U']} unrepairable by the solver")
    return 0


if __name__ == "__main__":
    sys.exit(main())

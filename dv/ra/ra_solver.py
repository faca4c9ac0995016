"""Exhaustive repairability of one fault map on a type B instance.

A map is a set of stuck-at cells in the main array and in the applied spares.
We look at it the way the analyser does: the failing points (physical row,
I/O) that a test would see through the applied spares. A point seen through
an applied spare row needs a new column, one seen through an applied column
needs a new row, and one where two applied spares cross cannot be repaired.
Every other point needs either.
"""

import itertools

ROWS = 1024
MUX = 4
IOS = 72
SPARES = 2


class FaultMap:
    def __init__(self):
        # Applied spares: address per spare, or None when the enable is clear
        self.spare_row = [None, None]
        self.spare_col = [None, None]
        # Stuck cells: key -> stuck value
        self.main = {}  # (row, col, io)
        self.row_cells = {}  # (spare, col, io)
        self.col_cells = {}  # (spare, row, col)
        self.cross_cells = {}  # (row spare, column spare, col)
        self.lines = []  # the map's own description, for printing

    def applied_word(self):
        word = 0
        for spare, row in enumerate(self.spare_row):
            if row is not None:
                word |= 1 << spare
                word |= row << (2 + 11 * spare)
        for spare, io in enumerate(self.spare_col):
            if io is not None:
                word |= 1 << (24 + spare)
                word |= io << (26 + 8 * spare)
        return word


def row_spare_at(fault_map, row):
    for spare, address in enumerate(fault_map.spare_row):
        if address == row:
            return spare
    return None


def col_spare_at(fault_map, io):
    for spare, address in enumerate(fault_map.spare_col):
        if address == io:
            return spare
    return None


def failing_points(fault_map):
    """Return {(row, io): kind} with kind 'plain', 'row' (seen through an
    applied spare row), 'col' (through an applied column) or 'cross'."""
    points = {}
    for (row, _col, io) in fault_map.main:
        if row_spare_at(fault_map, row) is None and col_spare_at(fault_map, io) is None:
            points[(row, io)] = "plain"
    for (spare, _col, io) in fault_map.row_cells:
        row = fault_map.spare_row[spare]
        if row is not None and row_spare_at(fault_map, row) == spare and col_spare_at(fault_map, io) is None:
            points[(row, io)] = "row"
    for (spare, row, _col) in fault_map.col_cells:
        io = fault_map.spare_col[spare]
        if io is not None and col_spare_at(fault_map, io) == spare and row_spare_at(fault_map, row) is None:
            points[(row, io)] = "col"
    for (row_spare, col_spare, _col) in fault_map.cross_cells:
        row = fault_map.spare_row[row_spare]
        io = fault_map.spare_col[col_spare]
        if row is not None and io is not None:
            points[(row, io)] = "cross"
    return points


def repairable(fault_map):
    """Try every set of new columns among the failing I/Os, up to the free
    columns, and see whether the rows left over fit the free rows."""
    points = failing_points(fault_map)
    if any(kind == "cross" for kind in points.values()):
        return False
    free_rows = sum(1 for row in fault_map.spare_row if row is None)
    free_cols = sum(1 for io in fault_map.spare_col if io is None)
    # Rows failing per I/O as bit masks, and the I/Os that must take a column
    rows_of_io = {}
    column_only = set()
    for (row, io), kind in points.items():
        rows_of_io[io] = rows_of_io.get(io, 0) | (1 << row)
        if kind == "row":
            column_only.add(io)
    candidates = sorted(io for io in rows_of_io if col_spare_at(fault_map, io) is None)
    for count in range(free_cols + 1):
        for columns in itertools.combinations(candidates, count):
            if not column_only.issubset(columns):
                continue
            left = 0
            for io, rows in rows_of_io.items():
                if io not in columns:
                    left |= rows
            if bin(left).count("1") <= free_rows:
                return True
    return False

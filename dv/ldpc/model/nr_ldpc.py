#!/usr/bin/env python3
# =============================================================================
# nr_ldpc.py : NR LDPC base graphs, encoder, CRC and channel
# =============================================================================

import sys
from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

import numpy as np

# =============================================================================
# Constants
# =============================================================================

TABLE_PATH = Path(__file__).resolve().parents[2] / 'tests' / 'fixtures' / 'nr_ldpc_base_graphs.txt'

SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
Z_LIMIT   = 384

LIFTING_SIZES = tuple(sorted(a << j for a in SET_BASES for j in range(9) if a << j <= Z_LIMIT))

# rows, columns, information columns, entries
GRAPH_SHAPE = {
    1: (46, 68, 22, 316),
    2: (42, 52, 10, 197),
}

ROW_DEGREES = {
    1: (19, 19, 19, 19, 3, 8, 9, 7, 10, 9, 7, 8, 7, 6, 7, 7, 6, 6, 6, 6, 6, 6, 5,
        5, 6, 5, 5, 4, 5, 5, 5, 5, 5, 5, 5, 5, 5, 4, 5, 5, 4, 5, 4, 5, 5, 4),
    2: (8, 10, 8, 10, 4, 6, 6, 6, 4, 5, 5, 5, 4, 5, 5, 4, 5, 5, 4, 4, 4, 4, 3,
        4, 4, 3, 5, 3, 4, 3, 5, 3, 4, 4, 4, 4, 4, 3, 4, 4, 4, 4),
}

# Core parity block of rows 0 to 3: (row, offset from kb) -> V per set.
# The first parity column carries two equal shifts and one odd shift, so
# the sum of rows 0 to 3 yields the first parity circulant alone.
_A1 = (1, 1, 1, 1, 1, 1, 0, 1)
_B1 = (0, 0, 0, 0, 0, 0, 105, 0)
_A2 = (0, 0, 0, 1, 0, 0, 0, 1)
_B2 = (1, 1, 1, 0, 1, 1, 1, 0)
_ZERO = (0,) * 8
CORE_BLOCK = {
    1: {(0, 0): _A1, (0, 1): _ZERO,
        (1, 0): _B1, (1, 1): _ZERO, (1, 2): _ZERO,
        (2, 2): _ZERO, (2, 3): _ZERO,
        (3, 0): _A1, (3, 3): _ZERO},
    2: {(0, 0): _A2, (0, 1): _ZERO,
        (1, 1): _ZERO, (1, 2): _ZERO,
        (2, 0): _B2, (2, 2): _ZERO, (2, 3): _ZERO,
        (3, 0): _A2, (3, 3): _ZERO},
}

CRC_POLYS = {
    'crc24a': (24, 0x864CFB),
    'crc24b': (24, 0x800063),
    'crc16':  (16, 0x1021),
}


# =============================================================================
# Lifting sizes
# =============================================================================

def set_index(z):
    """Set index i_LS of lifting size z, or None when z is not a lifting size."""
    for index, base in enumerate(SET_BASES):
        if z >= base and z % base == 0 and z <= Z_LIMIT:
            power = z // base
            if power & (power - 1) == 0:
                return index
    return None


# =============================================================================
# Base graphs
# =============================================================================

@dataclass(frozen=True)
class BaseGraph:
    """One base graph: entry arrays sorted by row and column."""
    bg:     int
    rows:   int
    cols:   int
    kb:     int
    row:    np.ndarray
    col:    np.ndarray
    values: np.ndarray  # entries x 8, V per set index

    def row_entries(self, r):
        return np.flatnonzero(self.row == r)

    def shifts(self, z):
        """Shift P = V mod z of every entry for lifting size z."""
        index = set_index(z)
        if index is None:
            raise ValueError('%d is not a lifting size' % z)
        return self.values[:, index] % z


def read_table(path=TABLE_PATH):
    """Read the base-graph file into {bg: int array of bg, row, col, v0..v7}."""
    lines = {1: [], 2: []}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith('#'):
                continue
            fields = [int(word) for word in text.split()]
            if len(fields) != 11 or fields[0] not in lines:
                raise ValueError('%s:%d: malformed entry' % (path, number))
            lines[fields[0]].append(fields)
    return {bg: np.array(rows, dtype=np.int64).reshape(-1, 11) for bg, rows in lines.items()}


@lru_cache(maxsize=None)
def base_graph(bg, path=TABLE_PATH):
    table = read_table(path)[bg]
    rows, cols, kb, _ = GRAPH_SHAPE[bg]
    return BaseGraph(bg, rows, cols, kb, table[:, 1].copy(), table[:, 2].copy(), table[:, 3:].copy())


def check_tables(path=TABLE_PATH):
    """Check the base-graph file against the structure of the standard.

    Returns a list of problems, empty when the file passes.
    """
    problems = []
    tables = read_table(path)
    set_max = [max(z for z in LIFTING_SIZES if set_index(z) == i) for i in range(8)]

    for bg, table in tables.items():
        rows, cols, kb, count = GRAPH_SHAPE[bg]
        tag = 'BG%d' % bg
        if len(table) != count:
            problems.append('%s: %d entries, expected %d' % (tag, len(table), count))
        keys = [tuple(entry[1:3]) for entry in table]
        if keys != sorted(keys) or len(set(keys)) != len(keys):
            problems.append('%s: entries not sorted or repeated' % tag)
        if len(table) == 0:
            continue
        if table[:, 1].min() < 0 or table[:, 1].max() >= rows or table[:, 2].min() < 0 or table[:, 2].max() >= cols:
            problems.append('%s: row or column out of range' % tag)
            continue

        # shift ranges
        for i in range(8):
            bad = (table[:, 3 + i] < 0) | (table[:, 3 + i] >= set_max[i])
            for entry in table[bad]:
                problems.append('%s: (%d, %d) V%d = %d out of range' % (tag, entry[1], entry[2], i, entry[3 + i]))

        # row degrees
        degrees = tuple(int(d) for d in np.bincount(table[:, 1], minlength=rows))
        for r, (found, expected) in enumerate(zip(degrees, ROW_DEGREES[bg])):
            if found != expected:
                problems.append('%s: row %d degree %d, expected %d' % (tag, r, found, expected))

        entries = {(int(e[1]), int(e[2])): tuple(int(v) for v in e[3:]) for e in table}

        # dual-diagonal core
        core = {(r, c - kb): v for (r, c), v in entries.items() if r < 4 and c >= kb}
        if core != CORE_BLOCK[bg]:
            problems.append('%s: core parity block of rows 0 to 3 differs from the standard' % tag)

        # identity extension
        for k in range(rows - 4):
            column = kb + 4 + k
            found = [(r, v) for (r, c), v in entries.items() if c == column]
            if found != [(4 + k, _ZERO)]:
                problems.append('%s: column %d is not a single identity in row %d' % (tag, column, 4 + k))

    return problems


# =============================================================================
# Command line
# =============================================================================

if __name__ == '__main__':
    failures = check_tables()
    for line in failures:
        print(line)
    if failures:
        sys.exit(1)
    tables = read_table()
    print('base graphs pass: BG1 %d entries, BG2 %d entries' % (len(tables[1]), len(tables[2])))

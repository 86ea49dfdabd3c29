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
# Lifted graph
# =============================================================================

@dataclass(frozen=True)
class Layer:
    """One base-graph row lifted by z: its entries and the bit of every edge."""
    row:     int
    entries: slice       # positions in the row-sorted entry list
    bits:    np.ndarray  # degree x z codeword bit indices, check i in column i


@lru_cache(maxsize=None)
def layers(bg, z, m):
    """Layers 0 to m - 1 of base graph bg lifted by z.

    Edge (r, c) of check i reaches codeword bit c z + (i + P) mod z.
    """
    graph = base_graph(bg)
    shifts = graph.shifts(z)
    lanes = np.arange(z)
    result = []
    for r in range(m):
        entries = graph.row_entries(r)
        bits = graph.col[entries, None] * z + (lanes[None, :] + shifts[entries, None]) % z
        result.append(Layer(r, slice(int(entries[0]), int(entries[-1]) + 1), bits))
    return tuple(result)


def edge_count(bg, m):
    return int(np.count_nonzero(base_graph(bg).row < m))


def syndrome(bg, z, m, codeword):
    """Check bits of the m-row code, blocks x (m z); all zero for a codeword."""
    word = np.atleast_2d(np.asarray(codeword, dtype=np.uint8))
    checks = np.zeros((word.shape[0], m, z), dtype=np.uint8)
    for layer in layers(bg, z, m):
        checks[:, layer.row] = np.bitwise_xor.reduce(word[:, layer.bits], axis=1)
    return checks.reshape(word.shape[0], m * z)


# =============================================================================
# Encoder
# =============================================================================

def encode(bg, z, info, m=None):
    """Codeword bits 0 to (kb + m) z - 1 of the K = kb z information bits.

    info is K bits or blocks x K bits; the result has the same number of
    dimensions. m defaults to every row of the base graph.
    """
    graph = base_graph(bg)
    kb = graph.kb
    m = graph.rows if m is None else m
    info = np.asarray(info, dtype=np.uint8)
    single = info.ndim == 1
    info = np.atleast_2d(info)
    blocks = info.shape[0]
    if info.shape[1] != kb * z:
        raise ValueError('expected %d information bits, got %d' % (kb * z, info.shape[1]))

    word = np.zeros((blocks, graph.cols, z), dtype=np.uint8)
    word[:, :kb] = info.reshape(blocks, kb, z)
    shifts = graph.shifts(z)
    lanes = np.arange(z)

    # Parity columns still unknown hold zeros, so a row sum taken over the
    # whole row leaves exactly the value the next parity block must cancel.
    def row_sum(r):
        total = np.zeros((blocks, z), dtype=np.uint8)
        for e in graph.row_entries(r):
            total ^= word[:, graph.col[e], (lanes + shifts[e]) % z]
        return total

    # first core parity column
    lam = row_sum(0) ^ row_sum(1) ^ row_sum(2) ^ row_sum(3)
    core = [int(shifts[e]) for e in np.flatnonzero((graph.col == kb) & (graph.row < 4))]
    odd = [p for p in set(core) if core.count(p) % 2 == 1]
    if len(odd) != 1:
        raise ValueError('BG%d core parity block is not invertible at z = %d' % (bg, z))
    word[:, kb] = np.roll(lam, odd[0], axis=1)

    # rest of the dual diagonal
    for r in range(3):
        word[:, kb + 1 + r] = row_sum(r)

    # identity extension
    for r in range(4, m):
        word[:, kb + r] = row_sum(r)

    codeword = word[:, :kb + m].reshape(blocks, (kb + m) * z)
    return codeword[0] if single else codeword


# =============================================================================
# CRC
# =============================================================================

def crc_remainder(bits, kind):
    """Remainder of the bits (first bit the highest power) by the generator.

    bits is n bits or blocks x n bits; returns an int or an array of ints.
    """
    length, poly = CRC_POLYS[kind]
    bits = np.asarray(bits, dtype=np.int64)
    single = bits.ndim == 1
    bits = np.atleast_2d(bits)
    top = 1 << length
    full = top | poly
    register = np.zeros(bits.shape[0], dtype=np.int64)
    for n in range(bits.shape[1]):
        register = (register << 1) | bits[:, n]
        register ^= np.where(register & top, full, 0)
    return int(register[0]) if single else register


def crc_attach(payload, kind):
    """Payload followed by its CRC, so that the whole divides exactly."""
    length, _ = CRC_POLYS[kind]
    payload = np.asarray(payload, dtype=np.uint8)
    padded = np.concatenate([payload, np.zeros(payload.shape[:-1] + (length,), dtype=np.uint8)], axis=-1)
    parity = np.asarray(crc_remainder(padded, kind))
    parity_bits = (parity[..., None] >> np.arange(length - 1, -1, -1)) & 1
    return np.concatenate([payload, parity_bits.astype(np.uint8)], axis=-1)


# =============================================================================
# Channel
# =============================================================================

LLR_FRACTION = 4
LLR_LOW      = -128
LLR_HIGH     = 127


def sigma_from_ebn0(ebn0_db, rate):
    """Noise deviation of unit-energy BPSK at Eb/N0 for the given code rate."""
    return float(np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))))


def sigma_from_esn0(esn0_db):
    return float(np.sqrt(1.0 / (2.0 * 10.0 ** (esn0_db / 10.0))))


def bpsk_awgn(bits, sigma, rng):
    """Received values y = 1 - 2 b plus Gaussian noise of deviation sigma."""
    bits = np.asarray(bits)
    return 1.0 - 2.0 * bits + sigma * rng.standard_normal(bits.shape)


def channel_llrs(received, sigma):
    return 2.0 * np.asarray(received) / sigma ** 2


def quantize_llrs(llrs):
    """8-bit LLRs with two fractional bits.

    Rounds half away from zero, so a small LLR keeps its sign, then saturates
    to the byte range.
    """
    scaled = LLR_FRACTION * np.asarray(llrs, dtype=np.float64)
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, LLR_LOW, LLR_HIGH).astype(np.int16)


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

#!/usr/bin/env python3
# =============================================================================
# gen_graph_vectors.py : expected graph unit results from the data file
# =============================================================================

import argparse
import sys
from pathlib import Path

ROOT      = Path(__file__).resolve().parents[3]
DATA_PATH = ROOT / 'dv' / 'tests' / 'fixtures' / 'nr_ldpc_base_graphs.txt'

SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
Z_LIMIT   = 384


def lifting_sizes():
    """(z, set index) for every lifting size of 3GPP TS 38.212, Table 5.3.2-1."""
    sizes = []
    for index, base in enumerate(SET_BASES):
        z = base
        while z <= Z_LIMIT:
            sizes.append((z, index))
            z *= 2
    return sorted(sizes)


def main():
    parser = argparse.ArgumentParser(description='graph unit vectors')
    parser.add_argument('--data', type=Path, default=DATA_PATH)
    parser.add_argument('--out', type=Path, required=True)
    args = parser.parse_args()

    entries = []
    with open(args.data) as handle:
        for text in handle:
            text = text.strip()
            if text and not text.startswith('#'):
                entries.append([int(word) for word in text.split()])
    if len(entries) != 316 + 197:
        print('%s: %d entries, expected 513' % (args.data, len(entries)), file=sys.stderr)
        return 1

    degrees = {}
    for bg, row, *_ in entries:
        degrees[(bg, row)] = degrees.get((bg, row), 0) + 1

    # bg is written as the hardware code, 0 for base graph 1
    sizes = lifting_sizes()
    lines = ['# D bg layer degree', '# E bg layer z set col shift']
    for (bg, row), degree in sorted(degrees.items()):
        lines.append('D %d %d %d' % (bg - 1, row, degree))
    for z, index in sizes:
        for bg, row, col, *values in entries:
            lines.append('E %d %d %d %d %d %d' % (bg - 1, row, z, index, col, values[index] % z))
    args.out.write_text('\n'.join(lines) + '\n')
    print('%d layers, %d edges, %d lifting sizes' % (len(degrees), len(entries), len(sizes)))
    return 0


if __name__ == '__main__':
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# pe_ref.py : tree-walk stimulus and eager-copy reference of pe
# =============================================================================
"""Writes the vector file of the pe testbench.

Jobs of random length N are walked as the decoder's scheduler walks the code
tree, with random leaf types, rate-0 nodes, channel values, partial-sum bits
and path forks. The reference keeps a full private copy of every stage for
every slot, and a fork copies all stages of the parent. The channel and
stage widths are read from the package. Lines:

  build L_MAX P NMAX_LOG CH_W LLR_W
  c OPV KIND G ROOT STAGE ROW LAST LEAF LTYPE CHA CHB BETA FORK PARENT LCHK LEAF PEN
  end

One c line is one clock cycle. The inputs are driven in that cycle and the
outputs are compared in it: the leaf LLRs when LCHK is 1, the rate-0
penalties always. CHA, CHB, BETA, PARENT, LEAF and PEN are hexadecimal, slot
or lane i in the i-th field from the least significant bit.
"""

import argparse
import os
import random
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

# =============================================================================
# Contract values
# =============================================================================

N_MIN_LOG = 5

OP_STAGE, OP_RATE0, OP_LEAF = 0, 1, 2
LEAF_FROZEN, LEAF_INFO, LEAF_PC = 0, 1, 2

INFO_IDLE = 2
JOB_END_IDLE = 3

# channel and stage widths, read from the package by read_widths()
CH_W = CH_MAX = LLR_W = LLR_MAX = None


def read_widths(path):
    global CH_W, CH_MAX, LLR_W, LLR_MAX
    text = open(path).read()
    widths = {}
    for name in ('CH_W', 'LLR_W'):
        found = re.search(r'localparam\s+int\s+%s\s*=\s*(\d+)\s*;' % name, text)
        if not found:
            raise RuntimeError('%s not found in %s' % (name, path))
        widths[name] = int(found.group(1))
    CH_W, LLR_W = widths['CH_W'], widths['LLR_W']
    CH_MAX = (1 << (CH_W - 1)) - 1
    LLR_MAX = (1 << (LLR_W - 1)) - 1


def sat(value):
    return max(-LLR_MAX, min(LLR_MAX, value))


def f_op(a, b):
    mag = min(abs(a), abs(b))
    return -mag if (a < 0) != (b < 0) else mag


def g_op(a, b, beta):
    return sat(b - a if beta else b + a)


def ctz(value):
    return (value & -value).bit_length() - 1


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return '%x' % word


# =============================================================================
# Codes and walk
# =============================================================================

def leaf_types(n, rng):
    """Random leaf types, with whole subtrees frozen or informative."""
    types = [LEAF_FROZEN] * (1 << n)
    p_frozen = rng.choice([0.08, 0.15, 0.25])
    p_info = rng.choice([0.0, 0.03, 0.08])
    leaf_weights = rng.choice([(4, 4, 1), (2, 6, 1), (6, 2, 1), (1, 1, 1)])

    def fill(s, v):
        first = v << s
        pick = rng.random()
        if s >= 1 and s < n and pick < p_frozen:
            return
        if s >= 1 and s < n and pick < p_frozen + p_info:
            for k in range(1 << s):
                types[first + k] = LEAF_INFO
            return
        if s == 0:
            types[first] = rng.choices([LEAF_FROZEN, LEAF_INFO, LEAF_PC], leaf_weights)[0]
            return
        fill(s - 1, 2 * v)
        fill(s - 1, 2 * v + 1)

    fill(n, 0)
    return types


def rate0_table(n, types):
    table = [[False] * (1 << (n - s)) for s in range(n + 1)]
    for v in range(1 << n):
        table[0][v] = types[v] == LEAF_FROZEN
    for s in range(1, n + 1):
        for v in range(1 << (n - s)):
            table[s][v] = table[s - 1][2 * v] and table[s - 1][2 * v + 1]
    return table


def walk(n, types):
    """Node operations in issue order: (kind, stage, g, first leaf)."""
    size = 1 << n
    rate0 = rate0_table(n, types)
    ops = []
    i = 0
    while i < size:
        start = n - 1 if i == 0 else ctz(i)
        start_g = i != 0
        s = start
        while True:
            g = start_g if s == start else False
            if s >= 1 and rate0[s][i >> s]:
                ops.append((OP_RATE0, s, g, i))
                i += 1 << s
                break
            if s >= 1:
                ops.append((OP_STAGE, s, g, i))
                s -= 1
                continue
            ops.append((OP_LEAF, 0, g, i))
            i += 1
            break
    return ops


# =============================================================================
# Reference
# =============================================================================

class Reference:
    """Every slot owns every stage; reads of unwritten values are errors."""

    def __init__(self, l_max, p, nmax_log):
        self.l_max = l_max
        self.p = p
        self.stages = [[[None] * (1 << s) for s in range(nmax_log)] for _ in range(l_max)]

    def node_row(self, slot, stage, row, g, root, channel, beta):
        half = 1 << stage
        lanes = min(half, self.p)
        values = []
        for m in range(lanes):
            index = self.p * row + m
            if root:
                a, b = channel[index], channel[index + half]
            else:
                source = self.stages[slot][stage + 1]
                a, b = source[index], source[index + half]
            if a is None or b is None:
                raise RuntimeError('slot %d reads unwritten stage %d' % (slot, stage + 1))
            values.append(g_op(a, b, (beta[slot] >> m) & 1) if g else f_op(a, b))
        return values

    def stage_row(self, stage, row, g, root, channel, beta):
        for slot in range(self.l_max):
            values = self.node_row(slot, stage, row, g, root, channel, beta)
            for m, value in enumerate(values):
                self.stages[slot][stage][self.p * row + m] = value

    def rate0_row(self, stage, row, g, root, channel, beta):
        pens = []
        for slot in range(self.l_max):
            values = self.node_row(slot, stage, row, g, root, channel, beta)
            pens.append(sum(-v for v in values if v < 0))
        return pens

    def leaf(self, g, beta):
        llrs = []
        for slot in range(self.l_max):
            a, b = self.stages[slot][1]
            if a is None or b is None:
                raise RuntimeError('slot %d reads unwritten stage 1' % slot)
            llrs.append(g_op(a, b, beta[slot] & 1) if g else f_op(a, b))
        return llrs

    def fork(self, parent):
        self.stages = [[list(stage) for stage in self.stages[parent[slot]]]
                       for slot in range(self.l_max)]


# =============================================================================
# Path forks
# =============================================================================

def fork_map(active, l_job, l_max, rng, stats):
    """Parents after an information leaf, with random surviving candidates."""
    survivors = min(2 * active, l_job)
    chosen = set(rng.sample([(l, u) for l in range(active) for u in (0, 1)], survivors))
    parent = [None] * l_max
    givers = []
    freed = []
    for l in range(active):
        count = ((l, 0) in chosen) + ((l, 1) in chosen)
        if count == 0:
            freed.append(l)
        else:
            parent[l] = l
            if count == 2:
                givers.append(l)
    free = sorted(freed + list(range(active, l_job)))
    for giver, slot in zip(givers, free):
        parent[slot] = giver
        if slot in freed:
            stats['reused'] += 1
    if givers:
        stats['shared'] += 1
    if freed:
        stats['killed'] += 1
    # slots left inactive take any row
    for slot in range(l_max):
        if parent[slot] is None:
            parent[slot] = rng.randrange(l_max)
    return parent, survivors


# =============================================================================
# Cycles
# =============================================================================

class Writer:

    def __init__(self, args, rng, handle):
        self.args = args
        self.rng = rng
        self.handle = handle
        self.l_max = args.lmax
        self.p = args.p
        self.nmax_log = args.nmax_log
        self.slot_w = max(1, (args.lmax - 1).bit_length())
        self.pen_w = (args.p * LLR_MAX).bit_length()
        self.stage_w = args.nmax_log.bit_length()
        self.rows_max = max(1, (1 << (args.nmax_log - 1)) // args.p)
        self.row_w = max(1, (self.rows_max - 1).bit_length())
        self.leaf_w = args.nmax_log
        self.cycles = []
        self.leaf_at = {}
        self.pen_at = {}

    def random_channel_row(self):
        return [self.rng.randrange(-(1 << (CH_W - 1)), 1 << (CH_W - 1)) for _ in range(self.p)]

    def random_beta(self):
        return [self.rng.getrandbits(self.p) for _ in range(self.l_max)]

    def cycle(self, op=None, channel_rows=None, fork=None):
        """Appends one cycle; returns its beta bits."""
        beta = self.random_beta()
        line = {'beta': beta}
        if op is None:
            line['op'] = (0, self.rng.randrange(4), self.rng.randrange(2), self.rng.randrange(2),
                          self.rng.randrange(1 << self.stage_w), self.rng.randrange(1 << self.row_w),
                          self.rng.randrange(2), self.rng.randrange(1 << self.leaf_w),
                          self.rng.randrange(3))
        else:
            line['op'] = (1,) + op
        if channel_rows is None:
            channel_rows = (self.random_channel_row(), self.random_channel_row())
        line['cha'], line['chb'] = channel_rows
        if fork is None:
            line['fork'] = (0, [self.rng.randrange(self.l_max) for _ in range(self.l_max)])
        else:
            line['fork'] = (1, fork)
        self.cycles.append(line)
        return beta

    def idle(self, count):
        for _ in range(count):
            self.cycle()

    def write(self):
        out = self.handle
        last = max(list(self.leaf_at) + list(self.pen_at) + [0])
        if last >= len(self.cycles):
            raise RuntimeError('an expected output falls after the last cycle')
        for at, line in enumerate(self.cycles):
            leaf = self.leaf_at.get(at)
            out.write('c %s %s %s %s %d %s %d %s %s\n' % (
                ' '.join(str(x) for x in line['op']),
                pack(line['cha'], CH_W), pack(line['chb'], CH_W),
                pack(line['beta'], self.p),
                line['fork'][0], pack(line['fork'][1], self.slot_w),
                leaf is not None, pack(leaf or [0] * self.l_max, LLR_W),
                pack(self.pen_at.get(at, [0] * self.l_max), self.pen_w)))


def run_job(writer, reference, n, l_job, rng, stats):
    p = writer.p
    size = 1 << n
    channel = [rng.choice([rng.randint(-CH_MAX, CH_MAX), CH_MAX, -CH_MAX, 0, 1, -1])
               for _ in range(size)]
    types = leaf_types(n, rng)
    active = 1
    for kind, stage, g, first in walk(n, types):
        if rng.random() < 0.02:
            writer.idle(rng.randint(1, 3))
        root = stage == n - 1
        if kind == OP_LEAF:
            ltype = types[first]
            at = len(writer.cycles)
            beta = writer.cycle((kind, int(g), 0, 0, 0, 1, first, ltype))
            writer.leaf_at[at + 1] = reference.leaf(g, beta)
            stats['leaves'] += 1
            if ltype == LEAF_INFO:
                writer.idle(INFO_IDLE - 1)
                parent, active = fork_map(active, l_job, writer.l_max, rng, stats)
                writer.cycle(fork=parent)
                reference.fork(parent)
                stats['forks'] += 1
            continue
        half = 1 << stage
        rows = max(1, half // p)
        for row in range(rows):
            rows_in = None
            if root:
                lanes = min(half, p)
                cha = writer.random_channel_row()
                chb = writer.random_channel_row()
                cha[:lanes] = channel[p * row:p * row + lanes]
                chb[:lanes] = channel[half + p * row:half + p * row + lanes]
                rows_in = (cha, chb)
            at = len(writer.cycles)
            op = (kind, int(g), int(root), stage, row, int(row == rows - 1), first, LEAF_FROZEN)
            beta = writer.cycle(op, rows_in)
            if kind == OP_STAGE:
                reference.stage_row(stage, row, g, root, channel, beta)
                stats['stage_rows'] += 1
            else:
                writer.pen_at[at + 2] = reference.rate0_row(stage, row, g, root, channel, beta)
                stats['rate0_rows'] += 1
                if rows > 1:
                    stats['rate0_multi'] += 1
                if root:
                    stats['rate0_root'] += 1
    writer.idle(JOB_END_IDLE)


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, required=True)
    parser.add_argument('--lmax', type=int, default=8)
    parser.add_argument('--p', type=int, default=32)
    parser.add_argument('--nmax-log', type=int, default=10)
    parser.add_argument('--cycles', type=int, default=20000,
                        help='jobs are added until the stimulus is this long')
    parser.add_argument('--package', default=os.path.join(ROOT, 'rtl', 'dzg_polar_pkg.sv'),
                        help='package that gives CH_W and LLR_W')
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    read_widths(args.package)

    rng = random.Random(args.seed)
    stats = dict.fromkeys(['jobs', 'leaves', 'forks', 'stage_rows', 'rate0_rows', 'rate0_multi',
                           'rate0_root', 'reused', 'shared', 'killed'], 0)
    lists = [l for l in (1, 2, 4, 8) if l <= args.lmax]
    with open(args.out, 'w') as handle:
        handle.write('build %d %d %d %d %d\n' % (args.lmax, args.p, args.nmax_log, CH_W, LLR_W))
        writer = Writer(args, rng, handle)
        reference = Reference(args.lmax, args.p, args.nmax_log)
        writer.idle(2)
        while len(writer.cycles) < args.cycles:
            # the first jobs take the largest and the smallest N and the full list
            if stats['jobs'] == 0:
                n, l_job = args.nmax_log, args.lmax
            elif stats['jobs'] == 1:
                n, l_job = N_MIN_LOG, args.lmax
            else:
                n, l_job = rng.randint(N_MIN_LOG, args.nmax_log), rng.choice(lists)
            run_job(writer, reference, n, l_job, rng, stats)
            stats['jobs'] += 1
        writer.write()
        handle.write('end\n')

    print(' '.join('%s %d' % item for item in stats.items()), 'cycles %d' % len(writer.cycles))
    # every test must reach forks that kill and share paths, and rate-0 rows
    missing = [key for key in ('forks', 'rate0_rows', 'stage_rows', 'leaves') if stats[key] == 0]
    if args.lmax > 1:
        missing += [key for key in ('reused', 'shared', 'killed') if stats[key] == 0]
    if missing:
        print('stimulus misses: %s' % ', '.join(missing))
        return 1
    return 0


if __name__ == '__main__':
    sys.exit(main())

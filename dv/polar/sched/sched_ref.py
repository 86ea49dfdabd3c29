#!/usr/bin/env python3
# =============================================================================
# sched_ref.py : polar sched stimulus and expected operation streams
# =============================================================================
"""Writes the vector file of the polar sched testbench.

Each job is a legal code of random A and E, or a job rejected at its header
(err 1 to 4), or a job whose load ends with a length error (err 5 or 6). The
expected operations follow the depth-first walk of the code tree, one line per
issued row. Lines:

  jobs COUNT
  job TAG ERR LOAD_ERR A E K N_LOG CRC11 PC PC_WM MODE LIST_LOG CYCLES OPS
  leaves TYPES                         one digit per leaf: 0 frozen, 1 info, 2 PC
  op KIND G ROOT STAGE ROW LAST LEAF LTYPE

CYCLES is the decode time of the cost table, operations plus job end.
"""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'model'))

import nr_polar  # noqa: E402
import polar_model  # noqa: E402

# =============================================================================
# Contract values
# =============================================================================

OP_STAGE = 0
OP_RATE0 = 1
OP_LEAF = 2
MODES = {nr_polar.REPETITION: 0, nr_polar.PUNCTURING: 1, nr_polar.SHORTENING: 2}
ERR_SHORT = 5
ERR_LONG = 6

# =============================================================================
# Walk
# =============================================================================


def rows(stage, lanes):
    return max(1, (1 << stage) // lanes)


def node_ops(cons, lanes, stage, node, g, out):
    """Operations of one node and its subtree, as (fields, cycles)."""
    n = cons.n
    first = node << stage
    root = int(stage == n - 1)
    if stage == 0:
        ltype = int(cons.leaf[first])
        out.append((OP_LEAF, g, root, 0, 0, 1, first, ltype))
        return
    rate0 = bool(cons.rate0[stage][node])
    kind = OP_RATE0 if rate0 else OP_STAGE
    count = rows(stage, lanes)
    for row in range(count):
        out.append((kind, g, root, stage, row, int(row == count - 1), first, 0))
    if not rate0:
        node_ops(cons, lanes, stage - 1, 2 * node, 0, out)
        node_ops(cons, lanes, stage - 1, 2 * node + 1, 1, out)


def job_ops(cons, lanes):
    out = []
    node_ops(cons, lanes, cons.n - 1, 0, 0, out)
    node_ops(cons, lanes, cons.n - 1, 1, 1, out)
    return out


def op_cycles(ops):
    cycles = 0
    for kind, _, _, _, _, _, _, ltype in ops:
        cycles += polar_model.INFO_LEAF_CYCLES if kind == OP_LEAF and ltype == nr_polar.INFO else 1
    return cycles + polar_model.JOB_END_CYCLES


# =============================================================================
# Jobs
# =============================================================================

FIXED = ((501, 1024), (19, 64))


def random_code(rng, max_log):
    while True:
        a = rng.choice((rng.randint(12, 19), rng.randint(20, 120), rng.randint(12, 1012)))
        k = a + (6 if a <= 19 else 11)
        e = rng.randint(k + 3, min(8192, 4 * k + rng.choice((0, 64, 1024))))
        try:
            params = nr_polar.derive(a, e)
            if params.n > max_log:
                continue
            nr_polar.construct(a, e)
        except ValueError:
            continue
        return a, e


def write_job(out, lanes, tag, err, load_err, a, e, lst):
    if err:
        out.append('job %d %d 0 %d %d 0 0 0 0 0 0 0 0 0' % (tag, err, a, e))
        return
    cons = nr_polar.construct(a, e)
    p = cons.params
    ops = job_ops(cons, lanes)
    cycles = op_cycles(ops)
    assert cycles == polar_model.decode_cycles(cons, lanes)
    if load_err:
        ops = []
    out.append('job %d 0 %d %d %d %d %d %d %d %d %d %d %d %d' % (
        tag, load_err, a, e, p.k, p.n, int(p.l_crc == 11), int(p.n_pc > 0), p.n_wm, MODES[p.mode],
        lst, cycles, len(ops)))
    out.append('leaves ' + ''.join(str(int(t)) for t in cons.leaf))
    out.extend('op %d %d %d %d %d %d %d %d' % op for op in ops)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--jobs', type=int, default=24)
    parser.add_argument('--errors', type=int, default=20, help='percent of jobs with an error')
    parser.add_argument('--max-log', type=int, default=10, help='largest n of a random code')
    parser.add_argument('--p', type=int, default=32, help='processing elements per path')
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    for index in range(args.jobs):
        tag = rng.randrange(1 << 16)
        lst = rng.randrange(4)
        if index < len(FIXED) and nr_polar.derive(*FIXED[index]).n <= args.max_log:
            a, e = FIXED[index]
        else:
            a, e = random_code(rng, args.max_log)
        err = load_err = 0
        if rng.randrange(100) < args.errors:
            if rng.randrange(2):
                err = rng.randint(1, 4)
            else:
                load_err = rng.choice((ERR_SHORT, ERR_LONG))
        write_job(lines, args.p, tag, err, load_err, a, e, lst)

    with open(args.out, 'w') as handle:
        handle.write('jobs %d\n' % args.jobs)
        handle.write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()

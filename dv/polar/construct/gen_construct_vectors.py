#!/usr/bin/env python3
# =============================================================================
# gen_construct_vectors.py : construct unit jobs and expected maps
# =============================================================================

import argparse
import math
import random
import sys
from fractions import Fraction
from pathlib import Path

ROOT       = Path(__file__).resolve().parents[3]
TABLE_PATH = ROOT / 'dv' / 'tests' / 'fixtures' / 'nr_polar_tables.txt'
MODEL_DIR  = ROOT / 'dv' / 'polar' / 'model'

N_MIN_LOG  = 5
N_STD_LOG  = 10
A_MIN      = 12
A_MAX      = 1012
A_CRC6_MAX = 19
E_MAX      = 8192
N_PC       = 3
WM_EDGE    = 192

REPEAT, PUNCT, SHORTEN = 0, 1, 2
FROZEN, INFO, PC = 0, 1, 2

# payload sizes whose every E-boundary is swept: the CRC6 and CRC11 edges,
# 16 K = 7 E at K = 21, 35 and 350, E = 3N/4 at N = 1,024, and the largest A
SWEEP_A = (12, 15, 19, 20, 24, 200, 339, 1012)
RANDOM_PAIRS = 40
ERR_SHARE = 0.15
BURST_SHARE = 0.05

# Puncturing codes whose map changes when T moves by one. T shares most of
# its positions with the punctured ones, so few codes show it, all with E
# from 3N/4 up. Below 3N/4 a search over every A and E found none, so a T
# one off there cannot be seen, and the codes of T2_PAIRS change when it
# moves by two.
T_PAIRS = ((13, 48), (15, 50), (23, 96), (31, 99), (42, 192), (67, 195), (95, 384), (158, 395),
           (172, 768), (375, 899))
T2_PAIRS = ((12, 42), (21, 74), (24, 92), (42, 188), (93, 380), (168, 764))
T_SEARCH = 12


# =============================================================================
# Tables
# =============================================================================

def read_tables(path=TABLE_PATH):
    tables = {'Q': [], 'P': []}
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if words and words[0] in tables:
                tables[words[0]].extend(int(word) for word in words[2:])
    sequence, pattern = tables['Q'], tables['P']
    if sorted(sequence) != list(range(1024)) or sorted(pattern) != list(range(32)):
        raise SystemExit('%s: Q or P is not a permutation' % path)
    return sequence, pattern


# =============================================================================
# Reference construction, written from the rules of TS 38.212 5.3.1 and 6.3.1
# =============================================================================

class Impossible(Exception):
    pass


def derive(a, e, nmax_log):
    l_crc = 6 if a <= A_CRC6_MAX else 11
    k = a + l_crc
    n_pc = N_PC if a <= A_CRC6_MAX else 0
    n_wm = 1 if n_pc and e - k + 3 > WM_EDGE else 0
    c = math.ceil(math.log2(e))
    if 2 ** c < e or 2 ** (c - 1) >= e:
        raise SystemExit('log2 rounding at E = %d' % e)
    n1 = c - 1 if Fraction(e) <= Fraction(9, 8) * 2 ** (c - 1) and Fraction(k) < Fraction(9, 16) * e else c
    n2 = math.ceil(math.log2(8 * k))
    # the ingress of a small build clamps n to N_MAX
    n = max(min(n1, n2, N_STD_LOG, nmax_log), N_MIN_LOG)
    size = 2 ** n
    if e >= size:
        mode = REPEAT
    elif Fraction(k) <= Fraction(7, 16) * e:
        mode = PUNCT
    else:
        mode = SHORTEN
    return dict(a=a, e=e, k=k, n_pc=n_pc, n_wm=n_wm, n=n, mode=mode, crc11=int(l_crc == 11))


def punct_t(size, e, shift=0):
    if Fraction(e) >= Fraction(3, 4) * size:
        t = math.ceil(Fraction(3, 4) * size - Fraction(e, 2))
        integer = (3 * size - 2 * e + 3) // 4
    else:
        t = math.ceil(Fraction(9, 16) * size - Fraction(e, 4))
        integer = (9 * size - 4 * e + 15) // 16
    t = max(t + shift, 0)
    if shift == 0 and t != max(integer, 0):
        raise SystemExit('T of N = %d E = %d: %d by ceiling, %d in integers' % (size, e, t, integer))
    return t


def construct(p, sequence, pattern, t_shift=0):
    size = 2 ** p['n']
    block = size // 32
    inter = [pattern[(32 * m) // size] * block + m % block for m in range(size)]
    frozen = set()
    if p['mode'] == PUNCT:
        frozen.update(inter[:size - p['e']])
        frozen.update(range(punct_t(size, p['e'], t_shift)))
    elif p['mode'] == SHORTEN:
        frozen.update(inter[p['e']:])

    # ascending reliability
    usable = [d for d in sequence if d < size and d not in frozen]
    count = p['k'] + p['n_pc']
    if len(usable) < count:
        raise Impossible()
    chosen = usable[len(usable) - count:]
    pcs = list(chosen[:p['n_pc'] - p['n_wm']])
    if p['n_wm']:
        best = None
        for d in reversed(chosen[p['n_pc']:]):
            if best is None or bin(d).count('1') < bin(best).count('1'):
                best = d
        pcs.append(best)

    leaf = [FROZEN] * size
    for d in chosen:
        leaf[d] = INFO
    for d in pcs:
        leaf[d] = PC
    if leaf.count(INFO) != p['k']:
        raise SystemExit('A = %d E = %d: %d information leaves' % (p['a'], p['e'], leaf.count(INFO)))
    rate0 = {}
    for s in range(1, p['n']):
        span = 2 ** s
        rate0[s] = [int(all(x == FROZEN for x in leaf[v * span:(v + 1) * span]))
                    for v in range(size // span)]
    return leaf, rate0


def model_check(p, leaf, rate0):
    """Compare with the shared model where it is committed and the code is standard."""
    if not (MODEL_DIR / 'nr_polar.py').exists():
        return False
    sys.path.insert(0, str(MODEL_DIR))
    import nr_polar
    standard = nr_polar.derive(p['a'], p['e'])
    if standard.n != p['n']:
        return False
    cons = nr_polar.construct(p['a'], p['e'])
    if [int(x) for x in cons.leaf] != leaf:
        raise SystemExit('A = %d E = %d: leaf types differ from the model' % (p['a'], p['e']))
    for s in range(1, p['n']):
        if [int(x) for x in cons.rate0[s]] != rate0[s]:
            raise SystemExit('A = %d E = %d: rate-0 flags of stage %d differ from the model'
                             % (p['a'], p['e'], s))
    return True


# =============================================================================
# Sweep
# =============================================================================

def features(a, e, nmax_log):
    p = derive(a, e, nmax_log)
    size = 2 ** p['n']
    branch = 4 * e >= 3 * size
    return (p['n'], p['mode'], p['n_wm'], branch)


def e_range(a):
    k = a + (6 if a <= A_CRC6_MAX else 11)
    return k + (N_PC if a <= A_CRC6_MAX else 0), E_MAX


def boundary_pairs(a, nmax_log):
    """Both sides of every E where a derived rule changes, and the ends."""
    low, high = e_range(a)
    pairs = {(a, low), (a, high)}
    last = features(a, low, nmax_log)
    for e in range(low + 1, high + 1):
        now = features(a, e, nmax_log)
        if now != last:
            pairs.update({(a, e - 1), (a, e)})
        last = now
    return pairs


def t_sensitive(a, e, nmax_log, sequence, pattern, step=1):
    p = derive(a, e, nmax_log)
    if p['mode'] != PUNCT or p['n'] > nmax_log:
        return False
    try:
        leaf = construct(p, sequence, pattern)[0]
        return any(construct(p, sequence, pattern, shift)[0] != leaf for shift in (-step, step))
    except Impossible:
        return False


def t_pairs(nmax_log, rng, sequence, pattern):
    """The listed T-sensitive codes of the build, and more found at random."""
    pairs = set()
    for step, listed in ((1, T_PAIRS), (2, T2_PAIRS)):
        for a, e in listed:
            if derive(a, e, N_STD_LOG)['n'] > nmax_log:
                continue
            if not t_sensitive(a, e, nmax_log, sequence, pattern, step):
                raise SystemExit('A = %d E = %d does not depend on T' % (a, e))
            pairs.add((a, e))
    for n in range(6, min(nmax_log, N_STD_LOG) + 1):
        size = 2 ** n
        for _ in range(T_SEARCH):
            e = 3 * size // 4 + rng.randint(0, size // 8)
            k = rng.randint(size // 16 + 1, 7 * e // 16)
            a = k - (6 if k - 6 <= A_CRC6_MAX else 11)
            if a >= A_MIN and t_sensitive(a, e, nmax_log, sequence, pattern):
                pairs.add((a, e))
    return pairs


def sweep(nmax_log, rng, sequence, pattern):
    pairs = set()
    for a in SWEEP_A:
        pairs |= boundary_pairs(a, nmax_log)
    pairs |= t_pairs(nmax_log, rng, sequence, pattern)
    for _ in range(RANDOM_PAIRS):
        a = rng.randint(A_MIN, A_MAX)
        low, high = e_range(a)
        # most random codes short enough to be built below N_MAX
        e = rng.randint(low, min(high, low + rng.choice((8, 64, 512, 2048, 8192))))
        pairs.add((a, e))
    # a small build also gets random codes of its own lengths
    size = 2 ** nmax_log
    while nmax_log < N_STD_LOG and len([1 for a, e in pairs if derive(a, e, nmax_log)['n'] == nmax_log
                                        and e < 2 * size]) < RANDOM_PAIRS:
        a = rng.randint(A_MIN, max(A_MIN, size // 2 - 11))
        low, _ = e_range(a)
        pairs.add((a, rng.randint(low, low + 2 * size)))
    return sorted(pairs)


# =============================================================================
# Output
# =============================================================================

def job_line(tag, err, p, rng):
    return 'J %d %d %d %d %d %d %d %d %d %d %d %d %d' % (
        tag, err, p['a'], p['e'], p['k'], p['n'], p['crc11'], int(p['n_pc'] > 0), p['n_wm'],
        p['mode'], rng.randint(0, 3), rng.randint(0, 1), rng.randint(0, 3))


def main():
    parser = argparse.ArgumentParser(description='Write construct unit jobs and expected maps.')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--nmax-log', type=int, default=N_STD_LOG)
    parser.add_argument('--out', type=Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    sequence, pattern = read_tables()
    jobs = []
    skipped = 0
    checked = 0
    for a, e in sweep(args.nmax_log, rng, sequence, pattern):
        p = derive(a, e, args.nmax_log)
        try:
            leaf, rate0 = construct(p, sequence, pattern)
        except Impossible:
            skipped += 1
            continue
        checked += model_check(p, leaf, rate0)
        jobs.append((p, leaf, rate0))
    rng.shuffle(jobs)

    lines = ['# J tag err a e k n_log crc11 pc pc_wm mode list_log bank map',
             '# T leaf types of leaves 0 to N - 1, then R stage and its rate-0 flags from node 0']
    sizes = {}
    tag = 0
    for p, leaf, rate0 in jobs:
        # header-error descriptors with random fields, which pass unchanged
        burst = rng.randint(5, 8) if tag == 0 or rng.random() < BURST_SHARE else 0
        while burst > 0 or rng.random() < ERR_SHARE:
            burst -= 1
            junk = dict(a=rng.randint(0, 1023), e=rng.randint(0, 16383), k=rng.randint(0, 1023),
                        n=rng.randint(0, 15), crc11=rng.randint(0, 1), n_pc=rng.randint(0, 1),
                        n_wm=rng.randint(0, 1), mode=rng.randint(0, 3))
            lines.append(job_line(tag, rng.randint(1, 4), junk, rng))
            tag += 1
        lines.append(job_line(tag, 0, p, rng))
        lines.append('T ' + ''.join(str(x) for x in leaf))
        for s in range(1, p['n']):
            lines.append('R %d %s' % (s, ''.join(str(x) for x in rate0[s])))
        sizes[2 ** p['n']] = sizes.get(2 ** p['n'], 0) + 1
        tag += 1
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text('\n'.join(lines) + '\n')
    print('%d jobs (%d checked against the model, %d not constructible below N_MAX), per N: %s'
          % (len(jobs), checked, skipped, ', '.join('%d: %d' % item for item in sorted(sizes.items()))))
    return 0


if __name__ == '__main__':
    sys.exit(main())

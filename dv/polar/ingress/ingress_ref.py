#!/usr/bin/env python3
# =============================================================================
# ingress_ref.py : polar ingress stream and expected results
# =============================================================================

import argparse
import random
import sys
from pathlib import Path

ROOT       = Path(__file__).resolve().parents[3]
TABLE_PATH = ROOT / 'dv' / 'tests' / 'fixtures' / 'nr_polar_tables.txt'

A_MIN, A_MAX = 12, 1012
E_MAX        = 8192
CH_MAX       = 15
BEAT_LLRS    = 16

ERR_NONE, ERR_A, ERR_E, ERR_LIST, ERR_RESERVED, ERR_SHORT, ERR_LONG = range(7)
RM_REPEAT, RM_PUNCT, RM_SHORTEN = range(3)


def read_pattern(path=TABLE_PATH):
    """Sub-block interleaver pattern P(i) from the fixture table."""
    pattern = []
    for text in path.read_text().splitlines():
        words = text.split()
        if words and words[0] == 'P':
            pattern.extend(int(word) for word in words[2:])
    if sorted(pattern) != list(range(32)):
        raise ValueError('%s: bad interleaver pattern' % path)
    return pattern


# =============================================================================
# Header rules
# =============================================================================

def header_error(a, e, size, reserved, l_max):
    if not A_MIN <= a <= A_MAX:
        return ERR_A
    k_pc = a + (9 if a <= 19 else 11)
    if e < k_pc or e > E_MAX:
        return ERR_E
    if size not in (1, 2, 4, 8) or size > l_max:
        return ERR_LIST
    if reserved:
        return ERR_RESERVED
    return ERR_NONE


def derive(a, e, n_max_log):
    """Code parameters of a good header, in integers only."""
    crc11 = a > 19
    k = a + (11 if crc11 else 6)
    pc = not crc11
    pc_wm = pc and e - k + 3 > 192
    c = (e - 1).bit_length()
    n1 = c - 1 if 8 * e <= 9 * (1 << (c - 1)) and 16 * k < 9 * e else c
    n2 = (8 * k - 1).bit_length()
    n = max(min(n1, n2, n_max_log), 5)
    size = 1 << n
    if e >= size:
        mode = RM_REPEAT
    elif 16 * k <= 7 * e:
        mode = RM_PUNCT
    else:
        mode = RM_SHORTEN
    return dict(k=k, n=n, crc11=int(crc11), pc=int(pc), pc_wm=int(pc_wm), mode=mode)


def unsent(n, e, mode, pattern):
    """Codeword positions that rate matching did not send."""
    size = 1 << n
    block = size // 32
    j = [pattern[(32 * i) // size] * block + i % block for i in range(size)]
    if mode == RM_PUNCT:
        return set(j[:size - e])
    if mode == RM_SHORTEN:
        return set(j[e:])
    return set()


def channel_value(byte, position, forced, mode):
    if position in forced:
        return 0 if mode == RM_PUNCT else CH_MAX
    return max(-CH_MAX, min(CH_MAX, byte))


# =============================================================================
# Jobs
# =============================================================================

class Stream:
    def __init__(self, l_max, n_max_log, pattern):
        self.l_max = l_max
        self.n_max_log = n_max_log
        self.pattern = pattern
        self.lines = []
        self.tag = 0
        self.jobs = 0
        self.good = 0

    def beat(self, last, value):
        self.lines.append('S %d %032x' % (last, value))

    def header(self, a, e, size, reserved=0, last=False):
        self.tag = (self.tag + 0x3B1) & 0xFFFF
        value = self.tag | (a << 16) | (e << 32) | (size << 48) | (reserved << 56)
        self.beat(int(last), value)
        err = header_error(a, e, size, reserved, self.l_max)
        self.jobs += 1
        if err != ERR_NONE:
            self.lines.append('D %d %d 0 0 0 0 0 0 0 0 0' % (self.tag, err))
            return err, None
        p = derive(a, e, self.n_max_log)
        self.lines.append('D %d %d %d %d %d %d %d %d %d %d %d'
                          % (self.tag, err, a, e, p['k'], p['n'], p['crc11'], p['pc'],
                             p['pc_wm'], p['mode'], size.bit_length() - 1))
        self.good += 1
        return err, p

    def job(self, rng, a, e, size, reserved=0, extra=0, cut=None):
        """One job: extra < 0 ends it that many beats early (SHORT), extra > 0
        sends more beats (LONG), cut places a soft reset before that LLR beat."""
        err, p = self.header(a, e, size, reserved, last=False)
        n = p['n'] if p else rng.randint(5, self.n_max_log)
        expected = (1 << n) // BEAT_LLRS
        count = max(expected + extra, 1)
        values = []
        for index in range(count):
            if cut is not None and index == cut:
                self.lines.append('R')
            data = [rng.choice((-128, -127, 127, 0, CH_MAX, -CH_MAX, CH_MAX + 1, -CH_MAX - 1))
                    if rng.random() < 0.2 else rng.randint(-128, 127)
                    for _ in range(BEAT_LLRS)]
            values.extend(data)
            word = 0
            for lane, byte in enumerate(data):
                word |= (byte & 0xFF) << (8 * lane)
            self.beat(int(index == count - 1), word)
        if p is None or cut is not None:
            return
        if count < expected:
            self.lines.append('L %d' % ERR_SHORT)
            return
        self.lines.append('L %d' % (ERR_NONE if count == expected else ERR_LONG))
        forced = unsent(n, e, p['mode'], self.pattern)
        contents = [channel_value(values[m], m, forced, p['mode']) for m in range(1 << n)]
        self.lines.append('C %d %s' % (1 << n, ' '.join(str(v) for v in contents)))

    def short_header(self, a, e, size):
        err, _ = self.header(a, e, size, last=True)
        if err == ERR_NONE:
            self.lines.append('L %d' % ERR_SHORT)


def legal_e(rng, a, n_max_log):
    k_pc = a + (9 if a <= 19 else 11)
    return rng.randint(k_pc, min(E_MAX, max(k_pc, (1 << n_max_log) * 2)))


def sweep_pairs(n_max_log):
    """(A, E) at the edges of every rule of the code length."""
    a_values = [12, 13, 18, 19, 20, 21, 22, 40, 64, 100, 128, 160, 200, 255, 256, 300, 360,
                400, 500, 511, 512, 600, 700, 800, 853, 900, 1000, 1011, 1012]
    pairs = set()
    for a in a_values:
        k = a + (6 if a <= 19 else 11)
        k_pc = a + (9 if a <= 19 else 11)
        edges = [k_pc, k_pc + 1, E_MAX, E_MAX - 1, k + 189, k + 190, k + 188]
        for c in range(5, 14):
            base = 1 << (c - 1)
            edges += [base, base + 1, (9 * base) // 8, (9 * base) // 8 + 1, 2 * base]
        for ratio_e in (16 * k // 9, 16 * k // 9 + 1, 16 * k // 7, 16 * k // 7 + 1):
            edges += [ratio_e - 1, ratio_e, ratio_e + 1]
        for n in range(5, 11):
            edges += [(1 << n) - 1, 1 << n, (1 << n) + 1]
        for e in edges:
            if k_pc <= e <= E_MAX:
                pairs.add((a, e))
    return sorted(pairs)


def build(args):
    rng = random.Random(args.seed)
    stream = Stream(args.lmax, args.nmax_log, read_pattern())
    sizes = [size for size in (1, 2, 4, 8) if size <= args.lmax]

    if args.mix in ('sweep', 'all'):
        for a, e in sweep_pairs(args.nmax_log):
            stream.short_header(a, e, rng.choice(sizes))
        for a in range(A_MIN, A_MAX + 1, 7):
            stream.short_header(a, legal_e(rng, a, 10), rng.choice(sizes))

        # every check alone and in pairs, for the order of the codes
        bad = [(0, 100, 1), (11, 100, 1), (1013, 2000, 1), (0xFFFF, 100, 2), (20, 30, 1),
               (19, 27, 1), (19, 28, 1), (20, 31, 2), (20, 32, 2), (100, 8193, 4),
               (100, 0xFFFF, 8), (100, 200, 0), (100, 200, 3), (100, 200, 16),
               (100, 200, 255), (100, 200, 5), (100, 200, 8), (100, 200, 4)]
        for a, e, size in bad:
            stream.short_header(a, e, size)
            stream.job(rng, a, e, size, reserved=1 << rng.randint(0, 71),
                       extra=rng.randint(-1, 2))

    if args.mix in ('jobs', 'all', 'reset'):
        for index in range(args.jobs):
            n = rng.randint(5, args.nmax_log)
            size = 1 << n
            mode = rng.choice((RM_REPEAT, RM_PUNCT, RM_SHORTEN))
            for _ in range(200):
                a = rng.randint(A_MIN, min(A_MAX, size // 2))
                if mode == RM_REPEAT:
                    e = rng.randint(size, min(E_MAX, 2 * size))
                else:
                    e = rng.randint(max(a + 11, size // 2), size - 1)
                p = derive(a, e, args.nmax_log) if header_error(a, e, 1, 0, 8) == ERR_NONE \
                    else None
                if p and p['n'] == n and p['mode'] == mode:
                    break
            else:
                a, e = 100, 4 * size
            choice = rng.random()
            if choice < 0.1:
                extra = -rng.randint(1, size // BEAT_LLRS)
            elif choice < 0.2:
                extra = rng.randint(1, 4)
            else:
                extra = 0
            if rng.random() < 0.05:
                stream.job(rng, a, e, rng.choice((3, 0, 16)), extra=extra)
            elif args.mix == 'reset' and index % 4 == 3:
                stream.job(rng, a, e, rng.choice(sizes),
                           cut=rng.randint(0, size // BEAT_LLRS - 1))
            else:
                stream.job(rng, a, e, rng.choice(sizes), extra=extra)

    Path(args.out).write_text('\n'.join(stream.lines) + '\n')
    print('%d jobs, %d with a good header, %d lines' % (stream.jobs, stream.good, len(stream.lines)))


def main():
    parser = argparse.ArgumentParser(description='polar ingress vectors')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--mix', choices=('sweep', 'jobs', 'all', 'reset'), default='all')
    parser.add_argument('--jobs', type=int, default=60)
    parser.add_argument('--lmax', type=int, default=8)
    parser.add_argument('--nmax-log', type=int, default=10)
    parser.add_argument('--out', required=True)
    build(parser.parse_args())
    return 0


if __name__ == '__main__':
    sys.exit(main())

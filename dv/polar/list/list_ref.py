#!/usr/bin/env python3
# =============================================================================
# list_ref.py : list and partial-sum stimulus with expected outputs
# =============================================================================
"""Writes the vector file of the list testbench.

Jobs of random codes are walked as sched issues them, with the leaf LLRs and
rate-0 penalties that pe would deliver, and decoded by the list rules of the
interface specification, section 4.4 and 4.5. Lines:

  build LMAX P NMAX_LOG
  cyc START END NLOG K CRC11 LLOG TBUF OPV KIND G ROOT STAGE ROW LAST LEAF LTYPE LLR... PEN...
  upd CYCLE STAGE LEAF COPY MASK BITS PARENT...        partial-sum update
  fork CYCLE MASK PARENT...                            pointer copy
  tb CYCLE BUF ROW DATA                                traceback row
  beta CYCLE MASK WORD...                              beta of a g operation
  res CYCLE BUF SLOT PASS METRIC RANK                  result, CYCLE = job end
  end CYCLES

There is one cyc line per cycle, in order. MASK selects the slots whose values
are defined (the active paths). BITS, DATA and WORD are hexadecimal, LLRs are
signed decimal.
"""

import argparse
import random
import sys

# =============================================================================
# Contract values
# =============================================================================

LLR_MAX = 63
PC_W = 5
CRC_GEN = {6: 0x21, 11: 0x621}
OP_STAGE, OP_RATE0, OP_LEAF = 0, 1, 2
FROZEN, INFO, PC = 0, 1, 2
MODES = ('random', 'ties', 'small', 'max', 'crc')


# =============================================================================
# Path registers
# =============================================================================

def rotate(reg, times):
    """y0..y4 as a list; one rotation gives [y1, y2, y3, y4, y0]."""
    for _ in range(times % PC_W):
        reg = reg[1:] + reg[:1]
    return reg


def crc_shift(reg, bit, length):
    feedback = ((reg >> (length - 1)) & 1) ^ bit
    reg = (reg << 1) & ((1 << length) - 1)
    return reg ^ (CRC_GEN[length] if feedback else 0)


def crc_parity(bits, length):
    """Remainder of a(D) D^L by g(D), a_0 highest, by long division."""
    gen = (1 << length) | CRC_GEN[length]
    value = 0
    for bit in bits:
        value = (value << 1) | bit
    value <<= length
    for k in range(len(bits) + length - 1, length - 1, -1):
        if (value >> k) & 1:
            value ^= gen << (k - length)
    return [(value >> (length - 1 - k)) & 1 for k in range(length)]


def encode(bits):
    """x = u G of section 4.3: [x_L xor x_R, x_R]."""
    if len(bits) == 1:
        return list(bits)
    half = len(bits) // 2
    left = encode(bits[:half])
    right = encode(bits[half:])
    return [a ^ b for a, b in zip(left, right)] + right


class Path:
    def __init__(self, nmax_log):
        self.pm = 0
        self.crc = 0
        self.pc = [0] * PC_W
        self.ps = [[0] * (1 << s) for s in range(nmax_log)]
        self.bits = []

    def copy(self):
        other = Path(0)
        other.pm = self.pm
        other.crc = self.crc
        other.pc = list(self.pc)
        other.ps = [list(stage) for stage in self.ps]
        other.bits = list(self.bits)
        return other


def psum_update(path, stage, leaf, bits, nmax_log):
    """Partial sums of a completed node, architecture section 3.4."""
    y = list(bits)
    k = stage
    while k < nmax_log and (leaf >> k) & 1:
        y = [a ^ b for a, b in zip(path.ps[k], y)] + y
        k += 1
    if k < nmax_log:
        path.ps[k] = y


# =============================================================================
# Codes and walks
# =============================================================================

def make_code(rng, n, lst, mode, crc_len):
    """Leaf types of one job: K information, 0 or 3 PC, the rest frozen."""
    size = 1 << n
    low = max(3, lst.bit_length() - 1, crc_len + 2 if mode == 'crc' else 0)
    k = rng.randint(low, max(low, size * 3 // 4))
    if mode == 'max':
        k = rng.randint(low, low + 4)
    pcs = rng.choice((0, 3)) if k + 3 <= size else 0
    reliability = sorted(range(size), key=lambda i: (bin(i).count('1') + rng.random() * 2.5, i))
    kinds = [FROZEN] * size
    for i in reliability[size - k:]:
        kinds[i] = INFO
    for i in reliability[size - k - pcs:size - k]:
        kinds[i] = PC
    return kinds


def walk(kinds, n):
    """Operations in issue order: (kind, g, stage, first leaf, leaf type)."""
    ops = []
    size = 1 << n
    i = 0
    while i < size:
        top = n - 1 if i == 0 else (i & -i).bit_length() - 1
        s = top
        while True:
            g = int(s == top and i != 0)
            if s == 0:
                ops.append((OP_LEAF, g, 0, i, kinds[i]))
                i += 1
                break
            if all(kind == FROZEN for kind in kinds[i:i + (1 << s)]):
                ops.append((OP_RATE0, g, s, i, FROZEN))
                i += 1 << s
                break
            ops.append((OP_STAGE, g, s, i, FROZEN))
            s -= 1
    return ops


# =============================================================================
# Testbench stimulus and expected events
# =============================================================================

class Bench:
    def __init__(self, args, rng):
        self.lmax = args.lmax
        self.p = args.p
        self.nmax_log = args.nmax_log
        self.rng = rng
        self.cycles = []
        self.events = []
        self.ctx = (5, 0, 0, 0, 0)

    def cycle(self, t):
        while len(self.cycles) <= t:
            garbage = [self.rng.randint(-LLR_MAX, LLR_MAX) for _ in range(self.lmax)]
            self.cycles.append(dict(start=0, end=0, ctx=self.ctx, op=None, llr=garbage,
                                    pen=[0] * self.lmax))
        return self.cycles[t]

    def set_ctx_from(self, t, ctx):
        self.ctx = ctx
        for c in self.cycles[t:]:
            c['ctx'] = ctx

    def mask(self, count):
        return (1 << count) - 1

    # -------------------------------------------------------------------------

    def leaf_llrs(self, mode, target, active):
        """One LLR per slot; CRC jobs lean toward the target bit."""
        rng = self.rng
        llrs = []
        for _ in range(self.lmax):
            if mode == 'ties':
                value = 0
            elif mode == 'small':
                value = rng.randint(-3, 3)
            elif mode == 'max':
                value = rng.choice((-LLR_MAX, LLR_MAX, -LLR_MAX, -LLR_MAX + 1))
            elif mode == 'crc' and target is not None:
                value = (1 - 2 * target) * rng.randint(0, LLR_MAX)
                if rng.random() < 0.05:
                    value = -(1 - 2 * target) * rng.randint(0, 12)
            else:
                roll = rng.random()
                if roll < 0.1:
                    value = 0
                elif roll < 0.35:
                    value = rng.randint(-4, 4)
                else:
                    value = rng.randint(-LLR_MAX, LLR_MAX)
            llrs.append(value)
        return llrs

    def frozen_llrs(self, mode, ltype):
        if mode == 'max':
            return [-LLR_MAX] * self.lmax
        if mode == 'crc':
            return self.leaf_llrs('small' if ltype == PC else 'crc', 0, 0)
        return self.leaf_llrs(mode, None, 0)

    def rate0_pens(self, mode, stage):
        bound = min(1 << stage, self.p) * LLR_MAX
        pens = []
        for _ in range(self.lmax):
            if mode == 'ties':
                pens.append(0)
            elif mode == 'max':
                pens.append(bound)
            elif self.rng.random() < 0.3:
                pens.append(0)
            else:
                pens.append(self.rng.randint(0, bound))
        return pens

    # -------------------------------------------------------------------------

    def job(self, t, n, lst, crc_len, tbuf, mode, bubbles):
        """Walks one job from its first issue cycle t, returns the job end cycle."""
        rng = self.rng
        lmax = self.lmax
        kinds = make_code(rng, n, lst, mode, crc_len)
        k_info = kinds.count(INFO)
        target = None
        if mode == 'crc':
            payload = [rng.randint(0, 1) for _ in range(k_info - crc_len)]
            target = payload + crc_parity(payload, crc_len)
            check = 0
            for bit in target:
                check = crc_shift(check, bit, crc_len)
            assert check == 0, 'CRC parity and register disagree'
        paths = [Path(self.nmax_log) for _ in range(lmax)]
        active = 1
        info_index = 0

        ops = walk(kinds, n)
        for number, (kind, g, stage, leaf, ltype) in enumerate(ops):
            rows = max(1, (1 << stage) // self.p) if kind != OP_LEAF else 1
            for row in range(rows):
                c = self.cycle(t)
                last = int(row == rows - 1)
                c['op'] = (kind, g, int(stage == n - 1), stage, row, last, leaf, ltype)

                # beta of a g operation, before this cycle's update
                if g:
                    words = []
                    for slot in range(lmax):
                        ps = paths[slot].ps[stage]
                        if (1 << stage) <= self.p:
                            bits = ps
                        else:
                            bits = ps[self.p * row:self.p * (row + 1)]
                        words.append(sum(b << m for m, b in enumerate(bits)))
                        if slot < active and row == 0:
                            sibling = paths[slot].bits[leaf - (1 << stage):leaf]
                            assert encode(sibling) == ps, 'partial sums differ from u G'
                    self.events.append(('beta', t, self.mask(active), words))

                if kind == OP_RATE0:
                    pens = self.rate0_pens(mode, stage)
                    self.cycle(t + 2)['pen'] = pens
                    for slot in range(active):
                        paths[slot].pm += pens[slot]
                    if last:
                        for slot in range(lmax):
                            paths[slot].pc = rotate(paths[slot].pc, (1 << stage) % 5)
                            psum_update(paths[slot], stage, leaf, [0] * (1 << stage),
                                        self.nmax_log)
                            paths[slot].bits += [0] * (1 << stage)
                        self.events.append(('upd', t, stage, leaf, 0, self.mask(active), 0,
                                            [0] * lmax))
                t += 1

            if kind == OP_LEAF and ltype != INFO:
                llrs = self.frozen_llrs(mode, ltype)
                self.cycle(t)['llr'] = llrs
                bits = []
                for slot in range(lmax):
                    path = paths[slot]
                    path.pc = rotate(path.pc, 1)
                    bit = 0
                    if ltype == PC:
                        bit = path.pc[0]
                        path.pc[0] = 0
                    bits.append(bit)
                    if slot < active:
                        hard = int(llrs[slot] < 0)
                        path.pm += abs(llrs[slot]) if bit != hard else 0
                    psum_update(path, 0, leaf, [bit], self.nmax_log)
                    path.bits.append(bit)
                value = sum(b << s for s, b in enumerate(bits))
                self.events.append(('upd', t - 1, 0, leaf, 0, self.mask(active), value,
                                    [0] * lmax))

            elif kind == OP_LEAF:
                bit_target = target[info_index] if target else None
                llrs = self.leaf_llrs(mode, bit_target, active)
                self.cycle(t)['llr'] = llrs
                active = self.info_leaf(t + 1, paths, active, lst, llrs, leaf, crc_len,
                                        tbuf, info_index)
                info_index += 1
                t += 2

            # sched may leave a cycle empty
            if number + 1 < len(ops) and rng.random() < bubbles:
                t += rng.randint(1, 2)

        assert active == min(1 << k_info, lst)
        end = t + 2 + (rng.randint(0, 2) if rng.random() < 0.3 else 0)
        self.cycle(end)['end'] = 1
        self.choice(end, paths, lst, tbuf)
        return end, k_info

    def info_leaf(self, t, paths, active, lst, llrs, leaf, crc_len, tbuf, row):
        lmax = self.lmax
        cands = []
        for slot in range(active):
            hard = int(llrs[slot] < 0)
            for u in (0, 1):
                metric = paths[slot].pm + (abs(llrs[slot]) if u != hard else 0)
                cands.append((metric, 2 * slot + u))
        cands.sort()
        keep = min(2 * active, lst)
        survive = {index for _, index in cands[:keep]}
        metric_of = {index: metric for metric, index in cands}

        # keepers stay, the k-th giver fills the k-th free slot
        givers = [s for s in range(active) if 2 * s in survive and 2 * s + 1 in survive]
        free = [s for s in range(lmax)
                if s >= active or (2 * s not in survive and 2 * s + 1 not in survive)]
        parent = list(range(lmax))
        bit = [0] * lmax
        new_active = [False] * lmax
        for s in range(active):
            if 2 * s in survive or 2 * s + 1 in survive:
                new_active[s] = True
                bit[s] = 0 if 2 * s in survive else 1
        for giver, slot in zip(givers, free):
            parent[slot] = giver
            bit[slot] = 1
            new_active[slot] = True
        count = sum(new_active)
        assert count == keep and all(new_active[:count]), 'active slots not a prefix'

        new_paths = []
        for slot in range(lmax):
            if not new_active[slot]:
                new_paths.append(paths[slot])
                continue
            path = paths[parent[slot]].copy()
            u = bit[slot]
            path.pm = metric_of[2 * parent[slot] + u]
            path.pc = rotate(path.pc, 1)
            path.pc[0] ^= u
            path.crc = crc_shift(path.crc, u, crc_len)
            psum_update(path, 0, leaf, [u], self.nmax_log)
            path.bits.append(u)
            new_paths.append(path)
        paths[:] = new_paths

        mask = self.mask(count)
        bits_value = sum(bit[s] << s for s in range(count))
        entry_w = max(1, (lmax - 1).bit_length()) + 1
        data = 0
        for s in range(count):
            data |= ((parent[s] << 1) | bit[s]) << (s * entry_w)
        self.events.append(('fork', t, mask, parent))
        self.events.append(('upd', t, 0, leaf, 1, mask, bits_value, parent))
        self.events.append(('tb', t, tbuf, row, data))
        return count

    def choice(self, end, paths, lst, tbuf):
        order = sorted(range(lst), key=lambda s: (paths[s].pm, s))
        passing = [s for s in order if paths[s].crc == 0]
        chosen = passing[0] if passing else order[0]
        rank = order.index(chosen)
        for s in range(lst):
            assert paths[s].pm <= (1 << self.nmax_log) * LLR_MAX
        self.events.append(('res', end, tbuf, chosen, int(bool(passing)), paths[chosen].pm, rank))

    # -------------------------------------------------------------------------

    def write(self, out):
        lines = ['build %d %d %d' % (self.lmax, self.p, self.nmax_log)]
        for c in self.cycles:
            op = c['op'] or (0, 0, 0, 0, 0, 0, 0, 0)
            valid = int(c['op'] is not None)
            nlog, k, crc11, llog, tbuf = c['ctx']
            lines.append('cyc %d %d %d %d %d %d %d %d %s %s %s' % (
                c['start'], c['end'], nlog, k, crc11, llog, tbuf, valid,
                ' '.join(str(v) for v in op), ' '.join(str(v) for v in c['llr']),
                ' '.join(str(v) for v in c['pen'])))
        for event in sorted(self.events, key=lambda e: e[1]):
            kind = event[0]
            if kind == 'upd':
                _, t, stage, leaf, copy, mask, bits, parent = event
                lines.append('upd %d %d %d %d %x %x %s' % (t, stage, leaf, copy, mask, bits,
                                                         ' '.join(map(str, parent))))
            elif kind == 'fork':
                _, t, mask, parent = event
                lines.append('fork %d %x %s' % (t, mask, ' '.join(map(str, parent))))
            elif kind == 'tb':
                _, t, buf, row, data = event
                lines.append('tb %d %d %d %x' % (t, buf, row, data))
            elif kind == 'beta':
                _, t, mask, words = event
                lines.append('beta %d %x %s' % (t, mask, ' '.join('%x' % w for w in words)))
            elif kind == 'res':
                _, t, buf, slot, passed, metric, rank = event
                lines.append('res %d %d %d %d %d %d' % (t, buf, slot, passed, metric, rank))
        lines.append('end %d' % len(self.cycles))
        with open(out, 'w') as handle:
            handle.write('\n'.join(lines) + '\n')


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--lmax', type=int, default=8)
    parser.add_argument('--p', type=int, default=32)
    parser.add_argument('--nmax-log', type=int, default=10)
    parser.add_argument('--jobs', type=int, default=8)
    parser.add_argument('--mode', choices=MODES + ('mixed',), default='mixed')
    parser.add_argument('--list', type=int, default=0, help='list size of every job, 0 for random')
    parser.add_argument('--bubbles', type=float, default=0.05)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    bench = Bench(args, rng)
    sizes = [1 << j for j in range(4) if (1 << j) <= args.lmax]
    t = rng.randint(2, 4)
    for number in range(args.jobs):
        mode = args.mode if args.mode != 'mixed' else MODES[number % len(MODES)]
        lst = args.list if args.list else sizes[number % len(sizes)] if number < len(sizes) \
            else rng.choice(sizes)
        n = rng.randint(5, args.nmax_log)
        if mode == 'max':
            n = args.nmax_log
        crc_len = rng.choice((6, 11))
        tbuf = rng.randint(0, 2)
        ctx = (n, 0, int(crc_len == 11), lst.bit_length() - 1, tbuf)
        bench.cycle(t)['start'] = 1
        first = t + 1 + (rng.randint(0, 2) if rng.random() < 0.3 else 0)
        bench.set_ctx_from(t, ctx)
        end, k_info = bench.job(first, n, lst, crc_len, tbuf, mode, args.bubbles)
        bench.set_ctx_from(t, (n, k_info, ctx[2], ctx[3], tbuf))
        # the next job starts in the job end cycle or after it
        t = end if rng.random() < 0.5 else end + rng.randint(1, 3)
    bench.cycle(t + 8)
    bench.write(args.out)
    return 0


if __name__ == '__main__':
    sys.exit(main())

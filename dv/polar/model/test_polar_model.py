# =============================================================================
# test_polar_model.py : checks of the polar decoder reference model
# =============================================================================

import math
import os
import sys
from fractions import Fraction

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np
import pytest

import accuracy
import nr_polar
import polar_float
import polar_model
from polar_model import FixedPoint

# Pairs that cross every boundary of the construction rules
SWEEP = (
    (12, 21), (12, 32), (12, 42), (12, 44), (12, 47), (12, 48), (12, 64),
    (12, 207), (12, 208), (19, 64), (19, 214), (19, 215), (20, 64), (16, 240),
    (20, 144), (20, 145), (69, 144), (70, 144), (21, 1000), (22, 1000),
    (24, 79), (24, 80), (24, 95), (24, 96), (24, 127), (24, 128),
    (120, 255), (120, 256), (200, 400), (40, 200), (501, 1024),
    (1012, 1023), (1012, 1024), (12, 8192), (1012, 8192), (360, 1087),
)



# =============================================================================
# Straightforward construction
# =============================================================================

def reference_construction(a, e):
    """Parameters and position sets written directly from the standard's rules."""
    q, pattern = nr_polar.read_tables()
    if a <= 19:
        l_crc, n_pc = 6, 3
    else:
        l_crc, n_pc = 11, 0
    k = a + l_crc
    n_wm = 1 if n_pc > 0 and e - k + 3 > 192 else 0

    c = math.ceil(math.log2(e))
    if Fraction(e) <= Fraction(9, 8) * 2 ** (c - 1) and Fraction(k, e) < Fraction(9, 16):
        n1 = c - 1
    else:
        n1 = c
    n2 = math.ceil(math.log2(Fraction(k) / Fraction(1, 8)))
    n = max(min(n1, n2, 10), 5)
    size = 2 ** n

    def j(m):
        i = (32 * m) // size
        return int(pattern[i]) * (size // 32) + m % (size // 32)

    frozen = set()
    t = None
    mode = 'repetition'
    if e < size:
        if Fraction(k, e) <= Fraction(7, 16):
            mode = 'puncturing'
            for m in range(size - e):
                frozen.add(j(m))
            if e >= Fraction(3, 4) * size:
                t = math.ceil(Fraction(3, 4) * size - Fraction(e, 2))
            else:
                t = math.ceil(Fraction(9, 16) * size - Fraction(e, 4))
            for m in range(t):
                frozen.add(m)
        else:
            mode = 'shortening'
            for m in range(e, size):
                frozen.add(j(m))

    sequence = [int(x) for x in q if x < size]
    info = [x for x in sequence if x not in frozen][-(k + n_pc):]
    pcs = set(info[:n_pc - n_wm])
    if n_wm:
        rest = info[n_pc:]
        weights = [2 ** bin(x).count('1') for x in rest]
        lowest = min(weights)
        pcs.add([x for x, w in zip(rest, weights) if w == lowest][-1])
    return dict(l_crc=l_crc, k=k, n_pc=n_pc, n_wm=n_wm, n=n, mode=mode, t=t or 0,
                frozen=frozen, info=set(info) - pcs, pc=pcs)


def reference_cycles(cons, lanes=32):
    """Cycle sum over every node whose ancestors below the root are not rate-0."""
    total = 3
    n = cons.n
    for s in range(n):
        for v in range(1 << (n - s)):
            skipped = any(cons.rate0[s + up][v >> up] for up in range(1, n - s))
            if skipped:
                continue
            if s == 0:
                total += 3 if cons.leaf[v] == nr_polar.INFO else 1
            else:
                total += max(1, 2 ** s // lanes)
    return total


# =============================================================================
# Scalar list decoder
# =============================================================================

def reference_decode(cons, ch, lst, ch_max=FixedPoint().ch_max, llr_max=FixedPoint().llr_max,
                     skip_rate0=True):
    """Scalar CA-SCL, one path at a time, each node LLR rebuilt from the
    path's earlier bits. Returns (payload, crc_pass, metric, rank)."""
    n = cons.n
    size = cons.size
    p = cons.params
    sat = lambda value: max(-llr_max, min(llr_max, value))
    ch = [max(-ch_max, min(ch_max, int(x))) for x in ch]

    def node_llr(u, s, v):
        if s == n:
            return ch
        parent = node_llr(u, s + 1, v // 2)
        h = 1 << s
        if v % 2 == 0:
            return [(-1 if (a < 0) != (b < 0) else 1) * min(abs(a), abs(b)) for a, b in zip(parent[:h], parent[h:])]
        x = [int(b) for b in nr_polar.polar_transform(np.array(u[(v - 1) * h:v * h], dtype=np.uint8))]
        return [sat(b - a if xm else b + a) for a, b, xm in zip(parent[:h], parent[h:], x)]

    def rotate(reg):
        return reg[1:] + reg[:1]

    # path: metric, crc, pc register, u bits, info bits
    paths = [(0, 0, [0] * 5, [], [])]
    leaf = 0
    while leaf < size:
        s = 0
        if skip_rate0:
            while s < n and leaf % (2 << s) == 0 and cons.rate0[s + 1][leaf >> (s + 1)]:
                s += 1
        kind = cons.leaf[leaf]
        if s > 0:
            new = []
            for pm, crc, reg, u, info in paths:
                lam = node_llr(u, s, leaf >> s)
                for _ in range((1 << s) % 5):
                    reg = rotate(reg)
                new.append((pm + sum(-x for x in lam if x < 0), crc, reg, u + [0] * (1 << s), info))
            paths = new
            leaf += 1 << s
            continue

        if kind != nr_polar.INFO:
            new = []
            for pm, crc, reg, u, info in paths:
                lam = node_llr(u, 0, leaf)[0]
                reg = rotate(reg)
                bit = reg[0] if kind == nr_polar.PC else 0
                reg = [reg[0] ^ bit] + reg[1:]
                new.append((pm + (abs(lam) if bit != (lam < 0) else 0), crc, reg, u + [bit], info))
            paths = new
            leaf += 1
            continue

        candidates = []
        for l, (pm, crc, reg, u, info) in enumerate(paths):
            lam = node_llr(u, 0, leaf)[0]
            for bit in (0, 1):
                candidates.append((pm + (abs(lam) if bit != (lam < 0) else 0), 2 * l + bit))
        survivors = {index for _, index in sorted(candidates)[:min(2 * len(paths), lst)]}
        slots = [None] * lst
        givers = []
        for l in range(len(paths)):
            zero, one = 2 * l in survivors, 2 * l + 1 in survivors
            if zero:
                slots[l] = (l, 0)
            elif one:
                slots[l] = (l, 1)
            if zero and one:
                givers.append(l)
        free = [slot for slot in range(lst) if slots[slot] is None]
        for l, slot in zip(givers, free):
            slots[slot] = (l, 1)
        new = []
        for l, bit in [slot for slot in slots if slot is not None]:
            pm, crc, reg, u, info = paths[l]
            metric = dict((index, m) for m, index in candidates)[2 * l + bit]
            feedback = ((crc >> (p.l_crc - 1)) & 1) ^ bit
            crc = ((crc << 1) & ((1 << p.l_crc) - 1)) ^ (p.poly if feedback else 0)
            reg = rotate(reg)
            reg = [reg[0] ^ bit] + reg[1:]
            new.append((metric, crc, reg, u + [bit], info + [bit]))
        assert [slot is not None for slot in slots] == [m < len(new) for m in range(lst)]
        paths = new
        leaf += 1

    order = sorted(range(len(paths)), key=lambda l: (paths[l][0], l))
    passing = [rank for rank, l in enumerate(order) if paths[l][1] == 0]
    rank = passing[0] if passing else 0
    chosen = paths[order[rank]]
    return chosen[4][:p.a], bool(passing), chosen[0], rank


# =============================================================================
# Tables
# =============================================================================

def test_tables_pass():
    assert nr_polar.check_tables() == []
    q, p = nr_polar.read_tables()
    assert sorted(q.tolist()) == list(range(1024))
    assert sorted(p.tolist()) == list(range(32))
    assert q[0] == 0 and q[-1] == 1023


def test_tables_catch_damage(tmp_path):
    text = nr_polar.TABLE_PATH.read_text().splitlines()
    for n, line in enumerate(text):
        if line.startswith('Q   16 '):
            text[n] = line.replace(' 512 ', ' 511 ')
        if line.startswith('P   24 '):
            text[n] = line.replace(' 31', ' 30')
    bad = tmp_path / 'tables.txt'
    bad.write_text('\n'.join(text) + '\n')
    problems = nr_polar.check_tables(bad)
    assert len(problems) == 2

    short = tmp_path / 'short.txt'
    short.write_text('\n'.join(line for line in text if not line.startswith('Q   32 ')) + '\n')
    assert nr_polar.check_tables(short)


# =============================================================================
# Parameters and construction
# =============================================================================

@pytest.mark.parametrize('a, e', SWEEP)
def test_construction(a, e):
    ref = reference_construction(a, e)
    cons = nr_polar.construct(a, e)
    p = cons.params
    assert (p.l_crc, p.k, p.n_pc, p.n_wm, p.n, p.mode, p.t) == \
        (ref['l_crc'], ref['k'], ref['n_pc'], ref['n_wm'], ref['n'], ref['mode'], ref['t'])
    assert set(cons.rm_frozen) == ref['frozen']
    assert set(cons.info.tolist()) == ref['info']
    assert set(cons.pc.tolist()) == ref['pc']
    assert len(cons.info) == p.k
    for s in range(p.n + 1):
        for v in range(1 << (p.n - s)):
            leaves = cons.leaf[v << s:(v + 1) << s]
            assert cons.rate0[s][v] == all(x == nr_polar.FROZEN for x in leaves)


def test_sweep_crosses_every_boundary():
    params = {pair: nr_polar.derive(*pair) for pair in SWEEP}
    assert {p.l_crc for p in params.values()} == {6, 11}
    assert {(p.a, p.e - p.k + 3) for p in params.values() if p.n_pc} >= {(12, 192), (12, 193)}
    assert {p.mode for p in params.values()} == {'repetition', 'puncturing', 'shortening'}
    assert {(p.k, p.e) for p in params.values()} >= {(35, 80), (35, 79)}
    assert any(p.mode == 'puncturing' and 4 * p.e == 3 * p.size for p in params.values())
    assert any(p.mode == 'puncturing' and 4 * p.e == 3 * p.size - 4 for p in params.values())
    assert any(p.e == p.size for p in params.values())
    assert any(p.e == p.size - 1 for p in params.values())
    assert {p.size for p in params.values()} >= {32, 1024}
    assert {p.a for p in params.values()} >= {12, 1012}
    assert any(p.e == 8192 for p in params.values())
    assert params[(20, 144)].n == 7 and params[(20, 145)].n == 8
    assert params[(69, 144)].n == 7 and params[(70, 144)].n == 8
    assert params[(21, 1000)].n == 8 and params[(22, 1000)].n == 9


def test_rate_matched_frozen_small_cases():
    # E < 3N/4: the last punctured bit J(19) = 33 lies above T = 25
    cons = nr_polar.construct(12, 44)
    assert cons.params.t == 25
    assert set(cons.rm_frozen) == set(range(25)) | {32, 33}
    assert set(cons.unsent.tolist()) == set(range(18)) | {32, 33}

    # E = 3N/4: T = 24 exactly, the punctured bits 0 to 15 inside it
    cons = nr_polar.construct(12, 48)
    assert cons.params.t == 24
    assert set(cons.rm_frozen) == set(range(24))

    # one below: T = ceil(36 - 47 / 4) = 25
    cons = nr_polar.construct(12, 47)
    assert cons.params.t == 25
    assert set(cons.rm_frozen) == set(range(25))

    # shortening: J(n) for n = E to N - 1
    cons = nr_polar.construct(12, 21)
    assert cons.params.mode == 'shortening'
    j = [int(x) for x in nr_polar.interleaver(32)]
    assert set(cons.rm_frozen) == set(j[21:])
    assert j[:12] == [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17]


def test_interleaver_inverse():
    for size in (32, 64, 1024):
        j = nr_polar.interleaver(size)
        assert np.array_equal(nr_polar.deinterleaver(size)[j], np.arange(size))


def test_pc_weight_position():
    cons = nr_polar.construct(16, 240)
    p = cons.params
    assert (p.n_pc, p.n_wm, p.mode) == (3, 1, 'puncturing')
    assert cons.pc_wm in cons.pc
    assert len(cons.pc) == 3 and len(cons.info) == p.k


# =============================================================================
# CRC and encoder
# =============================================================================

def test_crc_divides():
    rng = np.random.default_rng(5)
    for length in (6, 11):
        payload = rng.integers(0, 2, (20, 30)).astype(np.uint8)
        attached = nr_polar.crc_attach(payload, length)
        assert np.all(nr_polar.crc_remainder(attached, length) == 0)
        # polynomial long division of a(D) D^L by g(D)
        poly = (1 << length) | nr_polar.CRC_POLYS[length]
        for row in range(3):
            value = int(''.join(str(b) for b in payload[row]), 2) << length
            for bit in range(value.bit_length() - 1, length - 1, -1):
                if value >> bit & 1:
                    value ^= poly << (bit - length)
            parity = int(''.join(str(b) for b in attached[row, 30:]), 2)
            assert parity == value


def test_pc_bits_follow_loop():
    rng = np.random.default_rng(6)
    cons = nr_polar.construct(16, 240)
    info = rng.integers(0, 2, (10, cons.params.k)).astype(np.uint8)
    u = nr_polar.encode_u(cons, info)
    for row in range(10):
        y = [0] * 5
        k = 0
        for n in range(cons.size):
            y = y[1:] + y[:1]
            if n in set(cons.info.tolist()):
                assert u[row, n] == info[row, k]
                k += 1
                y[0] ^= int(u[row, n])
            elif n in set(cons.pc.tolist()):
                assert u[row, n] == y[0]
                y[0] ^= int(u[row, n])
            else:
                assert u[row, n] == 0


def test_polar_transform_matches_matrix():
    g = np.array([[1]], dtype=np.uint8)
    for _ in range(5):
        g = np.kron(g, np.array([[1, 0], [1, 1]], dtype=np.uint8))
    u = np.random.default_rng(7).integers(0, 2, (8, 32)).astype(np.uint8)
    assert np.array_equal(nr_polar.polar_transform(u), (u.astype(int) @ g) % 2)


def test_rate_match_and_dematch():
    rng = np.random.default_rng(8)
    for a, e in ((12, 64), (12, 44), (120, 255), (12, 8192)):
        p = nr_polar.derive(a, e)
        d = nr_polar.encode(a, e, rng.integers(0, 2, (1, a)))
        sent = nr_polar.rate_match(p, d)
        assert sent.shape == (1, e)
        soft = nr_polar.dematch(p, 1.0 - 2.0 * sent)
        cons = nr_polar.construct(a, e)
        mask = np.ones(p.size, dtype=bool)
        mask[cons.unsent] = False
        assert np.array_equal(soft[0, mask] < 0, d[0, mask] == 1)
        if p.mode == 'repetition':
            assert np.all(np.abs(soft) >= e // p.size)
        if p.mode == 'shortening':
            assert np.all(d[0, cons.unsent] == 0)
            assert np.all(soft[0, cons.unsent] == nr_polar.KNOWN_LLR)
        if p.mode == 'puncturing':
            assert np.all(soft[0, cons.unsent] == 0)


# =============================================================================
# Decoding
# =============================================================================

@pytest.mark.parametrize('a, e', SWEEP)
def test_noise_free_round_trip(a, e):
    rng = np.random.default_rng(a * 10000 + e)
    payload = rng.integers(0, 2, a).astype(np.uint8)
    llrs = polar_model.clean_llr_bytes(a, e, payload)
    for lst in (1, 2, 4, 8):
        result = polar_model.run_job(a, a, e, lst, 0, llrs)
        assert result.err == 0 and result.crc_pass and result.rank == 0 and result.metric == 0
        assert np.array_equal(result.payload, payload)
        beats = result.beats
        assert len(beats) == -(-a // 64) + 1
        bits = np.concatenate([[(data >> m) & 1 for m in range(64)] for data, _, _ in beats[:-1]])
        assert np.array_equal(bits[:a], payload) and not bits[a:].any()
        status = polar_model.unpack_fields(beats[-1][0], polar_model.STATUS_FIELDS)
        assert status == dict(tag=a, crc_pass=1, aborted=0, err=0, rank=0, list=lst, metric=0)
        assert beats[-1][1:] == (1, 1) and all(b[1:] == (0, 0) for b in beats[:-1])


@pytest.mark.parametrize('a, e, lst', [(12, 32, 8), (12, 44, 4), (19, 64, 8), (20, 64, 2),
                                       (24, 80, 8), (12, 21, 8), (16, 240, 8), (24, 127, 1)])
def test_against_scalar_decoder(a, e, lst):
    rng = np.random.default_rng(a * 7 + e)
    cons = nr_polar.construct(a, e)
    arith = FixedPoint()
    payload = rng.integers(0, 2, (12, a)).astype(np.uint8)
    noisy = polar_model.noisy_llr_bytes(a, e, payload, -1.0, rng, 4.0)
    coarse = rng.integers(-3, 4, (12, cons.size))
    wide = rng.integers(-128, 128, (6, cons.size))
    for values in np.concatenate([noisy, coarse, wide]):
        ch = polar_model.channel_values(cons, values, arith)[0]
        out = polar_model.decode(cons, ch, lst, arith)
        payload_ref, crc_ref, metric_ref, rank_ref = reference_decode(cons, ch, lst)
        assert np.array_equal(out.payload[0], payload_ref)
        assert (bool(out.crc_pass[0]), int(out.metric[0]), int(out.rank[0])) == (crc_ref, metric_ref, rank_ref)


def rate0_mismatches(arith, blocks=40):
    """Blocks of random channel values whose metric or decision changes when
    rate-0 nodes are decoded leaf by leaf."""
    rng = np.random.default_rng(11)
    count = 0
    for a, e in ((12, 44), (40, 200), (16, 240), (200, 400)):
        cons = nr_polar.construct(a, e)
        ch = polar_model.channel_values(cons, rng.integers(-40, 41, (blocks, cons.size)), arith)
        skip = polar_model.decode(cons, ch, 8, arith)
        leaves = polar_model.decode(cons, ch, 8, arith, skip_rate0=False)
        same = (skip.metric == leaves.metric) & (skip.payload == leaves.payload).all(axis=1)
        count += int((~same).sum())
    return count, 4 * blocks


def test_rate0_skip_exact_without_saturation():
    count, total = rate0_mismatches(FixedPoint(6, 16))
    assert count == 0, '%d of %d blocks differ' % (count, total)


def test_rate0_skip_with_saturation():
    # With LLR_W = 7 a stage sum can saturate on the way to a frozen leaf, so
    # the leaf-by-leaf metric may be lower; the skip sums the node's values.
    count, total = rate0_mismatches(FixedPoint())
    print('rate-0 skip against leaf by leaf, default widths: %d of %d blocks differ' % (count, total))
    assert count < total


@pytest.mark.parametrize('a, e', [(501, 1024), (19, 64)])
def test_decode_cycles(a, e):
    cons = nr_polar.construct(a, e)
    assert polar_model.decode_cycles(cons) == reference_cycles(cons)
    result = polar_model.run_job(1, a, e, 8, 0, np.zeros(cons.size, dtype=int))
    assert result.decode_cycles == reference_cycles(cons)


def test_decode_cycles_small_by_hand():
    # N = 32: every node at stage s <= 5 costs one cycle
    cons = nr_polar.construct(12, 32)
    visited = leaves = info = 0
    for s in range(5):
        for v in range(1 << (5 - s)):
            if any(cons.rate0[s + up][v >> up] for up in range(1, 5 - s)):
                continue
            visited += 1
            if s == 0:
                leaves += 1
                info += cons.leaf[v] == nr_polar.INFO
    assert info == 18
    assert polar_model.decode_cycles(cons) == visited + 2 * info + 3


def test_all_zero_input_is_deterministic():
    for a, e in ((12, 32), (40, 200), (501, 1024)):
        cons = nr_polar.construct(a, e)
        zeros = np.zeros(cons.size, dtype=int)
        first = polar_model.run_job(3, a, e, 8, 0, zeros)
        second = polar_model.run_job(3, a, e, 8, 0, zeros)
        assert first.beats == second.beats
        assert (first.crc_pass, first.metric, first.rank, first.slot) == (True, 0, 0, 0)
        assert not first.payload.any()
        if cons.size <= 64:
            assert reference_decode(cons, zeros, 8)[1:] == (True, 0, 0)


def test_float_decoders_agree_on_clean_input():
    rng = np.random.default_rng(12)
    for a, e in ((40, 200), (200, 400)):
        cons = nr_polar.construct(a, e)
        payload = rng.integers(0, 2, (4, a)).astype(np.uint8)
        soft = nr_polar.noisy_codeword_llrs(a, e, payload, 6.0, rng)
        for decoder in (polar_float.decode_min_sum, polar_float.decode_exact):
            assert not polar_float.payload_errors(decoder(cons, soft, 8), payload).any()


def test_exact_f_matches_definition():
    a = np.array([-9.0, -1.5, 0.25, 3.0, 20.0])
    b = np.array([0.5, -2.0, 7.0, -4.0, 30.0])
    exact = 2 * np.arctanh(np.tanh(a / 2) * np.tanh(b / 2))
    assert np.allclose(polar_float.Exact().f(a, b), exact, atol=1e-9)


# =============================================================================
# Jobs and errors
# =============================================================================

def status_of(result):
    (data, user, last), = result.beats
    assert (user, last) == (1, 1)
    return polar_model.unpack_fields(data, polar_model.STATUS_FIELDS)


@pytest.mark.parametrize('a, e, lst, reserved, length_error, code', [
    (11, 64, 8, 0, None, 1),
    (1013, 2000, 8, 0, None, 1),
    (0xFFFF, 5, 3, 1, None, 1),
    (19, 27, 8, 0, None, 2),
    (20, 30, 8, 0, None, 2),
    (12, 8193, 8, 0, None, 2),
    (12, 64, 3, 0, None, 3),
    (12, 64, 16, 0, None, 3),
    (12, 64, 0, 0, None, 3),
    (12, 64, 8, 1 << 71, None, 4),
    (12, 64, 8, 1, 5, 4),
    (12, 64, 8, 0, 5, 5),
    (12, 64, 8, 0, 6, 6),
])
def test_header_errors(a, e, lst, reserved, length_error, code):
    result = polar_model.run_job(77, a, e, lst, reserved, np.zeros(64, dtype=int), length_error)
    assert result.err == code
    assert status_of(result) == dict(tag=77, crc_pass=0, aborted=0, err=code, rank=0, list=0, metric=0)


def test_list_above_build_size():
    result = polar_model.run_job(9, 12, 64, 8, 0, np.zeros(64, dtype=int), l_max=4)
    assert status_of(result)['err'] == polar_model.ERR_LIST
    result = polar_model.run_job(9, 12, 64, 4, 0, np.zeros(64, dtype=int), l_max=4)
    assert result.err == 0


def test_aborted_status():
    status = polar_model.unpack_fields(polar_model.aborted_status(0xBEEF), polar_model.STATUS_FIELDS)
    assert status == dict(tag=0xBEEF, crc_pass=0, aborted=1, err=7, rank=0, list=0, metric=0)


def test_stream_framing():
    rng = np.random.default_rng(13)
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    llrs = polar_model.clean_llr_bytes(40, 200, payload)
    beats = (polar_model.input_beats(1, 40, 200, 4, 0, llrs)
             + polar_model.input_beats(2, 40, 200, 4, 0, llrs, extra=-1)
             + polar_model.input_beats(3, 40, 200, 4, 0, llrs, extra=2)
             + polar_model.input_beats(4, 11, 200, 4, 0, llrs[:16]))
    assert len(polar_model.input_beats(1, 40, 200, 4, 0, llrs)) == 1 + 256 // 16
    results = polar_model.run_stream(beats)
    assert [r.err for r in results] == [0, 5, 6, 1]
    assert [r.tag for r in results] == [1, 2, 3, 4]
    assert np.array_equal(results[0].payload, payload)
    out = polar_model.output_beats(results)
    assert len(out) == 2 + 3 and [b[2] for b in out] == [0, 1, 1, 1, 1]


# =============================================================================
# Accuracy study
# =============================================================================

def test_crossing_interpolates_in_log():
    assert accuracy.crossing([0.0, 1.0], [1.0, 0.01]) == pytest.approx(0.5)
    assert accuracy.crossing([0.0, 1.0, 2.0], [0.5, 0.2, 0.05]) == pytest.approx(1.5)
    assert accuracy.crossing([0.0, 1.0], [0.05, 0.01]) is None


def test_accuracy_blocks_for_rtl():
    blocks = list(accuracy.accuracy40())
    assert len(blocks) == 40
    assert [(a, e) for a, e, _, _ in blocks[::10]] == [(501, 1024), (200, 400), (40, 200), (16, 240)]
    again = list(accuracy.accuracy40())
    errors = 0
    for (a, e, lst, llrs), (_, _, _, same) in zip(blocks, again):
        assert lst == 8 and np.array_equal(llrs, same)
        assert llrs.shape == (nr_polar.derive(a, e).size,) and -128 <= llrs.min() and llrs.max() <= 127
        errors += not polar_model.run_job(0, a, e, lst, 0, llrs).crc_pass
    assert 0 < errors < 20

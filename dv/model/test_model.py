# =============================================================================
# test_model.py : self-checks of the LTE helpers and the decoder model
# =============================================================================

import math
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dzg_model as m
import lte

# =============================================================================
# Scalar reference
# =============================================================================

# A plain loop-by-loop reading of the decoding rules, sharing no code with the
# vectorized model beyond lte.rsc_step, to catch indexing mistakes there.

TABLE = [3, 2, 2, 2, 1, 1, 1, 1, 1, 0]


def sat(v, lo, hi):
    return max(lo, min(hi, v))


def ref_maxstar(a, b, alg):
    return max(a, b) + (0 if alg else TABLE[min(abs(a - b), 9)])


# study options, spec values by default: start is the acquired stream start
# (L, J), full the first-window exception of its fix-up
SPEC_OPT = dict(ext=None, damp=None, lo=-64, hi=63, known=-64, acq=0,
                start=(6, 9), full=True)
MIRROR_OPT = dict(SPEC_OPT, start=None)


def ref_bnd(v, opt=SPEC_OPT):
    out = [0]
    for s in range(1, 8):
        d = v[s] - v[0]
        if opt["damp"]:
            mult, shift = opt["damp"]
            d = math.floor((mult * d + 2 ** (shift - 1)) / 2 ** shift)
        out.append(sat(d, opt["lo"], opt["hi"]))
    return out


def ref_trellis():
    nxt = [[0, 0] for _ in range(8)]
    par = [[0, 0] for _ in range(8)]
    for s in range(8):
        for u in range(2):
            nxt[s][u], par[s][u] = lte.rsc_step(s, u)
    return nxt, par


NXT, PAR = ref_trellis()


def ref_gamma(s, u, ls, la, lp):
    return (ls + la if u == 0 else 0) + (lp if PAR[s][u] == 0 else 0)


def ref_alpha_step(a, ls, la, lp, alg):
    out = [None] * 8
    for s in range(8):
        for u in range(2):
            v = a[s] + ref_gamma(s, u, ls, la, lp)
            n = NXT[s][u]
            out[n] = v if out[n] is None else ref_maxstar(out[n], v, alg)
    return out


def ref_beta_step(b, ls, la, lp, alg):
    return [ref_maxstar(b[NXT[s][0]] + ref_gamma(s, 0, ls, la, lp),
                        b[NXT[s][1]] + ref_gamma(s, 1, ls, la, lp), alg)
            for s in range(8)]


def ref_tail(t, opt=SPEC_OPT):
    b = [0] + [opt["known"]] * 7
    for mm in (2, 1, 0):
        ls, lp = t[2 * mm], t[2 * mm + 1]
        nb = []
        for s in range(8):
            u = ((s >> 1) ^ s) & 1
            nb.append(b[NXT[s][u]] + ref_gamma(s, u, ls, 0, lp))
        b = nb
    return ref_bnd(b, dict(opt, damp=None))


def ref_windows(start, length):
    """Windows (first step, length) from start upward, short window first."""
    count = -(-length // 16)
    first = length - 16 * (count - 1)
    wins = [(start, first)]
    for c in range(1, count):
        wins.append((start + first + 16 * (c - 1), 16))
    return wins


def ref_windows_down(end, length):
    """Windows (first step, length) from end downward, short window first."""
    count = -(-length // 16)
    first = length - 16 * (count - 1)
    wins = [(end - first, first)]
    for c in range(1, count):
        wins.append((end - first - 16 * c, 16))
    return wins


def ref_step_out(a, b, ls, la, lp, alg, ext=None):
    a = [x - a[0] for x in a]
    b = [x - b[0] for x in b]
    mval = []
    for u in range(2):
        t = [a[s] + (lp if PAR[s][u] == 0 else 0) + b[NXT[s][u]] for s in range(8)]
        p = [ref_maxstar(t[2 * i], t[2 * i + 1], alg) for i in range(4)]
        mval.append(ref_maxstar(ref_maxstar(p[0], p[1], alg),
                                ref_maxstar(p[2], p[3], alg), alg))
    le = mval[0] - mval[1]
    hard = int(le + ls + la < 0)
    if alg:
        e = sat(math.floor((3 * le + 2) / 4), -63, 63)
    elif ext:
        mult, shift = ext
        e = sat(math.floor((mult * le + 2 ** (shift - 1)) / 2 ** shift), -63, 63)
    else:
        e = sat(le, -63, 63)
    return e, hard


def ref_streams(ls, lp, la, alg, mid, w):
    """Segment 1 alpha stream up from S0, segment 0 beta stream down from S0."""
    s0 = (w + 1) // 2
    alphas = {s0: mid[0]}
    for t in range(s0, w):
        alphas[t + 1] = ref_alpha_step(alphas[t], ls[t], la[t], lp[t], alg)
    betas = {s0: mid[1]}
    for t in range(s0 - 1, -1, -1):
        betas[t] = ref_beta_step(betas[t + 1], ls[t], la[t], lp[t], alg)
    return alphas, betas


def ref_fixup(ls, lp, la, alg, nii, w, opt):
    """Metrics that replace the stream's in the step outputs.

    Segment 1 acquires alpha(S0) over steps S0 - L to S0 - 1 from the stored
    alpha(S0 - L), segment 0 acquires beta(S0) over steps S0 + L - 1 down to
    S0 from the stored beta(S0 + L), and each redoes its first J stream
    metrics from there. A first window under 16 steps keeps the stream's.
    """
    s0, s1 = (w + 1) // 2, w // 2
    alpha_use, beta_use = {}, {}
    if not opt["start"]:
        return alpha_use, beta_use
    span, count = opt["start"]
    uniform = [0] * 8

    first = ref_windows(s0, s1)[0][1]
    a = nii.get(("alpha", s0 - span), uniform)
    for t in range(s0 - span, s0):
        a = ref_alpha_step(a, ls[t], la[t], lp[t], alg)
    a = ref_bnd(a, opt)
    for j in range(count):
        if not (opt["full"] and j < first < 16):
            alpha_use[s0 + j] = a
        a = ref_alpha_step(a, ls[s0 + j], la[s0 + j], lp[s0 + j], alg)

    first = ref_windows_down(s0, s0)[0][1]
    b = nii.get(("beta", s0 + span), uniform)
    for t in range(s0 + span - 1, s0 - 1, -1):
        b = ref_beta_step(b, ls[t], la[t], lp[t], alg)
    b = ref_bnd(b, opt)
    for j in range(count):
        t = s0 - 1 - j
        if not (opt["full"] and j < first < 16):
            beta_use[t + 1] = b
        b = ref_beta_step(b, ls[t], la[t], lp[t], alg)
    return alpha_use, beta_use


def ref_worker(ls, lp, la, alg, mid, fresh, nii, w, opt=SPEC_OPT, streams=None):
    """One sub-block of the mirror schedule.

    mid: previous alpha(S0), beta(S0). fresh: alpha(0), beta(W) of this
    half-iteration. nii: the other stored vectors, keyed (name, position).
    Returns e, hard, stored vectors and handed stream ends.
    """
    s0, s1 = (w + 1) // 2, w // 2
    alphas, betas = streams or ref_streams(ls, lp, la, alg, mid, w)
    alpha_use, beta_use = ref_fixup(ls, lp, la, alg, nii, w, opt)
    span = opt["start"][0] if opt["start"] else None
    uniform = [0] * 8
    e = [0] * w
    hard = [0] * w
    stored = {}

    # segment 0: windowed alpha, from the middle down
    for wi, (lo, length) in enumerate(ref_windows_down(s0, s0)):
        hi = lo + length
        if lo == 0:
            a = fresh[0]
        else:
            a = ref_alpha_step(nii.get(("alpha", lo - 1), uniform),
                               ls[lo - 1], la[lo - 1], lp[lo - 1], alg)
        for t in range(lo, hi):
            e[t], hard[t] = ref_step_out(a, beta_use.get(t + 1, betas[t + 1]),
                                         ls[t], la[t], lp[t], alg, opt["ext"])
            a = ref_alpha_step(a, ls[t], la[t], lp[t], alg)
            if t + 1 == s0:
                stored[("alpha", s0)] = ref_bnd(a, opt)
            if span and t + 1 == s0 - span:
                stored[("alpha", s0 - span)] = ref_bnd(a, opt)
            if wi > 0 and t + 1 == hi - 1:
                stored[("alpha", hi - 1)] = ref_bnd(a, opt)

    # segment 1: windowed beta, from the middle up
    for wi, (lo, length) in enumerate(ref_windows(s0, s1)):
        hi = lo + length
        if hi == w:
            b = fresh[1]
        else:
            b = ref_beta_step(nii.get(("beta", hi + 1), uniform),
                              ls[hi], la[hi], lp[hi], alg)
        for t in range(hi - 1, lo - 1, -1):
            e[t], hard[t] = ref_step_out(alpha_use.get(t, alphas[t]), b,
                                         ls[t], la[t], lp[t], alg, opt["ext"])
            b = ref_beta_step(b, ls[t], la[t], lp[t], alg)
            if t == s0:
                stored[("beta", s0)] = ref_bnd(b, opt)
            if span and t == s0 + span:
                stored[("beta", s0 + span)] = ref_bnd(b, opt)
            if wi > 0 and t == lo + 1:
                stored[("beta", lo + 1)] = ref_bnd(b, opt)

    ends = (ref_bnd(alphas[w], opt), ref_bnd(betas[0], opt))
    return e, hard, stored, ends


def ref_setup(llrs, k, fill, f1, f2, nw, opt):
    v = [sat(int(x), -31, 31) for x in llrs]
    ls, lp1, lp2 = v[:k], v[k:2 * k], v[2 * k:3 * k]
    for i in range(fill):
        ls[i] = 31
        lp1[i] = 31
    tails = {1: ref_tail(v[3 * k:3 * k + 6], opt), 2: ref_tail(v[3 * k + 6:], opt)}
    n = 1
    while 2 * n <= min(nw, 32) and k % (2 * n) == 0 and k // (2 * n) >= 32:
        n *= 2
    pi = [(f1 * j + f2 * j * j) % k for j in range(k)]
    return ls, lp1, lp2, tails, n, k // n, pi


def ref_decode(llrs, k, fill, f1, f2, alg, halves, nw=32, opt=SPEC_OPT):
    """Hard decisions of every half-iteration, as lists of K bits."""
    ls, lp1, lp2, tails, n, w, pi = ref_setup(llrs, k, fill, f1, f2, nw, opt)
    known = [0] + [opt["known"]] * 7
    s0 = (w + 1) // 2
    ext = [0] * k
    hard_all = [0] * k
    prev = {1: None, 2: None}
    out = []
    for h in range(1, halves + 1):
        d = 1 if h % 2 else 2
        p = prev[d]

        def get(key, p=p):
            return p[key] if p is not None else [0] * 8

        def inputs(i):
            pos = [i * w + t if d == 1 else pi[i * w + t] for t in range(w)]
            s_lp = lp1[i * w:(i + 1) * w] if d == 1 else lp2[i * w:(i + 1) * w]
            return pos, [ls[q] for q in pos], s_lp, [ext[q] for q in pos]

        # streams of every worker first, their ends cross to the neighbours
        mids, streams, ends = [], [], []
        for i in range(n):
            _, s_ls, s_lp, s_la = inputs(i)
            mid = [get((i, "alpha", s0)), get((i, "beta", s0))]
            alphas, betas = ref_streams(s_ls, s_lp, s_la, alg, mid, w)
            mids.append(mid)
            streams.append((alphas, betas))
            ends.append((ref_bnd(alphas[w], opt), ref_bnd(betas[0], opt)))

        cur = {}
        new_ext = list(ext)
        for i in range(n):
            pos, s_ls, s_lp, s_la = inputs(i)
            fresh = [known if i == 0 else ends[i - 1][0],
                     tails[d] if i == n - 1 else ends[i + 1][1]]
            nii = {key[1:]: val for key, val in (p or {}).items() if key[0] == i}
            e, hd, stored, _ = ref_worker(s_ls, s_lp, s_la, alg, mids[i], fresh,
                                          nii, w, opt, streams[i])
            for t in range(w):
                new_ext[pos[t]] = e[t]
                hard_all[pos[t]] = hd[t]
            for key, val in stored.items():
                cur[(i,) + key] = val
        ext = new_ext
        prev[d] = cur
        out.append(list(hard_all))
    return out

# Previous schedule: both segments stream alpha upward. It stays as a study
# schedule, with the acquisition at segment ends as its option.

def ref_worker_previous(ls, lp, la, alg, a_in, b_in, nii, w, opt=SPEC_OPT):
    """One sub-block; returns e, hard, stored vectors."""
    s0, s1 = (w + 1) // 2, w // 2
    segs = [(0, s0), (s0, s1)]
    e = [0] * w
    hard = [0] * w
    stored = {}
    for seg, (start, length) in enumerate(segs):
        a = a_in[seg]
        alphas = {}
        for t in range(start, start + length):
            alphas[t] = a
            a = ref_alpha_step(a, ls[t], la[t], lp[t], alg)
        stored[("aend", seg)] = ref_bnd(a, opt)
        betas = {}

        wins = ref_windows(start, length)
        for wi, (ws, wl) in enumerate(wins):
            if wi == len(wins) - 1:
                b = b_in[seg]
            else:
                nb = wins[wi + 1][0]
                b = ref_beta_step(nii.get(nb + 1, [0] * 8),
                                  ls[nb], la[nb], lp[nb], alg)
            betas[ws + wl] = b
            for t in range(ws + wl - 1, ws - 1, -1):
                e[t], hard[t] = ref_step_out(alphas[t], b, ls[t], la[t], lp[t],
                                             alg, opt["ext"])
                b = ref_beta_step(b, ls[t], la[t], lp[t], alg)
                betas[t] = b
                if wi > 0 and t == ws + 1:
                    stored[("nii", t)] = ref_bnd(b, opt)
            if wi == 0:
                stored[("bstart", seg)] = ref_bnd(b, opt)
        if opt["acq"]:
            stored[("binto", seg)] = ref_bnd(betas[start + opt["acq"]], opt)
    return e, hard, stored


def ref_decode_previous(llrs, k, fill, f1, f2, alg, halves, nw=32, opt=SPEC_OPT):
    """Hard decisions of every half-iteration under the previous schedule."""
    ls, lp1, lp2, tails, n, w, pi = ref_setup(llrs, k, fill, f1, f2, nw, opt)
    known = [0] + [opt["known"]] * 7
    ext = [0] * k
    hard_all = [0] * k
    prev = {1: None, 2: None}
    out = []
    for h in range(1, halves + 1):
        d = 1 if h % 2 else 2
        p = prev[d]

        def get(key, p=p):
            return p[key] if p is not None else [0] * 8

        def inputs(i):
            pos = [i * w + t if d == 1 else pi[i * w + t] for t in range(w)]
            s_lp = lp1[i * w:(i + 1) * w] if d == 1 else lp2[i * w:(i + 1) * w]
            return pos, [ls[q] for q in pos], s_lp, [ext[q] for q in pos]

        def acquire(b, i, first):
            _, s_ls, s_lp, s_la = inputs(i)
            for t in range(first + opt["acq"] - 1, first - 1, -1):
                b = ref_beta_step(b, s_ls[t], s_la[t], s_lp[t], alg)
            return b

        cur = {}
        new_ext = list(ext)
        s0 = (w + 1) // 2
        for i in range(n):
            pos, s_ls, s_lp, s_la = inputs(i)
            a_in = [known if i == 0 else get((i - 1, "aend", 1)), get((i, "aend", 0))]
            b_in = [get((i, "bstart", 1)),
                    get((i + 1, "bstart", 0)) if i < n - 1 else tails[d]]
            if opt["acq"]:
                b_in[0] = acquire(get((i, "binto", 1)), i, s0)
                if i < n - 1:
                    b_in[1] = acquire(get((i + 1, "binto", 0)), i + 1, 0)
            nii = {key[2]: val for key, val in (p or {}).items()
                   if key[0] == i and key[1] == "nii"}
            e, hd, stored = ref_worker_previous(s_ls, s_lp, s_la, alg, a_in, b_in,
                                                nii, w, opt)
            for t in range(w):
                new_ext[pos[t]] = e[t]
                hard_all[pos[t]] = hd[t]
            for key, val in stored.items():
                cur[(i,) + key] = val
        ext = new_ext
        prev[d] = cur
        out.append(list(hard_all))
    return out


def ref_halves(hards, k, stop_mode, poly, max_iter):
    for h in range(1, 2 * max_iter + 1):
        bits = hards[h - 1]
        if stop_mode in (1, 3) and h % 2 == 1 and lte.crc_remainder(bits, poly) == 0:
            return h
        if stop_mode in (2, 3) and h >= 2 and bits == hards[h - 2]:
            return h
    return 2 * max_iter

# =============================================================================
# Helpers
# =============================================================================

def make_job(rng, k, ebn0, fill=0, alg=0, max_iter=4, crc_sel=0, stop_mode=0,
             tag=1, poly=m.POLY_B):
    f1, f2 = lte.qpp_coeffs(k)
    if crc_sel:
        block = [0] * fill + lte.crc_attach(
            rng.integers(0, 2, k - fill - 24).tolist(), poly)
    else:
        block = [0] * fill + rng.integers(0, 2, k - fill).tolist()
    llrs = lte.channel_llrs(lte.code_bits(block, f1, f2), ebn0,
                            k / (3 * k + 12), rng)
    return m.Job(tag=tag, k=k, fill=fill, f1=f1, f2=f2, max_iter=max_iter,
                 alg=alg, crc_sel=crc_sel, stop_mode=stop_mode,
                 llrs=llrs.tolist(), bits=block)

# =============================================================================
# LTE helpers
# =============================================================================

def test_legal_k():
    ks = lte.legal_k()
    assert len(ks) == 764 and ks[0] == 40 and ks[-1] == 6144
    assert all(k % 8 == 0 for k in ks)


def test_qpp_every_legal_k_is_permutation():
    for k in lte.legal_k():
        f1, f2 = lte.qpp_coeffs(k)
        assert f1 % 2 == 1 and f2 % 2 == 0 and 0 < f1 < k and 0 < f2 < k, k
        pi = lte.qpp(k, f1, f2)
        assert sorted(pi) == list(range(k)), k


def test_qpp_contention_free_for_every_worker_count():
    for k in lte.legal_k()[::7]:
        f1, f2 = lte.qpp_coeffs(k)
        pi = lte.qpp(k, f1, f2)
        for nw in (1, 2, 4, 8, 16, 32):
            geo = m.geometry(k, nw)
            for t in range(0, geo.w, 5):
                banks = {pi[i * geo.w + t] // geo.w for i in range(geo.n)}
                assert len(banks) == geo.n


def test_qpp_standard_pairs():
    # spot values of the standard's table that the permutation also matches
    assert lte.qpp_coeffs(40) == (3, 10)
    assert lte.qpp_coeffs(6144) == (263, 480)
    assert lte.qpp(40, 3, 10)[:5] == [0, 13, 6, 19, 12]


def test_crc_of_attached_message_is_zero():
    rng = np.random.default_rng(3)
    for poly in (m.POLY_A, m.POLY_B, 0x123457):
        for n in (1, 7, 100, 1000):
            bits = rng.integers(0, 2, n).tolist()
            coded = lte.crc_attach(bits, poly)
            assert len(coded) == n + 24
            assert lte.crc_remainder(coded, poly) == 0
            coded[rng.integers(0, n + 24)] ^= 1
            assert lte.crc_remainder(coded, poly) != 0


def test_crc_small_hand_case():
    # x^24 mod G = G - x^24, and leading zeros do not change a remainder
    assert lte.crc_remainder([1] + [0] * 24, m.POLY_A) == m.POLY_A
    assert lte.crc_remainder([0, 0, 1, 0, 1], m.POLY_B) == 0b101


def test_encoder_terminates():
    rng = np.random.default_rng(4)
    for k in (40, 48, 1024, 6144):
        f1, f2 = lte.qpp_coeffs(k)
        bits = rng.integers(0, 2, k).tolist()
        for seq in (bits, [bits[p] for p in lte.qpp(k, f1, f2)]):
            state = 0
            for u in seq:
                state, _ = lte.rsc_step(state, u)
            for _ in range(3):
                state, z = lte.rsc_step(state, ((state >> 1) ^ state) & 1)
            assert state == 0
        sys_, p1, p2, tails = lte.encode(bits, f1, f2)
        assert len(sys_) == len(p1) == len(p2) == k and len(tails) == 12


def test_encoder_known_sequence():
    # impulse response of 1 + D + D^3 over 1 + D^2 + D^3
    parity, _ = lte.rsc_encode([1] + [0] * 9)
    assert parity == [1, 1, 1, 1, 0, 0, 1, 0, 1, 1]


def test_channel_llrs_format():
    rng = np.random.default_rng(5)
    q = lte.channel_llrs([0] * 1000 + [1] * 1000, 20.0, 1 / 3, rng)
    assert q.min() >= -128 and q.max() <= 127
    assert np.all(q[:1000] > 0) and np.all(q[1000:] < 0)

# =============================================================================
# Arithmetic hand cases
# =============================================================================

def test_maxstar_table():
    for d in range(20):
        want = round(4 * math.log(1 + math.exp(-d / 4)))
        assert int(m.maxstar(np.int64(d), np.int64(0), 0)) == d + want
    assert int(m.maxstar(np.int64(5), np.int64(5), 0)) == 8
    assert int(m.maxstar(np.int64(-3), np.int64(0), 0)) == 2
    assert int(m.maxstar(np.int64(10), np.int64(2), 0)) == 11
    assert int(m.maxstar(np.int64(5), np.int64(5), 1)) == 5


def test_llr_tree_hand_case():
    terms = np.arange(8, dtype=np.int64)
    # (0,1)=3 (2,3)=5 (4,5)=7 (6,7)=9, (3,5)=7 (7,9)=11, (7,11)=12
    assert int(m.llr_tree(terms, 0)) == 12
    assert int(m.llr_tree(terms, 1)) == 7


def test_extrinsic_hand_case():
    le = np.array([-70, -5, -1, 0, 1, 5, 100])
    assert m.extrinsic(le, 0).tolist() == [-63, -5, -1, 0, 1, 5, 63]
    assert m.extrinsic(le, 1).tolist() == [-52, -4, -1, 0, 1, 4, 63]


def test_tail_vector_hand_case():
    assert m.tail_vector([0] * 6).tolist() == [0] * 8
    assert m.tail_vector([8, 0, 0, 0, 0, 0]).tolist() == [0, -8, -8, 0, 0, -8, -8, 0]
    assert m.tail_vector([8, 4, 0, 0, 0, 0]).tolist() == [0, -12, -8, -4, -4, -8, -12, 0]
    t = [31, -31, 20, 7, -3, 30]
    assert m.tail_vector(t).tolist() == ref_tail(t)


def test_boundary_vector():
    v = m.boundary([100, 0, 300, 100, 37, 164, 163, 36])
    assert v.tolist() == [0, -64, 63, 0, -63, 63, 63, -64]


def test_geometry():
    assert m.geometry(40) == m.Geometry(40, 1, 40, 20, 20)
    assert m.geometry(64) == m.Geometry(64, 2, 32, 16, 16)
    assert m.geometry(264) == m.Geometry(264, 8, 33, 17, 16)
    assert m.geometry(6136) == m.Geometry(6136, 8, 767, 384, 383)
    assert m.geometry(6144) == m.Geometry(6144, 32, 192, 96, 96)
    assert m.geometry(6144, 8) == m.Geometry(6144, 8, 768, 384, 384)
    assert m.windows(17) == [1, 16]
    assert m.windows(16) == [16]
    assert m.windows(96) == [16] * 6


def test_window_layout():
    # segment 0 from the middle down, segment 1 from the middle up
    assert m.SCHEDULE.windows(0, 17, m.DOWN) == [(16, 17), (0, 16)]
    assert m.SCHEDULE.windows(17, 33, m.UP) == [(17, 33)]
    assert m.SCHEDULE.windows(0, 20, m.DOWN) == [(16, 20), (0, 16)]
    assert m.SCHEDULE.windows(20, 40, m.UP) == [(20, 24), (24, 40)]
    assert m.SCHEDULE.windows(0, 384, m.DOWN)[:2] == [(368, 384), (352, 368)]
    assert m.SCHEDULE.windows(384, 767, m.UP)[:2] == [(384, 399), (399, 415)]
    assert m.needed("mirror", 40, m.MIRROR) == {
        ("alpha", 20), ("beta", 20), ("alpha", 15), ("beta", 25)}
    assert m.needed("mirror", 40, m.SCHEDULE) == {
        ("alpha", 20), ("beta", 20), ("alpha", 15), ("beta", 25),
        ("alpha", 14), ("beta", 26)}
    # a 5-step first window reads its inner-window entry at S0 - 6 and S0 + 6
    assert m.worker_keys(42) == ({("alpha", 21), ("beta", 21)},
                                 {("alpha", 15), ("beta", 27)},
                                 {("alpha", 15), ("beta", 27)})
    assert m.worker_keys(43)[1:] == ({("alpha", 16), ("beta", 28)},
                                     {("alpha", 15), ("beta", 28)})

# =============================================================================
# Model against the scalar reference
# =============================================================================

CASES = [
    # K, nw, alg, fill
    (40, 32, 0, 0),
    (40, 32, 1, 5),
    (64, 32, 0, 0),
    (200, 32, 1, 0),
    (264, 32, 0, 13),
    (264, 32, 1, 0),
    (1032, 32, 0, 0),
    (1032, 4, 1, 63),
    (528, 2, 0, 0),
    (104, 1, 0, 0),
    (168, 32, 1, 0),
    (344, 32, 0, 0),
    (1024, 32, 0, 0),
    (1056, 32, 1, 9),
]


@pytest.mark.parametrize("k,nw,alg,fill", CASES)
def test_model_matches_scalar_reference(k, nw, alg, fill):
    rng = np.random.default_rng(k * 100 + nw * 10 + alg)
    job = make_job(rng, k, 0.0, fill=fill, alg=alg)
    halves = 6
    hards_ref = ref_decode(job.llrs, k, fill, job.f1, job.f2, alg, halves, nw)
    for h, hard in m.iterate(np.array(job.llrs)[None], k, fill, job.f1, job.f2,
                             alg, halves, nw):
        assert hard[0].astype(int).tolist() == hards_ref[h - 1], "half %d" % h


@pytest.mark.parametrize("k,nw,alg,fill", [
    (40, 32, 1, 5),
    (264, 32, 0, 13),
    (1024, 32, 0, 0),
    (104, 1, 0, 0),
])
def test_mirror_schedule_matches_scalar_reference(k, nw, alg, fill):
    rng = np.random.default_rng(k + 3 * nw + alg)
    job = make_job(rng, k, 0.0, fill=fill, alg=alg)
    halves = 6
    hards_ref = ref_decode(job.llrs, k, fill, job.f1, job.f2, alg, halves, nw,
                           MIRROR_OPT)
    for h, hard in m.iterate(np.array(job.llrs)[None], k, fill, job.f1, job.f2,
                             alg, halves, nw, schedule=m.MIRROR):
        assert hard[0].astype(int).tolist() == hards_ref[h - 1], "half %d" % h


@pytest.mark.parametrize("k,nw,alg,fill", [
    (40, 32, 1, 5),
    (264, 32, 0, 13),
    (1032, 4, 1, 0),
    (104, 1, 0, 0),
])
def test_previous_schedule_matches_scalar_reference(k, nw, alg, fill):
    rng = np.random.default_rng(k + 7 * nw + alg)
    job = make_job(rng, k, 0.0, fill=fill, alg=alg)
    halves = 6
    hards_ref = ref_decode_previous(job.llrs, k, fill, job.f1, job.f2, alg,
                                    halves, nw)
    for h, hard in m.iterate(np.array(job.llrs)[None], k, fill, job.f1, job.f2,
                             alg, halves, nw, schedule=m.PREVIOUS):
        assert hard[0].astype(int).tolist() == hards_ref[h - 1], "half %d" % h


# study options: extrinsic scale, boundary range and known state
VARIANT_CASES = [
    # K, nw, alg, variant
    (40, 32, 0, m.Variant(ext_mult=15, ext_shift=4)),
    (264, 32, 1, m.Variant(ext_mult=7, ext_shift=3)),
    (264, 32, 0, m.Variant(bnd_min=-128, bnd_max=127, known=-128)),
    (200, 32, 0, m.Variant(bnd_mult=3, bnd_shift=2)),
]

# acquisition at segment ends of the previous schedule, including L beyond a
# short first window
ACQ_CASES = [
    # K, nw, alg, L
    (40, 32, 0, 6),
    (64, 32, 0, 4),
    (264, 32, 1, 1),
    (1032, 32, 0, 6),
    (528, 2, 0, 16),
]


def ref_opt(v, acq=0):
    return dict(SPEC_OPT, ext=(v.ext_mult, v.ext_shift) if v.ext_shift else None,
                damp=(v.bnd_mult, v.bnd_shift) if v.bnd_shift else None,
                lo=v.bnd_min, hi=v.bnd_max, known=v.known, acq=acq)


@pytest.mark.parametrize("k,nw,alg,variant", VARIANT_CASES)
def test_variant_matches_scalar_reference(k, nw, alg, variant):
    rng = np.random.default_rng(k + nw + alg)
    job = make_job(rng, k, 0.0, alg=alg)
    halves = 6
    hards_ref = ref_decode(job.llrs, k, 0, job.f1, job.f2, alg, halves, nw,
                           ref_opt(variant))
    probe = {}
    for h, hard in m.iterate(np.array(job.llrs)[None], k, 0, job.f1, job.f2,
                             alg, halves, nw, variant, probe):
        assert hard[0].astype(int).tolist() == hards_ref[h - 1], "half %d" % h
    assert 0 < probe["spread"] <= 511


@pytest.mark.parametrize("k,nw,alg,acq", ACQ_CASES)
def test_acquisition_matches_scalar_reference(k, nw, alg, acq):
    rng = np.random.default_rng(k + nw + alg)
    job = make_job(rng, k, 0.0, alg=alg)
    halves = 6
    hards_ref = ref_decode_previous(job.llrs, k, 0, job.f1, job.f2, alg, halves,
                                    nw, ref_opt(m.SPEC, acq))
    probe = {}
    schedule = m.Schedule(forms=("previous",), seg_acq=acq)
    for h, hard in m.iterate(np.array(job.llrs)[None], k, 0, job.f1, job.f2,
                             alg, halves, nw, probe=probe, schedule=schedule):
        assert hard[0].astype(int).tolist() == hards_ref[h - 1], "half %d" % h
    assert 0 < probe["spread"] <= 511


def hards_of(job, halves=6, **options):
    return [h.copy() for _, h in m.iterate(
        np.array(job.llrs)[None], job.k, job.fill, job.f1, job.f2, job.alg,
        halves, **options)]


def same_hards(a, b):
    return all(np.array_equal(x, y) for x, y in zip(a, b))


def test_spec_is_default():
    rng = np.random.default_rng(5)
    job = make_job(rng, 264, 0.0)
    spec = m.Schedule(forms=("mirror",), stream_acq=6, fixup=9, full_fixup=True)
    default = hards_of(job)
    assert same_hards(default, hards_of(job, variant=m.Variant(), schedule=spec))
    for study in (m.MIRROR, m.PREVIOUS):
        assert not same_hards(default, hards_of(job, schedule=study))


def test_variant_hand_cases():
    le = np.array([-80, -9, -8, -1, 0, 1, 8, 9, 80])
    assert (m.extrinsic(le, 0, m.Variant(ext_mult=15, ext_shift=4)).tolist()
            == [-63, -8, -7, -1, 0, 1, 8, 8, 63])
    assert (m.extrinsic(le, 0, m.Variant(ext_mult=7, ext_shift=3)).tolist()
            == [-63, -8, -7, -1, 0, 1, 7, 8, 63])
    v = [100, 0, 300, 100, 37, 164, 163, 36]
    assert m.handed(v, m.SPEC).tolist() == m.boundary(v).tolist()
    assert (m.handed(v, m.Variant(bnd_min=-128, bnd_max=127)).tolist()
            == [0, -100, 127, 0, -63, 64, 63, -64])
    assert (m.handed(v, m.Variant(bnd_mult=3, bnd_shift=2)).tolist()
            == [0, -64, 63, 0, -47, 48, 47, -48])


def test_model_matches_reference_on_saturating_input():
    rng = np.random.default_rng(11)
    k = 264
    f1, f2 = lte.qpp_coeffs(k)
    llrs = rng.integers(-128, 128, 3 * k + 12).tolist()
    for alg in (0, 1):
        ref = ref_decode(llrs, k, 0, f1, f2, alg, 4)
        got = [h[0].astype(int).tolist() for _, h in
               m.iterate(np.array(llrs)[None], k, 0, f1, f2, alg, 4)]
        assert got == ref


def test_decode_job_early_stop_matches_reference():
    rng = np.random.default_rng(12)
    seen = set()
    for trial in range(12):
        k = [96, 264, 520][trial % 3]
        stop_mode = [1, 2, 3][trial % 3]
        job = make_job(rng, k, 0.6 + 0.1 * trial, alg=trial % 2, max_iter=5,
                       crc_sel=2, stop_mode=stop_mode, tag=trial)
        res = m.decode_job(job)
        hards = ref_decode(job.llrs, k, 0, job.f1, job.f2, job.alg, 10)
        want = ref_halves(hards, k, stop_mode, m.POLY_B, 5)
        assert res.halves == want
        assert res.bits == hards[want - 1]
        assert res.crc_checked == 1
        assert res.crc_pass == int(lte.crc_remainder(res.bits, m.POLY_B) == 0)
        seen.add(want)
    assert len(seen) > 1

# =============================================================================
# Float arithmetic on one worker
# =============================================================================

def float_blocks(k, ebn0, count, seed):
    rng = np.random.default_rng(seed)
    f1, f2 = lte.qpp_coeffs(k)
    bits = rng.integers(0, 2, (count, k))
    coded = np.array([lte.code_bits(b.tolist(), f1, f2) for b in bits])
    _, llr = lte.channel_llrs(coded, ebn0, k / (3 * k + 12), rng,
                              return_float=True)
    return bits.astype(bool), llr, f1, f2


def test_float_opposite_one_worker_whole_windows_is_full_block():
    # both streams start at the code ends and every window pass from the
    # other stream's fresh end, so nothing comes from the last iteration
    import dzg_float
    import dzg_sched_float
    k = 256
    bits, llr, f1, f2 = float_blocks(k, 0.0, 6, 31)
    whole = m.Schedule(forms=("opposite",), win_len=k)
    got = dzg_sched_float.decode(llr, k, f1, f2, 4, whole, 1)
    want = dzg_float.decode(llr, k, f1, f2, 4)
    assert np.array_equal(got, want)
    assert np.any(want != bits)


def test_float_mirror_one_worker_whole_windows_is_exact_from_exact_middle():
    # The mirror streams start at S0 from the previous iteration, so the
    # schedule equals the full-block decoder only when those two vectors are
    # exact. Feed them from full-block recursions over the same inputs.
    import dzg_float
    import dzg_sched_float
    arith = dzg_sched_float.FloatArithmetic()
    rng = np.random.default_rng(32)
    k, bsz = 200, 5
    s0 = k // 2
    ls = rng.normal(1.0, 2.0, (bsz, k))
    lp = rng.normal(1.0, 2.0, (bsz, k))
    la = rng.normal(0.0, 3.0, (bsz, k))
    tails6 = rng.normal(1.0, 2.0, (bsz, 6))
    tail = arith.tail(tails6)

    alpha = np.broadcast_to(arith.known, (bsz, m.STATES)).copy()
    for t in range(s0):
        alpha = arith.alpha_step(alpha, ls[:, t] + la[:, t], lp[:, t])
    beta = tail
    for t in range(k - 1, s0 - 1, -1):
        beta = arith.beta_step(beta, ls[:, t] + la[:, t], lp[:, t])

    whole = m.Schedule(win_len=k)
    store = m.needed("mirror", k, whole)
    assert store == {("alpha", s0), ("beta", s0)}
    steps = [v[:, None] for v in (ls, lp, la)]
    exact = {("alpha", s0): alpha[:, None], ("beta", s0): beta[:, None]}
    want, want_app = dzg_float.siso(ls, lp, la, tails6)
    for prev, equal in ((exact, True), (None, False)):
        le, _, hard, stored, _ = m.half_iteration(
            arith, *steps, "mirror", prev, (arith.known, tail), whole, store)
        assert np.allclose(le[:, 0], want, atol=1e-9) == equal
        if equal:
            assert np.array_equal(hard[:, 0], want_app < 0)
            assert np.allclose(stored[("alpha", s0)], exact[("alpha", s0)])
            assert np.allclose(stored[("beta", s0)], exact[("beta", s0)])

# =============================================================================
# Worker interface
# =============================================================================

def decode_by_workers(job, halves, nw=32):
    """Full-block decoding driven through worker_pass, one worker at a time."""
    k, fill = job.k, job.fill
    geo = m.geometry(k, nw)
    n, w = geo.n, geo.w
    llrs = np.array(job.llrs)[None]
    ls, lp1, lp2, t1, t2 = (a[0] for a in m.channel_values(llrs, k, fill))
    tails = {1: m.tail_vector(t1).tolist(), 2: m.tail_vector(t2).tolist()}
    pi = lte.qpp(k, job.f1, job.f2)
    ext = [0] * k
    hard = [0] * k
    prev = {1: None, 2: None}
    out, exts = [], []
    for h in range(1, halves + 1):
        d = 1 if h % 2 else 2
        p = prev[d]

        def run(i, alpha_0, beta_w, p=p, d=d):
            pos = [i * w + t if d == 1 else pi[i * w + t] for t in range(w)]
            lp = (lp1 if d == 1 else lp2)[i * w:(i + 1) * w]
            res = m.worker_pass([ls[q] for q in pos], lp, [ext[q] for q in pos],
                                job.alg,
                                p[i].alpha_mid if p else None,
                                p[i].beta_mid if p else None,
                                alpha_0, beta_w, p[i].nii if p else None,
                                first_of_code=p is None, first_worker=i == 0,
                                last_worker=i == n - 1,
                                alpha_acq=p[i].alpha_acq if p else None,
                                beta_acq=p[i].beta_acq if p else None)
            return pos, res

        # The stream ends depend on neither neighbour input, so a first call
        # with placeholders yields what each worker hands over.
        ends = [run(i, m.UNIFORM, m.UNIFORM)[1] for i in range(n)]

        cur = []
        new_ext = list(ext)
        for i in range(n):
            pos, res = run(i, ends[i - 1].alpha_w if i else None,
                           tails[d] if i == n - 1 else ends[i + 1].beta_0)
            assert res.alpha_w == ends[i].alpha_w and res.beta_0 == ends[i].beta_0
            assert (res.alpha_w is None) == (i == n - 1)
            assert (res.beta_0 is None) == (i == 0)
            for t in range(w):
                new_ext[pos[t]] = res.e[t]
                hard[pos[t]] = res.hard[t]
            cur.append(res)
        ext = new_ext
        prev[d] = cur
        out.append(list(hard))
        exts.append(list(ext))
    return out, exts


@pytest.mark.parametrize("k,nw,fill", [
    (40, 32, 7),
    (168, 32, 0),
    (264, 32, 0),
    (344, 32, 5),
    (1024, 32, 0),
    (1056, 32, 3),
    (1032, 2, 0),
    (6136, 32, 0),
    (6144, 32, 0),
])
@pytest.mark.parametrize("alg", [0, 1])
def test_worker_pass_agrees_with_decode(k, nw, fill, alg):
    rng = np.random.default_rng(k + nw + alg)
    job = make_job(rng, k, 0.2, fill=fill, alg=alg)
    halves = 5
    got, got_ext = decode_by_workers(job, halves, nw)
    want, want_ext = [], []
    probe = {}
    for _, hard in m.iterate(np.array(job.llrs)[None], k, fill, job.f1, job.f2,
                             job.alg, halves, nw, probe=probe):
        want.append(hard[0].astype(int).tolist())
        want_ext.append(probe["ext"][0].tolist())
    assert got == want
    assert got_ext == want_ext
    assert len(set(map(tuple, want))) > 1


def random_vector(rng):
    return [0] + rng.integers(-64, 64, 7).tolist()


def test_worker_pass_matches_reference_with_stored_vectors():
    rng = np.random.default_rng(21)
    w = 65
    ls = rng.integers(-31, 32, w).tolist()
    lp = rng.integers(-31, 32, w).tolist()
    la = rng.integers(-63, 64, w).tolist()
    mid = [random_vector(rng), random_vector(rng)]
    acq = [random_vector(rng), random_vector(rng)]
    fresh = [random_vector(rng), random_vector(rng)]
    # segment 0 windows 32, 16..31, 0..15; segment 1 windows 33..48, 49..64
    keys = [("alpha", 15), ("alpha", 31), ("beta", 50)]
    nii = {key: random_vector(rng) for key in keys + [("beta", 34)]}
    given = dict(nii)
    given[("alpha", 27)], given[("beta", 39)] = acq
    for alg in (0, 1):
        res = m.worker_pass(ls, lp, la, alg, *mid, *fresh, nii,
                            alpha_acq=acq[0], beta_acq=acq[1])
        e, hard, stored, ends = ref_worker(ls, lp, la, alg, mid, fresh, given, w)
        assert res.e == e and res.hard == hard
        assert res.alpha_mid == stored.pop(("alpha", 33))
        assert res.beta_mid == stored.pop(("beta", 33))
        assert res.alpha_acq == stored.pop(("alpha", 27))
        assert res.beta_acq == stored.pop(("beta", 39))
        assert res.nii == stored
        assert sorted(res.nii) == keys
        assert [res.alpha_w, res.beta_0] == list(ends)

        # the first half-iteration of a decoder reads uniform vectors only
        first = m.worker_pass(ls, lp, la, alg, *mid, *fresh, nii,
                              first_of_code=True, alpha_acq=acq[0],
                              beta_acq=acq[1])
        zero = [0] * 8
        e, hard, stored, ends = ref_worker(ls, lp, la, alg, [zero, zero], fresh,
                                           {}, w)
        assert first.e == e and first.hard == hard
        assert [first.alpha_acq, first.beta_acq] == [stored[("alpha", 27)],
                                                     stored[("beta", 39)]]
        assert first.nii == {key: stored[key] for key in keys}

    with pytest.raises(KeyError):
        m.worker_pass(ls, lp, la, 0, *mid, *fresh, {("alpha", 15): mid[0]},
                      alpha_acq=acq[0], beta_acq=acq[1])
    with pytest.raises(ValueError):
        m.worker_pass(ls, lp, la, 0, *mid, *fresh, nii, alpha_acq=acq[0])


def test_worker_pass_acquired_start_shares_inner_window_entry():
    # W = 42: both first windows have 5 steps, so alpha(15) and beta(27) are
    # inner-window entries and acquired-start values at once
    rng = np.random.default_rng(22)
    w = 42
    ls, lp = (rng.integers(-31, 32, w).tolist() for _ in range(2))
    la = rng.integers(-63, 64, w).tolist()
    mid, acq, fresh = ([random_vector(rng), random_vector(rng)] for _ in range(3))
    nii = {("alpha", 15): acq[0], ("beta", 27): acq[1]}
    res = m.worker_pass(ls, lp, la, 0, *mid, *fresh, nii, alpha_acq=acq[0],
                        beta_acq=acq[1])
    e, hard, stored, ends = ref_worker(ls, lp, la, 0, mid, fresh, nii, w)
    assert res.e == e and res.hard == hard
    assert res.nii == {("alpha", 15): res.alpha_acq, ("beta", 27): res.beta_acq}
    assert res.alpha_acq == stored[("alpha", 15)]
    assert res.beta_acq == stored[("beta", 27)]
    with pytest.raises(ValueError):
        m.worker_pass(ls, lp, la, 0, *mid, *fresh, nii, alpha_acq=acq[0],
                      beta_acq=mid[1])


def single_worker(schedule, ls, lp, la, prev, fresh, alg=0):
    """half_iteration of one worker of a study schedule, le per step."""
    w = len(ls)
    steps = [np.array(v, np.int32).reshape(1, 1, w) for v in (ls, lp, la)]
    prev = {key: np.array(v, np.int32).reshape(1, 1, 8) for key, v in prev.items()}
    le, *_ = m.half_iteration(m.FixedArithmetic(alg), *steps, "mirror", prev,
                              [np.array(v, np.int32) for v in fresh], schedule,
                              set())
    return le[0, 0]


def fixup_steps(w):
    """Steps whose outputs read a fixed-up metric under the specified rule."""
    s0, s1 = (w + 1) // 2, w // 2
    first = (s0 - 16 * (-(-s0 // 16) - 1), s1 - 16 * (-(-s1 // 16) - 1))
    down = {s0 - 1 - j for j in range(9) if not j < first[0] < 16}
    up = {s0 + j for j in range(9) if not j < first[1] < 16}
    return down | up


@pytest.mark.parametrize("w", [32, 33, 40, 42, 43, 50, 65, 192, 767])
def test_fixup_acts_on_the_specified_steps_only(w):
    # Same inputs and stored values under the mirror schedule with and without
    # the acquired starts: only the outputs of the fixed-up steps may differ,
    # and over a few draws every one of them does.
    rng = np.random.default_rng(w)
    s0 = (w + 1) // 2
    keys = m.needed("mirror", w, m.SCHEDULE)
    differing = set()
    for trial in range(6):
        ls, lp = (rng.integers(-31, 32, w) for _ in range(2))
        la = rng.integers(-63, 64, w)
        prev = {key: random_vector(rng) for key in keys}
        fresh = [random_vector(rng), random_vector(rng)]
        spec = single_worker(m.SCHEDULE, ls, lp, la, prev, fresh, trial % 2)
        base = single_worker(m.MIRROR, ls, lp, la, prev, fresh, trial % 2)
        differing |= set(np.flatnonzero(spec != base).tolist())
    assert differing == fixup_steps(w), sorted(differing)
    assert differing <= set(range(s0 - 9, s0 + 9))


@pytest.mark.parametrize("k,nw,short", [
    (1024, 32, False),
    (2048, 32, False),
    (1056, 32, True),
    (40, 32, True),
    (264, 8, True),
])
def test_first_window_exception(k, nw, short):
    # Without the exception the schedule differs only where a first window
    # is short: at K = 1,024 both first windows are full at every N.
    rng = np.random.default_rng(k + nw)
    job = make_job(rng, k, 0.0)
    every = m.Schedule(stream_acq=6, fixup=9)
    spec = hards_of(job, nw=nw)
    assert same_hards(spec, hards_of(job, nw=nw, schedule=every)) != short
    assert not same_hards(spec, hards_of(job, nw=nw, schedule=m.MIRROR))


@pytest.mark.parametrize("w", [33, 40, 65, 192])
def test_handed_and_stored_vectors_are_boundary_vectors(w):
    rng = np.random.default_rng(w)
    seen = set()
    own = None
    for h in range(6):
        ls = rng.choice([-31, 31], w).tolist()
        lp = rng.choice([-31, 31], w).tolist()
        la = rng.choice([-63, 63], w).tolist()
        res = m.worker_pass(ls, lp, la, h % 2,
                            own.alpha_mid if own else None,
                            own.beta_mid if own else None,
                            random_vector(rng), random_vector(rng),
                            own.nii if own else None, first_of_code=own is None,
                            alpha_acq=own.alpha_acq if own else None,
                            beta_acq=own.beta_acq if own else None)
        vectors = [res.alpha_mid, res.beta_mid, res.alpha_acq, res.beta_acq,
                   res.alpha_w, res.beta_0]
        vectors += list(res.nii.values())
        for v in vectors:
            assert len(v) == 8 and v[0] == 0
            assert all(-64 <= x <= 63 for x in v)
            seen.update(v)
        own = res
    assert {-64, 63} <= seen

# =============================================================================
# Decoding quality
# =============================================================================

def test_noiseless_decodes_for_many_k():
    rng = np.random.default_rng(6)
    for k in lte.legal_k()[::23] + [6144]:
        f1, f2 = lte.qpp_coeffs(k)
        bits = rng.integers(0, 2, k).tolist()
        llrs = [24 if b == 0 else -24 for b in lte.code_bits(bits, f1, f2)]
        job = m.Job(tag=k, k=k, fill=0, f1=f1, f2=f2, max_iter=1, alg=k % 2,
                    crc_sel=0, stop_mode=0, llrs=llrs)
        assert m.decode_job(job).bits == bits, k


def test_high_snr_decodes_with_filler():
    rng = np.random.default_rng(7)
    for k in (40, 104, 512, 1008, 2048, 6144):
        for alg in (0, 1):
            job = make_job(rng, k, 2.5, fill=min(63, k // 4), alg=alg,
                           crc_sel=1, stop_mode=3, poly=m.POLY_A)
            res = m.decode_job(job)
            assert res.bits == job.bits[job.fill:]
            assert res.crc_pass == 1 and res.err == 0 and 1 <= res.halves <= 8

# =============================================================================
# Jobs and stream format
# =============================================================================

def base_job(**kw):
    k = kw.pop("k", 64)
    job = m.Job(tag=0x1234, k=k, fill=0, f1=7, f2=16, max_iter=2, alg=0,
                crc_sel=0, stop_mode=0, llrs=[0] * (3 * k + 12))
    for name, value in kw.items():
        setattr(job, name, value)
    return job


@pytest.mark.parametrize("fields,code", [
    (dict(k=36), m.ERR_K),
    (dict(k=6152), m.ERR_K),
    (dict(k=68), m.ERR_K),
    (dict(fill=64), m.ERR_FILLER),
    (dict(k=40, fill=40, f1=3, f2=10), m.ERR_FILLER),
    (dict(f1=8), m.ERR_F1),
    (dict(f1=65), m.ERR_F1),
    (dict(f2=7), m.ERR_F2),
    (dict(f2=64), m.ERR_F2),
    (dict(max_iter=0), m.ERR_ITER),
    (dict(crc_sel=3), m.ERR_CRC_SEL),
    (dict(stop_mode=1), m.ERR_STOP),
    (dict(stop_mode=3), m.ERR_STOP),
    (dict(reserved=1 << 38), m.ERR_RESERVED),
    (dict(f1=8, max_iter=0, reserved=1), m.ERR_F1),
    (dict(crc_sel=3, stop_mode=1), m.ERR_CRC_SEL),
    (dict(f2=3, length_error=-1), m.ERR_F2),
    (dict(length_error=-1), m.ERR_SHORT),
    (dict(length_error=-13), m.ERR_SHORT),
    (dict(length_error=2), m.ERR_LONG),
    (dict(stop_mode=2), m.ERR_NONE),
    (dict(max_iter=15), m.ERR_NONE),
])
def test_header_errors(fields, code):
    job = base_job(**fields)
    res = m.decode_job(job)
    assert res.err == code
    beats = m.output_beats(job, res)
    if code:
        assert len(beats) == 1 and res.halves == 0 and res.bits == []
        status = beats[0][2]
        assert (status >> 24) & 0xF == code
        assert status & 0xFFFF == 0x1234 and (status >> 32) & 0xFFFF == job.k & 0xFFFF
    else:
        assert len(beats) == 2 and res.halves >= 1


def test_input_beats_layout():
    k = 40
    llrs = list(range(-66, -66 + 3 * k + 12))
    job = m.Job(tag=0xBEEF, k=k, fill=3, f1=3, f2=10, max_iter=5, alg=1,
                crc_sel=2, stop_mode=3, llrs=llrs)
    beats = m.input_beats(job)
    assert len(beats) == 1 + math.ceil((3 * k + 12) / 16) == m.expected_beats(k)
    assert [b[0] for b in beats] == [0] * (len(beats) - 1) + [1]
    hdr = beats[0][1]
    assert hdr & 0xFFFF == 0xBEEF and (hdr >> 16) & 0xFFFF == 40
    assert (hdr >> 32) & 0xFFFF == 3 and (hdr >> 48) & 0xFFFF == 3
    assert (hdr >> 64) & 0xFFFF == 10 and (hdr >> 80) & 0xF == 5
    assert (hdr >> 84) & 1 == 1 and (hdr >> 85) & 3 == 2 and (hdr >> 87) & 3 == 3
    assert hdr >> 89 == 0
    for n in (0, 17, 3 * k + 11):
        byte = (beats[1 + n // 16][1] >> (8 * (n % 16))) & 0xFF
        assert byte == llrs[n] & 0xFF
    assert beats[-1][1] >> (8 * ((3 * k + 12) % 16)) == 0


def test_output_beats_layout():
    rng = np.random.default_rng(8)
    job = make_job(rng, 200, 3.0, fill=9, crc_sel=2, stop_mode=0, max_iter=3)
    res = m.decode_job(job)
    beats = m.output_beats(job, res)
    assert len(beats) == math.ceil((200 - 9) / 64) + 1
    bits = []
    for last, user, data in beats[:-1]:
        assert last == 0 and user == 0
        bits += [(data >> i) & 1 for i in range(64)]
    assert bits[:191] == job.bits[9:] and not any(bits[191:])
    last, user, status = beats[-1]
    assert (last, user) == (1, 1)
    assert (status >> 16) & 0x1F == 6 and (status >> 21) & 1 == 1
    assert (status >> 22) & 1 == 1 and (status >> 23) & 1 == 0
    assert (status >> 24) & 0xF == 0 and (status >> 32) & 0xFFFF == 200
    assert status >> 48 == 0 and (status >> 28) & 0xF == 0


def test_filler_forcing_ignores_stream():
    rng = np.random.default_rng(9)
    job = make_job(rng, 96, 1.0, fill=20)
    other = make_job(rng, 96, 1.0, fill=20)
    other.llrs = list(job.llrs)
    for n in range(20):
        other.llrs[n] = -100
        other.llrs[96 + n] = 55
    assert m.decode_job(job) == m.decode_job(other)
    ls, lp1, lp2, _, _ = m.channel_values(np.array(other.llrs)[None], 96, 20)
    assert np.all(ls[0, :20] == 31) and np.all(lp1[0, :20] == 31)
    assert lp2[0, :20].tolist() == np.clip(other.llrs[192:212], -31, 31).tolist()

# =============================================================================
# Vector files
# =============================================================================

def jobs_from_in_hex(path):
    packets, beats = [], []
    with open(path) as f:
        for line in f:
            last, data = line.split()
            assert len(data) == 32
            beats.append(int(data, 16))
            if last == "1":
                packets.append(beats)
                beats = []
    assert not beats
    jobs = []
    for packet in packets:
        fields = {name: (packet[0] >> lsb) & ((1 << width) - 1)
                  for name, lsb, width in m.HEADER_FIELDS}
        raw = [(word >> (8 * i)) & 0xFF for word in packet[1:] for i in range(16)]
        llrs = [b - 256 if b & 0x80 else b for b in raw]
        if len(packet) == m.expected_beats(fields["k"]):
            llrs = llrs[:3 * fields["k"] + 12]
        jobs.append(m.Job(llrs=llrs, **fields))
    return jobs


def test_vector_files_round_trip(tmp_path):
    import vectors
    jobs = vectors.build_jobs("smoke", 5)
    vectors.write_vectors(jobs, str(tmp_path))
    parsed = jobs_from_in_hex(tmp_path / "in.hex")
    assert len(parsed) == len(jobs)
    want = []
    for job in parsed:
        res = m.decode_job(job)
        want += ["%d %d %016x" % beat for beat in m.output_beats(job, res)]
    got = (tmp_path / "out.hex").read_text().split("\n")[:-1]
    assert got == want
    assert len((tmp_path / "jobs.txt").read_text().splitlines()) == len(jobs) + 1
    assert sum(line.startswith("1 1 ") for line in got) == len(jobs)

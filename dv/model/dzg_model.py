# =============================================================================
# dzg_model.py : bit-exact transaction model of the turbo decoder
# =============================================================================

import functools
import math
from dataclasses import dataclass, field

import numpy as np

import lte

# =============================================================================
# Constants
# =============================================================================

STATES   = 8
WIN_LEN  = 16
LLR_MAX  = 31
EXT_MAX  = 63
NII_MIN  = -64
NII_MAX  = 63
NW_MAX   = 32
FILL_MAX = 63

POLY_A = 0x864CFB
POLY_B = 0x800063

ERR_NONE     = 0
ERR_K        = 1
ERR_FILLER   = 2
ERR_F1       = 3
ERR_F2       = 4
ERR_ITER     = 5
ERR_CRC_SEL  = 6
ERR_STOP     = 7
ERR_RESERVED = 8
ERR_SHORT    = 9
ERR_LONG     = 10
ERR_ABORTED  = 11

MAXSTAR_TABLE = np.array([3, 2, 2, 2, 1, 1, 1, 1, 1, 0], dtype=np.int32)

UNIFORM = np.zeros(STATES, dtype=np.int32)
KNOWN   = np.array([0] + [NII_MIN] * (STATES - 1), dtype=np.int32)

# =============================================================================
# Trellis
# =============================================================================

NEXT   = np.zeros((STATES, 2), dtype=np.int32)
PARITY = np.zeros((STATES, 2), dtype=np.int32)
for _s in range(STATES):
    for _u in range(2):
        NEXT[_s, _u], PARITY[_s, _u] = lte.rsc_step(_s, _u)

# gamma(s, u) = CU (Ls + La) + CZ Lp
CU = np.array([[1, 0]] * STATES, dtype=np.int32)
CZ = (PARITY == 0).astype(np.int32)

# two (s, u) pairs leading to every state
PRED_S = np.zeros((2, STATES), dtype=np.int32)
PRED_U = np.zeros((2, STATES), dtype=np.int32)
_fill = [0] * STATES
for _s in range(STATES):
    for _u in range(2):
        _n = NEXT[_s, _u]
        PRED_S[_fill[_n], _n] = _s
        PRED_U[_fill[_n], _n] = _u
        _fill[_n] += 1
assert all(c == 2 for c in _fill)
PRED_CU = CU[PRED_S, PRED_U]
PRED_CZ = CZ[PRED_S, PRED_U]

# termination branch of every state: u = s2 xor s3
TERM_U = np.array([((s >> 1) ^ s) & 1 for s in range(STATES)], dtype=np.int32)
TERM_NEXT = NEXT[np.arange(STATES), TERM_U]
TERM_CZ = CZ[np.arange(STATES), TERM_U]
TERM_CU = CU[np.arange(STATES), TERM_U]

# =============================================================================
# Arithmetic
# =============================================================================

def maxstar(a, b, alg):
    m = np.maximum(a, b)
    if alg:
        return m
    return m + MAXSTAR_TABLE[np.minimum(np.abs(a - b), 9)]


def boundary(v):
    v = np.asarray(v, dtype=np.int32)
    return np.clip(v - v[..., :1], NII_MIN, NII_MAX)


# Every recursion step subtracts entry 0 again. max* depends only on
# differences, so the results equal those of unbounded integers.

def alpha_step(alpha, g0, lp, alg):
    """alpha(k + 1) from alpha(k), Ls + La and Lp of step k."""
    g0, lp = g0[..., None], lp[..., None]
    ta = alpha[..., PRED_S[0]] + PRED_CU[0] * g0 + PRED_CZ[0] * lp
    tb = alpha[..., PRED_S[1]] + PRED_CU[1] * g0 + PRED_CZ[1] * lp
    new = maxstar(ta, tb, alg)
    return new - new[..., :1]


def beta_step(beta, g0, lp, alg):
    """beta(k) from beta(k + 1), Ls + La and Lp of step k."""
    g0, lp = g0[..., None], lp[..., None]
    t0 = beta[..., NEXT[:, 0]] + CU[:, 0] * g0 + CZ[:, 0] * lp
    t1 = beta[..., NEXT[:, 1]] + CU[:, 1] * g0 + CZ[:, 1] * lp
    new = maxstar(t0, t1, alg)
    return new - new[..., :1]


def llr_tree(terms, alg):
    m01 = maxstar(terms[..., 0], terms[..., 1], alg)
    m23 = maxstar(terms[..., 2], terms[..., 3], alg)
    m45 = maxstar(terms[..., 4], terms[..., 5], alg)
    m67 = maxstar(terms[..., 6], terms[..., 7], alg)
    return maxstar(maxstar(m01, m23, alg), maxstar(m45, m67, alg), alg)


def extrinsic(le, alg, variant=None):
    if alg:
        le = (3 * le + 2) // 4
    elif variant is not None and variant.ext_shift:
        le = (variant.ext_mult * le + (1 << (variant.ext_shift - 1))) >> variant.ext_shift
    limit = EXT_MAX if variant is None else variant.ext_max
    return np.clip(le, -limit, limit)


def tail_vector(tails6, known=KNOWN, low=NII_MIN, high=NII_MAX):
    """Tail vector of one decoder from its six tail LLRs (already saturated)."""
    t = np.asarray(tails6, dtype=np.int32)
    beta = np.asarray(known, dtype=np.int32).copy()
    for m in (2, 1, 0):
        ls, lp = t[..., 2 * m], t[..., 2 * m + 1]
        beta = (beta[..., TERM_NEXT] + TERM_CU * ls[..., None]
                + TERM_CZ * lp[..., None])
    beta = beta - beta[..., :1]
    return np.clip(beta, low, high)

# =============================================================================
# Study variants
# =============================================================================

# Options of the accuracy study. SPEC is the specified decoder and the default
# everywhere, and no other variant is in the RTL.

@dataclass(frozen=True)
class Variant:
    ext_mult:  int = 1          # Log-MAP E = sat(round(ext_mult Le / 2^ext_shift))
    ext_shift: int = 0
    ext_max:   int = EXT_MAX
    bnd_mult:  int = 1          # handed vectors scaled by bnd_mult / 2^bnd_shift
    bnd_shift: int = 0
    bnd_min:   int = NII_MIN
    bnd_max:   int = NII_MAX
    known:     int = NII_MIN    # entries 1 to 7 of the known-state vector
    seg_acq:   int = 0          # segment ends acquired over L steps, 0 off


SPEC = Variant()


def handed(v, variant):
    """Boundary vector handed to the next iteration under a variant."""
    if variant is SPEC or variant == SPEC:
        return boundary(v)
    v = np.asarray(v, dtype=np.int32)
    v = v - v[..., :1]
    if variant.bnd_shift:
        v = (variant.bnd_mult * v + (1 << (variant.bnd_shift - 1))) >> variant.bnd_shift
    return np.clip(v, variant.bnd_min, variant.bnd_max)


def spread(v):
    return int(np.max(v.max(axis=-1) - v.min(axis=-1))) if v.size else 0

# =============================================================================
# Geometry
# =============================================================================

def workers(k, nw=NW_MAX):
    n = 1
    while 2 * n <= min(nw, NW_MAX) and k % (2 * n) == 0 and k // (2 * n) >= 32:
        n *= 2
    return n


def windows(length):
    count = -(-length // WIN_LEN)
    return [length - WIN_LEN * (count - 1)] + [WIN_LEN] * (count - 1)


@dataclass(frozen=True)
class Geometry:
    k: int
    n: int
    w: int
    s0: int
    s1: int


def geometry(k, nw=NW_MAX):
    n = workers(k, nw)
    w = k // n
    return Geometry(k, n, w, (w + 1) // 2, w // 2)


@functools.lru_cache(maxsize=None)
def _layout(w):
    """Index maps of one sub-block of W steps.

    The forward pass runs both segments side by side over S0 slots, with
    segment 1 padded at its end. The backward pass runs every window of both
    segments side by side: each segment is padded at its start to C chunks of
    16 steps, so that every window other than the first fills one chunk and
    the first ends a chunk. Padding reads index W, which holds zero.
    """
    s0, s1 = (w + 1) // 2, w // 2
    chunks = -(-s0 // WIN_LEN)
    padded = chunks * WIN_LEN
    seg_len = (s0, s1)
    seg_off = (0, s0)

    fwd = np.full((2, s0), w, dtype=np.int32)
    bwd = np.full((2, padded), w, dtype=np.int32)
    for s in range(2):
        fwd[s, :seg_len[s]] = seg_off[s] + np.arange(seg_len[s])
        bwd[s, padded - seg_len[s]:] = seg_off[s] + np.arange(seg_len[s])

    # per step: forward slot and flat index of beta(k + 1) in (2, C, 17)
    alpha_at = np.zeros(w, dtype=np.int32)
    beta_at = np.zeros(w, dtype=np.int32)
    for t in range(w):
        s = 0 if t < s0 else 1
        q = t - seg_off[s]
        p = padded - seg_len[s] + q
        alpha_at[t] = s * (s0 + 1) + q
        beta_at[t] = (s * chunks + p // WIN_LEN) * (WIN_LEN + 1) + p % WIN_LEN + 1

    # segment start in the backward layout, first real window chunk
    start_chunk = np.zeros(2, dtype=np.int32)
    start_pos = np.zeros(2, dtype=np.int32)
    first_chunk = np.zeros(2, dtype=np.int32)
    for s in range(2):
        p = padded - seg_len[s]
        start_chunk[s], start_pos[s] = divmod(p, WIN_LEN)
        first_chunk[s] = chunks - len(windows(seg_len[s]))

    # NII key (b + 1, sub-block step) of every chunk that is an inner window
    nii_keys = {}
    for s in range(2):
        for c in range(first_chunk[s] + 1, chunks):
            b = seg_off[s] + c * WIN_LEN - (padded - seg_len[s])
            nii_keys[(s, c)] = b + 1
    nii_mask = np.zeros((2, chunks), dtype=bool)
    for (s, c) in nii_keys:
        nii_mask[s, c] = True

    return dict(s0=s0, s1=s1, chunks=chunks, padded=padded, seg_len=seg_len,
                fwd=fwd, bwd=bwd, alpha_at=alpha_at, beta_at=beta_at,
                start_chunk=start_chunk, start_pos=start_pos,
                nii_keys=nii_keys, nii_mask=nii_mask)

# =============================================================================
# Vectorized half-iteration core
# =============================================================================

def half_core(ls, lp, la, alg, alpha_in, beta_in, nii_in, variant=SPEC,
              probe=None):
    """One half-iteration of every worker of a batch.

    ls, lp, la: (B, N, W) step inputs of each worker in step order.
    alpha_in, beta_in: (B, N, 2, 8) start vectors per segment (alpha at the
    segment start, beta at the segment end).
    nii_in: (B, N, 2, C, 8) previous-iteration beta(b + 1) per chunk.
    Returns e, hard, le (B, N, W), alpha_end, beta_start (B, N, 2, 8) and
    nii_out (B, N, 2, C, 8) as boundary vectors.
    When probe is a dict, the largest state-metric spread seen is kept in
    probe["spread"], and under variant.seg_acq = L the beta L steps into each
    segment in probe["beta_into"].
    """
    b_, n_, w = ls.shape
    lay = _layout(w)
    s0, chunks = lay["s0"], lay["chunks"]

    g0 = ls + la
    g0z = np.concatenate([g0, np.zeros((b_, n_, 1), np.int32)], axis=2)
    lpz = np.concatenate([lp, np.zeros((b_, n_, 1), np.int32)], axis=2)

    # forward pass, both segments side by side
    g0f = g0z[:, :, lay["fwd"]]
    lpf = lpz[:, :, lay["fwd"]]
    alpha = np.empty((b_, n_, 2, s0 + 1, STATES), np.int32)
    alpha[:, :, :, 0] = alpha_in
    for q in range(s0):
        alpha[:, :, :, q + 1] = alpha_step(alpha[:, :, :, q], g0f[..., q],
                                           lpf[..., q], alg)
    alpha_end = np.stack([handed(alpha[:, :, 0, lay["s0"]], variant),
                          handed(alpha[:, :, 1, lay["s1"]], variant)], axis=2)

    # window start values: segment end or acquisition step
    g0b = g0z[:, :, lay["bwd"]].reshape(b_, n_, 2, chunks, WIN_LEN)
    lpb = lpz[:, :, lay["bwd"]].reshape(b_, n_, 2, chunks, WIN_LEN)
    beta = np.empty((b_, n_, 2, chunks, WIN_LEN + 1, STATES), np.int32)
    beta[:, :, :, chunks - 1, WIN_LEN] = beta_in
    if chunks > 1:
        beta[:, :, :, :chunks - 1, WIN_LEN] = beta_step(
            nii_in[:, :, :, 1:], g0b[:, :, :, 1:, 0], lpb[:, :, :, 1:, 0], alg)

    # backward pass, all windows side by side
    for pos in range(WIN_LEN - 1, -1, -1):
        beta[:, :, :, :, pos] = beta_step(beta[:, :, :, :, pos + 1],
                                          g0b[..., pos], lpb[..., pos], alg)

    beta_start = np.stack(
        [handed(beta[:, :, s, lay["start_chunk"][s], lay["start_pos"][s]],
                variant)
         for s in range(2)], axis=2)
    nii_out = np.where(lay["nii_mask"][None, None, :, :, None],
                       handed(beta[:, :, :, :, 1], variant), 0)

    if probe is not None:
        probe["spread"] = max(probe.get("spread", 0), spread(alpha), spread(beta))
        if variant.seg_acq:
            # beta(k) from the backward pass over step k, not the start value
            # of the window before
            flat = []
            for start, length in zip((0, s0), lay["seg_len"]):
                k = start + variant.seg_acq
                if k < start + length:
                    flat.append(lay["beta_at"][k] - 1)
                else:
                    flat.append(lay["beta_at"][start + length - 1])
            into = beta.reshape(b_, n_, -1, STATES)[:, :, flat]
            probe["beta_into"] = handed(into, variant)

    # step outputs
    alpha_k = alpha.reshape(b_, n_, -1, STATES)[:, :, lay["alpha_at"]]
    beta_k1 = beta.reshape(b_, n_, -1, STATES)[:, :, lay["beta_at"]]
    alpha_k = alpha_k - alpha_k[..., :1]
    beta_k1 = beta_k1 - beta_k1[..., :1]
    m = []
    for u in range(2):
        terms = alpha_k + CZ[:, u] * lp[..., None] + beta_k1[..., NEXT[:, u]]
        m.append(llr_tree(terms, alg))
    le = m[0] - m[1]
    hard = (le + ls + la) < 0
    e = extrinsic(le, alg, variant)
    return e, hard, le, alpha_end, beta_start, nii_out

# =============================================================================
# Worker-level interface
# =============================================================================

@dataclass
class WorkerOut:
    e: list
    hard: list
    le: list
    alpha_end: list
    beta_start: list
    nii: dict


def worker_pass(ls, lp, la, alg, alpha_in, beta_in, nii=None,
                first_of_code=False, first_worker=False, last_worker=False):
    """One worker's half-iteration on one sub-block of W = len(ls) steps.

    Inputs, all integers:
      ls, lp, la      Ls, Lp and La of steps t = 0 to W - 1 of the sub-block,
                      in step order (for D2 already gathered through the
                      interleaver), Ls and Lp in -31..31, La in -63..63.
      alg             0 Log-MAP, 1 scaled max-log-MAP.
      alpha_in        (alpha at the start of segment 0, alpha at the start of
                      segment 1): the known-state vector for worker 0, else
                      worker i - 1's alpha at the end of its segment 1 from
                      the previous iteration; and this worker's own alpha at
                      the end of its segment 0 from the previous iteration.
      beta_in         (beta at the end of segment 0, beta at the end of
                      segment 1): this worker's own beta at the start of its
                      segment 1 from the previous iteration; and worker
                      i + 1's beta at the start of its segment 0 from the
                      previous iteration, or the tail vector for the last
                      worker.
      nii             Previous-iteration inner-window vectors, a dict from the
                      sub-block step index b + 1 (b the first step of a window
                      other than the first of its segment) to an 8-entry
                      boundary vector. Missing keys read as uniform.
      first_of_code   First half-iteration of this decoder. Every
                      previous-iteration value is then replaced by the uniform
                      vector: all of nii, alpha_in[1], beta_in[0], alpha_in[0]
                      unless first_worker and beta_in[1] unless last_worker.
      first_worker,   Mark alpha_in[0] as the known-state vector and
      last_worker     beta_in[1] as the tail vector, which are used as given.

    The vectors are used exactly as given (8 entries, state 0 first).

    Returns a WorkerOut with, per step t: e (the saturated and, for max-log,
    scaled extrinsic), hard (1 when Le + Ls + La < 0) and le (raw Le); and
    the vectors handed to the next half-iteration of this decoder, all as
    boundary vectors: alpha_end (end of segment 0, end of segment 1),
    beta_start (start of segment 0, start of segment 1) and nii (dict from
    b + 1 to beta(b + 1) for every inner window).
    """
    w = len(ls)
    lay = _layout(w)
    chunks = lay["chunks"]

    a_in = [np.asarray(v, np.int32) for v in alpha_in]
    b_in = [np.asarray(v, np.int32) for v in beta_in]
    nii = dict(nii or {})
    if first_of_code:
        nii = {}
        a_in[1] = UNIFORM
        b_in[0] = UNIFORM
        if not first_worker:
            a_in[0] = UNIFORM
        if not last_worker:
            b_in[1] = UNIFORM

    nii_arr = np.zeros((1, 1, 2, chunks, STATES), np.int32)
    for (s, c), key in lay["nii_keys"].items():
        if key in nii:
            nii_arr[0, 0, s, c] = np.asarray(nii[key], np.int32)

    def steps(v):
        return np.asarray(v, np.int32).reshape(1, 1, w)

    e, hard, le, a_end, b_start, nii_out = half_core(
        steps(ls), steps(lp), steps(la), alg,
        np.stack(a_in)[None, None], np.stack(b_in)[None, None], nii_arr)

    return WorkerOut(
        e=e[0, 0].tolist(),
        hard=hard[0, 0].astype(int).tolist(),
        le=le[0, 0].tolist(),
        alpha_end=[a_end[0, 0, s].tolist() for s in range(2)],
        beta_start=[b_start[0, 0, s].tolist() for s in range(2)],
        nii={key: nii_out[0, 0, s, c].tolist()
             for (s, c), key in lay["nii_keys"].items()})

# =============================================================================
# Block decoding
# =============================================================================

def channel_values(llrs, k, fill):
    """Saturated and filler-forced (ls, lp1, lp2, t1, t2) from (B, 3K + 12)."""
    v = np.clip(np.asarray(llrs, np.int32), -LLR_MAX, LLR_MAX)
    ls = v[:, :k].copy()
    lp1 = v[:, k:2 * k].copy()
    lp2 = v[:, 2 * k:3 * k].copy()
    ls[:, :fill] = LLR_MAX
    lp1[:, :fill] = LLR_MAX
    return ls, lp1, lp2, v[:, 3 * k:3 * k + 6], v[:, 3 * k + 6:3 * k + 12]


def iterate(llrs, k, fill, f1, f2, alg, halves, nw=NW_MAX, variant=SPEC,
            probe=None):
    """Yield (h, hard (B, K) bool) for h = 1 to halves over a batch of blocks.

    variant and probe are for the accuracy study (see half_core).
    """
    if probe is None and variant.seg_acq:
        probe = {}
    llrs = np.atleast_2d(np.asarray(llrs, np.int32))
    bsz = llrs.shape[0]
    geo = geometry(k, nw)
    n, w = geo.n, geo.w
    chunks = _layout(w)["chunks"]
    pi = np.array(lte.qpp(k, f1, f2), dtype=np.int32)

    ls, lp1, lp2, t1, t2 = channel_values(llrs, k, fill)
    known = np.array([0] + [variant.known] * (STATES - 1), dtype=np.int32)
    tails = tuple(tail_vector(t, known, variant.bnd_min, variant.bnd_max)
                  for t in (t1, t2))
    ext = np.zeros((bsz, k), np.int32)
    hard = np.zeros((bsz, k), bool)

    # previous-iteration vectors per decoder, uniform before the first
    prev = [dict(alpha_end=np.zeros((bsz, n, 2, STATES), np.int32),
                 beta_start=np.zeros((bsz, n, 2, STATES), np.int32),
                 beta_into=np.zeros((bsz, n, 2, STATES), np.int32),
                 nii=np.zeros((bsz, n, 2, chunks, STATES), np.int32))
            for _ in range(2)]

    for h in range(1, halves + 1):
        d = (h - 1) % 2
        p = prev[d]

        alpha_in = np.empty((bsz, n, 2, STATES), np.int32)
        alpha_in[:, 0, 0] = known
        alpha_in[:, 1:, 0] = p["alpha_end"][:, :-1, 1]
        alpha_in[:, :, 1] = p["alpha_end"][:, :, 0]
        beta_in = np.empty((bsz, n, 2, STATES), np.int32)
        beta_in[:, :, 0] = p["beta_start"][:, :, 1]
        beta_in[:, :-1, 1] = p["beta_start"][:, 1:, 0]
        beta_in[:, -1, 1] = tails[d]

        if d == 0:
            step_ls, step_lp, step_la = ls, lp1, ext
        else:
            step_ls, step_lp, step_la = ls[:, pi], lp2, ext[:, pi]
        shape = (bsz, n, w)
        step_ls, step_lp, step_la = (v.reshape(shape)
                                     for v in (step_ls, step_lp, step_la))

        # segment ends start L steps into the next segment
        if variant.seg_acq:
            g0 = step_ls + step_la
            own = p["beta_into"][:, :, 1]
            right = p["beta_into"][:, 1:, 0]
            for j in range(variant.seg_acq - 1, -1, -1):
                own = beta_step(own, g0[:, :, geo.s0 + j], step_lp[:, :, geo.s0 + j], alg)
                right = beta_step(right, g0[:, 1:, j], step_lp[:, 1:, j], alg)
                probe["spread"] = max(probe.get("spread", 0), spread(own),
                                      spread(right))
            beta_in[:, :, 0] = own
            beta_in[:, :-1, 1] = right

        e, hd, _, a_end, b_start, nii_out = half_core(
            step_ls, step_lp, step_la, alg, alpha_in, beta_in, p["nii"],
            variant, probe)
        prev[d] = dict(alpha_end=a_end, beta_start=b_start, nii=nii_out,
                       beta_into=probe["beta_into"] if variant.seg_acq else None)

        ext = ext.copy()
        hard = hard.copy()
        if d == 0:
            ext[:] = e.reshape(bsz, k)
            hard[:] = hd.reshape(bsz, k)
        else:
            ext[:, pi] = e.reshape(bsz, k)
            hard[:, pi] = hd.reshape(bsz, k)
        yield h, hard

# =============================================================================
# Schedule study
# =============================================================================

# Segment forms of the schedule study. An up segment streams alpha from its
# start and runs windowed beta passes one window behind, a down segment
# streams beta from its end and runs windowed alpha passes. Windows are laid
# out from the stream start with the short window first in stream order.

UP, DOWN = 0, 1

FORMS = {
    "spec":     (UP, UP),
    "opposite": (UP, DOWN),
    "mirror":   (DOWN, UP),
    "reverse":  (DOWN, DOWN),
}


@dataclass(frozen=True)
class Schedule:
    forms:      tuple = ("spec",)  # per iteration of a decoder, in turn
    seg_acq:    int   = 0          # prior segment ends acquired over L steps
    win_len:    int   = WIN_LEN
    stream_acq: int   = 0          # prior stream starts acquired over L steps
    fixup:      int   = 0          # stream steps redone from the acquired start
    short_last: bool  = False      # short window last in stream order

    def windows(self, start, end, direction):
        return stream_windows(start, end - start, direction, self.win_len,
                              self.short_last)


class FixedArithmetic:
    """Arithmetic of the interface specification, section 4."""

    def __init__(self, alg, variant=SPEC):
        self.alg = alg
        self.variant = variant
        self.known = np.array([0] + [variant.known] * (STATES - 1), np.int32)
        self.uniform = UNIFORM

    def inputs(self, llrs, k):
        return channel_values(llrs, k, 0)

    def tail(self, tails6):
        return tail_vector(tails6, self.known, self.variant.bnd_min,
                           self.variant.bnd_max)

    def zeros(self, shape):
        return np.zeros(shape, np.int32)

    def alpha_step(self, alpha, g0, lp):
        return alpha_step(alpha, g0, lp, self.alg)

    def beta_step(self, beta, g0, lp):
        return beta_step(beta, g0, lp, self.alg)

    def handed(self, v):
        return handed(v, self.variant)

    def outputs(self, alpha_k, beta_k1, ls, lp, la):
        alpha_k = alpha_k - alpha_k[..., :1]
        beta_k1 = beta_k1 - beta_k1[..., :1]
        m = []
        for u in range(2):
            terms = alpha_k + CZ[:, u] * lp[..., None] + beta_k1[..., NEXT[:, u]]
            m.append(llr_tree(terms, self.alg))
        le = m[0] - m[1]
        return extrinsic(le, self.alg, self.variant), (le + ls + la) < 0


def stream_windows(start, length, direction, win_len=WIN_LEN, short_last=False):
    """Windows (lo, hi) of a segment in stream order."""
    count = -(-length // win_len)
    sizes = [length - win_len * (count - 1)] + [win_len] * (count - 1)
    if short_last:
        sizes.reverse()
    out = []
    if direction == UP:
        lo = start
        for size in sizes:
            out.append((lo, lo + size))
            lo += size
    else:
        hi = start + length
        for size in sizes:
            out.append((hi - size, hi))
            hi -= size
    return out


def segments(w):
    s0 = (w + 1) // 2
    return ((0, s0), (s0, w))


def needed(form, w, schedule):
    """Keys (name, position) a half-iteration of a form reads from the last.

    Positions are sub-block boundaries. alpha(0) of worker i is read as
    ("alpha", W) of worker i - 1, beta(W) as ("beta", 0) of worker i + 1.
    """
    dirs = FORMS[form]
    keys = set()
    for s, (start, end) in enumerate(segments(w)):
        # the segments above and below have the other segment's direction
        other = dirs[1 - s]
        if dirs[s] == UP:
            keys.add(("alpha", start if start else w))
            if schedule.stream_acq and other == DOWN:
                keys.add(("alpha", (start - schedule.stream_acq) % w))
            if other == UP:
                if schedule.seg_acq:
                    keys.add(("beta", (end + schedule.seg_acq) % w))
                else:
                    keys.add(("beta", end % w))
            for lo, hi in schedule.windows(start, end, UP):
                if hi != end:
                    keys.add(("beta", hi + 1))
        else:
            keys.add(("beta", end % w))
            if schedule.stream_acq and other == UP:
                keys.add(("beta", (end + schedule.stream_acq) % w))
            if other == DOWN:
                keys.add(("alpha", start if start else w))
            for lo, hi in schedule.windows(start, end, DOWN):
                if lo != start:
                    keys.add(("alpha", lo - 1))
    return keys


def sched_half(arith, ls, lp, la, form, prev, tail, schedule, store,
               probe=None):
    """One half-iteration of every worker under a schedule form.

    ls, lp, la: (B, N, W) step inputs. prev: dict of stored boundary vectors
    (B, N, 8) from the last half-iteration of this decoder, None in the first.
    store: keys to hand to the next one. Returns e, hard (B, N, W) and the
    stored dict. A probe dict keeps the largest state-metric spread.
    """
    b_, n_, w = ls.shape
    dirs = FORMS[form]
    g0 = ls + la
    vec = (b_, n_, STATES)

    def old(name, pos):
        if prev is None:
            return np.broadcast_to(arith.uniform, vec).copy()
        return prev[(name, pos)]

    def from_left(v, first):
        out = np.empty_like(v)
        out[:, 1:] = v[:, :-1]
        out[:, 0] = first
        return out

    def from_right(v, last):
        out = np.empty_like(v)
        out[:, :-1] = v[:, 1:]
        out[:, -1] = last
        return out

    alpha_k = arith.zeros((b_, n_, w, STATES))
    beta_k1 = arith.zeros((b_, n_, w, STATES))
    alpha_at = arith.zeros((b_, n_, w + 1, STATES))
    beta_at = arith.zeros((b_, n_, w + 1, STATES))
    bounds = segments(w)

    # stream starts, always from the last half-iteration
    stream_start = []
    for s, (start, end) in enumerate(bounds):
        if dirs[s] == UP:
            v = old("alpha", start) if start else from_left(old("alpha", w), arith.known)
        else:
            v = old("beta", end) if end < w else from_right(old("beta", 0), tail)
        stream_start.append(v)

    # streams
    for s, (start, end) in enumerate(bounds):
        v = stream_start[s]
        if dirs[s] == UP:
            for k in range(start, end):
                alpha_k[:, :, k] = v
                v = arith.alpha_step(v, g0[:, :, k], lp[:, :, k])
                alpha_at[:, :, k + 1] = v
        else:
            for k in range(end - 1, start - 1, -1):
                beta_k1[:, :, k] = v
                v = arith.beta_step(v, g0[:, :, k], lp[:, :, k])
                beta_at[:, :, k] = v

    # Stream starts acquired over the steps the other segment reads first,
    # too late for the stream itself, so the first stream values are redone
    # in the LIFO before the windowed pass pops them.
    if schedule.stream_acq:
        span = schedule.stream_acq
        for s, (start, end) in enumerate(bounds):
            if dirs[s] == dirs[1 - s]:
                continue
            if dirs[s] == UP:
                v = old("alpha", (start - span) % w)
                if not start:
                    v = from_left(v, arith.known)
                for k in range(start - span, start):
                    step_g0, step_lp = g0[:, :, k % w], lp[:, :, k % w]
                    if not start:
                        step_g0 = from_left(step_g0, 0)
                        step_lp = from_left(step_lp, 0)
                    v = arith.alpha_step(v, step_g0, step_lp)
                if not start:
                    v[:, 0] = arith.known
                v = arith.handed(v)
                for k in range(start, start + schedule.fixup):
                    alpha_k[:, :, k] = v
                    v = arith.alpha_step(v, g0[:, :, k], lp[:, :, k])
            else:
                v = old("beta", (end + span) % w)
                if end == w:
                    v = from_right(v, tail)
                for k in range(end + span - 1, end - 1, -1):
                    step_g0, step_lp = g0[:, :, k % w], lp[:, :, k % w]
                    if end == w:
                        step_g0 = from_right(step_g0, 0)
                        step_lp = from_right(step_lp, 0)
                    v = arith.beta_step(v, step_g0, step_lp)
                if end == w:
                    v[:, -1] = tail
                v = arith.handed(v)
                for k in range(end - 1, end - 1 - schedule.fixup, -1):
                    beta_k1[:, :, k] = v
                    v = arith.beta_step(v, g0[:, :, k], lp[:, :, k])

    # window starts at segment ends: fresh stream end, acquisition or last value
    window_start = []
    for s, (start, end) in enumerate(bounds):
        other = dirs[1 - s]
        if dirs[s] == UP:
            if other == DOWN:
                v = arith.handed(beta_at[:, :, end % w])
                if end == w:
                    v = from_right(v, tail)
            elif schedule.seg_acq:
                v = old("beta", (end + schedule.seg_acq) % w)
                if end == w:
                    v = from_right(v, tail)
                first = end % w
                for j in range(schedule.seg_acq - 1, -1, -1):
                    step_g0, step_lp = g0[:, :, first + j], lp[:, :, first + j]
                    if end == w:
                        step_g0 = from_right(step_g0, 0)
                        step_lp = from_right(step_lp, 0)
                    v = arith.beta_step(v, step_g0, step_lp)
                    if probe is not None:
                        probe["spread"] = max(probe.get("spread", 0), spread(v))
                if end == w:
                    v[:, -1] = tail
            else:
                v = old("beta", end) if end < w else from_right(old("beta", 0), tail)
        else:
            if other == UP:
                v = arith.handed(alpha_at[:, :, start if start else w])
                if not start:
                    v = from_left(v, arith.known)
            else:
                v = old("alpha", start) if start else from_left(old("alpha", w), arith.known)
        window_start.append(v)

    # windowed passes, one acquisition step at every inner window end
    for s, (start, end) in enumerate(bounds):
        for lo, hi in schedule.windows(start, end, dirs[s]):
            if dirs[s] == UP:
                if hi == end:
                    v = window_start[s]
                else:
                    v = arith.beta_step(old("beta", hi + 1), g0[:, :, hi], lp[:, :, hi])
                for k in range(hi - 1, lo - 1, -1):
                    beta_k1[:, :, k] = v
                    v = arith.beta_step(v, g0[:, :, k], lp[:, :, k])
                    beta_at[:, :, k] = v
            else:
                if lo == start:
                    v = window_start[s]
                else:
                    v = arith.alpha_step(old("alpha", lo - 1), g0[:, :, lo - 1],
                                         lp[:, :, lo - 1])
                for k in range(lo, hi):
                    alpha_k[:, :, k] = v
                    v = arith.alpha_step(v, g0[:, :, k], lp[:, :, k])
                    alpha_at[:, :, k + 1] = v

    e, hard = arith.outputs(alpha_k, beta_k1, ls, lp, la)
    if probe is not None:
        probe["spread"] = max([probe.get("spread", 0)]
                              + [spread(v) for v in (alpha_k, beta_k1, alpha_at, beta_at)])

    # alpha(p) comes from the segment below p, beta(p) from the one above
    stored = {}
    for name, pos in store:
        source = alpha_at if name == "alpha" else beta_at
        stored[(name, pos)] = arith.handed(source[:, :, pos])
    return e, hard, stored


def sched_iterate(llrs, k, f1, f2, halves, arith, schedule=Schedule(),
                  nw=NW_MAX, probe=None):
    """Yield (h, hard (B, K) bool) under a study schedule, filler count 0."""
    if schedule.seg_acq:
        assert all(f == "spec" for f in schedule.forms)
        assert schedule.seg_acq < WIN_LEN
    bsz = np.atleast_2d(llrs).shape[0]
    geo = geometry(k, nw)
    n, w = geo.n, geo.w
    pi = np.array(lte.qpp(k, f1, f2), dtype=np.int32)

    ls, lp1, lp2, t1, t2 = arith.inputs(np.atleast_2d(llrs), k)
    tails = (arith.tail(t1), arith.tail(t2))
    ext = arith.zeros((bsz, k))
    hard = np.zeros((bsz, k), bool)
    prev = [None, None]
    forms = schedule.forms

    for h in range(1, halves + 1):
        d = (h - 1) % 2
        turn = (h - 1) // 2
        form = forms[turn % len(forms)]
        store = needed(forms[(turn + 1) % len(forms)], w, schedule)

        if d == 0:
            step = (ls, lp1, ext)
        else:
            step = (ls[:, pi], lp2, ext[:, pi])
        step = [v.reshape(bsz, n, w) for v in step]

        e, hd, prev[d] = sched_half(arith, *step, form, prev[d], tails[d],
                                    schedule, store, probe)
        ext = ext.copy()
        hard = hard.copy()
        if d == 0:
            ext[:] = e.reshape(bsz, k)
            hard[:] = hd.reshape(bsz, k)
        else:
            ext[:, pi] = e.reshape(bsz, k)
            hard[:, pi] = hd.reshape(bsz, k)
        yield h, hard

# =============================================================================
# Jobs
# =============================================================================

HEADER_FIELDS = (
    # name        lsb  bits
    ("tag",        0,  16),
    ("k",         16,  16),
    ("fill",      32,  16),
    ("f1",        48,  16),
    ("f2",        64,  16),
    ("max_iter",  80,   4),
    ("alg",       84,   1),
    ("crc_sel",   85,   2),
    ("stop_mode", 87,   2),
    ("reserved",  89,  39),
)


@dataclass
class Job:
    tag: int
    k: int
    fill: int
    f1: int
    f2: int
    max_iter: int
    alg: int
    crc_sel: int
    stop_mode: int
    reserved: int = 0
    llrs: list = field(default_factory=list)
    # beats removed (negative) or added (positive) after the expected last
    length_error: int = 0
    # transmitted block, for reference only
    bits: list = None


@dataclass
class Result:
    bits: list
    halves: int
    crc_checked: int
    crc_pass: int
    aborted: int
    err: int
    tag: int
    k: int


def header_word(job):
    word = 0
    for name, lsb, width in HEADER_FIELDS:
        word |= (int(getattr(job, name)) & ((1 << width) - 1)) << lsb
    return word


def header_fields(job):
    word = header_word(job)
    return {name: (word >> lsb) & ((1 << width) - 1)
            for name, lsb, width in HEADER_FIELDS}


def header_error(job):
    h = header_fields(job)
    k = h["k"]
    checks = [
        (ERR_K,        k % 8 != 0 or not lte.K_MIN <= k <= lte.K_MAX),
        (ERR_FILLER,   h["fill"] > FILL_MAX or h["fill"] >= k),
        (ERR_F1,       h["f1"] % 2 == 0 or h["f1"] >= k),
        (ERR_F2,       h["f2"] % 2 == 1 or h["f2"] >= k),
        (ERR_ITER,     h["max_iter"] == 0),
        (ERR_CRC_SEL,  h["crc_sel"] == 3),
        (ERR_STOP,     h["stop_mode"] in (1, 3) and h["crc_sel"] == 0),
        (ERR_RESERVED, h["reserved"] != 0),
    ]
    for code, failed in checks:
        if failed:
            return code
    return ERR_NONE


def expected_beats(k):
    return 1 + -(-(3 * k + 12) // 16)


FILL_PATTERN = int("A5" * 16, 16)


def input_beats(job):
    """List of (tlast, 128-bit data), header first."""
    data = [header_word(job)]
    llrs = list(job.llrs)
    for base in range(0, len(llrs), 16):
        word = 0
        for i, v in enumerate(llrs[base:base + 16]):
            word |= (int(v) & 0xFF) << (8 * i)
        data.append(word)
    if job.length_error < 0:
        data = data[:max(1, len(data) + job.length_error)]
    elif job.length_error > 0:
        data += [FILL_PATTERN] * job.length_error
    return [(int(i == len(data) - 1), d) for i, d in enumerate(data)]


def length_error(job):
    h = header_fields(job)
    beats = len(input_beats(job))
    expected = expected_beats(h["k"])
    if beats < expected:
        return ERR_SHORT
    if beats > expected:
        return ERR_LONG
    return ERR_NONE


def crc_poly(crc_sel, poly_a, poly_b):
    return {1: poly_a, 2: poly_b}.get(crc_sel)


def decode_job(job, poly_a=POLY_A, poly_b=POLY_B, nw=NW_MAX):
    h = header_fields(job)
    k, fill = h["k"], h["fill"]

    err = header_error(job)
    if err == ERR_NONE:
        err = length_error(job)
    if err != ERR_NONE:
        return Result([], 0, 0, 0, 0, err, h["tag"], k)

    if len(job.llrs) != 3 * k + 12:
        raise ValueError("job %d carries %d LLRs, expected %d"
                         % (h["tag"], len(job.llrs), 3 * k + 12))
    llrs = np.array([(int(v) & 0xFF) - ((int(v) & 0x80) << 1) for v in job.llrs])

    poly = crc_poly(h["crc_sel"], poly_a, poly_b)
    crc_stop = h["stop_mode"] in (1, 3)
    agree_stop = h["stop_mode"] in (2, 3)
    last = 2 * h["max_iter"]

    previous = None
    for half, hard in iterate(llrs[None], k, fill, h["f1"], h["f2"],
                              h["alg"], last, nw):
        bits = hard[0]
        stop = half == last
        if crc_stop and half % 2 == 1 and lte.crc_remainder(bits.tolist(), poly) == 0:
            stop = True
        if agree_stop and previous is not None and np.array_equal(bits, previous):
            stop = True
        previous = bits
        if stop:
            break

    out = bits[fill:].astype(int).tolist()
    checked = int(poly is not None)
    passed = int(checked and lte.crc_remainder(out, poly) == 0)
    return Result(out, half, checked, passed, 0, ERR_NONE, h["tag"], k)


def status_word(result):
    return ((result.tag & 0xFFFF)
            | (result.halves & 0x1F) << 16
            | (result.crc_checked & 1) << 21
            | (result.crc_pass & 1) << 22
            | (result.aborted & 1) << 23
            | (result.err & 0xF) << 24
            | (result.k & 0xFFFF) << 32)


def output_beats(job, result):
    """List of (tlast, tuser, 64-bit data), status beat last."""
    beats = []
    bits = result.bits
    for base in range(0, len(bits), 64):
        word = 0
        for i, b in enumerate(bits[base:base + 64]):
            word |= (int(b) & 1) << i
        beats.append((0, 0, word))
    beats.append((1, 1, status_word(result)))
    return beats

# =============================================================================
# dzg_model.py : bit-exact transaction model of the turbo decoder
# =============================================================================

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
# Arithmetic options
# =============================================================================

# Options of the accuracy study. SPEC is the specified arithmetic and the
# default everywhere, and no other variant is in the RTL.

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


SPEC = Variant()


def handed(v, variant=SPEC):
    """Boundary vector handed between passes under a variant."""
    if variant == SPEC:
        return boundary(v)
    v = np.asarray(v, dtype=np.int32)
    v = v - v[..., :1]
    if variant.bnd_shift:
        v = (variant.bnd_mult * v + (1 << (variant.bnd_shift - 1))) >> variant.bnd_shift
    return np.clip(v, variant.bnd_min, variant.bnd_max)


def spread(v):
    return int(np.max(v.max(axis=-1) - v.min(axis=-1))) if v.size else 0


class FixedArithmetic:
    """Arithmetic of the interface specification, section 4."""

    uniform = UNIFORM

    def __init__(self, alg, variant=SPEC):
        self.alg = alg
        self.variant = variant
        self.known = np.array([0] + [variant.known] * (STATES - 1), np.int32)

    def inputs(self, llrs, k, fill):
        return channel_values(llrs, k, fill)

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

    def llr(self, alpha_k, beta_k1, lp):
        alpha_k = alpha_k - alpha_k[..., :1]
        beta_k1 = beta_k1 - beta_k1[..., :1]
        m = []
        for u in range(2):
            terms = alpha_k + CZ[:, u] * lp[..., None] + beta_k1[..., NEXT[:, u]]
            m.append(llr_tree(terms, self.alg))
        return m[0] - m[1]

    def extrinsic(self, le):
        return extrinsic(le, self.alg, self.variant)


def channel_values(llrs, k, fill):
    """Saturated and filler-forced (ls, lp1, lp2, t1, t2) from (B, 3K + 12)."""
    v = np.clip(np.asarray(llrs, np.int32), -LLR_MAX, LLR_MAX)
    ls = v[:, :k].copy()
    lp1 = v[:, k:2 * k].copy()
    lp2 = v[:, 2 * k:3 * k].copy()
    ls[:, :fill] = LLR_MAX
    lp1[:, :fill] = LLR_MAX
    return ls, lp1, lp2, v[:, 3 * k:3 * k + 6], v[:, 3 * k + 6:3 * k + 12]

# =============================================================================
# Geometry
# =============================================================================

def workers(k, nw=NW_MAX):
    n = 1
    while 2 * n <= min(nw, NW_MAX) and k % (2 * n) == 0 and k // (2 * n) >= 32:
        n *= 2
    return n


def windows(length, win_len=WIN_LEN):
    """Window lengths of a segment in stream order, short window first."""
    count = -(-length // win_len)
    return [length - win_len * (count - 1)] + [win_len] * (count - 1)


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


def segments(w):
    s0 = (w + 1) // 2
    return ((0, s0), (s0, w))

# =============================================================================
# Schedules
# =============================================================================

# An up segment streams alpha from its start and runs windowed beta passes one
# window behind, a down segment streams beta from its end and runs windowed
# alpha passes. SCHEDULE is the specified decoder: the mirror form with
# acquired stream starts. The others are study schedules.

UP, DOWN = 0, 1

FORMS = {
    "mirror":   (DOWN, UP),
    "previous": (UP, UP),
    "opposite": (UP, DOWN),
}


@dataclass(frozen=True)
class Schedule:
    forms:      tuple = ("mirror",)  # per iteration of a decoder, in turn
    seg_acq:    int   = 0            # prior segment ends acquired over L steps
    win_len:    int   = WIN_LEN
    stream_acq: int   = 0            # prior stream starts acquired over L steps
    fixup:      int   = 0            # stream steps redone from the acquired start
    short_last: bool  = False        # short window last in stream order
    full_fixup: bool  = False        # fix-up unused in a first window under win_len

    def windows(self, start, end, direction):
        return stream_windows(start, end - start, direction, self.win_len,
                              self.short_last)


SCHEDULE = Schedule(stream_acq=6, fixup=9, full_fixup=True)
MIRROR   = Schedule()
PREVIOUS = Schedule(forms=("previous",))


def stream_windows(start, length, direction, win_len=WIN_LEN, short_last=False):
    """Windows (lo, hi) of a segment in stream order."""
    sizes = windows(length, win_len)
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


def fixup_skipped(start, end, direction, schedule):
    """Steps of a segment whose outputs keep the stream metric.

    The fixed-up metrics come too late for a first window shorter than
    win_len, which the windowed pass pops early, so that window keeps the
    stream's own metrics.
    """
    lo, hi = schedule.windows(start, end, direction)[0]
    if schedule.full_fixup and hi - lo < schedule.win_len:
        return set(range(lo, hi))
    return set()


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

# =============================================================================
# Half-iteration core
# =============================================================================

def half_iteration(arith, ls, lp, la, form, prev, edges, schedule, store,
                   probe=None):
    """One half-iteration of every worker of a batch under a schedule form.

    ls, lp, la: (B, N, W) step inputs. prev: dict of stored boundary vectors
    (B, N, 8) from the last half-iteration of this decoder, None in the first.
    edges: alpha at step 0 of worker 0 and beta at step W of worker N - 1.
    store: keys to hand to the next one. Returns le, e, hard (B, N, W), the
    stored dict and the handed stream ends (alpha at W, beta at 0). A probe
    dict keeps the largest state-metric spread, and sched_iterate adds the
    extrinsic memory after each half-iteration.
    """
    b_, n_, w = ls.shape
    dirs = FORMS[form]
    g0 = ls + la
    vec = (b_, n_, STATES)
    left_edge, right_edge = edges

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
            v = old("alpha", start) if start else from_left(old("alpha", w), left_edge)
        else:
            v = old("beta", end) if end < w else from_right(old("beta", 0), right_edge)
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

    # Stream starts acquired over the steps the other segment reads first come
    # too late for the stream itself, so the first stream metrics are redone
    # from them into a side buffer that the step outputs read instead.
    if schedule.stream_acq:
        span = schedule.stream_acq
        skipped = [fixup_skipped(start, end, dirs[s], schedule)
                   for s, (start, end) in enumerate(bounds)]
        for s, (start, end) in enumerate(bounds):
            if dirs[s] == dirs[1 - s]:
                continue
            if dirs[s] == UP:
                v = old("alpha", (start - span) % w)
                if not start:
                    v = from_left(v, left_edge)
                for k in range(start - span, start):
                    step_g0, step_lp = g0[:, :, k % w], lp[:, :, k % w]
                    if not start:
                        step_g0 = from_left(step_g0, 0)
                        step_lp = from_left(step_lp, 0)
                    v = arith.alpha_step(v, step_g0, step_lp)
                if not start:
                    v[:, 0] = left_edge
                v = arith.handed(v)
                for k in range(start, start + schedule.fixup):
                    if k not in skipped[s]:
                        alpha_k[:, :, k] = v
                    v = arith.alpha_step(v, g0[:, :, k], lp[:, :, k])
            else:
                v = old("beta", (end + span) % w)
                if end == w:
                    v = from_right(v, right_edge)
                for k in range(end + span - 1, end - 1, -1):
                    step_g0, step_lp = g0[:, :, k % w], lp[:, :, k % w]
                    if end == w:
                        step_g0 = from_right(step_g0, 0)
                        step_lp = from_right(step_lp, 0)
                    v = arith.beta_step(v, step_g0, step_lp)
                if end == w:
                    v[:, -1] = right_edge
                v = arith.handed(v)
                for k in range(end - 1, end - 1 - schedule.fixup, -1):
                    if k not in skipped[s]:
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
                    v = from_right(v, right_edge)
            elif schedule.seg_acq:
                v = old("beta", (end + schedule.seg_acq) % w)
                if end == w:
                    v = from_right(v, right_edge)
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
                    v[:, -1] = right_edge
            else:
                v = old("beta", end) if end < w else from_right(old("beta", 0), right_edge)
        else:
            if other == UP:
                v = arith.handed(alpha_at[:, :, start if start else w])
                if not start:
                    v = from_left(v, left_edge)
            else:
                v = old("alpha", start) if start else from_left(old("alpha", w), left_edge)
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

    le = arith.llr(alpha_k, beta_k1, lp)
    hard = (le + ls + la) < 0
    if probe is not None:
        probe["spread"] = max([probe.get("spread", 0)]
                              + [spread(v) for v in (alpha_k, beta_k1, alpha_at, beta_at)])

    # alpha(p) comes from the segment below p, beta(p) from the one above
    ends = (arith.handed(alpha_at[:, :, w]), arith.handed(beta_at[:, :, 0]))
    stored = {}
    for name, pos in store:
        source = alpha_at if name == "alpha" else beta_at
        stored[(name, pos)] = arith.handed(source[:, :, pos])
    return le, arith.extrinsic(le), hard, stored, ends

# =============================================================================
# Block decoding
# =============================================================================

def sched_iterate(arith, llrs, k, fill, f1, f2, halves, schedule=SCHEDULE,
                  nw=NW_MAX, probe=None):
    """Yield (h, hard (B, K) bool) for h = 1 to halves over a batch of blocks."""
    if schedule.seg_acq:
        assert all(FORMS[f] == (UP, UP) for f in schedule.forms)
    llrs = np.atleast_2d(llrs)
    bsz = llrs.shape[0]
    geo = geometry(k, nw)
    n, w = geo.n, geo.w
    assert schedule.seg_acq <= geo.s1
    assert max(schedule.stream_acq, schedule.fixup) <= geo.s1
    pi = np.array(lte.qpp(k, f1, f2), dtype=np.int32)

    ls, lp1, lp2, t1, t2 = arith.inputs(llrs, k, fill)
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

        _, e, hd, prev[d], _ = half_iteration(
            arith, *step, form, prev[d], (arith.known, tails[d]), schedule,
            store, probe)
        ext = ext.copy()
        hard = hard.copy()
        if d == 0:
            ext[:] = e.reshape(bsz, k)
            hard[:] = hd.reshape(bsz, k)
        else:
            ext[:, pi] = e.reshape(bsz, k)
            hard[:, pi] = hd.reshape(bsz, k)
        if probe is not None:
            probe["ext"] = ext
        yield h, hard


def iterate(llrs, k, fill, f1, f2, alg, halves, nw=NW_MAX, variant=SPEC,
            probe=None, schedule=SCHEDULE):
    """Yield (h, hard (B, K) bool) of the fixed-point decoder.

    variant, probe and schedule other than the default are for the accuracy
    study.
    """
    llrs = np.asarray(llrs, np.int32)
    return sched_iterate(FixedArithmetic(alg, variant), llrs, k, fill, f1, f2,
                         halves, schedule, nw, probe)

# =============================================================================
# Worker-level interface
# =============================================================================

@dataclass
class WorkerOut:
    e: list
    hard: list
    le: list
    alpha_mid: list
    beta_mid: list
    alpha_acq: list
    beta_acq: list
    alpha_w: list
    beta_0: list
    nii: dict


def worker_keys(w, schedule=SCHEDULE):
    """Stored keys of one worker: the middle pair, the acquired-start pair and
    the inner-window entries, each a set of (name, position)."""
    s0 = (w + 1) // 2
    span = schedule.stream_acq
    middle = {("alpha", s0), ("beta", s0)}
    acquired = {("alpha", s0 - span), ("beta", s0 + span)} if span else set()
    inner = needed(schedule.forms[0], w, MIRROR) - middle
    return middle, acquired, inner


def worker_pass(ls, lp, la, alg, alpha_mid, beta_mid, alpha_0, beta_w,
                nii=None, first_of_code=False, first_worker=False,
                last_worker=False, alpha_acq=None, beta_acq=None):
    """One worker's half-iteration of the specified schedule.

    Step t = 0 to W - 1 is the sub-block step, W = len(ls). Every vector has 8
    integer entries, state 0 first, and is used exactly as given.

      ls, lp, la      Ls, Lp and La of the steps in step order (for D2 already
                      gathered through the interleaver), Ls and Lp in -31..31,
                      La in -63..63.
      alg             0 Log-MAP, 1 scaled max-log-MAP.
      alpha_mid       alpha(S0) and beta(S0) of this worker from the previous
      beta_mid        iteration of this decoder, which start the segment 1 and
                      segment 0 streams.
      alpha_acq       alpha(S0 - 6) and beta(S0 + 6) of this worker from the
      beta_acq        previous iteration of this decoder, which start the
                      dummy passes of the acquired stream starts.
      alpha_0         alpha at step 0 of this half-iteration: worker i - 1's
                      alpha_w. Ignored for worker 0, which starts from the
                      known-state vector, so it may be None there.
      beta_w          beta at step W of this half-iteration: worker i + 1's
                      beta_0, or the decoder's tail vector for worker N - 1.
      nii             Inner-window vectors from the previous iteration of this
                      decoder, a dict keyed by (name, position):
                      ("alpha", lo - 1) for every segment 0 window whose lowest
                      step lo is not 0, and ("beta", hi + 1) for every segment
                      1 window whose highest step hi is not W - 1 (hi + 1 is
                      the first step of the next window). Every such key must
                      be present, other keys are ignored.
      first_of_code   First half-iteration of this decoder: alpha_mid,
                      beta_mid, alpha_acq, beta_acq and nii are ignored and
                      read as the uniform vector. alpha_0 and beta_w are used
                      as given.
      first_worker    Worker 0.
      last_worker     Worker N - 1.

    Returns a WorkerOut with e (saturated and, for max-log-MAP, scaled
    extrinsic), hard (1 when Le + Ls + La < 0) and le (raw Le) per step, and
    these boundary vectors:

      alpha_mid       alpha(S0) and beta(S0) for the next iteration of this
      beta_mid        decoder.
      alpha_acq       alpha(S0 - 6) and beta(S0 + 6) for the next iteration of
      beta_acq        this decoder.
      alpha_w         alpha at step W handed to worker i + 1 in this
                      half-iteration, None for worker N - 1.
      beta_0          beta at step 0 handed to worker i - 1 in this
                      half-iteration, None for worker 0.
      nii             Inner-window vectors for the next iteration, keyed as
                      the input.

    alpha_w and beta_0 are the stream ends, so they depend on neither
    alpha_0 nor beta_w.

    When a first window has 5 steps, alpha(S0 - 6) or beta(S0 + 6) is also an
    inner-window key. Both come from the same step of the same windowed pass,
    so they are equal, and the call refuses inputs where they differ.
    """
    w = len(ls)
    s0 = (w + 1) // 2
    form = SCHEDULE.forms[0]
    store = needed(form, w, SCHEDULE)
    middle, acquired, inner = worker_keys(w)

    def vector(v):
        return np.asarray(v, np.int32).reshape(1, 1, STATES)

    def steps(v):
        return np.asarray(v, np.int32).reshape(1, 1, w)

    prev = None
    if not first_of_code:
        nii = nii or {}
        given = {key: nii[key] for key in inner}
        given[("alpha", s0)] = alpha_mid
        given[("beta", s0)] = beta_mid
        for key, v in zip(sorted(acquired), (alpha_acq, beta_acq)):
            if v is None:
                raise ValueError("%s(%d) missing" % key)
            if key in given and list(given[key]) != list(v):
                raise ValueError("%s(%d) differs from the inner-window entry" % key)
            given[key] = v
        prev = {key: vector(given[key]) for key in store}
    left = KNOWN if first_worker else vector(alpha_0)[0]
    right = vector(beta_w)[0]

    le, e, hard, stored, ends = half_iteration(
        FixedArithmetic(alg), steps(ls), steps(lp), steps(la), form, prev,
        (left, right), SCHEDULE, store)

    def flat(v):
        return v[0, 0].tolist()

    return WorkerOut(
        e=flat(e),
        hard=hard[0, 0].astype(int).tolist(),
        le=flat(le),
        alpha_mid=flat(stored[("alpha", s0)]),
        beta_mid=flat(stored[("beta", s0)]),
        alpha_acq=flat(stored[min(acquired)]),
        beta_acq=flat(stored[max(acquired)]),
        alpha_w=None if last_worker else flat(ends[0]),
        beta_0=None if first_worker else flat(ends[1]),
        nii={key: flat(stored[key]) for key in sorted(inner)})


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

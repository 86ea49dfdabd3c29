# =============================================================================
# dzg_float.py : floating-point Log-MAP turbo decoder reference
# =============================================================================

import numpy as np

import lte

STATES = 8
NEG = -1.0e9

# =============================================================================
# Trellis
# =============================================================================

NEXT = np.zeros((STATES, 2), dtype=np.int64)
PARITY = np.zeros((STATES, 2), dtype=np.int64)
for _s in range(STATES):
    for _u in range(2):
        NEXT[_s, _u], PARITY[_s, _u] = lte.rsc_step(_s, _u)
CU = np.array([[1.0, 0.0]] * STATES)
CZ = (PARITY == 0).astype(float)

PRED_S = np.zeros((2, STATES), dtype=np.int64)
PRED_U = np.zeros((2, STATES), dtype=np.int64)
_count = [0] * STATES
for _s in range(STATES):
    for _u in range(2):
        _n = NEXT[_s, _u]
        PRED_S[_count[_n], _n] = _s
        PRED_U[_count[_n], _n] = _u
        _count[_n] += 1

TERM_U = np.array([((s >> 1) ^ s) & 1 for s in range(STATES)])
TERM_NEXT = NEXT[np.arange(STATES), TERM_U]

# =============================================================================
# Component decoder
# =============================================================================

def logsum(a, b, exact):
    return np.logaddexp(a, b) if exact else np.maximum(a, b)


def tail_beta(tails6):
    """Beta at boundary K from the terminated state at K + 3."""
    t = np.asarray(tails6, dtype=float)
    beta = np.full(t.shape[:-1] + (STATES,), NEG)
    beta[..., 0] = 0.0
    s = np.arange(STATES)
    for m in (2, 1, 0):
        g = ((TERM_U == 0) * t[..., 2 * m, None]
             + CZ[s, TERM_U] * t[..., 2 * m + 1, None])
        beta = beta[..., TERM_NEXT] + g
    return beta - beta.max(axis=-1, keepdims=True)


def siso(ls, lp, la, tails6, exact=True):
    """Extrinsic and a posteriori LLRs of one code over batches (B, K)."""
    bsz, k = ls.shape
    g0 = ls + la
    gamma = CU * g0[..., None, None] + CZ * lp[..., None, None]

    alpha = np.empty((bsz, k + 1, STATES))
    alpha[:, 0] = NEG
    alpha[:, 0, 0] = 0.0
    for t in range(k):
        a = alpha[:, t]
        g = gamma[:, t]
        new = logsum(a[:, PRED_S[0]] + g[:, PRED_S[0], PRED_U[0]],
                     a[:, PRED_S[1]] + g[:, PRED_S[1], PRED_U[1]], exact)
        alpha[:, t + 1] = new - new.max(axis=1, keepdims=True)

    beta = np.empty((bsz, k + 1, STATES))
    beta[:, k] = tail_beta(tails6)
    for t in range(k - 1, -1, -1):
        b = beta[:, t + 1]
        g = gamma[:, t]
        new = logsum(b[:, NEXT[:, 0]] + g[:, :, 0],
                     b[:, NEXT[:, 1]] + g[:, :, 1], exact)
        beta[:, t] = new - new.max(axis=1, keepdims=True)

    m = []
    for u in range(2):
        terms = alpha[:, :k] + CZ[:, u] * lp[..., None] + beta[:, 1:, NEXT[:, u]]
        if exact:
            top = terms.max(axis=-1, keepdims=True)
            m.append(top[..., 0] + np.log(np.exp(terms - top).sum(axis=-1)))
        else:
            m.append(terms.max(axis=-1))
    le = m[0] - m[1]
    return le, le + ls + la

# =============================================================================
# Turbo decoder
# =============================================================================

def decode(llrs, k, f1, f2, iterations, fill=0, exact=True):
    """Hard decisions (B, K) after full iterations, early stop off."""
    v = np.atleast_2d(np.asarray(llrs, dtype=float))
    ls = v[:, :k].copy()
    lp1 = v[:, k:2 * k].copy()
    lp2 = v[:, 2 * k:3 * k]
    ls[:, :fill] = 1.0e3
    lp1[:, :fill] = 1.0e3
    t1, t2 = v[:, 3 * k:3 * k + 6], v[:, 3 * k + 6:3 * k + 12]
    pi = np.array(lte.qpp(k, f1, f2))

    ext = np.zeros_like(ls)
    for _ in range(iterations):
        le, _ = siso(ls, lp1, ext, t1, exact)
        ext = le
        le, app = siso(ls[:, pi], lp2, ext[:, pi], t2, exact)
        ext = np.empty_like(le)
        ext[:, pi] = le
        hard = np.empty_like(app, dtype=bool)
        hard[:, pi] = app < 0
    return hard

# =============================================================================
# dzg_sched_float.py : float Log-MAP on the windowed worker schedule
# =============================================================================

import numpy as np

import dzg_float
import dzg_model

STATES = dzg_model.STATES
NEG    = dzg_float.NEG

NEXT    = dzg_model.NEXT
CZ      = dzg_model.CZ
PRED_S  = dzg_model.PRED_S
PRED_CU = dzg_model.PRED_CU
PRED_CZ = dzg_model.PRED_CZ
CU      = dzg_model.CU

# =============================================================================
# Arithmetic
# =============================================================================

class FloatArithmetic:
    """Exact max*, no quantization and no saturation anywhere."""

    known = np.array([0.0] + [NEG] * (STATES - 1))
    uniform = np.zeros(STATES)

    def inputs(self, llrs, k, fill):
        v = np.asarray(llrs, dtype=float)
        ls = v[:, :k].copy()
        lp1 = v[:, k:2 * k].copy()
        ls[:, :fill] = 1.0e3
        lp1[:, :fill] = 1.0e3
        return (ls, lp1, v[:, 2 * k:3 * k], v[:, 3 * k:3 * k + 6],
                v[:, 3 * k + 6:3 * k + 12])

    def tail(self, tails6):
        return dzg_float.tail_beta(tails6)

    def zeros(self, shape):
        return np.zeros(shape)

    def alpha_step(self, alpha, g0, lp):
        g0, lp = g0[..., None], lp[..., None]
        ta = alpha[..., PRED_S[0]] + PRED_CU[0] * g0 + PRED_CZ[0] * lp
        tb = alpha[..., PRED_S[1]] + PRED_CU[1] * g0 + PRED_CZ[1] * lp
        return self.handed(np.logaddexp(ta, tb))

    def beta_step(self, beta, g0, lp):
        g0, lp = g0[..., None], lp[..., None]
        t0 = beta[..., NEXT[:, 0]] + CU[:, 0] * g0 + CZ[:, 0] * lp
        t1 = beta[..., NEXT[:, 1]] + CU[:, 1] * g0 + CZ[:, 1] * lp
        return self.handed(np.logaddexp(t0, t1))

    def handed(self, v):
        return v - v.max(axis=-1, keepdims=True)

    def llr(self, alpha_k, beta_k1, lp):
        m = []
        for u in range(2):
            terms = alpha_k + CZ[:, u] * lp[..., None] + beta_k1[..., NEXT[:, u]]
            top = terms.max(axis=-1, keepdims=True)
            m.append(top[..., 0] + np.log(np.exp(terms - top).sum(axis=-1)))
        return m[0] - m[1]

    def extrinsic(self, le):
        return le

# =============================================================================
# Decoder
# =============================================================================

def decode(llrs, k, f1, f2, iterations, schedule=dzg_model.SCHEDULE,
           nw=dzg_model.NW_MAX, fill=0):
    """Hard decisions (B, K) after full iterations from real LLRs."""
    for _, hard in dzg_model.sched_iterate(FloatArithmetic(), llrs, k, fill,
                                           f1, f2, 2 * iterations, schedule, nw):
        pass
    return hard

#!/usr/bin/env python3
# =============================================================================
# polar_float.py : floating-point polar list decoders
# =============================================================================

import numpy as np

import nr_polar
import polar_model

# =============================================================================
# Constants
# =============================================================================

EXACT_LIST = 8


# =============================================================================
# Exact arithmetic
# =============================================================================

class Exact(polar_model.FloatMinSum):
    """Exact f and path metrics: the log-likelihood SCL decoder."""

    def f(self, a, b):
        # 2 atanh(tanh(a/2) tanh(b/2)), written so that large values stay finite
        return (polar_model.min_sum(a, b) + np.log1p(np.exp(-np.abs(a + b)))
                - np.log1p(np.exp(-np.abs(a - b))))

    def cost(self, lam, bit):
        return np.logaddexp(0.0, np.where(np.asarray(bit) == 1, lam, -lam))

    def node_cost(self, lam):
        return self.cost(lam, 0).sum(axis=-1)


# =============================================================================
# Decoders
# =============================================================================

def codeword_values(cons, soft):
    """Channel values of the float decoders: unsent positions forced."""
    return polar_model.channel_values(cons, soft, polar_model.FloatMinSum())


def decode_min_sum(cons, soft, lst):
    """The fixed-point algorithm in floating point: min-sum f, the decoder's
    metric, rate-0 nodes skipped, the same tie rule."""
    arith = polar_model.FloatMinSum()
    return polar_model.decode(cons, codeword_values(cons, soft), lst, arith)


def decode_exact(cons, soft, lst=EXACT_LIST):
    """CA-SCL with the exact f and metric, leaf by leaf."""
    return polar_model.decode(cons, codeword_values(cons, soft), lst, Exact(), skip_rate0=False)


def payload_errors(decoded, payload):
    return (decoded.payload != np.asarray(payload)).any(axis=1)


if __name__ == '__main__':
    rng = np.random.default_rng(1)
    a, e = 200, 400
    payload = rng.integers(0, 2, (40, a)).astype(np.uint8)
    soft = nr_polar.noisy_codeword_llrs(a, e, payload, 1.0, rng)
    cons = nr_polar.construct(a, e)
    for name, decoder in (('min-sum', decode_min_sum), ('exact', decode_exact)):
        print('%-8s %d block errors in %d' % (name, payload_errors(decoder(cons, soft, 8), payload).sum(), len(payload)))

# =============================================================================
# ldpc_float.py : floating-point layered LDPC decoders
# =============================================================================

import numpy as np

import nr_ldpc

# =============================================================================
# Constants
# =============================================================================

FILLER_LLR = 1.0e3
PHI_FLOOR  = 1.0e-12
PHI_CEIL   = 60.0


# =============================================================================
# Check-node updates
# =============================================================================

def min_sum_update(v2c, alpha, beta):
    """Offset-normalized min-sum in LLR units; beta counts quarters of an LLR."""
    magnitude = np.abs(v2c)
    negative = v2c < 0

    first = np.argmin(magnitude, axis=0)[None]
    min1 = np.take_along_axis(magnitude, first, axis=0)
    rest = magnitude.copy()
    np.put_along_axis(rest, first, np.inf, axis=0)
    min2 = rest.min(axis=0, keepdims=True)

    m1 = np.maximum(alpha / 16.0 * min1 - beta / 4.0, 0.0)
    m2 = np.maximum(alpha / 16.0 * min2 - beta / 4.0, 0.0)
    is_first = np.arange(v2c.shape[0])[:, None, None] == first
    c2v = np.where(is_first, m2, m1)
    sign = np.bitwise_xor.reduce(negative, axis=0, keepdims=True) ^ negative
    return np.where(sign, -c2v, c2v)


def phi(x):
    """phi(x) = -log(tanh(x / 2)), its own inverse."""
    x = np.clip(x, PHI_FLOOR, PHI_CEIL)
    return -np.log(np.tanh(x / 2.0))


def sum_product_update(v2c):
    magnitude = phi(np.abs(v2c))
    negative = v2c < 0
    total = magnitude.sum(axis=0, keepdims=True)
    c2v = phi(total - magnitude)
    sign = np.bitwise_xor.reduce(negative, axis=0, keepdims=True) ^ negative
    return np.where(sign, -c2v, c2v)


# =============================================================================
# Layered decoder
# =============================================================================

def decode(llr, bg, z, m, iterations, update):
    """Layered decoding of LLRs (codeword bits x blocks) for a fixed count.

    update maps the V2C values of a layer (degree x z x blocks) to its C2V.
    Returns the APP values.
    """
    app = np.array(llr, dtype=np.float64)
    if app.ndim == 1:
        app = app[:, None]
    c2v = np.zeros((nr_ldpc.edge_count(bg, m), z, app.shape[1]))
    schedule = nr_ldpc.layers(bg, z, m)
    for _ in range(iterations):
        for layer in schedule:
            v2c = app[layer.bits] - c2v[layer.entries]
            c2v_new = update(v2c)
            app[layer.bits] = v2c + c2v_new
            c2v[layer.entries] = c2v_new
    return app


def decode_min_sum(llr, bg, z, m, iterations, alpha=13, beta=1):
    return decode(llr, bg, z, m, iterations, lambda v2c: min_sum_update(v2c, alpha, beta))


def decode_sum_product(llr, bg, z, m, iterations):
    return decode(llr, bg, z, m, iterations, sum_product_update)


def codeword_llrs(received_llrs, bg, z, m, fillers=0):
    """LLRs of every codeword bit: punctured bits 0, filler bits strongly 0."""
    graph = nr_ldpc.base_graph(bg)
    received = np.asarray(received_llrs, dtype=np.float64)
    shape = ((graph.kb + m) * z,) + received.shape[1:]
    llr = np.zeros(shape)
    llr[2 * z:] = received
    k = graph.kb * z
    llr[k - fillers:k] = FILLER_LLR
    return llr

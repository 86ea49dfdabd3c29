# =============================================================================
# lte.py : LTE turbo code block helpers for verification
# =============================================================================

import math

import numpy as np

# =============================================================================
# Block sizes and QPP interleaver
# =============================================================================

K_MIN = 40
K_MAX = 6144

# A few pairs from 3GPP TS 36.212, "Multiplexing and channel coding",
# Table 5.1.3-3 (turbo code internal interleaver parameters).
QPP_TABLE = {
    40:   (3, 10),
    48:   (7, 12),
    56:   (19, 42),
    64:   (7, 16),
    128:  (15, 32),
    256:  (15, 32),
    512:  (31, 64),
    1024: (31, 64),
    2048: (31, 64),
    4096: (31, 64),
    6016: (23, 94),
    6144: (263, 480),
}


def legal_k():
    return list(range(K_MIN, K_MAX + 1, 8))


def prime_factors(n):
    factors = []
    p = 2
    while p * p <= n:
        if n % p == 0:
            factors.append(p)
            while n % p == 0:
                n //= p
        p += 1
    if n > 1:
        factors.append(n)
    return factors


def qpp(k, f1, f2):
    j = np.arange(k, dtype=np.int64)
    return ((f1 * j + f2 * j * j) % k).tolist()


def is_permutation(k, f1, f2):
    pi = np.array(qpp(k, f1, f2))
    return bool(np.all(np.bincount(pi, minlength=k) == 1))


def qpp_coeffs(k):
    if k in QPP_TABLE:
        return QPP_TABLE[k]

    # Any f1 coprime to K and any f2 holding every prime factor of K give a
    # permutation. Pick f1 near sqrt(K) and f2 near 2 sqrt(K) for spread.
    radical = math.prod(prime_factors(k))
    root = int(math.isqrt(k))
    f1 = root | 1
    while math.gcd(f1, k) != 1:
        f1 += 2
    f2 = radical * max(1, round(2 * root / radical))
    if f2 % 2:
        f2 += radical
    while f2 >= k:
        f2 -= radical
    return f1, f2


# =============================================================================
# Constituent encoder
# =============================================================================

def rsc_step(state, u):
    s1, s2, s3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
    a = u ^ s2 ^ s3
    z = a ^ s1 ^ s3
    return (a << 2) | (s1 << 1) | s2, z


def rsc_encode(bits):
    state = 0
    parity = []
    for u in bits:
        state, z = rsc_step(state, u)
        parity.append(z)

    # termination
    tails = []
    for _ in range(3):
        u = ((state >> 1) ^ state) & 1
        state, z = rsc_step(state, u)
        tails += [u, z]
    assert state == 0
    return parity, tails


def encode(bits, f1, f2):
    """Return (sys, par1, par2, tails12) in input stream order."""
    bits = [int(b) & 1 for b in bits]
    k = len(bits)
    pi = qpp(k, f1, f2)
    par1, tails1 = rsc_encode(bits)
    par2, tails2 = rsc_encode([bits[p] for p in pi])
    return list(bits), par1, par2, tails1 + tails2


def code_bits(bits, f1, f2):
    sys, par1, par2, tails = encode(bits, f1, f2)
    return sys + par1 + par2 + tails


# =============================================================================
# CRC
# =============================================================================

def crc_remainder(bits, poly24):
    top = 1 << 24
    full = top | (poly24 & 0xFFFFFF)
    rem = 0
    for b in bits:
        rem = (rem << 1) | (int(b) & 1)
        if rem & top:
            rem ^= full
    return rem


def crc_attach(bits, poly24):
    rem = crc_remainder(list(bits) + [0] * 24, poly24)
    return list(bits) + [(rem >> (23 - i)) & 1 for i in range(24)]


# =============================================================================
# Channel
# =============================================================================

def quantize(llr, scale=1.0):
    """Real LLRs to the 8-bit input format, two fractional bits."""
    q = np.rint(4.0 * scale * np.asarray(llr, dtype=float))
    return np.clip(q, -128, 127).astype(np.int64)


def channel_llrs(code_bits, ebn0_db, rate, rng, scale=1.0, return_float=False):
    """BPSK over AWGN, LLRs 2y/sigma^2 in the 8-bit input format.

    With return_float the unquantized LLRs are returned as well.
    """
    b = np.asarray(code_bits, dtype=np.int64)
    sigma2 = 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))
    y = (1.0 - 2.0 * b) + rng.standard_normal(b.shape) * math.sqrt(sigma2)
    llr = 2.0 * y / sigma2
    q = quantize(llr, scale)
    if return_float:
        return q, llr
    return q

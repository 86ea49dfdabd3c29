#!/usr/bin/env python3
# =============================================================================
# nr_polar.py : NR polar construction, encoder, rate matching and channel
# =============================================================================

import sys
from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

import numpy as np

# =============================================================================
# Constants
# =============================================================================

TABLE_PATH = Path(__file__).resolve().parents[2] / 'tests' / 'fixtures' / 'nr_polar_tables.txt'

N_MAX_LOG  = 10
N_MIN_LOG  = 5
N_MAX      = 1 << N_MAX_LOG
P_SIZE     = 32

A_MIN      = 12
A_MAX      = 1012
A_CRC6_MAX = 19
E_MAX      = 8192
N_PC       = 3
WM_EDGE    = 192

# length, generator below the leading term
CRC_POLYS = {
    6:  0x21,
    11: 0x621,
}

REPETITION = 'repetition'
PUNCTURING = 'puncturing'
SHORTENING = 'shortening'

FROZEN = 0
INFO   = 1
PC     = 2

KNOWN_LLR = 1.0e3


# =============================================================================
# Tables
# =============================================================================

def read_tables(path=TABLE_PATH):
    """Polar sequence Q (1,024 entries) and interleaver pattern P (32 entries)."""
    rows = {'Q': [], 'P': []}
    widths = {'Q': 16, 'P': 8}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith('#'):
                continue
            words = text.split()
            name = words[0]
            if name not in rows or len(words) != 2 + widths[name]:
                raise ValueError('%s:%d: malformed line' % (path, number))
            first = int(words[1])
            if first != len(rows[name]):
                raise ValueError('%s:%d: %s starts at %d, expected %d' % (path, number, name, first, len(rows[name])))
            rows[name].extend(int(word) for word in words[2:])
    return np.array(rows['Q'], dtype=np.int64), np.array(rows['P'], dtype=np.int64)


def check_tables(path=TABLE_PATH):
    """Problems found in the table file, empty when it passes."""
    try:
        q, p = read_tables(path)
    except ValueError as error:
        return [str(error)]
    problems = []
    if not np.array_equal(np.sort(q), np.arange(N_MAX)):
        problems.append('Q is not a permutation of 0 to %d (%d entries)' % (N_MAX - 1, q.size))
    if not np.array_equal(np.sort(p), np.arange(P_SIZE)):
        problems.append('P is not a permutation of 0 to %d (%d entries)' % (P_SIZE - 1, p.size))
    return problems


@lru_cache(maxsize=None)
def tables():
    problems = check_tables()
    if problems:
        raise ValueError('; '.join(problems))
    return read_tables()


# =============================================================================
# Derived parameters
# =============================================================================

@dataclass(frozen=True)
class Params:
    a:     int
    e:     int
    l_crc: int
    k:     int
    n_pc:  int
    n_wm:  int
    n:     int
    mode:  str
    t:     int

    @property
    def size(self):
        return 1 << self.n

    @property
    def poly(self):
        return CRC_POLYS[self.l_crc]


def ceil_log2(value):
    return (int(value) - 1).bit_length()


def derive(a, e):
    """Code parameters of one code block; raises ValueError on an illegal pair."""
    if not A_MIN <= a <= A_MAX:
        raise ValueError('A = %d outside %d to %d' % (a, A_MIN, A_MAX))
    l_crc = 6 if a <= A_CRC6_MAX else 11
    k = a + l_crc
    n_pc = N_PC if a <= A_CRC6_MAX else 0
    n_wm = 1 if n_pc and e - k + 3 > WM_EDGE else 0
    if not k + n_pc <= e <= E_MAX:
        raise ValueError('E = %d outside %d to %d' % (e, k + n_pc, E_MAX))

    c = ceil_log2(e)
    n1 = c - 1 if 8 * e <= 9 * (1 << (c - 1)) and 16 * k < 9 * e else c
    n2 = ceil_log2(8 * k)
    n = max(min(n1, n2, N_MAX_LOG), N_MIN_LOG)
    size = 1 << n

    t = 0
    if e >= size:
        mode = REPETITION
    elif 16 * k <= 7 * e:
        mode = PUNCTURING
        if 4 * e >= 3 * size:
            t = max((3 * size - 2 * e + 3) // 4, 0)
        else:
            t = max((9 * size - 4 * e + 15) // 16, 0)
    else:
        mode = SHORTENING
    return Params(a, e, l_crc, k, n_pc, n_wm, n, mode, t)


# =============================================================================
# Sub-block interleaver
# =============================================================================

@lru_cache(maxsize=None)
def interleaver(size):
    """J(n) for n = 0 to N - 1: the codeword position sent n-th."""
    _, pattern = tables()
    n = np.arange(size)
    block = size // P_SIZE
    j = pattern[(P_SIZE * n) // size] * block + n % block
    j.setflags(write=False)
    return j


@lru_cache(maxsize=None)
def deinterleaver(size):
    """J^-1(d): the interleaved position of codeword position d."""
    inverse = np.empty(size, dtype=np.int64)
    inverse[interleaver(size)] = np.arange(size)
    inverse.setflags(write=False)
    return inverse


# =============================================================================
# Construction
# =============================================================================

@dataclass(frozen=True)
class Construction:
    params:   Params
    rm_frozen: frozenset
    unsent:   np.ndarray
    info:     np.ndarray
    pc:       np.ndarray
    pc_wm:    int
    leaf:     np.ndarray
    rate0:    tuple

    @property
    def size(self):
        return self.params.size

    @property
    def n(self):
        return self.params.n


def unsent_positions(p):
    """Codeword positions that bit selection does not send."""
    j = interleaver(p.size)
    if p.mode == PUNCTURING:
        return np.sort(j[:p.size - p.e])
    if p.mode == SHORTENING:
        return np.sort(j[p.e:])
    return np.zeros(0, dtype=np.int64)


def rate0_flags(leaf, n):
    """Per stage s, one flag per node: every one of its 2^s leaves frozen."""
    frozen = leaf == FROZEN
    return tuple(frozen.reshape(-1, 1 << s).all(axis=1) for s in range(n + 1))


@lru_cache(maxsize=None)
def construct(a, e):
    p = derive(a, e)
    q, _ = tables()
    sequence = q[q < p.size]
    unsent = unsent_positions(p)

    frozen = set(int(d) for d in unsent)
    if p.mode == PUNCTURING:
        frozen.update(range(p.t))

    usable = [int(d) for d in sequence if int(d) not in frozen]
    count = p.k + p.n_pc
    if len(usable) < count:
        raise ValueError('A = %d E = %d leaves %d positions for %d bits' % (a, e, len(usable), count))
    chosen = usable[len(usable) - count:]

    pcs = chosen[:p.n_pc - p.n_wm]
    pc_wm = -1
    if p.n_wm:
        best = chosen[p.n_pc:]
        weights = [bin(d).count('1') for d in best]
        lowest = min(weights)
        pc_wm = max(n for n, w in enumerate(weights) if w == lowest)
        pc_wm = best[pc_wm]
        pcs = pcs + [pc_wm]

    leaf = np.full(p.size, FROZEN, dtype=np.int8)
    leaf[chosen] = INFO
    leaf[pcs] = PC
    info = np.flatnonzero(leaf == INFO)
    for array in (unsent, info, leaf):
        array.setflags(write=False)
    return Construction(p, frozenset(frozen), unsent, info, np.array(sorted(pcs), dtype=np.int64),
                        pc_wm, leaf, rate0_flags(leaf, p.n))


# =============================================================================
# CRC
# =============================================================================

def crc_remainder(bits, length):
    """CRC register after the bits, first bit the highest power; zero start."""
    bits = np.atleast_2d(np.asarray(bits, dtype=np.int64))
    poly = CRC_POLYS[length]
    mask = (1 << length) - 1
    register = np.zeros(bits.shape[0], dtype=np.int64)
    for m in range(bits.shape[1]):
        feedback = ((register >> (length - 1)) & 1) ^ bits[:, m]
        register = ((register << 1) & mask) ^ np.where(feedback == 1, poly, 0)
    return register


def crc_attach(payload, length):
    """Payload bits (blocks x A) followed by their L_CRC parity bits."""
    payload = np.atleast_2d(np.asarray(payload, dtype=np.uint8))
    parity = crc_remainder(payload, length)
    parity_bits = (parity[:, None] >> np.arange(length - 1, -1, -1)) & 1
    return np.concatenate([payload, parity_bits.astype(np.uint8)], axis=1)


# =============================================================================
# Encoder
# =============================================================================

def polar_transform(u):
    """d = u G_N over GF(2) on the last axis."""
    x = np.array(u, dtype=np.uint8)
    size = x.shape[-1]
    lead = x.shape[:-1]
    h = 1
    while h < size:
        view = x.reshape(lead + (size // (2 * h), 2, h))
        view[..., 0, :] ^= view[..., 1, :]
        h *= 2
    return x


def encode_u(cons, info_bits):
    """Encoder input u (blocks x N) from the K information bits, PC bits set."""
    info_bits = np.atleast_2d(np.asarray(info_bits, dtype=np.uint8))
    blocks = info_bits.shape[0]
    u = np.zeros((blocks, cons.size), dtype=np.uint8)
    register = np.zeros((blocks, 5), dtype=np.uint8)
    k = 0
    for n in range(cons.size):
        register = np.roll(register, -1, axis=1)
        kind = cons.leaf[n]
        if kind == FROZEN:
            continue
        if kind == PC:
            u[:, n] = register[:, 0]
        else:
            u[:, n] = info_bits[:, k]
            k += 1
        register[:, 0] ^= u[:, n]
    return u


def encode(a, e, payload):
    """Codeword d (blocks x N) of the payload bits (blocks x A)."""
    cons = construct(a, e)
    info_bits = crc_attach(payload, cons.params.l_crc)
    return polar_transform(encode_u(cons, info_bits))


# =============================================================================
# Rate matching
# =============================================================================

# The coded-bit interleaver of 5.4.1.3 is left out: over a memoryless BPSK and
# AWGN channel it does not change the error rate.

def rate_match(p, codeword):
    """The E sent bits (blocks x E) of the codewords (blocks x N)."""
    codeword = np.atleast_2d(codeword)
    y = codeword[:, interleaver(p.size)]
    if p.mode == REPETITION:
        return y[:, np.arange(p.e) % p.size]
    if p.mode == PUNCTURING:
        return y[:, p.size - p.e:]
    return y[:, :p.e]


def dematch(p, llrs, known=KNOWN_LLR):
    """N codeword soft values from the E received ones (blocks x E).

    Punctured positions are 0, shortened ones known, repetitions added.
    """
    llrs = np.atleast_2d(np.asarray(llrs, dtype=np.float64))
    blocks = llrs.shape[0]
    y = np.zeros((blocks, p.size))
    if p.mode == REPETITION:
        rounds = -(-p.e // p.size)
        padded = np.zeros((blocks, rounds * p.size))
        padded[:, :p.e] = llrs
        y = padded.reshape(blocks, rounds, p.size).sum(axis=1)
    elif p.mode == PUNCTURING:
        y[:, p.size - p.e:] = llrs
    else:
        y[:, :p.e] = llrs
        y[:, p.e:] = known
    d = np.empty_like(y)
    d[:, interleaver(p.size)] = y
    return d


# =============================================================================
# Channel
# =============================================================================

BYTE_LOW  = -128
BYTE_HIGH = 127


def sigma_from_snr(snr_db):
    """Noise deviation of unit-energy BPSK at Es/N0 per sent bit."""
    return float(np.sqrt(1.0 / (2.0 * 10.0 ** (snr_db / 10.0))))


def bpsk_awgn(bits, sigma, rng):
    bits = np.asarray(bits)
    return 1.0 - 2.0 * bits + sigma * rng.standard_normal(bits.shape)


def channel_llrs(received, sigma):
    return 2.0 * np.asarray(received) / sigma ** 2


def quantize(llrs, scale):
    """Stream bytes: scale times the LLR, rounded to nearest, saturated."""
    return np.clip(np.rint(scale * np.asarray(llrs)), BYTE_LOW, BYTE_HIGH).astype(np.int16)


def noisy_codeword_llrs(a, e, payload, snr_db, rng):
    """N floating-point soft values of noisy transmissions of the payloads."""
    cons = construct(a, e)
    sent = rate_match(cons.params, encode(a, e, payload))
    sigma = sigma_from_snr(snr_db)
    return dematch(cons.params, channel_llrs(bpsk_awgn(sent, sigma, rng), sigma))


# =============================================================================
# Command line
# =============================================================================

if __name__ == '__main__':
    failures = check_tables()
    for line in failures:
        print(line)
    if failures:
        sys.exit(1)
    q, p = read_tables()
    print('polar tables pass: Q %d entries, P %d entries' % (q.size, p.size))

#!/usr/bin/env python3
# =============================================================================
# ldpc_model.py : bit-exact transaction model of the LDPC decoder
# =============================================================================

from dataclasses import dataclass, field, replace

import numpy as np

import nr_ldpc

# =============================================================================
# Constants
# =============================================================================

Z_MAX      = 384
LLRS_BEAT  = 16
BITS_BEAT  = 64

ITER_MAX   = 31
ALPHA_MAX  = 16
BETA_MAX   = 15
M_RANGE    = {1: (4, 46), 2: (4, 42)}
CRC_KINDS  = {1: 'crc24a', 2: 'crc24b', 3: 'crc16'}

ERR_NONE     = 0
ERR_Z        = 1
ERR_M        = 2
ERR_FILLER   = 3
ERR_ITER     = 4
ERR_ALPHA    = 5
ERR_BETA     = 6
ERR_CRC      = 7
ERR_RESERVED = 8
ERR_SHORT    = 9
ERR_LONG     = 10
ERR_ABORTED  = 11

# header fields: name, lsb, width
HEADER_FIELDS = (
    ('tag',      0,  16),
    ('z',        16, 16),
    ('f',        32, 16),
    ('m',        48, 8),
    ('max_iter', 56, 8),
    ('alpha',    64, 8),
    ('beta',     72, 8),
    ('bg',       80, 1),
    ('stop',     81, 1),
    ('crc_sel',  82, 2),
    ('reserved', 84, 44),
)

# status fields: name, lsb, width
STATUS_FIELDS = (
    ('tag',         0,  16),
    ('iterations',  16, 5),
    ('crc_checked', 21, 1),
    ('crc_pass',    22, 1),
    ('aborted',     23, 1),
    ('err',         24, 4),
    ('converged',   28, 1),
    ('z',           32, 16),
    ('f',           48, 16),
)


@dataclass(frozen=True)
class Widths:
    """Saturation limits of the datapath, as symmetric magnitudes."""
    ch:  int = 31
    app: int = 127
    v2c: int = 127
    c2v: int = 31


WIDTHS      = Widths()
WIDTHS_WIDE = Widths(ch=31, app=255, v2c=255, c2v=63)


# =============================================================================
# Header
# =============================================================================

@dataclass
class Header:
    """Header fields as raw integers; bg is 1 or 2 as in the standard."""
    tag:      int = 0
    z:        int = 384
    f:        int = 0
    m:        int = 46
    max_iter: int = 8
    alpha:    int = 13
    beta:     int = 1
    bg:       int = 1
    stop:     int = 0
    crc_sel:  int = 0
    reserved: int = 0

    @property
    def kb(self):
        return 22 if self.bg == 1 else 10

    @property
    def k(self):
        return self.kb * self.z

    @property
    def k_prime(self):
        return self.k - self.f

    @property
    def n_llr(self):
        return (self.kb + self.m - 2) * self.z

    @property
    def beats(self):
        """Beats of a well-formed job, header included."""
        return 1 + -(-self.n_llr // LLRS_BEAT)

    def pack(self):
        word = 0
        for name, lsb, width in HEADER_FIELDS:
            value = getattr(self, name) - (1 if name == 'bg' else 0)
            if not 0 <= value < 1 << width:
                raise ValueError('header field %s = %d does not fit %d bits' % (name, value, width))
            word |= value << lsb
        return word

    @classmethod
    def unpack(cls, word):
        fields = {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in HEADER_FIELDS}
        fields['bg'] += 1
        return cls(**fields)


def header_error(header, z_max=Z_MAX):
    """Error code of a header, ERR_NONE when it is legal."""
    h = header
    z_bad = nr_ldpc.set_index(h.z) is None or h.z > z_max
    m_low, m_high = M_RANGE[h.bg]
    m_bad = not m_low <= h.m <= m_high
    f_bad = not (z_bad or m_bad) and h.f >= h.k - 2 * h.z

    crc_bad = False
    if h.crc_sel and not (z_bad or m_bad or f_bad):
        crc_bad = h.k_prime <= nr_ldpc.CRC_POLYS[CRC_KINDS[h.crc_sel]][0]

    checks = (
        (ERR_Z,        z_bad),
        (ERR_M,        m_bad),
        (ERR_FILLER,   f_bad),
        (ERR_ITER,     not 1 <= h.max_iter <= ITER_MAX),
        (ERR_ALPHA,    not 1 <= h.alpha <= ALPHA_MAX),
        (ERR_BETA,     h.beta > BETA_MAX),
        (ERR_CRC,      crc_bad),
        (ERR_RESERVED, h.reserved != 0),
    )
    for code, failed in checks:
        if failed:
            return code
    return ERR_NONE


# =============================================================================
# Input beats
# =============================================================================

def llr_words(llrs):
    """Pack LLR bytes sixteen to a 128-bit word, LLR 0 in the low byte."""
    llrs = np.asarray(llrs, dtype=np.int64).ravel()
    if llrs.size and (llrs.min() < -128 or llrs.max() > 127):
        raise ValueError('LLR outside the byte range')
    padded = np.zeros(-(-llrs.size // LLRS_BEAT) * LLRS_BEAT, dtype=np.uint8)
    padded[:llrs.size] = (llrs & 0xFF).astype(np.uint8)
    return [int.from_bytes(chunk.tobytes(), 'little') for chunk in padded.reshape(-1, LLRS_BEAT)]


def input_beats(header, llrs, length_error=0):
    """Beats (tdata, tlast) of one job.

    header is a Header or a packed 128-bit word. length_error below zero drops
    that many beats from the end, so tlast comes early; above zero it appends
    that many zero beats, so tlast comes late. A job of one beat is the header
    alone with tlast.
    """
    word = header.pack() if isinstance(header, Header) else int(header)
    data = [word] + llr_words(llrs)
    if length_error < 0:
        if -length_error >= len(data):
            raise ValueError('length error removes the header')
        data = data[:length_error]
    data += [0] * max(length_error, 0)
    return [(d, int(n == len(data) - 1)) for n, d in enumerate(data)]


def bad_header(header, code, rng=None):
    """Copy of a legal header changed so that exactly rule code fails."""
    rng = rng or np.random.default_rng(0)
    h = replace(header)
    if code == ERR_Z:
        h.z = int(rng.choice([0, 1, 17, 385, 0x0102, 0xFFFF, 386]))
        if rng.integers(2) and nr_ldpc.set_index(h.z) is None and h.z <= Z_MAX:
            h.z = 0x0100 | h.z
    elif code == ERR_M:
        low, high = M_RANGE[h.bg]
        h.m = int(rng.choice([0, low - 1, high + 1, 0xFF]))
    elif code == ERR_FILLER:
        h.f = int(h.k - 2 * h.z + rng.integers(0, 3))
    elif code == ERR_ITER:
        h.max_iter = int(rng.choice([0, ITER_MAX + 1, 0xFF]))
    elif code == ERR_ALPHA:
        h.alpha = int(rng.choice([0, ALPHA_MAX + 1, 0xFF]))
    elif code == ERR_BETA:
        h.beta = int(rng.choice([BETA_MAX + 1, 0xFF]))
    elif code == ERR_CRC:
        if h.crc_sel == 0:
            h.crc_sel = int(rng.integers(1, 4))
        length = nr_ldpc.CRC_POLYS[CRC_KINDS[h.crc_sel]][0]
        if 2 * h.z >= length:
            raise ValueError('K\' cannot reach the CRC length at z = %d' % h.z)
        h.f = h.k - int(rng.integers(2 * h.z + 1, length + 1))
    elif code == ERR_RESERVED:
        h.reserved = 1 << int(rng.integers(0, 44))
    else:
        raise ValueError('no header rule %d' % code)
    return h


# =============================================================================
# Fixed-point decoder
# =============================================================================

def scale_offset(magnitude, alpha, beta, c2v_max):
    return np.clip(((alpha * magnitude + 8) >> 4) - beta, 0, c2v_max)


def min_sum_layer(app_read, c2v_old, alpha, beta, widths):
    """One layer of every check and block: (V2C, new C2V), degree x z x blocks."""
    v2c = np.clip(app_read - c2v_old, -widths.v2c, widths.v2c)
    magnitude = np.abs(v2c)
    negative = v2c < 0

    first = np.argmin(magnitude, axis=0)[None]
    min1 = np.take_along_axis(magnitude, first, axis=0)
    rest = magnitude.copy()
    np.put_along_axis(rest, first, widths.v2c + 1, axis=0)
    min2 = rest.min(axis=0, keepdims=True)

    sign = np.bitwise_xor.reduce(negative, axis=0, keepdims=True) ^ negative
    m1 = scale_offset(min1, alpha, beta, widths.c2v)
    m2 = scale_offset(min2, alpha, beta, widths.c2v)
    is_first = np.arange(v2c.shape[0])[:, None, None] == first
    c2v_new = np.where(is_first, m2, m1)
    return v2c, np.where(sign, -c2v_new, c2v_new)


def decode_fixed(ch, bg, z, m, max_iter, alpha, beta, stop=False, widths=WIDTHS, track=True):
    """Layered min-sum on channel values ch (codeword bits x blocks).

    Returns (app, iterations, converged): the APP values after each block's
    last iteration, and per block the iterations run and whether that last
    iteration passed the stop test. With track off the stop test is skipped
    and converged is all False.
    """
    ch = np.asarray(ch, dtype=np.int16)
    if ch.ndim == 1:
        ch = ch[:, None]
    blocks = ch.shape[1]
    schedule = nr_ldpc.layers(bg, z, m)
    app = ch.copy()
    c2v = np.zeros((nr_ldpc.edge_count(bg, m), z, blocks), dtype=np.int16)

    result = app.copy()
    iterations = np.zeros(blocks, dtype=np.int64)
    converged = np.zeros(blocks, dtype=bool)
    running = np.ones(blocks, dtype=bool)

    for iteration in range(1, max_iter + 1):
        passed = np.ones(blocks, dtype=bool)
        for layer in schedule:
            app_read = app[layer.bits]
            v2c, c2v_new = min_sum_layer(app_read, c2v[layer.entries], alpha, beta, widths)
            app_new = np.clip(v2c + c2v_new, -widths.app, widths.app)
            if track:
                hard_read = app_read < 0
                parity = np.bitwise_xor.reduce(hard_read, axis=0).any(axis=0)
                flipped = (hard_read != (app_new < 0)).any(axis=(0, 1))
                passed &= ~(parity | flipped)
            app[layer.bits] = app_new
            c2v[layer.entries] = c2v_new

        passed &= track
        ending = running & ((stop & passed) | (iteration == max_iter))
        result[:, ending] = app[:, ending]
        iterations[ending] = iteration
        converged[ending] = passed[ending]
        running &= ~ending
        if not running.any():
            break

    return result, iterations, converged


def channel_values(header, llrs, widths=WIDTHS):
    """Channel value of every codeword bit from the N_L received LLRs."""
    h = header
    n = (h.kb + h.m) * h.z
    ch = np.zeros(n, dtype=np.int16)
    ch[2 * h.z:] = np.clip(np.asarray(llrs, dtype=np.int16)[:h.n_llr], -widths.ch, widths.ch)
    ch[h.k_prime:h.k] = widths.ch
    return ch


# =============================================================================
# Transaction model
# =============================================================================

@dataclass
class Result:
    """Outcome of one job and the output beats it produces."""
    header:      Header
    err:         int = ERR_NONE
    iterations:  int = 0
    converged:   bool = False
    crc_checked: bool = False
    crc_pass:    bool = False
    aborted:     bool = False
    bits:        np.ndarray = field(default=None, repr=False)

    def status(self):
        values = dict(tag=self.header.tag, iterations=self.iterations,
                      crc_checked=int(self.crc_checked), crc_pass=int(self.crc_pass),
                      aborted=int(self.aborted), err=self.err, converged=int(self.converged),
                      z=self.header.z, f=self.header.f)
        word = 0
        for name, lsb, width in STATUS_FIELDS:
            word |= (values[name] & ((1 << width) - 1)) << lsb
        return word

    def beats(self):
        """Output beats (tdata, tuser, tlast): hard bits, then the status."""
        out = []
        if self.bits is not None:
            bits = np.asarray(self.bits, dtype=np.uint8)
            padded = np.zeros(-(-bits.size // BITS_BEAT) * BITS_BEAT, dtype=np.uint8)
            padded[:bits.size] = bits
            for chunk in padded.reshape(-1, BITS_BEAT):
                out.append((int.from_bytes(np.packbits(chunk, bitorder='little').tobytes(), 'little'), 0, 0))
        out.append((self.status(), 1, 1))
        return out


def decode_job(header, llrs, z_max=Z_MAX, widths=WIDTHS):
    """Decode one well-framed job; a bad header gives a status-only result."""
    h = header
    err = header_error(h, z_max)
    if err:
        return Result(h, err=err)

    ch = channel_values(h, llrs, widths)
    app, iterations, converged = decode_fixed(ch, h.bg, h.z, h.m, h.max_iter, h.alpha, h.beta,
                                              stop=bool(h.stop), widths=widths)
    bits = (app[:h.k_prime, 0] < 0).astype(np.uint8)
    result = Result(h, iterations=int(iterations[0]), converged=bool(converged[0]), bits=bits)
    if h.crc_sel:
        result.crc_checked = True
        result.crc_pass = nr_ldpc.crc_remainder(bits, CRC_KINDS[h.crc_sel]) == 0
    return result


def split_llrs(words, n_llr):
    """The first n_llr signed LLRs of the LLR beats."""
    data = b''.join(int(w).to_bytes(LLRS_BEAT, 'little') for w in words)
    return np.frombuffer(data, dtype=np.int8)[:n_llr].astype(np.int16)


def run_stream(beats, z_max=Z_MAX, widths=WIDTHS):
    """Results of every complete job in an input stream of (tdata, tlast).

    Beats after the last tlast are left over and produce nothing.
    """
    results = []
    packet = []
    for data, last in beats:
        packet.append(int(data))
        if not last:
            continue
        header = Header.unpack(packet[0])
        err = header_error(header, z_max)
        if err == ERR_NONE and len(packet) != header.beats:
            err = ERR_SHORT if len(packet) < header.beats else ERR_LONG
        if err:
            results.append(Result(header, err=err))
        else:
            results.append(decode_job(header, split_llrs(packet[1:], header.n_llr), z_max, widths))
        packet = []
    return results


def output_beats(results):
    return [beat for result in results for beat in result.beats()]

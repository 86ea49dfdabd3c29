#!/usr/bin/env python3
# =============================================================================
# polar_model.py : bit-exact transaction model of the polar decoder
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

import nr_polar
from nr_polar import FROZEN, INFO, PC

# =============================================================================
# Constants
# =============================================================================

L_MAX      = 8
P_LANES    = 32
LLRS_BEAT  = 16
BITS_BEAT  = 64

CH_W       = 5
LLR_W      = 7
LISTS      = (1, 2, 4, 8)

INFO_LEAF_CYCLES = 3
JOB_END_CYCLES   = 3

ERR_NONE     = 0
ERR_A        = 1
ERR_E        = 2
ERR_LIST     = 3
ERR_RESERVED = 4
ERR_SHORT    = 5
ERR_LONG     = 6
ERR_ABORTED  = 7

# header fields: name, lsb, width
HEADER_FIELDS = (
    ('tag',      0,  16),
    ('a',        16, 16),
    ('e',        32, 16),
    ('list',     48, 8),
    ('reserved', 56, 72),
)

# status fields: name, lsb, width
STATUS_FIELDS = (
    ('tag',      0,  16),
    ('crc_pass', 16, 1),
    ('aborted',  17, 1),
    ('err',      18, 4),
    ('rank',     24, 3),
    ('list',     28, 4),
    ('metric',   32, 24),
)

NOISELESS_LLR = 20


# =============================================================================
# Arithmetic
# =============================================================================

def min_sum(a, b):
    magnitude = np.minimum(np.abs(a), np.abs(b))
    return np.where((a < 0) ^ (b < 0), -magnitude, magnitude)


class FixedPoint:
    """Saturating integer arithmetic of the decoder, widths in bits."""

    def __init__(self, ch_w=CH_W, llr_w=LLR_W):
        if not 2 <= ch_w <= llr_w:
            raise ValueError('need 2 <= CH_W <= LLR_W, got %d and %d' % (ch_w, llr_w))
        self.ch_w = ch_w
        self.llr_w = llr_w
        self.ch_max = (1 << (ch_w - 1)) - 1
        self.llr_max = (1 << (llr_w - 1)) - 1
        self.dtype = np.int64
        self.known = self.ch_max

    def channel(self, values):
        return np.clip(np.asarray(values, dtype=np.int64), -self.ch_max, self.ch_max)

    def f(self, a, b):
        return min_sum(a, b)

    def g(self, a, b, x):
        return np.clip(np.where(x == 1, b - a, b + a), -self.llr_max, self.llr_max)

    def cost(self, lam, bit):
        return np.where((lam < 0) != (bit == 1), np.abs(lam), 0)

    def node_cost(self, lam):
        return np.where(lam < 0, -lam, 0).sum(axis=-1)


class FloatMinSum(FixedPoint):
    """The same arithmetic in floating point without saturation."""

    def __init__(self):
        self.dtype = np.float64
        self.known = nr_polar.KNOWN_LLR

    def channel(self, values):
        return np.asarray(values, dtype=np.float64)

    def g(self, a, b, x):
        return np.where(x == 1, b - a, b + a)


# =============================================================================
# Headers and beats
# =============================================================================

def pack_fields(values, fields):
    word = 0
    for name, lsb, width in fields:
        value = int(values[name])
        if not 0 <= value < 1 << width:
            raise ValueError('field %s = %d does not fit %d bits' % (name, value, width))
        word |= value << lsb
    return word


def unpack_fields(word, fields):
    return {name: (int(word) >> lsb) & ((1 << width) - 1) for name, lsb, width in fields}


def header_word(tag, a, e, lst, reserved=0):
    return pack_fields(dict(tag=tag, a=a, e=e, list=lst, reserved=reserved), HEADER_FIELDS)


def header_error(a, e, lst, reserved=0, l_max=L_MAX):
    """Error code of the header fields, ERR_NONE when they are legal."""
    if not nr_polar.A_MIN <= a <= nr_polar.A_MAX:
        return ERR_A
    small = a <= nr_polar.A_CRC6_MAX
    k = a + (6 if small else 11)
    if not k + (nr_polar.N_PC if small else 0) <= e <= nr_polar.E_MAX:
        return ERR_E
    if lst not in LISTS or lst > l_max:
        return ERR_LIST
    if reserved:
        return ERR_RESERVED
    return ERR_NONE


def job_beats(a, e):
    """Input beats of a well-formed job, header included."""
    return 1 + nr_polar.derive(a, e).size // LLRS_BEAT


def llr_words(llr_bytes):
    """Pack LLR bytes sixteen to a 128-bit word, LLR 0 in the low byte."""
    llrs = np.asarray(llr_bytes, dtype=np.int64).ravel()
    if llrs.size and (llrs.min() < -128 or llrs.max() > 127):
        raise ValueError('LLR outside the byte range')
    padded = np.zeros(-(-llrs.size // LLRS_BEAT) * LLRS_BEAT, dtype=np.uint8)
    padded[:llrs.size] = (llrs & 0xFF).astype(np.uint8)
    return [int.from_bytes(chunk.tobytes(), 'little') for chunk in padded.reshape(-1, LLRS_BEAT)]


def input_beats(tag, a, e, lst, reserved, llr_bytes, extra=0):
    """Input beats (tdata, tlast) of one job.

    extra below zero drops that many beats from the end, so tlast comes early;
    above zero it appends that many zero beats, so tlast comes late.
    """
    data = [header_word(tag, a, e, lst, reserved)] + llr_words(llr_bytes)
    if extra < 0:
        if -extra >= len(data):
            raise ValueError('length error removes the header')
        data = data[:extra]
    data += [0] * max(extra, 0)
    return [(word, int(n == len(data) - 1)) for n, word in enumerate(data)]


def split_llrs(words, count):
    """The first count signed LLRs of the LLR beats."""
    data = b''.join(int(w).to_bytes(LLRS_BEAT, 'little') for w in words)
    data = data.ljust(count, b'\0')
    return np.frombuffer(data, dtype=np.int8)[:count].astype(np.int16)


# =============================================================================
# Decode time
# =============================================================================

def decode_cycles(cons, lanes=P_LANES):
    """Cycles from the first operation of a job to the issue slot of the next."""
    total = 0
    stack = [(cons.n - 1, 0), (cons.n - 1, 1)]
    while stack:
        s, v = stack.pop()
        if s == 0:
            total += INFO_LEAF_CYCLES if cons.leaf[v] == INFO else 1
            continue
        total += max(1, (1 << s) // lanes)
        if not cons.rate0[s][v]:
            stack += [(s - 1, 2 * v), (s - 1, 2 * v + 1)]
    return total + JOB_END_CYCLES


# =============================================================================
# List decoder
# =============================================================================

def rotate(register, times):
    """PC register y0 to y4 in bits 0 to 4, rotated toward y0."""
    times %= 5
    if not times:
        return register
    return ((register >> times) | (register << (5 - times))) & 0x1F


@dataclass
class Decoded:
    """Per block: payload bits, CRC, metric and rank of the chosen path."""
    payload:  np.ndarray
    crc_pass: np.ndarray
    metric:   np.ndarray
    rank:     np.ndarray
    slot:     np.ndarray
    metrics:  np.ndarray = field(default=None, repr=False)


class ListWalk:
    """CRC-aided SC list decoding of blocks that share one construction.

    LLR and partial-sum arrays are held per stage with a slot map, so that a
    path copy after an information leaf moves the maps only.
    """

    def __init__(self, cons, ch, lst, arith, skip_rate0=True):
        self.cons = cons
        self.arith = arith
        self.lst = lst
        self.skip_rate0 = skip_rate0
        ch = np.asarray(ch, dtype=arith.dtype)
        self.blocks = ch.shape[0]
        shape = (self.blocks, lst)
        self.held = {('llr', cons.n): [ch[:, None, :], np.zeros(shape, dtype=np.int64)]}
        self.pm = np.zeros(shape, dtype=arith.dtype)
        self.crc = np.zeros(shape, dtype=np.int64)
        self.pc = np.zeros(shape, dtype=np.int64)
        self.active = 1
        self.trace = []
        self.rows = np.arange(self.blocks)[:, None]
        self.slots = np.broadcast_to(np.arange(lst), shape)

    # held arrays

    def put(self, key, array):
        self.held[key] = [array, self.slots]

    def get(self, key):
        array, slot = self.held[key]
        return array[self.rows, slot]

    def move(self, parent):
        for entry in self.held.values():
            entry[1] = entry[1][self.rows, parent]

    # walk

    def run(self):
        self.node(self.cons.n, 0)
        return self

    def node(self, s, v):
        lam = self.get(('llr', s))
        if s == 0:
            return self.leaf(v, lam[:, :, 0])
        if self.skip_rate0 and self.cons.rate0[s][v]:
            self.pm = self.pm + self.arith.node_cost(lam)
            self.pc = rotate(self.pc, (1 << s) % 5)
            return np.zeros(lam.shape, dtype=np.uint8)

        h = 1 << (s - 1)
        self.put(('llr', s - 1), self.arith.f(lam[:, :, :h], lam[:, :, h:]))
        left = self.node(s - 1, 2 * v)
        self.put(('left', s), left)

        lam = self.get(('llr', s))
        self.put(('llr', s - 1), self.arith.g(lam[:, :, :h], lam[:, :, h:], left))
        right = self.node(s - 1, 2 * v + 1)
        left = self.get(('left', s))
        del self.held[('left', s)]
        return np.concatenate([left ^ right, right], axis=2)

    def leaf(self, v, lam):
        kind = self.cons.leaf[v]
        if kind == FROZEN:
            self.pm = self.pm + self.arith.cost(lam, 0)
            self.pc = rotate(self.pc, 1)
            return np.zeros(lam.shape + (1,), dtype=np.uint8)
        if kind == PC:
            self.pc = rotate(self.pc, 1)
            bit = self.pc & 1
            self.pm = self.pm + self.arith.cost(lam, bit)
            self.pc = self.pc & 0x1E
            return bit.astype(np.uint8)[:, :, None]
        return self.info_leaf(lam)

    def info_leaf(self, lam):
        lst = self.lst
        blocks = self.blocks
        rows = np.arange(blocks)[:, None]

        # candidates 2l + u, ranked by metric then index
        metric = np.stack([self.pm + self.arith.cost(lam, 0), self.pm + self.arith.cost(lam, 1)], axis=2)
        metric = metric.reshape(blocks, 2 * lst)
        ranked = metric.astype(np.float64)
        ranked[:, 2 * self.active:] = np.inf
        order = np.argsort(ranked, axis=1, kind='stable')
        keep = min(2 * self.active, lst)
        survive = np.zeros((blocks, 2 * lst), dtype=bool)
        survive[rows, order[:, :keep]] = True
        survive = survive.reshape(blocks, lst, 2)

        # slots: keepers stay, the k-th giver fills the k-th free slot
        both = survive[:, :, 0] & survive[:, :, 1]
        some = survive[:, :, 0] | survive[:, :, 1]
        parent = np.broadcast_to(np.arange(lst), (blocks, lst)).copy()
        bit = np.where(survive[:, :, 0], 0, 1).astype(np.int64)
        free = ~some
        free_order = np.argsort(~free, axis=1, kind='stable')
        giver = np.cumsum(both, axis=1) - 1
        b_index, l_index = np.nonzero(both)
        target = free_order[b_index, giver[b_index, l_index]]
        parent[b_index, target] = l_index
        bit[b_index, target] = 1

        # carry the parent registers, then shift in the bit
        self.pm = metric[rows, 2 * parent + bit].astype(self.arith.dtype)
        crc = self.crc[rows, parent]
        length = self.cons.params.l_crc
        feedback = ((crc >> (length - 1)) & 1) ^ bit
        self.crc = ((crc << 1) & ((1 << length) - 1)) ^ np.where(feedback == 1, self.cons.params.poly, 0)
        self.pc = rotate(self.pc[rows, parent], 1) ^ bit
        self.move(parent)
        self.trace.append((parent, bit))
        self.active = keep
        return bit.astype(np.uint8)[:, :, None]

    # choice

    def choose(self):
        blocks = self.blocks
        rows = np.arange(blocks)
        order = np.argsort(self.pm, axis=1, kind='stable')
        passing = np.take_along_axis(self.crc, order, axis=1) == 0
        crc_pass = passing.any(axis=1)
        rank = np.where(crc_pass, np.argmax(passing, axis=1), 0)
        slot = order[rows, rank]

        bits = np.zeros((blocks, len(self.trace)), dtype=np.uint8)
        current = slot.copy()
        for m in range(len(self.trace) - 1, -1, -1):
            parent, bit = self.trace[m]
            bits[:, m] = bit[rows, current]
            current = parent[rows, current]
        a = self.cons.params.a
        return Decoded(bits[:, :a], crc_pass, self.pm[rows, slot], rank, slot, self.pm)


def decode(cons, ch, lst, arith=None, skip_rate0=True):
    """Decode blocks x N channel values that are already saturated and forced."""
    arith = arith or FixedPoint()
    ch = np.atleast_2d(ch)
    return ListWalk(cons, ch, lst, arith, skip_rate0).run().choose()


def channel_values(cons, llr_bytes, arith):
    """Saturate the stream values, then force the unsent positions."""
    ch = arith.channel(llr_bytes)
    ch = np.array(np.atleast_2d(ch))
    if cons.params.mode == nr_polar.PUNCTURING:
        ch[:, cons.unsent] = 0
    elif cons.params.mode == nr_polar.SHORTENING:
        ch[:, cons.unsent] = arith.known
    return ch


# =============================================================================
# Transaction model
# =============================================================================

@dataclass
class Result:
    """Outcome of one job and the output beats (tdata, tuser, tlast) it gives."""
    tag:           int
    a:             int
    e:             int
    list:          int
    err:           int = ERR_NONE
    aborted:       bool = False
    payload:       np.ndarray = field(default=None, repr=False)
    crc_pass:      bool = False
    metric:        int = 0
    rank:          int = 0
    slot:          int = 0
    decode_cycles: int = 0
    construction:  object = field(default=None, repr=False)
    beats:         list = field(default_factory=list, repr=False)

    def status(self):
        decoded = self.err == ERR_NONE and not self.aborted
        values = dict(tag=self.tag, crc_pass=int(self.crc_pass) if decoded else 0,
                      aborted=int(self.aborted), err=self.err,
                      rank=self.rank if decoded else 0, list=self.list if decoded else 0,
                      metric=self.metric if decoded else 0)
        return pack_fields(values, STATUS_FIELDS)

    def make_beats(self):
        out = []
        if self.payload is not None:
            bits = np.asarray(self.payload, dtype=np.uint8)
            padded = np.zeros(-(-bits.size // BITS_BEAT) * BITS_BEAT, dtype=np.uint8)
            padded[:bits.size] = bits
            for chunk in padded.reshape(-1, BITS_BEAT):
                out.append((int.from_bytes(np.packbits(chunk, bitorder='little').tobytes(), 'little'), 0, 0))
        out.append((self.status(), 1, 1))
        self.beats = out
        return out


def aborted_status(tag):
    """Status beat that closes a payload already on the output at a soft reset."""
    return pack_fields(dict(tag=tag, crc_pass=0, aborted=1, err=ERR_ABORTED, rank=0, list=0, metric=0),
                       STATUS_FIELDS)


def run_job(tag, a, e, lst, reserved, llr_bytes, length_error=None, ch_w=CH_W, llr_w=LLR_W,
            l_max=L_MAX, lanes=P_LANES):
    """Expected result and output beats of one job.

    llr_bytes holds the N stream LLRs (-128 to 127). length_error is None, or
    ERR_SHORT or ERR_LONG for a job whose tlast comes early or late.
    """
    result = Result(tag, a, e, lst)
    err = header_error(a, e, lst, reserved, l_max)
    if err == ERR_NONE and length_error:
        if length_error not in (ERR_SHORT, ERR_LONG):
            raise ValueError('length error must be ERR_SHORT or ERR_LONG')
        err = length_error
    if err:
        result.err = err
        result.make_beats()
        return result

    cons = nr_polar.construct(a, e)
    llrs = np.asarray(llr_bytes, dtype=np.int64).ravel()
    if llrs.size != cons.size:
        raise ValueError('A = %d E = %d needs %d LLRs, got %d' % (a, e, cons.size, llrs.size))
    arith = FixedPoint(ch_w, llr_w)
    out = decode(cons, channel_values(cons, llrs, arith), lst, arith)
    result.payload = out.payload[0]
    result.crc_pass = bool(out.crc_pass[0])
    result.metric = int(out.metric[0])
    result.rank = int(out.rank[0])
    result.slot = int(out.slot[0])
    result.decode_cycles = decode_cycles(cons, lanes)
    result.construction = cons
    result.make_beats()
    return result


def run_stream(beats, l_max=L_MAX, ch_w=CH_W, llr_w=LLR_W):
    """Results of every complete job in an input stream of (tdata, tlast)."""
    results = []
    packet = []
    for data, last in beats:
        packet.append(int(data))
        if not last:
            continue
        head = unpack_fields(packet[0], HEADER_FIELDS)
        args = (head['tag'], head['a'], head['e'], head['list'], head['reserved'])
        err = header_error(*args[1:], l_max=l_max)
        length_error = None
        llrs = None
        if err == ERR_NONE:
            expected = job_beats(head['a'], head['e'])
            if len(packet) != expected:
                length_error = ERR_SHORT if len(packet) < expected else ERR_LONG
            else:
                llrs = split_llrs(packet[1:], nr_polar.derive(head['a'], head['e']).size)
        results.append(run_job(*args, llrs, length_error, ch_w, llr_w, l_max))
        packet = []
    return results


def output_beats(results):
    return [beat for result in results for beat in result.beats]


# =============================================================================
# Stimulus
# =============================================================================

def encode_job(a, e, payload_bits):
    """Codeword d_0 to d_(N-1) of one payload of A bits."""
    return nr_polar.encode(a, e, np.asarray(payload_bits, dtype=np.uint8)[None])[0]


def clean_llr_bytes(a, e, payload_bits, magnitude=NOISELESS_LLR):
    """Noise-free stream LLRs: sent positions +-magnitude (repetitions added),
    punctured 0, shortened +127."""
    p = nr_polar.derive(a, e)
    sent = nr_polar.rate_match(p, encode_job(a, e, payload_bits)[None])
    soft = nr_polar.dematch(p, magnitude * (1.0 - 2.0 * sent))
    return nr_polar.quantize(soft, 1.0)[0]


def noisy_llr_bytes(a, e, payload, snr_db, rng, scale):
    """Stream LLRs of noisy transmissions at Es/N0 snr_db, for one payload of
    A bits or blocks x A payloads: round(scale * 2 y / sigma^2), saturated."""
    payload = np.asarray(payload, dtype=np.uint8)
    soft = nr_polar.noisy_codeword_llrs(a, e, np.atleast_2d(payload), snr_db, rng)
    values = nr_polar.quantize(soft, scale)
    return values[0] if payload.ndim == 1 else values

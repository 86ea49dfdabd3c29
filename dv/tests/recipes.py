#!/usr/bin/env python3
# =============================================================================
# recipes.py : named job lists and register commands of the tests
# =============================================================================

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(os.path.dirname(HERE), "model")
sys.path.insert(0, MODEL)

import dzg_model  # noqa: E402
import lte  # noqa: E402

# =============================================================================
# Job helpers
# =============================================================================

LOG_MAP = 0
MAX_LOG = 1

CRC_NONE = 0
CRC_A = 1
CRC_B = 2

STOP_OFF = 0
STOP_CRC = 1
STOP_AGREE = 2
STOP_CRC_AGREE = 3

# Eb/N0 in dB where a few iterations matter: the CRC passes after roughly
# 5 to 13 half-iterations in the model.
SNR_WORKING = (
    (128, 2.5),
    (512, 2.0),
    (1536, 1.0),
    (6144, 0.8),
)


def working_snr(k):
    for limit, snr in SNR_WORKING:
        if k <= limit:
            return snr
    return SNR_WORKING[-1][1]


def poly_of(crc_sel, polys=(dzg_model.POLY_A, dzg_model.POLY_B)):
    return {CRC_A: polys[0], CRC_B: polys[1]}.get(crc_sel)


def make_job(rng, tag, k, snr=None, fill=0, max_iter=4, alg=LOG_MAP,
             crc_sel=CRC_NONE, stop_mode=STOP_OFF, polys=(dzg_model.POLY_A, dzg_model.POLY_B)):
    """A legal job: random message, CRC and fillers, encoded, over AWGN."""
    if snr is None:
        snr = working_snr(k)
    f1, f2 = lte.qpp_coeffs(k)
    crc_bits = 24 if crc_sel in (CRC_A, CRC_B) else 0
    message = rng.integers(0, 2, k - fill - crc_bits).tolist()
    if crc_bits:
        message = lte.crc_attach(message, poly_of(crc_sel, polys))
    block = [0] * fill + message
    llrs = lte.channel_llrs(lte.code_bits(block, f1, f2), snr, k / (3 * k + 12), rng)
    return dzg_model.Job(tag=tag & 0xFFFF, k=k, fill=fill, f1=f1, f2=f2,
                         max_iter=max_iter, alg=alg, crc_sel=crc_sel,
                         stop_mode=stop_mode, llrs=[int(v) for v in llrs],
                         bits=block)


def random_llrs(rng, count):
    return [int(v) for v in rng.integers(-128, 128, count)]


def raw_job(rng, tag, k, fill, f1, f2, max_iter=2, alg=LOG_MAP,
            crc_sel=CRC_NONE, stop_mode=STOP_OFF, reserved=0, llr_count=None):
    """A job with any header fields and random LLRs, for the error tests."""
    if llr_count is None:
        llr_count = 3 * k + 12
    return dzg_model.Job(tag=tag & 0xFFFF, k=k, fill=fill, f1=f1, f2=f2,
                         max_iter=max_iter, alg=alg, crc_sel=crc_sel,
                         stop_mode=stop_mode, reserved=reserved,
                         llrs=random_llrs(rng, llr_count))


class Tags:
    """Consecutive tags from a random start, so jobs are told apart."""

    def __init__(self, rng):
        self.value = int(rng.integers(0, 0x10000))

    def __call__(self):
        self.value = (self.value + 1) & 0xFFFF
        return self.value


# =============================================================================
# Recipes
# =============================================================================

def k6144_it1(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 6144, max_iter=1, alg=LOG_MAP, crc_sel=CRC_A),
            make_job(rng, tag(), 6144, max_iter=1, alg=MAX_LOG, crc_sel=CRC_B)]


def k6144_it6(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 6144, max_iter=6, alg=LOG_MAP, crc_sel=CRC_B),
            make_job(rng, tag(), 6144, max_iter=6, alg=MAX_LOG, crc_sel=CRC_A)]


# one K for every worker count N = 1 to 32, with odd W and folds
WORKER_LADDER = (
    (40, 8),      # N = 1, fillers
    (64, 0),      # N = 2
    (136, 0),     # N = 4, W = 34
    (256, 0),     # N = 8
    (1024, 0),    # N = 32
    (2048, 0),    # N = 32
    (6128, 0),    # N = 16, W = 383
    (6136, 0),    # N = 8, W = 767
    (6144, 0),    # N = 32
)


def workers(rng):
    tag = Tags(rng)
    jobs = []
    for index, (k, fill) in enumerate(WORKER_LADDER):
        crc_sel = (CRC_NONE, CRC_A, CRC_B)[index % 3]
        jobs.append(make_job(rng, tag(), k, fill=fill, max_iter=3, alg=index % 2,
                             crc_sel=crc_sel))
    return jobs


def fillers(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 40, fill=15, max_iter=2, crc_sel=CRC_NONE),
            make_job(rng, tag(), 40, fill=16, max_iter=2, alg=MAX_LOG, crc_sel=CRC_NONE),
            make_job(rng, tag(), 1056, fill=63, max_iter=3, crc_sel=CRC_A),
            make_job(rng, tag(), 6144, fill=1, max_iter=2, alg=MAX_LOG, crc_sel=CRC_B)]


def k40_after_6144(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 6144, max_iter=2, crc_sel=CRC_A),
            make_job(rng, tag(), 40, max_iter=3, alg=MAX_LOG),
            make_job(rng, tag(), 6144, max_iter=1, alg=MAX_LOG),
            make_job(rng, tag(), 40, fill=8, max_iter=1)]


def k40_first(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 40, max_iter=3),
            make_job(rng, tag(), 40, max_iter=2, alg=MAX_LOG, crc_sel=CRC_B),
            make_job(rng, tag(), 48, max_iter=1)]


def iterations(rng):
    tag = Tags(rng)
    plan = ((1024, 3), (1024, 8), (1024, 15), (2048, 2), (2048, 5), (6144, 4), (6144, 10))
    return [make_job(rng, tag(), k, max_iter=max_iter, alg=index % 2,
                     crc_sel=(CRC_A, CRC_B)[index % 2])
            for index, (k, max_iter) in enumerate(plan)]


def halfiter_sweep(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), k, max_iter=1, alg=index % 2)
            for index, k in enumerate(lte.legal_k())]


THROUGHPUT_JOBS = 8


def throughput(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 6144, max_iter=6, alg=index % 2, crc_sel=CRC_A,
                     stop_mode=STOP_OFF)
            for index in range(THROUGHPUT_JOBS)]


def bad_headers(rng):
    tag = Tags(rng)
    good = lambda k: make_job(rng, tag(), k, max_iter=2, alg=int(rng.integers(0, 2)),
                              crc_sel=int(rng.integers(0, 3)))
    f1, f2 = lte.qpp_coeffs(64)
    g1, g2 = lte.qpp_coeffs(40)
    bad = [
        raw_job(rng, tag(), 44, 0, f1, f2),                       # K not a multiple of 8
        raw_job(rng, tag(), 32, 0, 3, 2),                         # K below 40
        raw_job(rng, tag(), 6152, 0, 263, 480, llr_count=64),     # K above 6144
        raw_job(rng, tag(), 0x2028, 0, g1, g2, llr_count=64),     # K 8232, low bits 40
        raw_job(rng, tag(), 0xFFF8, 0, g1, g2, llr_count=64),     # K 65528, low bits 8184
        raw_job(rng, tag(), 64, 64, f1, f2),                      # F above 63
        raw_job(rng, tag(), 40, 40, g1, g2),                      # F not below K
        raw_job(rng, tag(), 64, 0, f1 + 1, f2),                   # f1 even
        raw_job(rng, tag(), 64, 0, 65, f2),                       # f1 not below K
        raw_job(rng, tag(), 64, 0, f1, f2 + 1),                   # f2 odd
        raw_job(rng, tag(), 64, 0, f1, 64),                       # f2 not below K
        raw_job(rng, tag(), 64, 0, f1, f2, max_iter=0),           # no iteration
        raw_job(rng, tag(), 64, 0, f1, f2, crc_sel=3),            # CRC select 3
        raw_job(rng, tag(), 64, 0, f1, f2, stop_mode=STOP_CRC),   # CRC stop, no CRC
        raw_job(rng, tag(), 64, 0, f1, f2, stop_mode=STOP_CRC_AGREE),
        raw_job(rng, tag(), 64, 0, f1, f2, reserved=1),           # header bit 89
        raw_job(rng, tag(), 64, 0, f1, f2, reserved=1 << 38),     # header bit 127
        raw_job(rng, tag(), 44, 64, f1 + 1, f2 + 1, max_iter=0,   # several, K wins
                crc_sel=3, reserved=5),
        raw_job(rng, tag(), 64, 0, f1 + 1, f2, crc_sel=3),        # f1 before CRC select
        raw_job(rng, tag(), 64, 0, f1, f2, max_iter=0,            # header error, short too
                llr_count=5),
    ]
    lengths = []
    for delta in (-1, -3, -20, 1, 4):
        job = make_job(rng, tag(), 256, max_iter=2, crc_sel=CRC_A)
        job.length_error = delta
        lengths.append(job)
    header_only = make_job(rng, tag(), 64, max_iter=1)
    header_only.length_error = -1000
    lengths.append(header_only)

    errors = bad + lengths
    order = rng.permutation(len(errors))
    jobs = [good(int(rng.choice([40, 64, 256, 512])))]
    for index in order:
        jobs.append(errors[int(index)])
        if rng.random() < 0.5:
            jobs.append(good(int(rng.choice([40, 64, 136, 256, 1024]))))
    jobs.append(good(1024))
    return jobs


def stop_crc(rng):
    tag = Tags(rng)
    jobs = []
    for k, crc_sel in ((40, CRC_A), (1024, CRC_B), (6144, CRC_A), (2048, CRC_B)):
        jobs.append(make_job(rng, tag(), k, snr=5.0, max_iter=8, alg=len(jobs) % 2,
                             crc_sel=crc_sel, stop_mode=STOP_CRC))
    jobs.append(make_job(rng, tag(), 1024, snr=5.0, max_iter=8, crc_sel=CRC_A,
                         stop_mode=STOP_CRC_AGREE))
    jobs.append(make_job(rng, tag(), 512, max_iter=8, crc_sel=CRC_B, stop_mode=STOP_CRC))
    # short blocks at a high SNR pass after the first D1
    for k in (40, 48, 64, 40):
        jobs.append(make_job(rng, tag(), k, snr=8.0, max_iter=4, alg=len(jobs) % 2,
                             crc_sel=(CRC_A, CRC_B)[len(jobs) % 2], stop_mode=STOP_CRC))
    return jobs


def stop_never(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 2048, snr=-1.0, max_iter=4, crc_sel=CRC_A, stop_mode=STOP_CRC),
            make_job(rng, tag(), 1024, snr=-1.0, max_iter=3, alg=MAX_LOG, crc_sel=CRC_B,
                     stop_mode=STOP_CRC),
            make_job(rng, tag(), 1024, snr=5.0, max_iter=3, crc_sel=CRC_A, stop_mode=STOP_OFF),
            make_job(rng, tag(), 256, snr=-2.0, max_iter=5, alg=MAX_LOG, crc_sel=CRC_A,
                     stop_mode=STOP_CRC)]


def stop_agree(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 1024, max_iter=8, stop_mode=STOP_AGREE),
            make_job(rng, tag(), 2048, max_iter=8, alg=MAX_LOG, crc_sel=CRC_B,
                     stop_mode=STOP_AGREE),
            make_job(rng, tag(), 6144, max_iter=8, stop_mode=STOP_AGREE),
            make_job(rng, tag(), 256, snr=5.0, max_iter=8, alg=MAX_LOG, stop_mode=STOP_AGREE),
            make_job(rng, tag(), 2048, max_iter=8, crc_sel=CRC_A, stop_mode=STOP_CRC_AGREE),
            make_job(rng, tag(), 40, max_iter=6, stop_mode=STOP_AGREE)]


def mixed(rng):
    """Random legal jobs, mostly short, with every option."""
    tag = Tags(rng)
    ks = lte.legal_k()
    jobs = []
    for _ in range(24):
        if rng.random() < 0.7:
            k = int(rng.choice([k for k in ks if k <= 1024]))
        else:
            k = int(rng.choice(ks))
        crc_sel = int(rng.integers(0, 3))
        fill_limit = min(63, k - 25) if crc_sel else 63
        fill = int(rng.integers(0, fill_limit + 1)) if rng.random() < 0.3 else 0
        if crc_sel:
            stop_mode = int(rng.integers(0, 4))
        else:
            stop_mode = int(rng.choice([STOP_OFF, STOP_AGREE]))
        max_iter = 15 if rng.random() < 0.1 else int(rng.integers(1, 7))
        snr = working_snr(k) + float(rng.uniform(0.0, 2.0))
        jobs.append(make_job(rng, tag(), k, snr=snr, fill=fill, max_iter=max_iter,
                             alg=int(rng.integers(0, 2)), crc_sel=crc_sel, stop_mode=stop_mode))
    return jobs


# polynomials written before the traffic of recipe crc_poly
CUSTOM_POLYS = (0x5D6DCB, 0x000007)

# polynomial B of the soft reset recipe, which a soft reset must keep
SOFT_RESET_POLYS = (dzg_model.POLY_A, 0x0A0A11)

# polynomial A written in the first cycle after each hard reset
HARD_RESET_POLY_A = 0x00C0FFEE


def crc_poly(rng):
    tag = Tags(rng)
    jobs = []
    for index, k in enumerate((40, 256, 1024, 6144, 512, 2048)):
        jobs.append(make_job(rng, tag(), k, snr=working_snr(k) + 1.0, max_iter=4, alg=index % 2,
                             crc_sel=(CRC_A, CRC_B)[index % 2], polys=CUSTOM_POLYS))
    # a block with the reset polynomial must fail the custom one
    jobs.append(make_job(rng, tag(), 1024, snr=3.0, max_iter=2, crc_sel=CRC_A))
    return jobs


def regs_reset(rng):
    return []


# =============================================================================
# Reset, register and corner-case recipes
# =============================================================================

def with_halves(rng, want, tag, k, snr, step=0.5, tries=40, crc_pass=None, **options):
    """A job whose model decoding outputs half-iteration want (and the CRC
    verdict crc_pass when given), found by raising the SNR from snr (want 1)
    or by trying fresh noise."""
    polys = options.get("polys", (dzg_model.POLY_A, dzg_model.POLY_B))
    for _ in range(tries):
        job = make_job(rng, tag, k, snr=snr, **options)
        result = dzg_model.decode_job(job, polys[0], polys[1])
        if result.halves == want and crc_pass in (None, result.crc_pass):
            return job
        if result.halves > want and want == 1:
            snr += step
    raise SystemExit("no job of K %d decodes in %d half-iterations" % (k, want))


def hard_reset(rng):
    """Three hard resets: in a half-iteration, in an input packet and in an
    output packet. CRC polynomial A is rewritten after each, so no job uses it."""
    tag = Tags(rng)
    jobs = [make_job(rng, tag(), 2048, max_iter=4, crc_sel=CRC_B),
            make_job(rng, tag(), 512, max_iter=2)]
    jobs += [make_job(rng, tag(), 2048, max_iter=2, alg=index % 2, crc_sel=CRC_B)
             for index in range(5)]
    for k in (40, 1024, 512, 40, 256, 1024):
        jobs.append(make_job(rng, tag(), k, max_iter=2, alg=len(jobs) % 2,
                             crc_sel=(CRC_NONE, CRC_B)[len(jobs) % 2]))
    return jobs


def soft_reset_alone(rng):
    """Soft resets with one job in the block: in a half-iteration, in an
    input packet and in an output packet, each followed by a decoded job."""
    tag = Tags(rng)
    polys = SOFT_RESET_POLYS
    return [make_job(rng, tag(), 6144, max_iter=3, crc_sel=CRC_B, polys=polys),
            make_job(rng, tag(), 256, max_iter=2, crc_sel=CRC_B, polys=polys),
            make_job(rng, tag(), 2048, max_iter=2, alg=MAX_LOG),
            make_job(rng, tag(), 40, max_iter=3, crc_sel=CRC_B, polys=polys),
            make_job(rng, tag(), 2048, max_iter=1, crc_sel=CRC_B, polys=polys),
            make_job(rng, tag(), 512, max_iter=2, alg=MAX_LOG, crc_sel=CRC_B, polys=polys)]


def soft_reset_traffic(rng):
    """Soft resets while several jobs are in the block."""
    tag = Tags(rng)
    jobs = []
    for index in range(12):
        k = int(rng.choice([1024, 2048, 2048, 4096]))
        jobs.append(make_job(rng, tag(), k, max_iter=int(rng.integers(1, 3)), alg=index % 2,
                             crc_sel=(CRC_NONE, CRC_A, CRC_B)[index % 3],
                             stop_mode=(STOP_OFF, STOP_AGREE)[index % 2]))
    return jobs


# header offsets of the header edge sweep, in cycles after the CTRL write
HEADER_OFFSETS = range(-6, 7)

# soft resets of the isolation sweep
ISOLATION_RESETS = 32


def soft_reset_header_edge(rng):
    """One short job for each header offset of the sweep, then a few more."""
    tag = Tags(rng)
    jobs = []
    for index in range(len(HEADER_OFFSETS) + 4):
        k = int(rng.choice([40, 64, 128, 256]))
        jobs.append(make_job(rng, tag(), k, max_iter=int(rng.integers(1, 3)), alg=index % 2,
                             crc_sel=(CRC_NONE, CRC_A, CRC_B)[index % 3]))
    return jobs


def power_up(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 40, max_iter=2, crc_sel=CRC_A)]


def soft_reset_isolation(rng):
    """Short jobs back to back, so that both streams are busy at every soft
    reset of the sweep."""
    tag = Tags(rng)
    jobs = []
    for index in range(120):
        k = int(rng.choice([40, 64, 128, 256, 512]))
        fill = int(rng.integers(0, 9)) if index % 5 == 0 else 0
        jobs.append(make_job(rng, tag(), k, fill=fill, max_iter=int(rng.integers(1, 3)),
                             alg=index % 2, crc_sel=(CRC_NONE, CRC_A, CRC_B)[index % 3],
                             stop_mode=(STOP_OFF, STOP_AGREE)[index % 2]))
    return jobs


def regs_access(rng):
    """Two rejected jobs, then one decoded job with a failing CRC, to set
    the error bits and every counter but JOBS_ABORTED."""
    tag = Tags(rng)
    f1, f2 = lte.qpp_coeffs(64)
    short = make_job(rng, tag(), 64, max_iter=1)
    short.length_error = -2
    return [raw_job(rng, tag(), 44, 0, f1, f2),
            short,
            make_job(rng, tag(), 40, snr=-4.0, max_iter=1, crc_sel=CRC_A)]


def axil_overlap(rng):
    """One job of each error code 1 to 10 after a decoded one, so that
    ERR_STATUS holds ten bits for the write-one-to-clear cases."""
    tag = Tags(rng)
    f1, f2 = lte.qpp_coeffs(64)
    jobs = [make_job(rng, tag(), 64, max_iter=1),
            raw_job(rng, tag(), 44, 0, f1, f2),                       # 1
            raw_job(rng, tag(), 64, 64, f1, f2),                      # 2
            raw_job(rng, tag(), 64, 0, f1 + 1, f2),                   # 3
            raw_job(rng, tag(), 64, 0, f1, f2 + 1),                   # 4
            raw_job(rng, tag(), 64, 0, f1, f2, max_iter=0),           # 5
            raw_job(rng, tag(), 64, 0, f1, f2, crc_sel=3),            # 6
            raw_job(rng, tag(), 64, 0, f1, f2, stop_mode=STOP_CRC),   # 7
            raw_job(rng, tag(), 64, 0, f1, f2, reserved=1)]           # 8
    # 9 and 10
    for delta in (-2, 3):
        job = make_job(rng, tag(), 64, max_iter=1)
        job.length_error = delta
        jobs.append(job)
    return jobs


def crc_odd_w(rng):
    """CRC early stop after the first D1 at the odd-W sizes of N = 8."""
    tag = Tags(rng)
    return [with_halves(rng, 1, tag(), 6136, 2.0, max_iter=4, crc_sel=CRC_A, stop_mode=STOP_CRC),
            with_halves(rng, 1, tag(), 1048, 3.0, max_iter=4, alg=MAX_LOG, crc_sel=CRC_B,
                        stop_mode=STOP_CRC),
            with_halves(rng, 1, tag(), 4088, 2.0, max_iter=4, crc_sel=CRC_B, stop_mode=STOP_CRC_AGREE)]


def crc_k1088(rng):
    """CRC early stop at K = 1088, W = 34, windows of 1 and 16 steps."""
    tag = Tags(rng)
    return [with_halves(rng, 1, tag(), 1088, 2.5, max_iter=4, crc_sel=CRC_A, stop_mode=STOP_CRC),
            with_halves(rng, 3, tag(), 1088, 4.5, max_iter=6, alg=MAX_LOG, crc_sel=CRC_B,
                        stop_mode=STOP_CRC),
            with_halves(rng, 5, tag(), 1088, 3.0, max_iter=6, crc_sel=CRC_A, stop_mode=STOP_CRC),
            with_halves(rng, 7, tag(), 1088, 2.0, max_iter=6, crc_sel=CRC_B, stop_mode=STOP_CRC_AGREE)]


def crc_each_poly(rng):
    """For each polynomial, a CRC that passes after the first D1 and one that
    never passes."""
    tag = Tags(rng)
    return [with_halves(rng, 1, tag(), 512, 3.0, max_iter=3, crc_sel=CRC_A, stop_mode=STOP_CRC),
            with_halves(rng, 6, tag(), 512, -2.0, max_iter=3, alg=MAX_LOG, crc_sel=CRC_A,
                        stop_mode=STOP_CRC, crc_pass=0),
            with_halves(rng, 1, tag(), 512, 3.0, max_iter=3, alg=MAX_LOG, crc_sel=CRC_B,
                        stop_mode=STOP_CRC),
            with_halves(rng, 6, tag(), 512, -2.0, max_iter=3, crc_sel=CRC_B, stop_mode=STOP_CRC,
                        crc_pass=0)]


def alt_backpressure(rng):
    """Alternating K = 40 and 6,144 behind a stalled output."""
    tag = Tags(rng)
    jobs = []
    for index in range(6):
        k = (40, 6144)[index % 2]
        jobs.append(make_job(rng, tag(), k, max_iter=2, alg=(index // 2) % 2,
                             crc_sel=(CRC_A, CRC_B, CRC_NONE)[index % 3]))
    return jobs


def input_rate(rng):
    tag = Tags(rng)
    return [make_job(rng, tag(), 6144, max_iter=1, crc_sel=CRC_A),
            make_job(rng, tag(), 6144, max_iter=1, alg=MAX_LOG, crc_sel=CRC_B)]


def accuracy40(rng):
    # the first blocks of every point of the accuracy study, drawn from its own seeds
    import accuracy
    per_point = -(-accuracy.VECTOR_BLOCKS // len(accuracy.POINTS))
    jobs = []
    for point, ebn0 in enumerate(accuracy.POINTS):
        bits, llr = accuracy.blocks(point, ebn0, accuracy.BLOCKS)
        quantized = lte.quantize(llr, 1.0)
        for block in range(per_point):
            if len(jobs) == accuracy.VECTOR_BLOCKS:
                break
            jobs.append(dzg_model.Job(
                tag=(point << 8) | block, k=accuracy.K, fill=0, f1=accuracy.F1,
                f2=accuracy.F2, max_iter=accuracy.ITERATIONS, alg=LOG_MAP, crc_sel=CRC_B,
                stop_mode=0, llrs=quantized[block].tolist(),
                bits=bits[block].astype(int).tolist()))
    return jobs


# worker count of the build that gls_mix is drawn for
GLS_NW = 8


def gls_mix(rng):
    """K = 40 with fillers, a K = 1,024 job that stops early on its CRC and
    a K = 6,144 job, for the gate-level run of the 8-worker build."""
    tag = Tags(rng)
    jobs = [make_job(rng, tag(), 40, fill=8, max_iter=2),
            make_job(rng, tag(), 40, fill=15, max_iter=3, alg=MAX_LOG, crc_sel=CRC_A)]

    # the stop is checked at the build's worker count, which sets the segments
    stop_tag = tag()
    for _ in range(40):
        job = make_job(rng, stop_tag, 1024, snr=3.0, max_iter=6, crc_sel=CRC_B,
                       stop_mode=STOP_CRC)
        result = dzg_model.decode_job(job, nw=GLS_NW)
        if result.crc_pass and 1 < result.halves < 2 * job.max_iter:
            break
    else:
        raise SystemExit("no K = 1,024 job stops early on its CRC")
    jobs.append(job)

    jobs += [make_job(rng, tag(), 6144, max_iter=2, alg=MAX_LOG, crc_sel=CRC_A),
             make_job(rng, tag(), 40, fill=16, max_iter=1)]
    return jobs


RECIPES = {
    "k6144_it1": k6144_it1,
    "k6144_it6": k6144_it6,
    "workers": workers,
    "fillers": fillers,
    "k40_after_6144": k40_after_6144,
    "k40_first": k40_first,
    "iterations": iterations,
    "halfiter_sweep": halfiter_sweep,
    "throughput": throughput,
    "bad_headers": bad_headers,
    "stop_crc": stop_crc,
    "stop_never": stop_never,
    "stop_agree": stop_agree,
    "mixed": mixed,
    "crc_poly": crc_poly,
    "regs_reset": regs_reset,
    "hard_reset": hard_reset,
    "soft_reset_alone": soft_reset_alone,
    "soft_reset_traffic": soft_reset_traffic,
    "regs_access": regs_access,
    "axil_overlap": axil_overlap,
    "crc_odd_w": crc_odd_w,
    "crc_k1088": crc_k1088,
    "crc_each_poly": crc_each_poly,
    "alt_backpressure": alt_backpressure,
    "input_rate": input_rate,
    "accuracy40": accuracy40,
    "gls_mix": gls_mix,
    "soft_reset_header_edge": soft_reset_header_edge,
    "power_up": power_up,
    "soft_reset_isolation": soft_reset_isolation,
}

NAMES = list(RECIPES)

# recipes left out of the CI set because of their run time
LONG = {"halfiter_sweep"}

# CRC polynomials (A, B) in force for a recipe, when not the reset values
POLYS = {"crc_poly": CUSTOM_POLYS, "soft_reset_alone": SOFT_RESET_POLYS}


def build(name, rng):
    return RECIPES[name](rng)


# =============================================================================
# Register commands
# =============================================================================

REG = {
    "ID": 0x000,
    "VERSION": 0x004,
    "CONFIG": 0x008,
    "CTRL": 0x00C,
    "STATUS": 0x010,
    "CRC_POLY_A": 0x014,
    "CRC_POLY_B": 0x018,
    "ERR_STATUS": 0x01C,
    "JOBS_IN": 0x020,
    "JOBS_OUT": 0x024,
    "JOBS_ERR": 0x028,
    "JOBS_ABORTED": 0x02C,
    "CRC_FAILS": 0x030,
}

RESET_VALUES = {
    "ID": 0x445A4754,
    "VERSION": 0x00010000,
    "CONFIG": "@nw",
    "CTRL": 0,
    "STATUS": 0,
    "CRC_POLY_A": 0x00864CFB,
    "CRC_POLY_B": 0x00800063,
    "ERR_STATUS": 0,
    "JOBS_IN": 0,
    "JOBS_OUT": 0,
    "JOBS_ERR": 0,
    "JOBS_ABORTED": 0,
    "CRC_FAILS": 0,
}

OKAY = 0
SLVERR = 2


def read(trigger, name_or_addr, value, mask=0xFFFFFFFF, resp=OKAY, op="R"):
    addr = REG.get(name_or_addr, name_or_addr)
    data = value if isinstance(value, str) else "%08X" % value
    return "%s %s %03X %s %08X %d" % (trigger, op, addr, data, mask, resp)


def write(trigger, name_or_addr, value, strb=0xF, resp=OKAY):
    addr = REG.get(name_or_addr, name_or_addr)
    return "%s W %03X %08X %X %d" % (trigger, addr, value, strb, resp)


def counter_checks():
    """After the last status beat: idle, and counters equal the tallies."""
    return [
        read("post", "STATUS", 0, mask=0xF, op="P"),
        read("post", "STATUS", 0, mask=0xF),
        read("post", "JOBS_IN", "@jobs_in"),
        read("post", "JOBS_OUT", "@jobs_out"),
        read("post", "JOBS_ERR", "@jobs_err"),
        read("post", "JOBS_ABORTED", "@jobs_aborted"),
        read("post", "CRC_FAILS", "@crc_fails"),
        read("post", "ERR_STATUS", "@err_status"),
    ]


def reset_value_checks():
    lines = [read("pre", name, value) for name, value in RESET_VALUES.items()]
    # unmapped offsets, low address bits ignored
    lines += [read("pre", 0x034, 0, resp=SLVERR),
              read("pre", 0x100, 0, resp=SLVERR),
              read("pre", 0xFFC, 0, resp=SLVERR),
              read("pre", 0x003, 0x445A4754),
              read("pre", 0x016, 0x00864CFB)]
    # read-only registers ignore writes, unmapped writes answer SLVERR
    lines += [write("pre", "ID", 0xFFFFFFFF),
              write("pre", "JOBS_IN", 0x12345678),
              write("pre", 0x040, 0xFFFFFFFF, resp=SLVERR),
              read("pre", "ID", 0x445A4754),
              read("pre", "JOBS_IN", 0)]
    # byte enables on a polynomial, then the reset value again
    lines += [write("pre", "CRC_POLY_B", 0xFFA5C396, strb=0x2),
              read("pre", "CRC_POLY_B", 0x0080C363),
              write("pre", "CRC_POLY_B", 0xFFFFFFFF, strb=0xC),
              read("pre", "CRC_POLY_B", 0x00FFC363),
              write("pre", "CRC_POLY_B", 0x00800063),
              read("pre", "CRC_POLY_B", 0x00800063)]
    # clear_counters reads back as zero
    lines += [write("pre", "CTRL", 0x2),
              read("pre", "CTRL", 0),
              read("pre", "JOBS_OUT", 0)]
    return lines


def regs(name, seed=1):
    """Register command lines for recipe name (regs.txt)."""
    if name == "regs_reset":
        return reset_value_checks()
    if name == "regs_access":
        return regs_access_checks()
    if name == "axil_overlap":
        return counter_checks() + [command("post", "O")]
    lines = []
    if name in POLYS:
        poly_a, poly_b = POLYS[name]
        lines += [write("pre", "CRC_POLY_A", poly_a),
                  write("pre", "CRC_POLY_B", poly_b),
                  read("pre", "CRC_POLY_A", poly_a),
                  read("pre", "CRC_POLY_B", poly_b)]
    if name == "hard_reset":
        lines += [read("post", "CRC_POLY_A", HARD_RESET_POLY_A),
                  read("post", "CRC_POLY_B", dzg_model.POLY_B)]
    return lines + events(name, seed) + counter_checks()


# =============================================================================
# Reset and stall commands
# =============================================================================

# Triggers beyond pre, post and sN (N status beats from the start) count
# from the end of the previous command: hN half-iteration starts, iN input
# beats then an input packet with 4 beats or more to go, oN output beats
# then an output packet under way with 3 beats or more to go, cN cycles.
#
# Operations beyond W, R, P and D:
#   H  hard reset: aresetn low for addr cycles, then data written to
#      CRC_POLY_A and ID read in the first cycle a master may drive
#   S  soft reset: data 1 begins it, data 0 ends it
#   B  output held until the input is refused for addr cycles in a row
#   E  input limited to data packets from the start (FFFFFFFF no limit)
#   O  overlapping writes and reads on the register port, checked against
#      a model of the CRC polynomials and ERR_STATUS
#   F  soft reset begun with the output flowing, address and data together
#   X  soft reset of the idle block around one header offered data cycles
#      after the write (two's complement), held addr cycles, then ended
# The mask of H, S and F names the phases the block must be in: bit 0 inside
# an input packet, bit 1 inside an output packet, bit 2 in a half-iteration.
# Every soft reset ends with the job counters read at rest.

PHASE_INPUT = 0x1
PHASE_OUTPUT = 0x2
PHASE_DECODING = 0x4


def command(trigger, op, addr=0, data=0, mask=0, resp=OKAY):
    return "%s %s %03X %08X %08X %d" % (trigger, op, addr, data & 0xFFFFFFFF, mask, resp)


def hard_reset_at(trigger, phase, low_cycles=6):
    return [command(trigger, "H", low_cycles, HARD_RESET_POLY_A, phase)]


def soft_reset_at(trigger, phase, hold_cycles=40, checks=()):
    lines = [command(trigger, "S", 0, 1, phase),
             read("c0", "STATUS", 0x2, mask=0x2),
             read("c0", "CTRL", 0x1)]
    lines += list(checks)
    lines += [command("c0", "D", hold_cycles),
              command("c0", "S", 0, 0)]
    return lines


def header_edge_sweep():
    lines = [command("pre", "E", 0, 0)]
    for index, offset in enumerate(HEADER_OFFSETS):
        lines.append(command("c1", "X", 8 + 4 * (index % 5), offset))
    return lines + [command("c0", "E", 0, 0xFFFFFFFF)]


def isolation_sweep(seed):
    """Soft resets at random places in the traffic, each held a random time."""
    import numpy as np
    rng = np.random.default_rng(seed)
    lines = []
    for _ in range(ISOLATION_RESETS):
        kind = int(rng.integers(0, 3))
        if kind == 0:
            trigger = "c%d" % rng.integers(20, 400)
        elif kind == 1:
            trigger = "i%d" % rng.integers(1, 80)
        else:
            trigger = "o%d" % rng.integers(1, 12)
        lines += [command(trigger, "F"),
                  command("c0", "D", int(rng.integers(0, 80))),
                  command("c0", "S", 0, 0)]
    return lines


def events(name, seed=1):
    """Commands between pre and post."""
    if name == "hard_reset":
        return ([command("h3", "D", 0x28)] +
                hard_reset_at("c0", PHASE_DECODING) +
                hard_reset_at("i100", PHASE_INPUT) +
                hard_reset_at("o8", PHASE_OUTPUT))
    if name == "soft_reset_alone":
        keep = [read("c0", "CRC_POLY_B", SOFT_RESET_POLYS[1])]
        return ([command("pre", "E", 0, 1)] +
                [command("h2", "D", 0x28)] +
                soft_reset_at("c0", PHASE_DECODING, checks=keep) +
                [command("c0", "E", 0, 2)] +
                [command("s1", "E", 0, 3)] +
                soft_reset_at("i100", PHASE_INPUT, checks=keep) +
                [command("c0", "E", 0, 4)] +
                [command("s2", "E", 0, 5)] +
                soft_reset_at("o10", PHASE_OUTPUT, checks=keep) +
                [command("c0", "E", 0, 6)])
    if name == "soft_reset_traffic":
        return ([command("h4", "D", 0x28)] +
                soft_reset_at("c0", PHASE_DECODING) +
                soft_reset_at("i120", PHASE_INPUT, hold_cycles=100) +
                soft_reset_at("o6", PHASE_OUTPUT, hold_cycles=10))
    if name == "alt_backpressure":
        return [command("c1", "B", 3000)]
    if name == "soft_reset_header_edge":
        return header_edge_sweep()
    if name == "soft_reset_isolation":
        return isolation_sweep(seed)
    return []


def regs_access_checks():
    """Access types beyond the reset values of regs_reset."""
    ro = ("ID", "VERSION", "CONFIG", "STATUS", "JOBS_IN", "JOBS_OUT", "JOBS_ERR",
          "JOBS_ABORTED", "CRC_FAILS")
    lines = [read("pre", name, RESET_VALUES[name]) for name in RESET_VALUES]
    # read-only registers answer OKAY and keep their value
    for name in ro:
        lines += [write("pre", name, 0xFFFFFFFF), read("pre", name, RESET_VALUES[name])]
    # unmapped offsets, reads return zero
    for addr in (0x034, 0x038, 0x0FC, 0x400, 0xFFC):
        lines += [write("pre", addr, 0xFFFFFFFF, resp=SLVERR),
                  read("pre", addr, 0, resp=SLVERR)]
    # byte writes on polynomial A, reserved bits read zero
    lines += [write("pre", "CRC_POLY_A", 0x12345678, strb=0x1),
              read("pre", "CRC_POLY_A", 0x00864C78),
              write("pre", "CRC_POLY_A", 0xABCDEF01, strb=0x8),
              read("pre", "CRC_POLY_A", 0x00864C78),
              write("pre", "CRC_POLY_A", 0xABCDEF01, strb=0x6),
              read("pre", "CRC_POLY_A", 0x00CDEF78),
              write("pre", 0x017, 0x00864CFB),
              read("pre", "CRC_POLY_A", 0x00864CFB)]
    # CTRL: soft_reset reads back, clear_counters and reserved bits read zero
    lines += [write("pre", "CTRL", 0xFFFFFFFC),
              read("pre", "CTRL", 0),
              write("pre", "CTRL", 0x1),
              read("pre", "CTRL", 0x1),
              read("pre", "STATUS", 0x2, mask=0x2),
              write("pre", "CTRL", 0x0),
              read("pre", "CTRL", 0),
              read("pre", "STATUS", 0, mask=0xF, op="P")]
    # after the three jobs: error bits, counters, W1C by byte, clear_counters
    err = (1 << 1) | (1 << 9)
    lines += [read("s3", "STATUS", 0, mask=0xF, op="P"),
              read("s3", "ERR_STATUS", err),
              read("s3", "JOBS_IN", 3),
              read("s3", "JOBS_OUT", 3),
              read("s3", "JOBS_ERR", 2),
              read("s3", "JOBS_ABORTED", 0),
              read("s3", "CRC_FAILS", "@crc_fails"),
              write("s3", "ERR_STATUS", 0xFFFFFDFF),
              read("s3", "ERR_STATUS", err & ~0x2),
              write("s3", "ERR_STATUS", 0x200, strb=0x1),
              read("s3", "ERR_STATUS", 0x200),
              write("s3", "ERR_STATUS", 0x200, strb=0x2),
              read("s3", "ERR_STATUS", 0),
              write("s3", "ERR_STATUS", 0x2),
              read("s3", "ERR_STATUS", 0),
              write("s3", "CTRL", 0x2),
              read("s3", "CTRL", 0)]
    lines += [read("post", name, 0) for name in
              ("JOBS_IN", "JOBS_OUT", "JOBS_ERR", "JOBS_ABORTED", "CRC_FAILS", "ERR_STATUS")]
    return lines


REGS_HEADER = "# trigger op addr data mask resp"

# =============================================================================
# Command line
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Write the vectors and register commands of a recipe.")
    parser.add_argument("--recipe", required=True, choices=NAMES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--nw", type=int, default=dzg_model.NW_MAX)
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    import numpy as np
    import vectors

    jobs = build(args.recipe, np.random.default_rng(args.seed))
    poly_a, poly_b = POLYS.get(args.recipe, (dzg_model.POLY_A, dzg_model.POLY_B))
    results = vectors.write_vectors(jobs, args.out, poly_a, poly_b, nw=args.nw)
    with open(os.path.join(args.out, "regs.txt"), "w") as f:
        f.write(REGS_HEADER + "\n")
        for line in regs(args.recipe, args.seed):
            f.write(line + "\n")
    halves = [r.halves for r in results]
    print("%s: %d jobs, %d rejected, halves %s, written to %s"
          % (args.recipe, len(jobs), sum(r.err != 0 for r in results),
             halves if len(halves) <= 40 else "%d..%d" % (min(halves), max(halves)),
             args.out))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# ldpc_recipes.py : job mixes of the LDPC decoder top-level tests
# =============================================================================

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(os.path.dirname(HERE), "ldpc", "model")
sys.path.insert(0, MODEL)

import numpy as np  # noqa: E402

import ldpc_model  # noqa: E402
import ldpc_vectors  # noqa: E402
import nr_ldpc  # noqa: E402
from ldpc_model import Header  # noqa: E402

# =============================================================================
# Job helpers
# =============================================================================

M_MAX = {1: 46, 2: 42}
KB = {1: 22, 2: 10}

CRC_NONE = 0
CRC24A = 1
CRC24B = 2
CRC16 = 3
CRC_LENGTH = {CRC24A: 24, CRC24B: 24, CRC16: 16}

# Eb/N0 in dB where a few iterations matter, by K' (up to the limit)
SNR_WORKING = (
    (100, 4.0),
    (500, 3.0),
    (2000, 2.5),
    (5000, 2.0),
    (1 << 20, 1.8),
)


def working_snr(k_prime, m, bg):
    """Moderate Eb/N0 for K' bits, raised for codes of few rows."""
    snr = next(value for limit, value in SNR_WORKING if k_prime <= limit)
    rate = KB[bg] / (KB[bg] + m - 2)
    return snr + max(0.0, 6.0 * (rate - 0.4))


def lifting_sizes(set_index=None, limit=ldpc_model.Z_MAX):
    return [z for z in nr_ldpc.LIFTING_SIZES
            if z <= limit and (set_index is None or nr_ldpc.set_index(z) == set_index)]


class Draw:
    """Consecutive tags from a random start and one noise seed per job."""

    def __init__(self, rng, z_max):
        self.rng = rng
        self.z_max = z_max
        self.value = int(rng.integers(0, 0x10000))

    def tag(self):
        self.value = (self.value + 1) & 0xFFFF
        return self.value

    def seed(self):
        return int(self.rng.integers(1 << 31))


def job(draw, snr="working", length_error=0, **fields):
    """A job with a fresh tag and noise. snr None is noiseless, "working"
    picks a moderate Eb/N0 for the code."""
    header = Header(tag=draw.tag(), **fields)
    if snr == "working":
        snr = working_snr(header.k_prime, header.m, header.bg)
    return ldpc_vectors.make_job(draw.seed(), snr, length_error=length_error, z_max=draw.z_max,
                                 header=header)


def job_with(draw, accept, tries=60, step=0.0, **options):
    """The first job whose model result passes accept, trying fresh noise
    and moving the Eb/N0 by step after every miss."""
    snr = options.pop("snr", "working")
    for _ in range(tries):
        candidate = job(draw, snr=snr, **options)
        if accept(candidate.result):
            return candidate
        if step and snr not in (None, "working"):
            snr += step
    raise SystemExit("no job with %s fits after %d tries" % (options, tries))


def codeword_job(draw, codeword, **fields):
    """A noiseless job of a given codeword."""
    header = Header(tag=draw.tag(), **fields)
    return ldpc_vectors.make_job(draw.seed(), None, codeword=codeword, z_max=draw.z_max, header=header)


def header_job(draw, **fields):
    """A job from raw header fields, legal or not, with random LLRs."""
    header = Header(tag=draw.tag(), **fields)
    llrs = None
    if not ldpc_model.header_error(header, draw.z_max):
        llrs = draw.rng.integers(-128, 128, header.n_llr)
    return ldpc_vectors.make_job(draw.seed(), None, llrs=llrs, z_max=draw.z_max, header=header)


def small_job(draw, **fields):
    """A short decoded job on either graph, for filling between others."""
    bg = int(draw.rng.integers(1, 3))
    options = dict(bg=bg, z=int(draw.rng.choice(lifting_sizes(limit=min(32, draw.z_max)))),
                   m=int(draw.rng.integers(4, 9)), max_iter=int(draw.rng.integers(1, 4)),
                   crc_sel=int(draw.rng.integers(0, 4)))
    options.update(fields)
    if options["crc_sel"] and options["z"] * KB[options["bg"]] <= CRC_LENGTH[options["crc_sel"]]:
        options["crc_sel"] = CRC_NONE
    return job(draw, **options)


def z_capped(draw, z):
    """The largest lifting size up to z that the build takes."""
    return max(size for size in lifting_sizes(limit=min(z, draw.z_max)))


# =============================================================================
# Decoding recipes
# =============================================================================

def bg1_z384_m46(draw):
    z = z_capped(draw, 384)
    return [job(draw, bg=1, z=z, m=46, max_iter=5, crc_sel=CRC24A),
            job(draw, bg=1, z=z, m=46, max_iter=3, snr=1.5)]


def bg2_z104_m42(draw):
    z = z_capped(draw, 104)
    return [job(draw, bg=2, z=z, m=42, max_iter=6, crc_sel=CRC16),
            job(draw, bg=2, z=z, m=42, max_iter=4, crc_sel=CRC24B, snr=1.4),
            job(draw, bg=2, z=z, m=42, max_iter=8, f=40)]


def z2_both(draw):
    return [job(draw, bg=1, z=2, m=46, max_iter=6),
            job(draw, bg=1, z=2, m=4, max_iter=3, snr=None),
            job(draw, bg=1, z=2, m=20, max_iter=4, f=10, crc_sel=CRC24A, snr=5.0),
            job(draw, bg=2, z=2, m=42, max_iter=6, stop=1, snr=3.0),
            job(draw, bg=2, z=2, m=4, max_iter=2, f=3, crc_sel=CRC16, snr=None),
            job(draw, bg=2, z=2, m=9, max_iter=31, beta=1, stop=1, snr=1.0)]


def sets(draw):
    """One lifting size of every set on each graph, up to 64 where the set
    has one."""
    jobs = []
    for bg in (1, 2):
        for index in range(len(nr_ldpc.SET_BASES)):
            sizes = lifting_sizes(index, draw.z_max)
            small = [z for z in sizes if z <= 64] or sizes[:1]
            z = int(draw.rng.choice(small))
            jobs.append(job(draw, bg=bg, z=z, m=int(draw.rng.integers(4, M_MAX[bg] + 1)),
                            max_iter=int(draw.rng.integers(1, 4)), stop=int(draw.rng.integers(0, 2))))
    return jobs


def packer_edges(draw):
    """Lifting sizes on both sides of the 64-bit beat, where the packer
    changes from one row per beat to several beats per row."""
    jobs = []
    for bg in (1, 2):
        for z in (56, 60, 64, 72, 128):
            jobs.append(job(draw, bg=bg, z=z_capped(draw, z), m=int(draw.rng.integers(4, 9)),
                            max_iter=2, crc_sel=(CRC24A, CRC24B, CRC16)[z % 3]))
    return jobs


def m_range(draw):
    z = z_capped(draw, 36)
    return [job(draw, bg=1, z=z, m=4, max_iter=3),
            job(draw, bg=1, z=z, m=46, max_iter=3, crc_sel=CRC24B),
            job(draw, bg=2, z=z, m=4, max_iter=3, crc_sel=CRC16),
            job(draw, bg=2, z=z, m=42, max_iter=3)]


def max_filler(draw):
    """F = K - 2Z - 1, so K' = 2Z + 1, with and without a CRC."""
    jobs = []
    for bg, z, crc_sel in ((1, 2, CRC_NONE), (2, 3, CRC_NONE), (1, 16, CRC16), (2, 12, CRC24A),
                           (2, 64, CRC24B), (1, 13, CRC_NONE)):
        z = z_capped(draw, z)
        f = KB[bg] * z - 2 * z - 1
        jobs.append(job(draw, bg=bg, z=z, f=f, m=int(draw.rng.integers(4, 12)), max_iter=3, crc_sel=crc_sel))
    return jobs


def shift_sizes(bg, m, count, z_max):
    """The largest lifting sizes at which some entry of the first m rows has
    a nonzero V that is a multiple of Z, and another has V mod Z = Z - 1."""
    graph = nr_ldpc.base_graph(bg)
    rows = graph.row < m
    found = []
    for z in reversed(lifting_sizes(limit=z_max)):
        values = graph.values[rows, nr_ldpc.set_index(z)]
        if np.any((values > 0) & (values % z == 0)) and np.any(values % z == z - 1):
            found.append(z)
        if len(found) == count:
            break
    return found


def shifts(draw):
    jobs = []
    for bg in (1, 2):
        m = M_MAX[bg]
        for z in shift_sizes(bg, m, 2, draw.z_max):
            jobs.append(job(draw, bg=bg, z=z, m=m, max_iter=5, crc_sel=CRC16))
    return jobs


def one_iteration(draw):
    return [job(draw, bg=1, z=z_capped(draw, 64), m=10, max_iter=1, snr=None),
            job(draw, bg=2, z=z_capped(draw, 40), m=42, max_iter=1, stop=1),
            job(draw, bg=1, z=5, m=46, max_iter=1, stop=1, crc_sel=CRC16, snr=None),
            job(draw, bg=2, z=z_capped(draw, 96), m=6, max_iter=1, crc_sel=CRC24A)]


def mix(draw, count, snr_spread=1.0, stop=None):
    """Random legal jobs of moderate size with every option."""
    jobs = []
    for _ in range(count):
        bg = int(draw.rng.integers(1, 3))
        z = int(draw.rng.choice(lifting_sizes(limit=min(64, draw.z_max))))
        m = int(draw.rng.integers(4, M_MAX[bg] + 1)) if draw.rng.random() < 0.3 else int(draw.rng.integers(4, 12))
        crc_sel = int(draw.rng.integers(0, 4))
        k = KB[bg] * z
        if crc_sel and k - 2 * z <= CRC_LENGTH[crc_sel]:
            crc_sel = CRC_NONE
        f_limit = k - 2 * z - 1 - (CRC_LENGTH[crc_sel] if crc_sel else 0)
        f = int(draw.rng.integers(0, f_limit + 1)) if draw.rng.random() < 0.3 else 0
        header = Header(bg=bg, z=z, m=m, f=f, crc_sel=crc_sel)
        snr = working_snr(header.k_prime, m, bg) + float(draw.rng.uniform(-0.5, snr_spread))
        jobs.append(job(draw, snr=snr, bg=bg, z=z, m=m, f=f, crc_sel=crc_sel,
                        max_iter=int(draw.rng.integers(1, 7)),
                        alpha=int(draw.rng.integers(1, 17)) if draw.rng.random() < 0.3 else 12,
                        beta=int(draw.rng.integers(0, 16)) if draw.rng.random() < 0.2 else 0,
                        stop=int(draw.rng.integers(0, 2)) if stop is None else stop))
    return jobs


def gaps_backpressure(draw):
    return mix(draw, 10)


def mixed(draw):
    return mix(draw, 30)


def overlap(draw):
    """Back-to-back jobs that change graph, Z, alpha and beta every time."""
    jobs = []
    sizes = [z_capped(draw, z) for z in (40, 7, 104, 2, 26, 60, 13, 80)]
    for index, z in enumerate(sizes):
        bg = 1 + index % 2
        m = int(draw.rng.integers(4, 16))
        jobs.append(job(draw, bg=bg, z=z, m=m, max_iter=int(draw.rng.integers(2, 9)), stop=1,
                        alpha=(16, 9, 12, 1, 14, 8, 11, 15)[index],
                        beta=(0, 3, 15, 1, 0, 7, 2, 5)[index],
                        crc_sel=(CRC24A, CRC_NONE, CRC16, CRC_NONE, CRC24B, CRC16, CRC_NONE, CRC24A)[index]))
    return jobs


# =============================================================================
# Accuracy blocks
# =============================================================================

# Eb/N0 (dB) of the accuracy grid nearest each code's 10% block error rate
ACCURACY_POINTS = {"BG1": 1.1, "BG2": 1.0}
ACCURACY_BLOCKS = 20


def accuracy_blocks(code, ebn0, count):
    """The first count blocks of chunk 0 of a point of the accuracy study,
    drawn exactly as the study draws them."""
    import accuracy
    bg, z, m, _ = accuracy.CODES[code]
    kb = KB[bg]
    k = kb * z
    n_llr = (kb + m - 2) * z
    rng = np.random.default_rng([accuracy.SEED, bg, int(round(ebn0 * 100)), 0])
    info = rng.integers(0, 2, (accuracy.CHUNK, k)).astype(np.uint8)
    codeword = nr_ldpc.encode(bg, z, info, m)
    sigma = nr_ldpc.sigma_from_ebn0(ebn0, k / n_llr)
    llrs = nr_ldpc.channel_llrs(nr_ldpc.bpsk_awgn(codeword[:, 2 * z:], sigma, rng), sigma)
    return (bg, z, m), nr_ldpc.quantize_llrs(llrs)[:count]


def accuracy40(draw):
    import accuracy
    jobs = []
    for point, (code, ebn0) in enumerate(ACCURACY_POINTS.items()):
        (bg, z, m), llrs = accuracy_blocks(code, ebn0, ACCURACY_BLOCKS)
        for block in range(ACCURACY_BLOCKS):
            header = Header(tag=(point << 8) | block, bg=bg, z=z, m=m, max_iter=accuracy.ITERATIONS)
            jobs.append(ldpc_vectors.make_job(0, llrs=llrs[block], z_max=draw.z_max, header=header))
    return jobs


# =============================================================================
# Early stop
# =============================================================================

def early_stop(draw):
    jobs = []

    # stop at iteration 2 or later, each followed at once by another job
    for bg, z, m in ((1, 52, 12), (2, 36, 20), (1, 20, 46), (2, 104, 42)):
        z = z_capped(draw, z)
        max_iter = 12
        jobs.append(job_with(draw, lambda r: r.converged and 2 <= r.iterations < max_iter, step=-0.1,
                             snr=working_snr(KB[bg] * z, m, bg), bg=bg, z=z, m=m, max_iter=max_iter,
                             stop=1, crc_sel=CRC16))
        jobs.append(small_job(draw, stop=int(draw.rng.integers(0, 2))))

    # nonzero codeword with zero punctured bits: passes in the first iteration
    for bg, z, m in ((1, 24, 8), (2, 9, 42)):
        info = draw.rng.integers(0, 2, KB[bg] * z).astype(np.uint8)
        info[:2 * z] = 0
        codeword = nr_ldpc.encode(bg, z, info, m)
        jobs.append(codeword_job(draw, codeword, bg=bg, z=z, m=m, max_iter=6, stop=1))
        if not (jobs[-1].result.converged and jobs[-1].result.iterations == 1):
            raise SystemExit("codeword job of BG%d Z %d did not stop in the first iteration" % (bg, z))

    # one iteration: the stop test fails and the CRC passes
    jobs.append(job_with(draw, lambda r: not r.converged and r.crc_pass, snr=None,
                         bg=1, z=16, m=6, max_iter=1, stop=1, crc_sel=CRC24A))
    jobs.append(job_with(draw, lambda r: not r.converged and r.crc_pass, snr=None,
                         bg=2, z=26, m=5, max_iter=1, stop=0, crc_sel=CRC16))

    # never converges
    jobs.append(job_with(draw, lambda r: not r.converged, snr=-1.0,
                         bg=2, z=40, m=30, max_iter=5, stop=1, crc_sel=CRC24B))
    jobs.append(small_job(draw))
    return jobs


# =============================================================================
# Throughput and stalls
# =============================================================================

def throughput(draw):
    z = z_capped(draw, 384)
    return [job(draw, bg=1, z=z, m=46, max_iter=8, snr=1.8, crc_sel=(CRC24A, CRC_NONE)[index % 2])
            for index in range(5)]


def throughput_m4(draw):
    z = z_capped(draw, 384)
    return [job(draw, bg=1, z=z, m=4, max_iter=8, snr=5.0, crc_sel=(CRC_NONE, CRC24B)[index % 2])
            for index in range(6)]


def ldpc_sweep(draw):
    """Two back-to-back jobs of eight iterations for every M of both graphs,
    at Z = 2 so that neither the load nor the output sets the pace. Tags carry
    the graph and M (bg << 8 | M) for the testbench's sweep report."""
    jobs = []
    for bg, m_max in ((1, 46), (2, 42)):
        for m in range(4, m_max + 1):
            for _ in range(2):
                header = Header(tag=(bg << 8) | m, bg=bg, z=2, m=m, max_iter=8)
                jobs.append(ldpc_vectors.make_job(draw.seed(), None, z_max=draw.z_max,
                                                  header=header))
    return jobs


def input_rate(draw):
    z = z_capped(draw, 384)
    return [job(draw, bg=1, z=z, m=46, max_iter=1, snr=None),
            job(draw, bg=2, z=z, m=42, max_iter=1, snr=None)]


def input_rate_sizes(draw):
    """Two pairs of short noiseless jobs at every lifting size from 16 up,
    largest first, one pair per graph order. Run with +LOAD_GROUP=2, each
    pair loads back to back into two free banks. The reset latency of the
    input port falls on the first, longest job."""
    jobs = []
    for z in sorted(lifting_sizes(limit=draw.z_max), reverse=True):
        if z < 16:
            continue
        for bg in (1, 2, 2, 1):
            jobs.append(job(draw, bg=bg, z=z, m=4, max_iter=1, snr=None))
    return jobs


def alt_stall(draw):
    z = z_capped(draw, 384)
    jobs = []
    for index in range(6):
        if index % 2 == 0:
            jobs.append(job(draw, bg=1, z=z, m=46, max_iter=2, crc_sel=(CRC24A, CRC_NONE, CRC16)[index // 2]))
        else:
            jobs.append(job(draw, bg=2, z=2, m=4, max_iter=2, snr=None))
    return jobs


# =============================================================================
# Errors
# =============================================================================

def bad_headers(draw):
    """Every header error code, both length errors and mixed failures, each
    among good jobs."""
    legal = dict(bg=1, z=8, m=5, max_iter=2)
    errors = [
        header_job(draw, **dict(legal, z=0x0102)),                  # 1, low byte a lifting size
        header_job(draw, **dict(legal, z=17)),                      # 1
        header_job(draw, **dict(legal, z=0)),                       # 1
        header_job(draw, **dict(legal, z=0xFFFF, f=0xFFFF)),        # 1 before 3
        header_job(draw, **dict(legal, m=3)),                       # 2
        header_job(draw, **dict(legal, bg=2, m=43)),                # 2, legal on base graph 1
        header_job(draw, **dict(legal, m=0xFF, alpha=0)),           # 2 before 5
        header_job(draw, **dict(legal, f=22 * 8 - 16)),             # 3, F = K - 2Z
        header_job(draw, **dict(legal, f=22 * 8 - 16, crc_sel=CRC24A)),  # 3 before 7
        header_job(draw, **dict(legal, max_iter=0)),                # 4
        header_job(draw, **dict(legal, max_iter=32)),               # 4
        header_job(draw, **dict(legal, alpha=17)),                  # 5
        header_job(draw, **dict(legal, beta=16)),                   # 6
        header_job(draw, **dict(legal, beta=0xFF, reserved=1)),     # 6 before 8
        header_job(draw, bg=1, z=11, f=242 - 24, m=4, max_iter=2, crc_sel=CRC24A),  # 7, K' = 24
        header_job(draw, bg=2, z=7, f=70 - 16, m=4, max_iter=2, crc_sel=CRC16),     # 7, K' = 16
        header_job(draw, bg=2, z=8, f=80 - 20, m=4, max_iter=2, crc_sel=CRC24B),    # 7, K' = 20
        header_job(draw, **dict(legal, reserved=1)),                # 8, bit 84
        header_job(draw, **dict(legal, reserved=1 << 43)),          # 8, bit 127
        job(draw, length_error=-1, **legal),                        # 9
        job(draw, length_error=-3, bg=2, z=16, m=10, max_iter=2),   # 9
        job(draw, length_error=1, **legal),                         # 10
        job(draw, length_error=4, bg=2, z=16, m=10, max_iter=2),    # 10
    ]
    header_only = Header(**legal)
    errors.append(job(draw, length_error=-(header_only.beats - 1), **legal))   # 9, header alone
    with_short = Header(tag=draw.tag(), **dict(legal, alpha=0))
    errors.append(ldpc_vectors.make_job(draw.seed(), header=with_short,
                                        llrs=np.zeros(3 * 16, dtype=np.int16), z_max=draw.z_max))  # 5, short too

    order = draw.rng.permutation(len(errors))
    jobs = [small_job(draw)]
    for index in order:
        jobs.append(errors[int(index)])
        if draw.rng.random() < 0.5:
            jobs.append(small_job(draw))
    jobs.append(small_job(draw))
    codes = {j.result.err for j in jobs}
    missing = set(range(1, 11)) - codes
    if missing:
        raise SystemExit("bad_headers lacks error codes %s" % sorted(missing))
    return jobs


# =============================================================================
# Registers and resets
# =============================================================================

def axil_overlap(draw):
    """One job of each error code 1 to 10 after a decoded one, so that
    ERR_STATUS holds ten bits for the write-one-to-clear cases."""
    legal = dict(bg=1, z=8, m=5, max_iter=2)
    return [small_job(draw),
            header_job(draw, **dict(legal, z=17)),                              # 1
            header_job(draw, **dict(legal, m=3)),                               # 2
            header_job(draw, **dict(legal, f=22 * 8 - 16)),                     # 3
            header_job(draw, **dict(legal, max_iter=0)),                        # 4
            header_job(draw, **dict(legal, alpha=17)),                          # 5
            header_job(draw, **dict(legal, beta=16)),                           # 6
            header_job(draw, bg=2, z=7, f=70 - 16, m=4, max_iter=2, crc_sel=CRC16),  # 7
            header_job(draw, **dict(legal, reserved=1)),                        # 8
            job(draw, length_error=-1, **legal),                                # 9
            job(draw, length_error=1, **legal)]                                 # 10


def regs_access(draw):
    """Two rejected jobs, a long decode for the register traffic, then
    jobs that fail their CRC or do not converge."""
    return [header_job(draw, bg=1, z=0x0102, m=5, max_iter=2),
            job(draw, length_error=-2, bg=2, z=16, m=8, max_iter=2),
            job(draw, bg=2, z=z_capped(draw, 104), m=42, max_iter=12),
            job_with(draw, lambda r: r.crc_checked and not r.crc_pass, snr=-2.0,
                     bg=1, z=16, m=8, max_iter=2, crc_sel=CRC24B),
            job_with(draw, lambda r: not r.converged, snr=0.0, bg=2, z=20, m=12, max_iter=3),
            small_job(draw)]


def reset_jobs(draw, count, first_iterations=10):
    """A long decode first, then jobs of many output beats."""
    z = z_capped(draw, 104)
    jobs = [job(draw, bg=2, z=z, m=42, max_iter=first_iterations)]
    for index in range(count - 1):
        bg = 1 + index % 2
        jobs.append(job(draw, bg=bg, z=z_capped(draw, (52, 104)[index % 2]), m=(10, 30)[index % 2],
                        max_iter=2, stop=index % 2, crc_sel=(CRC24A, CRC_NONE, CRC16)[index % 3]))
    return jobs


def hard_reset(draw):
    return reset_jobs(draw, 12)


def soft_reset_input(draw):
    return reset_jobs(draw, 6, first_iterations=3)


def soft_reset_output(draw):
    return reset_jobs(draw, 6, first_iterations=3)


def soft_reset_decode(draw):
    """A long decode, tiny jobs queued behind it, then ordinary jobs."""
    jobs = reset_jobs(draw, 1, first_iterations=12)
    jobs += [job(draw, bg=2, z=2, m=4, max_iter=2, snr=None) for _ in range(3)]
    jobs += reset_jobs(draw, 4, first_iterations=2)[1:]
    return jobs


# header offsets of the header edge sweep, in cycles after the CTRL write
HEADER_OFFSETS = range(-6, 7)

# job pairs of the status edge test and soft resets of the isolation sweep
STATUS_EDGE_PAIRS = 80
ISOLATION_RESETS = 32


def soft_reset_header_edge(draw):
    """Two jobs for each header offset of the sweep, one offered around the
    write and one at the release, then a few more."""
    return [small_job(draw, bg=1, z=int(draw.rng.choice([8, 16, 32])), m=int(draw.rng.integers(4, 9)))
            for _ in range(2 * len(HEADER_OFFSETS) + 4)]


def soft_reset_status_edge(draw):
    """Pairs of a one-beat decoded job and a rejected job right behind it,
    and a last job to offer at the last release."""
    legal = dict(bg=1, z=8, m=5, max_iter=2)
    rejected = [dict(legal, z=17), dict(legal, m=3), dict(legal, f=22 * 8 - 16), dict(legal, max_iter=0),
                dict(legal, alpha=17), dict(legal, beta=16),
                dict(bg=2, z=7, f=70 - 16, m=4, max_iter=2, crc_sel=CRC16), dict(legal, reserved=1)]
    jobs = []
    for index in range(STATUS_EDGE_PAIRS):
        jobs.append(job(draw, bg=2, z=2, m=4, max_iter=1, crc_sel=CRC_NONE, stop=0))
        jobs.append(header_job(draw, **rejected[index % len(rejected)]))
    return jobs + [small_job(draw)]


def soft_reset_isolation(draw):
    """Short jobs back to back, so that both streams are busy at every soft
    reset of the sweep."""
    return [small_job(draw) for _ in range(140)]


RECIPES = {
    "bg1_z384_m46": bg1_z384_m46,
    "bg2_z104_m42": bg2_z104_m42,
    "z2_both": z2_both,
    "sets": sets,
    "m_range": m_range,
    "max_filler": max_filler,
    "shifts": shifts,
    "one_iteration": one_iteration,
    "gaps_backpressure": gaps_backpressure,
    "mixed": mixed,
    "accuracy40": accuracy40,
    "early_stop": early_stop,
    "overlap": overlap,
    "throughput": throughput,
    "throughput_m4": throughput_m4,
    "input_rate": input_rate,
    "input_rate_sizes": input_rate_sizes,
    "ldpc_sweep": ldpc_sweep,
    "packer_edges": packer_edges,
    "bad_headers": bad_headers,
    "alt_stall": alt_stall,
    "axil_overlap": axil_overlap,
    "regs_access": regs_access,
    "hard_reset": hard_reset,
    "soft_reset_input": soft_reset_input,
    "soft_reset_output": soft_reset_output,
    "soft_reset_decode": soft_reset_decode,
    "soft_reset_header_edge": soft_reset_header_edge,
    "soft_reset_status_edge": soft_reset_status_edge,
    "soft_reset_isolation": soft_reset_isolation,
}

# =============================================================================
# Commands
# =============================================================================

# commands.txt holds one command a line: trigger op addr data mask resp.
#
# Triggers: pre (before traffic), post (after the last output beat and the
# final register checks), sN (N status beats from the start), and, counted
# from the end of the previous command, iN (input beats, then an input
# packet with four beats or more to go), oN (output beats, then an output
# packet with a hard-bit beat sent and three or more to go), dN (cycles in
# which the job at the head of the output is decoding) and cN (cycles), and
# fN, the first output beat of job N on the bus.
#
# Operations:
#   W  write data with wstrb mask, expect response resp
#   R  read, expect data under mask and response resp
#   P  poll until the read data matches under mask
#   D  idle for addr cycles
#   A  check the phases in mask (bit 0 input packet, bit 1 output packet,
#      bit 2 decoding)
#   H  hard reset, aresetn low for addr cycles (phases in mask)
#   S  soft reset: data 1 begins it (phases in mask), data 0 ends it
#   B  hold the output until the input is refused for addr cycles in a row
#   E  offer only the first data input packets (FFFFFFFF no limit)
#   O  overlapping writes and reads on the register port, checked against
#      a model of CTRL and ERR_STATUS
#   F  soft reset begun addr cycles after the trigger with the output
#      flowing, address and data together
#   X  soft reset of the idle block around one header offered data cycles
#      after the write (two's complement), held addr cycles, then ended
# Every soft reset ends with the job counters read at rest.
# Data may name a value the testbench tallies: @zmax, @jobs_in, @jobs_out,
# @jobs_err, @jobs_aborted, @iterations, @not_converged, @crc_fails and
# @err_status.

REG = {
    "ID": 0x000,
    "VERSION": 0x004,
    "CONFIG": 0x008,
    "CTRL": 0x00C,
    "STATUS": 0x010,
    "ERR_STATUS": 0x014,
    "JOBS_IN": 0x018,
    "JOBS_OUT": 0x01C,
    "JOBS_ERR": 0x020,
    "JOBS_ABORTED": 0x024,
    "ITERATIONS": 0x028,
    "NOT_CONVERGED": 0x02C,
    "CRC_FAILS": 0x030,
}

RESET_VALUES = {
    "ID": 0x445A4C44,
    "VERSION": 0x00000001,
    "CONFIG": "@zmax",
    "CTRL": 0,
    "STATUS": 0,
    "ERR_STATUS": 0,
    "JOBS_IN": 0,
    "JOBS_OUT": 0,
    "JOBS_ERR": 0,
    "JOBS_ABORTED": 0,
    "ITERATIONS": 0,
    "NOT_CONVERGED": 0,
    "CRC_FAILS": 0,
}

OKAY = 0
SLVERR = 2

PHASE_DECODING = 0x4


def command(trigger, op, addr=0, data=0, mask=0xFFFFFFFF, resp=OKAY):
    addr = REG.get(addr, addr)
    data = data if isinstance(data, str) else "%08X" % (data & 0xFFFFFFFF)
    return "%s %s %03X %s %08X %d" % (trigger, op, addr, data, mask, resp)


def read(trigger, addr, value, mask=0xFFFFFFFF, resp=OKAY):
    return command(trigger, "R", addr, value, mask, resp)


def write(trigger, addr, value, strb=0xF, resp=OKAY):
    return command(trigger, "W", addr, value, strb, resp)


def regs_access_commands():
    lines = [read("pre", name, value) for name, value in RESET_VALUES.items()]

    # read-only registers answer OKAY and keep their value
    lines += [write("pre", "ID", 0xFFFFFFFF), read("pre", "ID", RESET_VALUES["ID"]),
              write("pre", "JOBS_OUT", 0x12345678), read("pre", "JOBS_OUT", 0),
              write("pre", "CONFIG", 0), read("pre", "CONFIG", "@zmax")]

    # unmapped offsets answer SLVERR and read zero; low address bits ignored
    for addr in (0x034, 0x100, 0xFFC):
        lines += [write("pre", addr, 0xFFFFFFFF, resp=SLVERR), read("pre", addr, 0, resp=SLVERR)]
    lines += [read("pre", 0x003, RESET_VALUES["ID"]), read("pre", 0x00A, "@zmax")]

    # reserved CTRL bits and clear_counters read zero
    lines += [write("pre", "CTRL", 0xFFFFFFFC), read("pre", "CTRL", 0)]

    # while the third job decodes, with the input held after it
    lines += [command("pre", "E", data=3),
              command("d20", "A", mask=PHASE_DECODING),
              read("c0", "ID", RESET_VALUES["ID"]),
              read("c0", "VERSION", RESET_VALUES["VERSION"]),
              read("c0", "CONFIG", "@zmax"),
              read("c0", 0x040, 0, resp=SLVERR),
              write("c0", 0x040, 0x1, resp=SLVERR),
              read("c0", "STATUS", 0x1, mask=0xF),
              read("c0", "JOBS_IN", 3),
              read("c0", "JOBS_OUT", 2),
              read("c0", "JOBS_ERR", 2),
              read("c0", "ERR_STATUS", "@err_status"),
              write("c0", "ERR_STATUS", 0x00000002),
              read("c0", "ERR_STATUS", "@err_status"),
              write("c0", "ERR_STATUS", 0x00000200, strb=0x1),
              read("c0", "ERR_STATUS", "@err_status"),
              write("c0", "ERR_STATUS", 0xFFFFFFFF, strb=0x2),
              read("c0", "ERR_STATUS", 0),
              write("c0", "CTRL", 0x2),
              read("c0", "CTRL", 0),
              read("c0", "JOBS_IN", 0),
              read("c0", "JOBS_OUT", 0),
              read("c0", "JOBS_ERR", 0),
              read("c0", "ITERATIONS", 0),
              command("c0", "A", mask=PHASE_DECODING),
              command("c0", "E", data=0xFFFFFFFF)]
    return lines


def header_edge_commands():
    lines = [command("pre", "E", data=0)]
    for index, offset in enumerate(HEADER_OFFSETS):
        lines.append(command("c1", "X", 8 + 4 * (index % 5), offset, mask=0))
    return lines + [command("c0", "E", data=0xFFFFFFFF)]


def status_edge_commands():
    """A soft reset written 0 to 7 cycles after the first beat of each pair's
    decoded job is on the bus, the next pair let in before the release."""
    lines = [command("pre", "E", data=2)]
    for pair in range(STATUS_EDGE_PAIRS):
        lines += [command("f%d" % (2 * pair), "F", pair % 8, mask=0),
                  command("c0", "D", 4 + 3 * (pair % 7), mask=0),
                  command("c0", "E", data=2 * pair + 4),
                  command("c0", "S", data=0, mask=0)]
    return lines + [command("c0", "E", data=0xFFFFFFFF)]


def isolation_commands(seed):
    """Soft resets at random places in the traffic, each held a random time."""
    rng = np.random.default_rng(seed)
    lines = []
    for _ in range(ISOLATION_RESETS):
        kind = int(rng.integers(0, 3))
        if kind == 0:
            trigger = "c%d" % rng.integers(20, 400)
        elif kind == 1:
            trigger = "i%d" % rng.integers(1, 60)
        else:
            trigger = "o%d" % rng.integers(1, 8)
        lines += [command(trigger, "F", mask=0),
                  command("c0", "D", int(rng.integers(0, 80)), mask=0),
                  command("c0", "S", data=0, mask=0)]
    return lines


COMMANDS = {
    "alt_stall": lambda: [command("c1", "B", 3000)],
    "axil_overlap": lambda: [command("post", "O", mask=0)],
    "regs_access": regs_access_commands,
    "soft_reset_header_edge": header_edge_commands,
    "soft_reset_status_edge": status_edge_commands,
}

# command lists drawn from the test seed
SEEDED_COMMANDS = {
    "soft_reset_isolation": isolation_commands,
}

COMMANDS_HEADER = "# trigger op addr data mask resp"

# =============================================================================
# Command line
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="Write the vectors and commands of an LDPC test recipe.")
    parser.add_argument("--recipe", required=True, choices=list(RECIPES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--z-max", "--nw", dest="z_max", type=int, default=ldpc_model.Z_MAX,
                        help="Z_MAX of the build under test")
    args = parser.parse_args()

    draw = Draw(np.random.default_rng(args.seed), args.z_max)
    jobs = RECIPES[args.recipe](draw)
    ldpc_vectors.write_vectors(jobs, args.out)
    with open(os.path.join(args.out, "commands.txt"), "w") as handle:
        handle.write(COMMANDS_HEADER + "\n")
        if args.recipe in SEEDED_COMMANDS:
            lines = SEEDED_COMMANDS[args.recipe](args.seed)
        else:
            lines = COMMANDS.get(args.recipe, lambda: [])()
        for line in lines:
            handle.write(line + "\n")

    results = [j.result for j in jobs]
    print("%s: %d jobs, %d rejected, %d input beats, %d output beats, iterations %s, written to %s"
          % (args.recipe, len(jobs), sum(r.err != 0 for r in results), sum(len(j.inputs) for j in jobs),
             sum(len(j.expected) for j in jobs), [r.iterations for r in results] if len(results) <= 24
             else "%d..%d" % (min(r.iterations for r in results), max(r.iterations for r in results)),
             args.out))



# =============================================================================
# Gate-level simulation
# =============================================================================

def gls_mix(draw):
    """Both graphs at Z up to 96, early stop on and off, a few iterations
    each, for the gate-level run of the Z_MAX = 96 build."""
    z = z_capped(draw, 96)

    # stops before its last iteration
    jobs = [job_with(draw, lambda r: r.converged and r.iterations < 4, step=0.2,
                     snr=working_snr(KB[1] * z, 6, 1) + 0.5, bg=1, z=z, m=6, max_iter=4, stop=1,
                     crc_sel=CRC24A),
            job(draw, bg=2, z=z, m=8, max_iter=2, stop=0, crc_sel=CRC16)]

    # passes the stop test in the second iteration, but with the stop off runs all three
    jobs.append(job(draw, snr=None, bg=1, z=z_capped(draw, 52), m=5, max_iter=3, stop=0, f=30))

    # every row of both graphs
    jobs += [job(draw, bg=1, z=z, m=M_MAX[1], max_iter=2, stop=0, crc_sel=CRC24B),
             job(draw, bg=2, z=z, m=M_MAX[2], max_iter=3, stop=1, crc_sel=CRC16)]

    z = z_capped(draw, 72)
    jobs.append(job_with(draw, lambda r: r.converged and r.iterations < 3, step=0.2,
                         snr=working_snr(KB[2] * z, 10, 2) + 1.0, bg=2, z=z, m=10, max_iter=3,
                         stop=1, crc_sel=CRC24B))
    return jobs


RECIPES["gls_mix"] = gls_mix


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# polar_recipes.py : job mixes of the polar decoder top-level tests
# =============================================================================

import argparse
import math
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(os.path.dirname(HERE), "polar", "model")
sys.path.insert(0, MODEL)

import numpy as np  # noqa: E402

import nr_polar  # noqa: E402
import polar_model  # noqa: E402
import polar_vectors  # noqa: E402
from polar_model import ERR_SHORT, ERR_LONG  # noqa: E402

LISTS = (1, 2, 4, 8)

# Es/N0 above 10 log10(K / E) at which a list of eight fails now and then
SNR_MARGIN = 1.0


# =============================================================================
# Job helpers
# =============================================================================

class Draw:
    """Consecutive tags from a random start and one noise seed per job."""

    def __init__(self, rng, l_max):
        self.rng = rng
        self.l_max = l_max
        self.value = int(rng.integers(0, 0x10000))

    def tag(self):
        self.value = (self.value + 1) & 0xFFFF
        return self.value

    def seed(self):
        return int(self.rng.integers(1 << 31))

    def lst(self, limit=8):
        return int(self.rng.choice([size for size in LISTS if size <= min(limit, self.l_max)]))


def working_snr(a, e):
    p = nr_polar.derive(a, e)
    return 10.0 * math.log10(p.k / e) + SNR_MARGIN


def job(draw, a, e, lst=None, snr="working", **options):
    """A job with a fresh tag and noise. snr None is noise-free, "working"
    picks an Es/N0 at which the code fails now and then."""
    lst = min(lst or draw.lst(), draw.l_max)
    if snr == "working":
        snr = working_snr(a, e)
    return polar_vectors.make_job(draw.tag(), a, e, lst, seed=draw.seed(), snr_db=snr, l_max=draw.l_max,
                                  **options)


def job_with(draw, accept, a, e, lst, snr, tries=400, **options):
    """The first job whose model result passes accept, trying fresh noise."""
    for _ in range(tries):
        candidate = job(draw, a, e, lst, snr=snr, **options)
        if accept(candidate.result):
            return candidate
    raise SystemExit("no job of A = %d E = %d list %d fits after %d tries" % (a, e, lst, tries))


def llr_job(draw, a, e, lst, llrs, **options):
    return polar_vectors.make_job(draw.tag(), a, e, min(lst, draw.l_max), llrs=llrs, l_max=draw.l_max, **options)


def header_job(draw, a, e, lst, reserved=0):
    """A job from raw header fields, legal or not, with random LLRs."""
    return polar_vectors.make_job(draw.tag(), a, e, lst, seed=draw.seed(), reserved=reserved, l_max=draw.l_max,
                                  llrs=None if polar_model.header_error(a, e, lst, reserved, draw.l_max)
                                  else draw.rng.integers(-128, 128, nr_polar.derive(a, e).size))


def small_job(draw, **options):
    """A short decoded job, for filling between others."""
    a = int(draw.rng.integers(12, 60))
    p = nr_polar.derive(a, a + 40)
    e = int(draw.rng.integers(p.k + p.n_pc + 4, 200))
    return job(draw, a, e, **options)


def find_code(accept, a_values, e_values):
    """The first legal (A, E) of the ranges, A first, whose parameters pass."""
    for a in a_values:
        for e in e_values:
            try:
                p = nr_polar.derive(a, e)
            except ValueError:
                continue
            if accept(p):
                return a, e
    raise SystemExit("no code fits the ranges")


def n_of(a, e):
    return nr_polar.derive(a, e).size


# =============================================================================
# First-priority recipes
# =============================================================================

def a501_e1024_l8(draw):
    return [job(draw, 501, 1024, 8, snr=working_snr(501, 1024) + offset)
            for offset in (0.0, -0.5, 0.5, -1.0)]


def a19_e64_l8(draw):
    return [job(draw, 19, 64, 8, snr=working_snr(19, 64) + offset)
            for offset in (0.0, -1.0, -2.0, 0.5, -1.5, -3.0, 1.0, -0.5)]


def pc_noise_free(draw):
    return [job(draw, a, e, lst, snr=None)
            for a, e in ((12, 32), (19, 64), (16, 240))
            for lst in LISTS if lst <= draw.l_max]


# =============================================================================
# Codes
# =============================================================================

def rate_modes(draw):
    """Every rate-matching mode and its boundaries, noisy."""
    codes = [
        find_code(lambda p: p.mode == nr_polar.REPETITION and p.e > p.size, (40,), range(129, 400)),
        (501, 1024),                                                                    # E = N
        find_code(lambda p: p.mode == nr_polar.PUNCTURING and p.e == p.size - 1, (30,), range(100, 300)),
        find_code(lambda p: p.mode == nr_polar.SHORTENING and p.e == p.size - 1, (200,), range(200, 600)),
        find_code(lambda p: p.mode == nr_polar.PUNCTURING and 4 * p.e > 3 * p.size, (40,), range(200, 256)),
        find_code(lambda p: p.mode == nr_polar.PUNCTURING and 4 * p.e < 3 * p.size, (40,), range(129, 256)),
        find_code(lambda p: p.mode == nr_polar.PUNCTURING and 4 * p.e == 3 * p.size, (40,), range(129, 256)),
        find_code(lambda p: 16 * p.k == 7 * p.e, range(20, 200), (160, 320, 480)),     # 16K = 7E, puncturing
        find_code(lambda p: 16 * p.k == 7 * p.e + 16, range(20, 200), (160, 320, 480)),  # one bit above
        (200, 400),                                                                     # shortening
    ]
    if len({nr_polar.derive(a, e).mode for a, e in codes}) != 3:
        raise SystemExit("rate_modes lacks a mode")
    return [job(draw, a, e, LISTS[index % 4]) for index, (a, e) in enumerate(codes)]


def code_edges(draw):
    """A = 12 and 1,012, A = 19 and 20, N = 32 and 1,024, E = 8,192."""
    return [job(draw, 12, 32, 8),
            job(draw, 12, 31, 4),
            job(draw, 1012, 1023, 8, snr=8.0),
            job(draw, 1012, 8192, 2, snr=-2.0),
            job(draw, 12, 8192, 8, snr=-18.0),
            job(draw, 19, 64, 2),
            job(draw, 20, 64, 8),
            job(draw, 19, 120, 1),
            job(draw, 20, 120, 4),
            job(draw, 501, 1024, 1)]


def pc_wm(draw):
    """n_PC^wm of 0 and 1 on both sides of E - K + 3 = 192, noisy."""
    jobs = []
    for a in (12, 16, 19):
        k = a + 6
        for e in (k + 189, k + 190):
            jobs.append(job(draw, a, e, (4, 8)[e - k - 189]))
    jobs += [job(draw, 16, 240, lst) for lst in LISTS]
    wm = [nr_polar.derive(j.a, j.e).n_wm for j in jobs]
    if set(wm) != {0, 1}:
        raise SystemExit("pc_wm lacks a weight case")
    return jobs


def lists(draw):
    """Every list size on three codes, at an Es/N0 where the lists differ."""
    return [job(draw, a, e, lst, snr=working_snr(a, e) - 1.0)
            for a, e in ((40, 200), (200, 400), (100, 512)) for lst in LISTS]


# =============================================================================
# Special inputs
# =============================================================================

def all_zero(draw):
    """Every candidate ties on an all-zero input."""
    return [llr_job(draw, a, e, lst, np.zeros(n_of(a, e), dtype=np.int64))
            for a, e, lst in ((12, 32, 8), (19, 64, 4), (16, 240, 8), (200, 400, 8), (501, 1024, 2),
                              (40, 150, 1))]


def max_llr(draw):
    """+127 and -128 on every position, and random signs at full magnitude."""
    jobs = []
    for a, e, lst in ((501, 1024, 8), (12, 32, 8), (200, 400, 4), (19, 100, 8)):
        size = n_of(a, e)
        jobs.append(llr_job(draw, a, e, lst, np.full(size, 127)))
        jobs.append(llr_job(draw, a, e, lst, np.full(size, -128)))
        jobs.append(llr_job(draw, a, e, lst, np.where(draw.rng.integers(0, 2, size) == 1, 127, -128)))
    return jobs


def noise_only(draw):
    """Gaussian noise with no codeword, so the metric is large and the CRC
    mostly fails."""
    jobs = []
    for a, e, lst, spread in ((501, 1024, 8, 20.0), (19, 64, 8, 10.0), (200, 400, 4, 40.0), (12, 32, 1, 5.0)):
        size = n_of(a, e)
        llrs = np.clip(np.rint(draw.rng.normal(0.0, spread, size)), -128, 127).astype(np.int64)
        jobs.append(llr_job(draw, a, e, lst, llrs))
    return jobs


def crc_rank(draw):
    """The CRC passes only on a path of rank above 0, and no path passes."""
    jobs = [job_with(draw, lambda r: r.crc_pass and r.rank > 0, 12, 32, 8, snr=-3.0),
            job_with(draw, lambda r: r.crc_pass and r.rank > 0, 40, 200, 8, snr=working_snr(40, 200) - 2.0),
            job_with(draw, lambda r: not r.crc_pass, 501, 1024, 8, snr=working_snr(501, 1024) - 2.0),
            job_with(draw, lambda r: not r.crc_pass, 19, 64, 4, snr=-8.0)]
    jobs.insert(2, small_job(draw))
    return jobs


# =============================================================================
# Mixes
# =============================================================================

def mix(draw, count):
    """Random legal jobs of every size and list, noisy or noise-free."""
    jobs = []
    for _ in range(count):
        if draw.rng.random() < 0.2:
            a = int(draw.rng.integers(200, 1013))
        else:
            a = int(draw.rng.integers(12, 200))
        p = nr_polar.derive(a, 4 * a)
        e = int(draw.rng.integers(p.k + p.n_pc, min(p.k * 4, 1400) + 1))
        snr = None if draw.rng.random() < 0.2 else working_snr(a, e) + float(draw.rng.uniform(-1.5, 1.0))
        jobs.append(job(draw, a, e, snr=snr))
    return jobs


def mixed(draw):
    return mix(draw, 16)


def held_results(draw):
    """Different results queued behind a stalled output: a pass, a CRC
    failure, a reject, a pass at rank above 0, list sizes 1 to 8."""
    return [job(draw, 40, 200, 8),
            job_with(draw, lambda r: not r.crc_pass, 19, 64, 4, snr=-8.0),
            header_job(draw, 11, 64, 8),
            job_with(draw, lambda r: r.crc_pass and r.rank > 0, 12, 32, 8, snr=-3.0),
            job(draw, 100, 256, 1, snr=None),
            job(draw, 200, 400, 2),
            job(draw, 30, 120, 8),
            job(draw, 12, 32, 4)]


def alt_stall(draw):
    jobs = []
    for index in range(16):
        if index % 2 == 0:
            jobs.append(job(draw, 501, 1024, 8))
        else:
            jobs.append(job(draw, 12, 32, 1, snr=None))
    return jobs


# =============================================================================
# Throughput
# =============================================================================

def tput_a501(draw):
    return [job(draw, 501, 1024, 8) for _ in range(6)]


def tput_a19(draw):
    return [job(draw, 19, 64, 8) for _ in range(16)]


def tput_alt(draw):
    jobs = []
    for _ in range(5):
        jobs.append(job(draw, 501, 1024, 8))
        jobs.append(job(draw, 12, 32, 1))
    return jobs


def latency(draw):
    return [job(draw, 501, 1024, 8) for _ in range(2)]


def input_rate(draw):
    """Two noise-free jobs at every code length, for +LOAD_GROUP=2."""
    jobs = []
    for n in (32, 64, 128, 256, 512, 1024):
        a = max(12, n // 4 - 11)
        if n_of(a, n) != n:
            raise SystemExit("no code of N = %d" % n)
        jobs += [job(draw, a, n, 1, snr=None), job(draw, a, n, 2, snr=None)]
    return jobs


# =============================================================================
# Errors
# =============================================================================

def bad_headers(draw):
    """Every header error code, both length errors, several failures at
    once, and two early tlasts in a row followed by good jobs."""
    l_max = draw.l_max
    errors = [
        header_job(draw, 11, 64, 8),                     # 1
        header_job(draw, 1013, 2000, 8),                 # 1
        header_job(draw, 0xFFFF, 0, 8),                  # 1 before 2
        header_job(draw, 0x040C, 64, 8),                 # 1, low ten bits legal
        header_job(draw, 19, 27, 8),                     # 2, E = K + n_PC - 1
        header_job(draw, 20, 30, 8),                     # 2, E = K - 1
        header_job(draw, 12, 8193, 8),                   # 2
        header_job(draw, 12, 0x4020, 8),                 # 2, low fourteen bits legal
        header_job(draw, 12, 0xFFFF, 3),                 # 2 before 3
        header_job(draw, 12, 32, 3),                     # 3
        header_job(draw, 12, 32, 0),                     # 3
        header_job(draw, 12, 32, 16),                    # 3
        header_job(draw, 12, 32, 0x84),                  # 3, low bits legal
        header_job(draw, 12, 32, 0x81, reserved=1),      # 3 before 4
        header_job(draw, 12, 32, 1, reserved=1),         # 4, bit 56
        header_job(draw, 40, 200, 2, reserved=1 << 71),  # 4, bit 127
        job(draw, 40, 200, 2, extra=-1),                 # 5
        job(draw, 501, 1024, 8, extra=-40),              # 5
        job(draw, 19, 64, 4, extra=1),                   # 6
        job(draw, 200, 400, 1, extra=3),                 # 6
    ]
    if l_max < 8:
        errors.append(header_job(draw, 12, 32, 8))       # 3, above L_MAX
    header_alone = polar_vectors.header_only_job(draw.tag(), 100, 256, 4, l_max=l_max)   # 5, header alone
    errors.append(header_alone)

    order = draw.rng.permutation(len(errors))
    jobs = [small_job(draw)]
    for index in order:
        jobs.append(errors[int(index)])
        if draw.rng.random() < 0.4:
            jobs.append(small_job(draw))

    # two early tlasts in a row, then good jobs
    jobs += [job(draw, 30, 100, 4, extra=-2), job(draw, 12, 32, 8, extra=-1)]
    jobs += [small_job(draw), job(draw, 501, 1024, 8), small_job(draw)]
    codes = {j.result.err for j in jobs}
    missing = set(range(1, 7)) - codes
    if missing:
        raise SystemExit("bad_headers lacks error codes %s" % sorted(missing))
    return jobs


# =============================================================================
# Registers and resets
# =============================================================================

def axil_overlap(draw):
    """One job of each error code 1 to 6 after a decoded one, so that
    ERR_STATUS holds six bits for the write-one-to-clear cases."""
    return [small_job(draw),
            header_job(draw, 11, 64, 8),                  # 1
            header_job(draw, 20, 30, 8),                  # 2
            header_job(draw, 12, 32, 3),                  # 3
            header_job(draw, 12, 32, 1, reserved=1),      # 4
            job(draw, 40, 200, 2, extra=-1),              # 5
            job(draw, 19, 64, 4, extra=1)]                # 6


def regs_access(draw):
    """Two rejected jobs, a long decode for the register traffic, then a
    job that fails its CRC."""
    return [header_job(draw, 0x040C, 64, 8),
            job(draw, 40, 200, 2, extra=-2),
            job(draw, 1012, 8192, 8, snr=None),
            job_with(draw, lambda r: not r.crc_pass, 19, 64, 4, snr=-8.0),
            small_job(draw, snr=None)]


def reset_jobs(draw, count):
    """A long decode first, then jobs of several output beats."""
    jobs = [job(draw, 501, 1024, 8)]
    for index in range(count - 1):
        if index % 2 == 0:
            jobs.append(job(draw, 300, 600, draw.lst()))
        else:
            jobs.append(small_job(draw))
    return jobs


def hard_reset(draw):
    return reset_jobs(draw, 14)


def soft_reset_input(draw):
    return reset_jobs(draw, 8)


def soft_reset_output(draw):
    return reset_jobs(draw, 8)


def soft_reset_decode(draw):
    """A long decode, small jobs queued behind it, then ordinary jobs."""
    jobs = [job(draw, 501, 1024, 8)]
    jobs += [job(draw, 12, 32, 1, snr=None) for _ in range(3)]
    jobs += reset_jobs(draw, 5)
    return jobs


def soft_held_status(draw):
    """A rejected job among decoded ones, its status-only beat held."""
    return [small_job(draw), header_job(draw, 20, 30, 8)] + reset_jobs(draw, 6)


def soft_held_payload(draw):
    return [job(draw, 300, 600, 4)] + reset_jobs(draw, 6)


def soft_held_last(draw):
    return [job(draw, 300, 600, 8)] + reset_jobs(draw, 6)


# =============================================================================
# Accuracy blocks
# =============================================================================

ACCURACY_BLOCKS = 10


def accuracy40(draw):
    """The first blocks of each accuracy point, drawn as the study draws them."""
    import accuracy
    jobs = []
    for point, (a, e, lst, llrs) in enumerate(accuracy.blocks_for_rtl(ACCURACY_BLOCKS)):
        for block in range(ACCURACY_BLOCKS):
            jobs.append(polar_vectors.make_job((point << 8) | block, a, e, min(lst, draw.l_max),
                                               llrs=llrs[block], l_max=draw.l_max))
    return jobs


RECIPES = {
    "a501_e1024_l8": a501_e1024_l8,
    "a19_e64_l8": a19_e64_l8,
    "pc_noise_free": pc_noise_free,
    "rate_modes": rate_modes,
    "code_edges": code_edges,
    "pc_wm": pc_wm,
    "lists": lists,
    "all_zero": all_zero,
    "max_llr": max_llr,
    "noise_only": noise_only,
    "crc_rank": crc_rank,
    "mixed": mixed,
    "held_results": held_results,
    "alt_stall": alt_stall,
    "tput_a501": tput_a501,
    "tput_a19": tput_a19,
    "tput_alt": tput_alt,
    "latency": latency,
    "input_rate": input_rate,
    "bad_headers": bad_headers,
    "axil_overlap": axil_overlap,
    "regs_access": regs_access,
    "hard_reset": hard_reset,
    "soft_reset_input": soft_reset_input,
    "soft_reset_output": soft_reset_output,
    "soft_reset_decode": soft_reset_decode,
    "soft_held_status": soft_held_status,
    "soft_held_payload": soft_held_payload,
    "soft_held_last": soft_held_last,
    "accuracy40": accuracy40,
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
# packet with a payload beat sent and three or more to go), dN (cycles in
# which the job at the head of the output is decoding) and cN (cycles).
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
#   T  hold the output until every input beat is taken, and addr cycles more
#   E  offer only the first data input packets (FFFFFFFF no limit)
#   O  overlapping writes and reads on the register port, checked against
#      a model of CTRL and ERR_STATUS
# Data may name a value the testbench tallies: @config, @jobs_in,
# @jobs_out, @jobs_err, @jobs_aborted, @crc_fails and @err_status.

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
    "CRC_FAILS": 0x028,
}

RESET_VALUES = {
    "ID": 0x445A504C,
    "VERSION": 0x00000001,
    "CONFIG": "@config",
    "CTRL": 0,
    "STATUS": 0,
    "ERR_STATUS": 0,
    "JOBS_IN": 0,
    "JOBS_OUT": 0,
    "JOBS_ERR": 0,
    "JOBS_ABORTED": 0,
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
              write("pre", "CONFIG", 0), read("pre", "CONFIG", "@config"),
              write("pre", "STATUS", 0xFFFFFFFF), read("pre", "STATUS", 0)]

    # unmapped offsets answer SLVERR and read zero; low address bits ignored
    for addr in (0x02C, 0x030, 0x100, 0xFFC):
        lines += [write("pre", addr, 0xFFFFFFFF, resp=SLVERR), read("pre", addr, 0, resp=SLVERR)]
    lines += [read("pre", 0x003, RESET_VALUES["ID"]), read("pre", 0x00A, "@config"),
              read("pre", 0x02B, 0), read("pre", 0x02D, 0, resp=SLVERR)]

    # reserved CTRL bits and clear_counters read zero
    lines += [write("pre", "CTRL", 0xFFFFFFFC), read("pre", "CTRL", 0),
              write("pre", "CTRL", 0x2), read("pre", "CTRL", 0)]

    # while the third job decodes, with the input held after it
    lines += [command("pre", "E", data=3),
              command("d40", "A", mask=PHASE_DECODING),
              read("c0", "ID", RESET_VALUES["ID"]),
              read("c0", "VERSION", RESET_VALUES["VERSION"]),
              read("c0", "CONFIG", "@config"),
              read("c0", 0x040, 0, resp=SLVERR),
              write("c0", 0x040, 0x1, resp=SLVERR),
              read("c0", "STATUS", 0x1, mask=0xF),
              read("c0", "JOBS_IN", 3),
              read("c0", "JOBS_OUT", 2),
              read("c0", "JOBS_ERR", 2),
              read("c0", "JOBS_ABORTED", 0),
              read("c0", "CRC_FAILS", 0),
              read("c0", "ERR_STATUS", "@err_status"),
              read("c0", "ERR_STATUS", 0x22),
              write("c0", "ERR_STATUS", 0x00000002),
              read("c0", "ERR_STATUS", "@err_status"),
              read("c0", "ERR_STATUS", 0x20),
              write("c0", "ERR_STATUS", 0x00000020, strb=0x2),
              read("c0", "ERR_STATUS", 0x20),
              write("c0", "ERR_STATUS", 0xFFFFFFFF, strb=0x1),
              read("c0", "ERR_STATUS", 0),
              write("c0", "CTRL", 0x2),
              read("c0", "CTRL", 0),
              read("c0", "JOBS_IN", 0),
              read("c0", "JOBS_OUT", 0),
              read("c0", "JOBS_ERR", 0),
              command("c0", "A", mask=PHASE_DECODING),
              command("c0", "E", data=0xFFFFFFFF),
              read("s4", "CRC_FAILS", 1)]
    return lines


COMMANDS = {
    "alt_stall": lambda: [command("c1", "B", 3000)],
    "held_results": lambda: [command("c1", "T", 6000)],
    "axil_overlap": lambda: [command("post", "O", mask=0)],
    "regs_access": regs_access_commands,
}

COMMANDS_HEADER = "# trigger op addr data mask resp"


# =============================================================================
# Further top-level cases
# =============================================================================

# These recipes also use the triggers hN (N headers taken, then right after
# the header while its packet is open) and aN (N cycles after the latest
# cycle in which the decode of the newest accepted job can end, for a job
# entering a block with nothing else under construction or decode), the
# operations K (data 1 holds the output, 0 releases it) and Q (at least addr
# jobs inside the block), and the +RESET kind soft_flow, which writes the
# soft reset while a packet of sixteen beats or more flows at full rate.

def header_errors(draw, count):
    """Jobs rejected on their header, codes 1 to 4, some with the LLR beats
    of a legal code and some with two beats only."""
    shapes = [(11, 64, 8, 0), (1013, 2000, 8, 0), (20, 30, 8, 0), (12, 8193, 8, 0), (12, 32, 3, 0),
              (12, 32, 0x84, 0), (40, 200, 2, 1 << 71), (501, 1024, 8, 1), (200, 400, 16, 0), (0xFFFF, 0, 8, 0)]
    jobs = []
    for _ in range(count):
        a, e, lst, reserved = shapes[int(draw.rng.integers(len(shapes)))]
        jobs.append(header_job(draw, a, e, lst, reserved=reserved))
    if any(j.result.err not in (1, 2, 3, 4) for j in jobs):
        raise SystemExit("header_errors made a job without a header error")
    return jobs


# Jobs held inside the block once the output job queue is full of
# status-only jobs: eleven queue entries and four descriptor entries.
BACKLOG_INSIDE = 11 + 4


def status_backlog(draw):
    """Runs of status-only jobs behind a stalled output, the second behind a
    decoded job, each followed by good jobs."""
    jobs = header_errors(draw, 18)
    jobs += [small_job(draw), job(draw, 501, 1024, 8), small_job(draw), job(draw, 200, 400, 2)]
    jobs += [job(draw, 300, 600, 8)] + header_errors(draw, 14)
    jobs += [small_job(draw), job(draw, 40, 200, 4), small_job(draw)]
    return jobs


def status_backlog_commands():
    return [command("c1", "B", 2000),
            command("c0", "Q", BACKLOG_INSIDE),
            command("s22", "B", 2000),
            command("c0", "Q", BACKLOG_INSIDE)]


def long_payload_job(draw):
    """A decoded job of sixteen payload beats."""
    a = int(draw.rng.integers(961, 1013))
    e = int(draw.rng.choice([1024, 1100, 2000, 8192]))
    return job(draw, a, e)


def soft_open_packet(draw):
    jobs = []
    for _ in range(6):
        jobs += [long_payload_job(draw), small_job(draw), job(draw, 300, 600, draw.lst())]
    jobs += [small_job(draw) for _ in range(3)]
    return jobs


def reset_first_edges(draw):
    return reset_jobs(draw, 24)


def reset_mid_construct(draw):
    """Four jobs of N = 1,024 entering an idle block, each reset right after
    its header, with good jobs between them and after the last."""
    return [job(draw, 501, 1024, 8), small_job(draw), job(draw, 300, 600, 4),
            job(draw, 1012, 2000, 4), small_job(draw), job(draw, 200, 400, 2),
            job(draw, 200, 1000, 8), small_job(draw), job(draw, 40, 200, 1),
            job(draw, 400, 900, 2), small_job(draw), job(draw, 300, 600, 8), job(draw, 501, 1024, 1)]


def soft_reset_commands(trigger, phases):
    return [command(trigger, "S", data=1, mask=phases), command("c0", "D", 40, mask=0), command("c0", "S", data=0, mask=0)]


PHASE_INPUT = 0x1
RESET_LOW = 6


def reset_mid_construct_commands():
    # The budget is raised before each reset so that an input beat is offered
    # in the first cycle after it.
    lines = [command("pre", "E", data=1),
             command("h1", "E", data=3),
             command("c0", "H", RESET_LOW, mask=PHASE_INPUT),
             command("s2", "E", data=4)]
    lines += soft_reset_commands("h1", PHASE_INPUT)
    lines += [command("c0", "E", data=6),
              command("s4", "E", data=7),
              command("h1", "E", data=9),
              command("c0", "H", RESET_LOW, mask=PHASE_INPUT),
              command("s6", "E", data=10)]
    lines += soft_reset_commands("h1", PHASE_INPUT)
    lines += [command("c0", "E", data=0xFFFFFFFF)]
    return lines


# Cycles after the decode-end bound at which each traced-back job is reset.
# With N = 1,024 the bound lies at most about 220 cycles after the real end
# of the decode, so every offset stays below K = 512.
TRACEBACK_OFFSETS = (0, 60, 150, 240)


def reset_mid_traceback(draw):
    """A reference job, then four jobs of the same code reset in their
    traceback, the last two behind a job held on the output."""
    code = (501, 1024, 8)
    return [job(draw, *code), job(draw, *code), small_job(draw), job(draw, 300, 600, 4),
            job(draw, *code), small_job(draw),
            small_job(draw), job(draw, *code), small_job(draw), job(draw, 200, 400, 8),
            small_job(draw), job(draw, *code), small_job(draw), job(draw, 300, 600, 2), job(draw, 501, 1024, 1)]


def reset_mid_traceback_commands():
    first, second, third, fourth = ("a%d" % offset for offset in TRACEBACK_OFFSETS)
    lines = [command("pre", "E", data=1),
             command("s1", "E", data=2),
             command(first, "E", data=3),
             command("c0", "H", RESET_LOW, mask=0),
             command("c0", "E", data=4),
             command("s3", "E", data=5),
             command(second, "S", data=1, mask=0),
             command("c0", "D", 40, mask=0),
             command("c0", "E", data=6),
             command("c0", "S", data=0, mask=0)]

    # the output held on a small decoded job
    lines += [command("s4", "K", data=1),
              command("c0", "E", data=7),
              command("c1500", "E", data=8),
              command(third, "E", data=9),
              command("c0", "K", data=0),
              command("c0", "H", RESET_LOW, mask=0),
              command("c0", "E", data=10),
              command("s6", "K", data=1),
              command("c0", "E", data=11),
              command("c1500", "E", data=12),
              command(fourth, "S", data=1, mask=0),
              command("c0", "D", 40, mask=0),
              command("c0", "E", data=0xFFFFFFFF),
              command("c0", "S", data=0, mask=0)]
    return lines


def a1012_e8192(draw):
    """Repetition from 8,192 values to N = 1,024 and to N = 256, noisy."""
    jobs = [job(draw, 1012, 8192, 8, snr=working_snr(1012, 8192) + offset) for offset in (0.0, -0.5, 0.5, -1.0)]
    jobs += [job(draw, 12, 8192, lst, snr=working_snr(12, 8192) + offset)
             for lst, offset in ((8, 0.0), (8, -2.0), (4, -1.0), (2, 0.5), (1, 1.0))]
    if any(nr_polar.derive(j.a, j.e).mode != nr_polar.REPETITION for j in jobs) or jobs[0].n != 1024:
        raise SystemExit("a1012_e8192 codes are not repetition at N = 1,024")
    return jobs


def code_of(draw, size, mode, tries=4000):
    """A random legal (A, E) whose code length and rate-matching mode match."""
    for _ in range(tries):
        a = int(draw.rng.integers(12, min(1012, size - 8) + 1))
        if mode == nr_polar.REPETITION:
            e = int(draw.rng.integers(size, 2 * size + 1))
        else:
            e = int(draw.rng.integers(a + 6, size))
        if legal_code_of(a, e, size, mode):
            return a, e
    return None


def legal_code_of(a, e, size, mode):
    try:
        p = nr_polar.derive(a, e)
    except ValueError:
        return False
    return p.size == size and p.mode == mode and e >= p.k + p.n_pc


def list_sizes_mixed(draw):
    """Every code length with every rate-matching mode it allows, each list
    size at least three times, in random order and noise."""
    targets = []
    for size in (32, 64, 128, 256, 512, 1024):
        for mode in (nr_polar.REPETITION, nr_polar.PUNCTURING, nr_polar.SHORTENING):
            code = code_of(draw, size, mode)
            if code:
                targets.append(code)
    if {nr_polar.derive(a, e).size for a, e in targets} != {32, 64, 128, 256, 512, 1024} or \
            {nr_polar.derive(a, e).mode for a, e in targets} != {nr_polar.REPETITION, nr_polar.PUNCTURING,
                                                                  nr_polar.SHORTENING}:
        raise SystemExit("list_sizes_mixed lacks a length or a mode")
    sizes = [size for size in LISTS if size <= draw.l_max]
    lists = [sizes[index % len(sizes)] for index in range(len(targets))]
    while min(lists.count(size) for size in sizes) < 3:
        lists.append(sizes[len(lists) % len(sizes)])
        targets.append(targets[int(draw.rng.integers(len(targets)))])
    lists = [int(size) for size in draw.rng.permutation(lists)]
    order = draw.rng.permutation(len(targets))
    jobs = []
    for index in order:
        a, e = targets[int(index)]
        snr = None if draw.rng.random() < 0.15 else working_snr(a, e) + float(draw.rng.uniform(-1.5, 1.0))
        jobs.append(job(draw, a, e, lists[int(index)], snr=snr))
    return jobs


def two_early_tlasts(draw):
    """Two early tlasts in a row, once with the header alone first and once
    second, then long jobs, each followed by good jobs."""
    def header_alone(a, e, lst):
        return polar_vectors.header_only_job(draw.tag(), a, e, lst, l_max=draw.l_max)

    jobs = [small_job(draw),
            job(draw, 30, 100, 4, extra=-2), header_alone(100, 256, 4),
            small_job(draw), job(draw, 501, 1024, 8), job(draw, 300, 600, 2),
            header_alone(501, 1024, 8), job(draw, 200, 400, 2, extra=-10),
            job(draw, 12, 32, 8), job(draw, 300, 600, 8),
            job(draw, 19, 64, 4, extra=1),
            small_job(draw), job(draw, 501, 1024, 4),
            job(draw, 501, 1024, 8, extra=3),
            job(draw, 40, 200, 1), small_job(draw), job(draw, 300, 600, 4)]
    codes = [j.result.err for j in jobs]
    if codes.count(ERR_SHORT) != 4 or codes.count(ERR_LONG) != 2:
        raise SystemExit("two_early_tlasts framing gave codes %s" % codes)
    return jobs


RECIPES.update({
    "status_backlog": status_backlog,
    "soft_open_packet": soft_open_packet,
    "reset_first_edges": reset_first_edges,
    "reset_mid_construct": reset_mid_construct,
    "reset_mid_traceback": reset_mid_traceback,
    "a1012_e8192": a1012_e8192,
    "list_sizes_mixed": list_sizes_mixed,
    "two_early_tlasts": two_early_tlasts,
})

COMMANDS.update({
    "status_backlog": status_backlog_commands,
    "reset_mid_construct": reset_mid_construct_commands,
    "reset_mid_traceback": reset_mid_traceback_commands,
})


# =============================================================================
# Soft reset at job end
# =============================================================================

def soft_reset_job_end(draw):
    """Short noise-free jobs, one after another, for soft resets swept over
    the last cycles of a decode."""
    return [job(draw, 12, 32, 1, snr=None) for _ in range(40)]


def soft_reset_header_edge(draw):
    """More short jobs, so that a sweep of soft resets also lands on the edge
    at which a header is taken."""
    return [job(draw, 12, 32, 1, snr=None) for _ in range(130)]


def trace_wait(draw):
    """A decoded job behind six status-only jobs on a stalled output, so that
    its traceback ends while the send queue is full."""
    jobs = header_errors(draw, 6) + [job(draw, 501, 1024, 8)] + header_errors(draw, 2)
    jobs += [small_job(draw), job(draw, 200, 400, 4), small_job(draw)]
    return jobs


def trace_wait_commands():
    # the output is held through the decode and traceback of the decoded job
    return [command("c1", "K", data=1),
            command("c0", "D", 4000, mask=0),
            command("c0", "D", 4000, mask=0),
            command("c0", "K", data=0)]


RECIPES.update({
    "soft_reset_job_end": soft_reset_job_end,
    "soft_reset_header_edge": soft_reset_header_edge,
    "trace_wait": trace_wait,
})

COMMANDS.update({
    "trace_wait": trace_wait_commands,
})


# =============================================================================
# Power-up and soft resets under traffic
# =============================================================================

# These recipes also use the operations M (addr pairs of a decoded and a
# rejected job, offered a pair at a time, each cut by a soft reset written a
# swept number of cycles after the decoded job's first output beat) and I
# (addr soft resets at swept times under full traffic, checked at every fall
# of the datapath reset).

HANDOVER_PAIRS = 64
ISOLATION_RESETS = 24
ISOLATION_JOBS = 120

# header errors 1 to 4 on a header-only job
REJECTED_HEADERS = ((11, 64, 8, 0), (20, 30, 8, 0), (12, 32, 3, 0), (12, 32, 1, 1))


def power_up(draw):
    """One short job after the power-up reset."""
    return [small_job(draw, snr=None)]


def soft_status_handover(draw):
    """A short decoded job, then a job rejected on its header, in pairs."""
    jobs = []
    for pair in range(HANDOVER_PAIRS):
        a, e, lst, reserved = REJECTED_HEADERS[pair % len(REJECTED_HEADERS)]
        jobs.append(small_job(draw))
        jobs.append(polar_vectors.header_only_job(draw.tag(), a, e, lst, reserved, l_max=draw.l_max))
    if any(j.result.err not in (1, 2, 3, 4) for j in jobs[1::2]):
        raise SystemExit("soft_status_handover made a rejected job without a header error")
    return jobs


def soft_status_handover_commands():
    return [command("pre", "E", data=2), command("c1", "M", HANDOVER_PAIRS)]


def soft_isolation(draw):
    """Short jobs of one to four payload beats and some rejected ones, more
    than the sweep drops, so that both streams stay busy to the end."""
    jobs = []
    while len(jobs) < ISOLATION_JOBS:
        roll = draw.rng.random()
        if roll < 0.1:
            jobs += header_errors(draw, 1)
        elif roll < 0.3:
            a = int(draw.rng.integers(65, 201))
            jobs.append(job(draw, a, a + int(draw.rng.integers(20, 100))))
        else:
            jobs.append(small_job(draw))
    return jobs


def soft_isolation_commands():
    return [command("c1", "I", ISOLATION_RESETS)]


RECIPES.update({
    "power_up": power_up,
    "soft_status_handover": soft_status_handover,
    "soft_isolation": soft_isolation,
})

COMMANDS.update({
    "soft_status_handover": soft_status_handover_commands,
    "soft_isolation": soft_isolation_commands,
})


# =============================================================================
# Gate-level simulation
# =============================================================================

def gls_mix(draw):
    """Both CRCs, every rate-matching mode, N from 32 to 1,024 and lists of
    one to four, for the gate-level run of the L_MAX = 4 build."""
    if draw.l_max != 4:
        raise SystemExit("gls_mix is drawn for L_MAX = 4, not %d" % draw.l_max)
    jobs = [job(draw, 19, 64, 4),                                            # CRC6 and PC bits, E = N
            job(draw, 501, 1024, 2),                                         # N = 1,024 behind a short job
            job(draw, 12, 31, 1),                                            # N = 32, shortening
            job(draw, 16, 240, 4, snr=None),                                 # n_PC^wm = 1, puncturing
            header_job(draw, 12, 32, 8),                                     # list above L_MAX
            job_with(draw, lambda r: not r.crc_pass, 19, 64, 2, snr=-8.0),   # CRC failure
            job(draw, 40, 700, 4),                                           # repetition, E > N
            job(draw, 30, 100, 1),                                           # CRC11, puncturing
            job_with(draw, lambda r: r.crc_pass and r.rank > 0, 12, 32, 4, snr=-3.0),
            job(draw, 200, 400, 2),                                          # N = 512, shortening
            job(draw, 40, 200, 2, extra=-1),                                 # tlast a beat early
            job_with(draw, lambda r: not r.crc_pass, 100, 256, 4,
                     snr=working_snr(100, 256) - 3.0),                       # CRC11 failure
            job(draw, 19, 64, 4, extra=1),                                   # no tlast on the last beat
            job(draw, 1012, 1023, 4, snr=8.0),                               # largest A, 17 beats out
            small_job(draw), small_job(draw), small_job(draw)]
    codes = [nr_polar.derive(j.a, j.e) for j in jobs if j.result.err == 0]
    if {p.mode for p in codes} != {nr_polar.REPETITION, nr_polar.PUNCTURING, nr_polar.SHORTENING} or \
            {p.size for p in codes} != {32, 64, 128, 256, 512, 1024} or \
            {j.lst for j in jobs if j.result.err == 0} != {1, 2, 4}:
        raise SystemExit("gls_mix lacks a mode, a code length or a list size")
    return jobs


def gls_mix_commands():
    # reset values first, then reads while a job decodes
    lines = [read("pre", name, value) for name, value in RESET_VALUES.items()]
    lines += [write("pre", "CTRL", 0xFFFFFFFC), read("pre", "CTRL", 0),
              write("pre", 0x02C, 0xFFFFFFFF, resp=SLVERR), read("pre", 0x02C, 0, resp=SLVERR),
              command("d200", "A", mask=PHASE_DECODING),
              read("c0", "ID", RESET_VALUES["ID"]),
              read("c0", "CONFIG", "@config"),
              read("c0", "STATUS", 0x1, mask=0x3),
              read("c0", 0x100, 0, resp=SLVERR)]

    # the error bits of the rejected jobs cleared, and the counters
    lines += [read("post", "ERR_STATUS", 0x68),
              write("post", "ERR_STATUS", 0xFFFFFFFF),
              read("post", "ERR_STATUS", 0),
              write("post", "CTRL", 0x2),
              read("post", "JOBS_IN", 0),
              read("post", "JOBS_OUT", 0),
              read("post", "JOBS_ERR", 0),
              read("post", "CRC_FAILS", 0)]
    return lines


RECIPES["gls_mix"] = gls_mix
COMMANDS["gls_mix"] = gls_mix_commands


# =============================================================================
# Command line
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Write the vectors and commands of a polar test recipe.")
    parser.add_argument("--recipe", required=True, choices=list(RECIPES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--l-max", "--nw", dest="l_max", type=int, default=polar_model.L_MAX,
                        help="L_MAX of the build under test")
    args = parser.parse_args()

    draw = Draw(np.random.default_rng(args.seed), args.l_max)
    jobs = RECIPES[args.recipe](draw)
    polar_vectors.write_vectors(jobs, args.out)
    with open(os.path.join(args.out, "commands.txt"), "w") as handle:
        handle.write(COMMANDS_HEADER + "\n")
        for line in COMMANDS.get(args.recipe, lambda: [])():
            handle.write(line + "\n")

    results = [j.result for j in jobs]
    print("%s: %d jobs, %d rejected, %d CRC failures, ranks %s, %d input beats, %d output beats, written to %s"
          % (args.recipe, len(jobs), sum(r.err != 0 for r in results),
             sum(r.err == 0 and not r.crc_pass for r in results), sorted({r.rank for r in results}),
             sum(len(j.inputs) for j in jobs), sum(len(j.expected) for j in jobs), args.out))


if __name__ == "__main__":
    main()

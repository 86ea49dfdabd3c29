#!/usr/bin/env python3
# =============================================================================
# ldpc_vectors.py : LDPC stream vectors and expected results
# =============================================================================

import argparse
import os
import sys
from dataclasses import dataclass, field

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import numpy as np

import ldpc_model
import nr_ldpc
from ldpc_model import Header

NOISELESS_LLR = 16
LLR_LIMIT     = 66 * ldpc_model.Z_MAX


# =============================================================================
# Jobs
# =============================================================================

@dataclass
class Job:
    """One job: its header, input beats, model result and output beats.

    inputs holds (tdata, tlast) and expected holds (tdata, tuser, tlast), both
    with tdata as a Python int. info is the K' bits that were encoded, or None
    when the job was built from given LLRs or has a bad header.
    """
    header:   Header
    inputs:   list
    result:   ldpc_model.Result
    expected: list
    info:     np.ndarray = field(default=None, repr=False)


def random_info(header, rng):
    """K' information bits, the last ones a CRC when the header selects one."""
    if header.crc_sel:
        kind = ldpc_model.CRC_KINDS[header.crc_sel]
        length = nr_ldpc.CRC_POLYS[kind][0]
        return nr_ldpc.crc_attach(rng.integers(0, 2, header.k_prime - length), kind)
    return rng.integers(0, 2, header.k_prime).astype(np.uint8)


def channel(codeword, header, rng, ebn0_db=None):
    """Received LLR bytes of codeword bits 2Z onwards.

    Without ebn0_db the LLRs are noiseless at +-NOISELESS_LLR. Otherwise
    BPSK over AWGN at that Eb/N0, with the code rate taken as K' / N_L. The
    filler LLRs are replaced by random bytes, because the decoder must ignore
    them.
    """
    sent = np.asarray(codeword, dtype=np.int64)[2 * header.z:(header.kb + header.m) * header.z]
    if ebn0_db is None:
        llrs = np.where(sent == 1, -NOISELESS_LLR, NOISELESS_LLR).astype(np.int16)
    else:
        sigma = nr_ldpc.sigma_from_ebn0(ebn0_db, header.k_prime / header.n_llr)
        llrs = nr_ldpc.quantize_llrs(nr_ldpc.channel_llrs(nr_ldpc.bpsk_awgn(sent, sigma, rng), sigma))
    fillers = slice(header.k_prime - 2 * header.z, header.k - 2 * header.z)
    llrs[fillers] = rng.integers(-128, 128, header.f)
    return llrs


def make_job(seed=0, ebn0_db=None, codeword=None, llrs=None, length_error=0, z_max=ldpc_model.Z_MAX,
             header=None, **fields):
    """Build one job and its expected output.

    The header is given as a Header or as keyword fields of Header (tag, z,
    f, m, max_iter, alpha, beta, bg, stop, crc_sel, reserved); fields not
    given take the Header defaults. The LLRs come, in order of preference,
    from llrs (N_L signed bytes), from codeword (at least (kb + m) Z bits) or
    from random information bits drawn with seed; the last two go through
    channel() at ebn0_db. length_error makes tlast early (below zero) or late
    (above zero) by that many beats. A header that fails a check of its own
    gets the zero LLRs its fields ask for, or one beat of them when
    that count is zero or beyond any legal job.
    """
    rng = np.random.default_rng(seed)
    header = header if header is not None else Header(**fields)
    info = None

    if ldpc_model.header_error(header, z_max):
        if llrs is None:
            count = header.n_llr if 0 < header.n_llr <= LLR_LIMIT else ldpc_model.LLRS_BEAT
            llrs = np.zeros(count, dtype=np.int16)
    elif llrs is None:
        if codeword is None:
            info = random_info(header, rng)
            block = np.concatenate([info, np.zeros(header.f, dtype=np.uint8)])
            codeword = nr_ldpc.encode(header.bg, header.z, block, header.m)
        llrs = channel(codeword, header, rng, ebn0_db)

    inputs = ldpc_model.input_beats(header, llrs, length_error)
    results = ldpc_model.run_stream(inputs, z_max)
    if len(results) != 1:
        raise ValueError('job framing gave %d results' % len(results))
    return Job(header, inputs, results[0], results[0].beats(), info)


# =============================================================================
# Files
# =============================================================================

def write_vectors(jobs, folder):
    """Write inputs.txt, expected.txt and jobs.txt for a list of jobs.

    inputs.txt has one line per input beat, "<tdata, 32 hex digits> <tlast>".
    expected.txt has one line per output beat, "<tdata, 16 hex digits>
    <tuser> <tlast>". jobs.txt has one line per job, "<tag, 4 hex digits>
    <iterations> <converged> <crc_checked> <crc_pass> <err>" in decimal
    after the tag. Jobs appear in input order.
    """
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, 'inputs.txt'), 'w') as handle:
        for job in jobs:
            for data, last in job.inputs:
                handle.write('%032x %d\n' % (data, last))
    with open(os.path.join(folder, 'expected.txt'), 'w') as handle:
        for job in jobs:
            for data, user, last in job.expected:
                handle.write('%016x %d %d\n' % (data, user, last))
    with open(os.path.join(folder, 'jobs.txt'), 'w') as handle:
        for job in jobs:
            r = job.result
            handle.write('%04x %d %d %d %d %d\n' % (r.header.tag, r.iterations, int(r.converged),
                                                    int(r.crc_checked), int(r.crc_pass), r.err))


def read_expected(folder):
    """Expected output beats of a folder as (tdata, tuser, tlast)."""
    with open(os.path.join(folder, 'expected.txt')) as handle:
        return [(int(d, 16), int(u), int(l)) for d, u, l in (line.split() for line in handle)]


# =============================================================================
# Smoke set
# =============================================================================

def smoke(seed=1, z_max=ldpc_model.Z_MAX):
    """A short mix: both graphs, fillers, CRCs, early stop, errors."""
    rng = np.random.default_rng(seed)
    draw = lambda: int(rng.integers(1 << 30))
    jobs = [
        make_job(draw(), 3.0, tag=0x100, z=min(384, z_max), m=46, bg=1, max_iter=8, stop=1, crc_sel=1),
        make_job(draw(), 2.0, tag=0x101, z=52, m=12, bg=2, f=40, max_iter=6, crc_sel=3),
        make_job(draw(), None, tag=0x102, z=13, m=4, bg=1, f=7, max_iter=2, stop=1, crc_sel=2, beta=2),
        make_job(draw(), 1.0, tag=0x103, z=2, m=42, bg=2, max_iter=31, alpha=16, stop=1),
    ]
    legal = Header(tag=0x104, z=16, m=5, bg=1, max_iter=4)
    jobs.append(make_job(draw(), header=ldpc_model.bad_header(legal, ldpc_model.ERR_ALPHA, rng)))
    jobs.append(make_job(draw(), 4.0, length_error=-1, tag=0x105, z=16, m=5, bg=1, max_iter=4))
    jobs.append(make_job(draw(), 4.0, length_error=2, tag=0x106, z=16, m=5, bg=2, max_iter=4))
    return jobs


def main():
    parser = argparse.ArgumentParser(description='Write LDPC stream vectors.')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    parser.add_argument('--z-max', type=int, default=ldpc_model.Z_MAX)
    args = parser.parse_args()

    jobs = smoke(args.seed, args.z_max)
    write_vectors(jobs, args.out)
    rejected = sum(job.result.err != 0 for job in jobs)
    print('smoke: %d jobs (%d rejected) written to %s' % (len(jobs), rejected, args.out))


if __name__ == '__main__':
    main()

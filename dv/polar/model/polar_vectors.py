#!/usr/bin/env python3
# =============================================================================
# polar_vectors.py : polar stream vectors and expected results
# =============================================================================

import os
import sys
from dataclasses import dataclass, field

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import numpy as np  # noqa: E402

import nr_polar  # noqa: E402
import polar_model  # noqa: E402

# stream LLR = round(NOISE_SCALE x 2 y / sigma^2), saturated to a byte
NOISE_SCALE = 3.0

# LLR beats after a header that fails its own checks, when its A and E give
# no code length
BAD_HEADER_BEATS = 2


# =============================================================================
# Jobs
# =============================================================================

@dataclass
class Job:
    """One job: its header fields, input beats, model result and output beats.

    inputs holds (tdata, tlast) and expected holds (tdata, tuser, tlast), with
    tdata as a Python int. payload is the A bits that were encoded, or None
    when the job was built from given LLRs or has a bad header.
    """
    tag:      int
    a:        int
    e:        int
    lst:      int
    reserved: int
    inputs:   list
    result:   polar_model.Result
    expected: list
    payload:  np.ndarray = field(default=None, repr=False)

    @property
    def n(self):
        return nr_polar.derive(self.a, self.e).size


def legal_code(a, e):
    try:
        nr_polar.derive(a, e)
    except ValueError:
        return False
    return True


def make_job(tag, a, e, lst, seed=0, snr_db=None, payload=None, llrs=None, reserved=0, extra=0,
             l_max=polar_model.L_MAX, magnitude=polar_model.NOISELESS_LLR, scale=NOISE_SCALE):
    """Build one job and its expected output from the model.

    The LLRs come, in order of preference, from llrs (N signed bytes), or from
    an encoded payload (random with seed when not given): noise-free at
    +-magnitude when snr_db is None, else BPSK over AWGN at Es/N0 snr_db.
    extra makes tlast early (below zero) or late (above zero) by that many
    beats. A header that fails its own checks gets random LLRs of its code
    length when A and E give one, else BAD_HEADER_BEATS beats of them.
    """
    rng = np.random.default_rng(seed)
    header_err = polar_model.header_error(a, e, lst, reserved, l_max)
    if llrs is None:
        if header_err != polar_model.ERR_NONE:
            count = nr_polar.derive(a, e).size if legal_code(a, e) else BAD_HEADER_BEATS * polar_model.LLRS_BEAT
            llrs = rng.integers(-128, 128, count)
        else:
            if payload is None:
                payload = rng.integers(0, 2, a).astype(np.uint8)
            if snr_db is None:
                llrs = polar_model.clean_llr_bytes(a, e, payload, magnitude)
            else:
                llrs = polar_model.noisy_llr_bytes(a, e, payload, snr_db, rng, scale)
    llrs = np.asarray(llrs, dtype=np.int64)

    inputs = polar_model.input_beats(tag, a, e, lst, reserved, llrs, extra)
    results = polar_model.run_stream(inputs, l_max)
    if len(results) != 1:
        raise ValueError('job framing gave %d results' % len(results))
    return Job(tag, a, e, lst, reserved, inputs, results[0], list(results[0].beats), payload)


def header_only_job(tag, a, e, lst, reserved=0, l_max=polar_model.L_MAX):
    """A job of one beat, the header with tlast."""
    inputs = [(polar_model.header_word(tag, a, e, lst, reserved), 1)]
    results = polar_model.run_stream(inputs, l_max)
    return Job(tag, a, e, lst, reserved, inputs, results[0], list(results[0].beats))


# =============================================================================
# Files
# =============================================================================

def write_vectors(jobs, folder):
    """Write inputs.txt, expected.txt and jobs.txt for a list of jobs.

    inputs.txt has one line per input beat, "<tdata, 32 hex digits> <tlast>".
    expected.txt has one line per output beat, "<tdata, 16 hex digits>
    <tuser> <tlast>". jobs.txt has one line per job, "<tag, 4 hex digits> <A>
    <E> <list> <err> <crc_pass> <rank> <metric> <decode cycles>" in decimal
    after the tag. Jobs appear in input order.
    """
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, 'inputs.txt'), 'w') as handle:
        handle.write('# tdata tlast\n')
        for job in jobs:
            for data, last in job.inputs:
                handle.write('%032x %d\n' % (data, last))
    with open(os.path.join(folder, 'expected.txt'), 'w') as handle:
        handle.write('# tdata tuser tlast\n')
        for job in jobs:
            for data, user, last in job.expected:
                handle.write('%016x %d %d\n' % (data, user, last))
    with open(os.path.join(folder, 'jobs.txt'), 'w') as handle:
        handle.write('# tag A E list err crc_pass rank metric decode_cycles\n')
        for job in jobs:
            r = job.result
            handle.write('%04x %d %d %d %d %d %d %d %d\n'
                         % (r.tag, job.a & 0xFFFF, job.e & 0xFFFF, job.lst & 0xFF, r.err, int(r.crc_pass),
                            r.rank, r.metric, r.decode_cycles))

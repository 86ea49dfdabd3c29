# =============================================================================
# test_ldpc_model.py : checks of the LDPC reference model
# =============================================================================

import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np
import pytest

import ldpc_float
import ldpc_model
import ldpc_vectors
import nr_ldpc
from ldpc_model import Header

SET_SIZES = {i: [z for z in nr_ldpc.LIFTING_SIZES if nr_ldpc.set_index(z) == i] for i in range(8)}


def dense_check_matrix(bg, z, m):
    """Lifted parity-check matrix built straight from the data file."""
    table = nr_ldpc.read_table()[bg]
    kb = nr_ldpc.GRAPH_SHAPE[bg][2]
    h = np.zeros((m * z, (kb + m) * z), dtype=np.uint8)
    for _, row, col, *values in table:
        if row < m and col < kb + m:
            shift = values[nr_ldpc.set_index(z)] % z
            for i in range(z):
                h[row * z + i, col * z + (i + shift) % z] = 1
    return h


def reference_decode(ch, bg, z, m, max_iter, alpha, beta, stop):
    """Scalar layered min-sum with the stop test, one check and edge at a time.

    Returns the APP values, the iterations run, whether the last iteration
    passed, and how many iterations had every check satisfied on reading
    but a hard decision flipped by the update.
    """
    graph = nr_ldpc.base_graph(bg)
    shifts = graph.shifts(z)
    rows = [[(int(e), int(graph.col[e]), int(shifts[e])) for e in graph.row_entries(r)] for r in range(m)]
    sat = lambda value, limit: min(max(value, -limit), limit)
    scale = lambda magnitude: min(max((alpha * magnitude + 8) // 16 - beta, 0), 31)
    app = [int(value) for value in ch]
    c2v = {}
    flip_only = 0

    for iteration in range(1, max_iter + 1):
        parity_ok = flip_free = True
        for row in rows:
            for i in range(z):
                bits = [c * z + (i + p) % z for _, c, p in row]
                read = [app[j] for j in bits]
                v2c = [sat(app[j] - c2v.get((e, i), 0), 127) for (e, _, _), j in zip(row, bits)]
                magnitudes = [abs(v) for v in v2c]
                first = magnitudes.index(min(magnitudes))
                min2 = min(magnitudes[:first] + magnitudes[first + 1:])
                total = sum(v < 0 for v in v2c) % 2
                for n, ((e, _, _), j) in enumerate(zip(row, bits)):
                    magnitude = scale(min2 if n == first else magnitudes[first])
                    value = -magnitude if total ^ (v2c[n] < 0) else magnitude
                    c2v[(e, i)] = value
                    app[j] = sat(v2c[n] + value, 127)
                parity_ok &= sum(v < 0 for v in read) % 2 == 0
                flip_free &= all((r < 0) == (app[j] < 0) for r, j in zip(read, bits))
        flip_only += parity_ok and not flip_free
        passed = parity_ok and flip_free
        if stop and passed:
            break
    return app, iteration, passed, flip_only


# =============================================================================
# Tables and encoder
# =============================================================================

def test_tables():
    assert nr_ldpc.check_tables() == []
    assert len(nr_ldpc.LIFTING_SIZES) == 51


@pytest.mark.parametrize('bg', [1, 2])
@pytest.mark.parametrize('index', range(8))
def test_encoder_every_set(bg, index):
    rng = np.random.default_rng(10 * bg + index)
    graph = nr_ldpc.base_graph(bg)
    z = SET_SIZES[index][rng.integers(len(SET_SIZES[index]))]
    info = rng.integers(0, 2, (3, graph.kb * z))
    codeword = nr_ldpc.encode(bg, z, info)
    assert np.array_equal(codeword[:, :graph.kb * z], info)
    assert not nr_ldpc.syndrome(bg, z, graph.rows, codeword).any()


@pytest.mark.parametrize('bg, z, m', [(1, 2, 46), (1, 13, 4), (2, 7, 42), (2, 15, 9)])
def test_encoder_dense_matrix(bg, z, m):
    rng = np.random.default_rng(z)
    kb = nr_ldpc.GRAPH_SHAPE[bg][2]
    info = rng.integers(0, 2, (4, kb * z))
    info[:, -3:] = 0
    codeword = nr_ldpc.encode(bg, z, info, m)
    assert codeword.shape == (4, (kb + m) * z)
    assert not (dense_check_matrix(bg, z, m) @ codeword.T % 2).any()


# =============================================================================
# CRC
# =============================================================================

CHECK_MESSAGE = np.unpackbits(np.frombuffer(b'123456789', dtype=np.uint8))


@pytest.mark.parametrize('kind, expected', [('crc24a', 0xCDE703), ('crc24b', 0x23EF52), ('crc16', 0x31C3)])
def test_crc_known_answers(kind, expected):
    length, poly = nr_ldpc.CRC_POLYS[kind]
    padded = np.concatenate([CHECK_MESSAGE, np.zeros(length, dtype=np.uint8)])
    assert nr_ldpc.crc_remainder(padded, kind) == expected

    generator = ((((1 << length) | poly) >> np.arange(length, -1, -1)) & 1).astype(np.uint8)
    assert nr_ldpc.crc_remainder(generator, kind) == 0
    assert nr_ldpc.crc_remainder(np.r_[1, np.zeros(length, dtype=np.uint8)], kind) == poly

    attached = nr_ldpc.crc_attach(CHECK_MESSAGE, kind)
    assert nr_ldpc.crc_remainder(attached, kind) == 0
    attached[5] ^= 1
    assert nr_ldpc.crc_remainder(attached, kind) != 0


# =============================================================================
# Header checks
# =============================================================================

LEGAL = Header(tag=0x1234, z=16, f=0, m=10, max_iter=5, alpha=12, beta=0, bg=1, stop=1, crc_sel=1)


def test_header_pack():
    h = Header(tag=0xBEEF, z=384, f=300, m=46, max_iter=31, alpha=16, beta=15, bg=2, stop=1, crc_sel=3)
    word = h.pack()
    assert word == (0xBEEF | 384 << 16 | 300 << 32 | 46 << 48 | 31 << 56 | 16 << 64 | 15 << 72
                    | 1 << 80 | 1 << 81 | 3 << 82)
    assert Header.unpack(word) == h
    assert ldpc_model.header_error(LEGAL) == ldpc_model.ERR_NONE


@pytest.mark.parametrize('code', range(1, 9))
def test_header_each_rule(code):
    rng = np.random.default_rng(code)
    legal = Header(**{**LEGAL.__dict__, 'z': 6}) if code == ldpc_model.ERR_CRC else LEGAL
    for _ in range(8):
        assert ldpc_model.header_error(ldpc_model.bad_header(legal, code, rng)) == code


@pytest.mark.parametrize('changes, code', [
    (dict(z=0x0102), 1),
    (dict(z=0), 1),
    (dict(z=104), 1),
    (dict(z=96), 0),
    (dict(m=3), 2),
    (dict(m=47), 2),
    (dict(m=46), 0),
    (dict(bg=2, m=43), 2),
    (dict(bg=2, m=42, f=8 * 16 - 1), 0),
    (dict(bg=2, m=42, f=8 * 16), 3),
    (dict(f=20 * 16), 3),
    (dict(f=0x8000, z=17), 1),
    (dict(f=0x8000, m=2), 2),
    (dict(max_iter=0), 4),
    (dict(max_iter=0x20), 4),
    (dict(alpha=0), 5),
    (dict(alpha=17), 5),
    (dict(beta=16), 6),
    (dict(reserved=1), 8),
    (dict(reserved=1 << 43), 8),
    (dict(max_iter=0, alpha=0, beta=16, reserved=4), 4),
    (dict(alpha=0, reserved=4), 5),
    (dict(m=50, max_iter=0, z=19), 1),
    (dict(z=2, f=20, crc_sel=1, reserved=8), 7),
])
def test_header_codes(changes, code):
    h = Header(**{**LEGAL.__dict__, **changes})
    assert ldpc_model.header_error(h, z_max=96) == code


@pytest.mark.parametrize('crc_sel, length', [(1, 24), (2, 24), (3, 16)])
def test_header_crc_length(crc_sel, length):
    h = Header(tag=1, z=7, m=4, bg=1, max_iter=1, crc_sel=crc_sel)
    assert ldpc_model.header_error(Header(**{**h.__dict__, 'f': h.k - length})) == ldpc_model.ERR_CRC
    assert ldpc_model.header_error(Header(**{**h.__dict__, 'f': h.k - length - 1})) == ldpc_model.ERR_NONE
    assert ldpc_model.header_error(Header(**{**h.__dict__, 'f': h.k - length, 'crc_sel': 0})) == 0


def test_header_reserved_every_bit():
    for bit in range(44):
        h = Header(**{**LEGAL.__dict__, 'reserved': 1 << bit})
        assert ldpc_model.header_error(h) == ldpc_model.ERR_RESERVED
        assert Header.unpack(h.pack()).reserved == 1 << bit


# =============================================================================
# Framing and beats
# =============================================================================

def test_input_beat_layout():
    h = Header(tag=7, z=2, m=4, bg=2, max_iter=1)
    llrs = np.arange(h.n_llr) - 10
    beats = ldpc_model.input_beats(h, llrs)
    assert len(beats) == h.beats == 1 + 2
    assert beats[0] == (h.pack(), 0) and beats[-1][1] == 1
    for n, value in enumerate(llrs):
        byte = (beats[1 + n // 16][0] >> 8 * (n % 16)) & 0xFF
        assert byte == value & 0xFF
    assert beats[-1][0] >> 8 * (h.n_llr % 16) == 0


def test_length_errors():
    good = ldpc_vectors.make_job(1, None, tag=1, z=4, m=4, bg=1, max_iter=2)
    short = ldpc_vectors.make_job(2, None, length_error=-1, tag=2, z=4, m=4, bg=1, max_iter=2)
    long = ldpc_vectors.make_job(3, None, length_error=3, tag=3, z=4, m=4, bg=1, max_iter=2)
    header_only = ldpc_model.input_beats(Header(tag=4, z=4, m=4, bg=1, max_iter=2), [])
    bad = ldpc_model.input_beats(Header(tag=5, z=4, m=4, bg=1, max_iter=0), [0] * 40)
    stream = long.inputs + short.inputs + header_only + bad + good.inputs
    results = ldpc_model.run_stream(stream)
    assert [r.err for r in results] == [10, 9, 9, 4, 0]
    assert [r.header.tag for r in results] == [3, 2, 4, 5, 1]
    assert ldpc_model.output_beats(results)[-len(good.expected):] == good.expected


def test_rejected_status_beat():
    h = Header(tag=0xA5A5, z=0x0102, f=0x0304, m=4, bg=1, max_iter=3)
    result = ldpc_model.run_stream(ldpc_model.input_beats(h, [1] * 32))[0]
    beats = result.beats()
    assert beats == [(0xA5A5 | 1 << 24 | 0x0102 << 32 | 0x0304 << 48, 1, 1)]


def test_output_beat_layout():
    h = Header(tag=9, z=10, f=30, m=4, bg=2, max_iter=3, crc_sel=3)
    job = ldpc_vectors.make_job(4, None, header=h)
    beats = job.expected
    assert len(beats) == -(-h.k_prime // 64) + 1
    bits = [(beats[m // 64][0] >> (m % 64)) & 1 for m in range(h.k_prime)]
    assert np.array_equal(bits, job.info)
    assert beats[-2][0] >> (h.k_prime % 64) == 0
    assert all(user == last == 0 for _, user, last in beats[:-1])
    status = beats[-1][0]
    assert beats[-1][1:] == (1, 1)
    assert status & 0xFFFF == 9 and (status >> 16) & 0x1F == job.result.iterations
    assert (status >> 21) & 3 == 3 and (status >> 23) & 0x1F == 0
    assert status >> 32 == 10 | 30 << 16


def test_vector_files(tmp_path):
    jobs = ldpc_vectors.smoke(3)
    ldpc_vectors.write_vectors(jobs, tmp_path)
    inputs = (tmp_path / 'inputs.txt').read_text().split('\n')[:-1]
    assert len(inputs) == sum(len(job.inputs) for job in jobs)
    assert all(len(line.split()[0]) == 32 for line in inputs)
    assert ldpc_vectors.read_expected(tmp_path) == [b for job in jobs for b in job.expected]
    lines = (tmp_path / 'jobs.txt').read_text().split('\n')[:-1]
    assert [int(line.split()[0], 16) for line in lines] == [job.header.tag for job in jobs]
    assert [int(line.split()[-1]) for line in lines] == [job.result.err for job in jobs]


# =============================================================================
# Check-node arithmetic
# =============================================================================

@pytest.mark.parametrize('v2c, alpha, beta, expected', [
    ([-7, 2, 9, 20], 12, 0, [2, -5, -2, -2]),
    ([5, -3, 3, 10], 12, 1, [-1, 1, -1, -1]),
    ([127, -127, 126], 16, 0, [-31, 31, -31]),
    ([0, 4, -6], 12, 3, [0, 0, 0]),
    ([1, 1, 1], 8, 0, [1, 1, 1]),
    ([-40, 30], 5, 15, [0, 0]),
])
def test_check_node(v2c, alpha, beta, expected):
    v2c = np.array(v2c, dtype=np.int16)[:, None, None]
    _, c2v = ldpc_model.min_sum_layer(v2c, np.zeros_like(v2c), alpha, beta, ldpc_model.WIDTHS)
    assert c2v[:, 0, 0].tolist() == expected


def test_saturation():
    app = np.array([120, -120, 127], dtype=np.int16)[:, None, None]
    c2v_old = np.array([-31, 31, -20], dtype=np.int16)[:, None, None]
    v2c, c2v = ldpc_model.min_sum_layer(app, c2v_old, 16, 0, ldpc_model.WIDTHS)
    assert v2c[:, 0, 0].tolist() == [127, -127, 127]
    assert c2v[:, 0, 0].tolist() == [-31, 31, -31]


# =============================================================================
# Decoding
# =============================================================================

@pytest.mark.parametrize('fields', [
    dict(z=384, m=46, bg=1, max_iter=8, crc_sel=1),
    dict(z=104, m=42, bg=2, max_iter=8, crc_sel=2, stop=1),
    dict(z=36, m=8, bg=1, f=100, max_iter=3, crc_sel=3, stop=1),
    dict(z=5, m=4, bg=2, f=9, max_iter=4, alpha=16, beta=4),
])
def test_noiseless(fields):
    job = ldpc_vectors.make_job(5, None, tag=3, **fields)
    assert job.result.err == 0
    assert np.array_equal(job.result.bits, job.info)
    assert job.result.crc_pass == bool(fields.get('crc_sel'))
    assert job.result.iterations == (job.result.iterations if fields.get('stop') else fields['max_iter'])


@pytest.mark.parametrize('bg, z, m', [(1, 384, 46), (2, 104, 42), (1, 9, 4)])
def test_stop_first_iteration(bg, z, m):
    rng = np.random.default_rng(z)
    h = Header(tag=1, z=z, m=m, bg=bg, max_iter=10, stop=1)
    info = rng.integers(0, 2, h.k)
    info[:2 * z] = 0
    codeword = nr_ldpc.encode(bg, z, info, m)
    assert codeword.any()
    job = ldpc_vectors.make_job(codeword=codeword, header=h)
    assert (job.result.iterations, job.result.converged) == (1, True)
    assert np.array_equal(job.result.bits, info)


@pytest.mark.parametrize('bg, z, m, crc_sel', [(1, 384, 46, 1), (2, 64, 20, 3)])
def test_one_iteration_not_converged(bg, z, m, crc_sel):
    h = Header(tag=2, z=z, m=m, bg=bg, max_iter=1, stop=1, crc_sel=crc_sel)
    job = ldpc_vectors.make_job(7, None, header=h)
    assert job.info[:2 * z].any()
    assert job.result.iterations == 1
    assert not job.result.converged
    assert job.result.crc_checked and job.result.crc_pass


def test_converged_without_stop():
    job = ldpc_vectors.make_job(8, None, tag=3, z=32, m=10, bg=2, max_iter=6, stop=0)
    assert (job.result.iterations, job.result.converged) == (6, True)


def test_filler_llrs_ignored():
    h = Header(tag=4, z=24, f=60, m=6, bg=1, max_iter=4, crc_sel=1, stop=1)
    job = ldpc_vectors.make_job(9, 3.0, header=h)
    llrs = ldpc_model.split_llrs([d for d, _ in job.inputs[1:]], h.n_llr)
    fillers = slice(h.k_prime - 2 * h.z, h.k - 2 * h.z)
    for value in (-128, 0, 127):
        llrs[fillers] = value
        again = ldpc_model.run_stream(ldpc_model.input_beats(h, llrs))[0]
        assert again.beats() == job.expected


def test_fixed_against_float():
    rng = np.random.default_rng(11)
    bg, z, m, blocks = 2, 64, 42, 4
    info = rng.integers(0, 2, (blocks, 10 * z))
    codeword = nr_ldpc.encode(bg, z, info, m)
    sigma = nr_ldpc.sigma_from_ebn0(4.0, 10 / 50)
    llrs = nr_ldpc.channel_llrs(nr_ldpc.bpsk_awgn(codeword[:, 2 * z:], sigma, rng), sigma).T

    ch = np.zeros(((10 + m) * z, blocks), dtype=np.int16)
    ch[2 * z:] = np.clip(nr_ldpc.quantize_llrs(llrs), -31, 31)
    app, _, _ = ldpc_model.decode_fixed(ch, bg, z, m, 4, 12, 0)
    floating = ldpc_float.decode_min_sum(ldpc_float.codeword_llrs(llrs, bg, z, m), bg, z, m, 4, 12, 0)
    assert np.array_equal(app < 0, floating < 0)
    assert np.array_equal((app[:10 * z] < 0).T, info)


def test_speed():
    job = ldpc_vectors.make_job(12, 1.0, tag=5, z=384, m=46, bg=1, max_iter=1)
    llrs = ldpc_model.split_llrs([d for d, _ in job.inputs[1:]], job.header.n_llr)
    h = Header(**{**job.header.__dict__, 'max_iter': 8})
    start = time.perf_counter()
    result = ldpc_model.decode_job(h, llrs)
    assert result.iterations == 8
    assert time.perf_counter() - start < 2.0


@pytest.mark.parametrize('stop, max_iter', [(0, 4), (1, 8), (0, 7)])
def test_against_scalar_reference(stop, max_iter):
    bg, z, m, blocks = 2, 8, 6, 200
    rng = np.random.default_rng([2, 8, 20])
    info = rng.integers(0, 2, (blocks, 10 * z))
    codeword = nr_ldpc.encode(bg, z, info, m)
    sigma = nr_ldpc.sigma_from_ebn0(2.0, 10 / 14)
    llrs = nr_ldpc.quantize_llrs(nr_ldpc.channel_llrs(nr_ldpc.bpsk_awgn(codeword[:, 2 * z:], sigma, rng), sigma))
    ch = np.zeros(((10 + m) * z, blocks), dtype=np.int16)
    ch[2 * z:] = np.clip(llrs.T, -31, 31)
    app, iterations, converged = ldpc_model.decode_fixed(ch, bg, z, m, max_iter, 12, 0, stop=bool(stop))

    # Block 62 passes the parity half of the stop test while an update still
    # flips a hard decision, so it checks the second half of the test.
    flip_only = 0
    for block in list(range(12)) + [62]:
        expected = reference_decode(ch[:, block], bg, z, m, max_iter, 12, 0, stop)
        assert app[:, block].tolist() == expected[0]
        assert (iterations[block], converged[block]) == expected[1:3]
        flip_only += expected[3]
    assert flip_only > 0

#!/usr/bin/env python3
# =============================================================================
# accuracy.py : LDPC block-error rates of the fixed and float decoders
# =============================================================================

import argparse
import math
import multiprocessing
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np

import ldpc_float
import ldpc_model
import nr_ldpc

# =============================================================================
# Study settings
# =============================================================================

ITERATIONS = 8
BLOCKS     = 400
CHUNK      = 50
TARGET     = 0.1
SEED       = 20240

QUANT_LOSS_MAX = 0.1
ALGO_LOSS_MAX  = 0.3

# name: bg, z, m, Eb/N0 grid in dB (first, last)
CODES = {
    'BG1': (1, 384, 46, (0.6, 1.9)),
    'BG2': (2, 104, 42, (0.6, 2.1)),
}

DECODERS = ('fixed', 'float-ms', 'float-sp')

SWEEP_ALPHAS = (10, 11, 12, 13, 14)
SWEEP_BETAS  = (0, 1)


# =============================================================================
# One chunk of blocks
# =============================================================================

def chunk_errors(task):
    """Block errors of one decoder on one chunk at one point."""
    code, decoder, alpha, beta, ebn0, chunk, blocks = task
    bg, z, m, _ = CODES[code]
    kb = nr_ldpc.GRAPH_SHAPE[bg][2]
    k = kb * z
    n_llr = (kb + m - 2) * z

    # Every decoder sees the same blocks and noise at a point.
    rng = np.random.default_rng([SEED, bg, int(round(ebn0 * 100)), chunk])
    info = rng.integers(0, 2, (blocks, k)).astype(np.uint8)
    codeword = nr_ldpc.encode(bg, z, info, m)
    sigma = nr_ldpc.sigma_from_ebn0(ebn0, k / n_llr)
    llrs = nr_ldpc.channel_llrs(nr_ldpc.bpsk_awgn(codeword[:, 2 * z:], sigma, rng), sigma).T

    if decoder.startswith('fixed'):
        widths = ldpc_model.WIDTHS_WIDE if decoder == 'fixed-wide' else ldpc_model.WIDTHS
        ch = np.zeros(((kb + m) * z, blocks), dtype=np.int16)
        ch[2 * z:] = np.clip(nr_ldpc.quantize_llrs(llrs), -widths.ch, widths.ch)
        app, _, _ = ldpc_model.decode_fixed(ch, bg, z, m, ITERATIONS, alpha, beta, widths=widths, track=False)
    elif decoder == 'float-ms':
        app = ldpc_float.decode_min_sum(ldpc_float.codeword_llrs(llrs, bg, z, m), bg, z, m, ITERATIONS, alpha, beta)
    else:
        app = ldpc_float.decode_sum_product(ldpc_float.codeword_llrs(llrs, bg, z, m), bg, z, m, ITERATIONS)

    wrong = ((app[:k] < 0).T != info).any(axis=1)
    return task, int(wrong.sum())


# =============================================================================
# Curves and crossings
# =============================================================================

def grid(first, last, step):
    count = int(round((last - first) / step)) + 1
    return [round(first + n * step, 3) for n in range(count)]


def crossing(points, bler, target=TARGET):
    """Eb/N0 where the curve first falls below target, interpolated in log BLER."""
    for (x0, y0), (x1, y1) in zip(zip(points, bler), zip(points[1:], bler[1:])):
        if y0 >= target > y1:
            if y1 > 0:
                t = (math.log10(y0) - math.log10(target)) / (math.log10(y0) - math.log10(y1))
            else:
                t = (y0 - target) / (y0 - y1)
            return x0 + t * (x1 - x0)
    return None


def run_curves(requests, blocks, chunk, jobs):
    """BLER per point of every (code, decoder, alpha, beta) request."""
    tasks = []
    for code, decoder, alpha, beta, points in requests:
        for ebn0 in points:
            for start in range(0, blocks, chunk):
                tasks.append((code, decoder, alpha, beta, ebn0, start // chunk, min(chunk, blocks - start)))

    errors = {}
    with multiprocessing.Pool(jobs) as pool:
        for task, count in pool.imap_unordered(chunk_errors, tasks):
            key = task[:4] + (task[4],)
            errors[key] = errors.get(key, 0) + count

    curves = {}
    for code, decoder, alpha, beta, points in requests:
        curves[(code, decoder, alpha, beta)] = [errors[(code, decoder, alpha, beta, p)] / blocks for p in points]
    return curves


def text(value, form='%.2f'):
    return '-' if value is None else form % value


# =============================================================================
# Report
# =============================================================================

def print_table(code, points, curves, decoders, alpha, beta):
    bg, z, m, _ = CODES[code]
    kb = nr_ldpc.GRAPH_SHAPE[bg][2]
    rate = kb / (kb + m - 2)
    print()
    print('%s  Z = %d  M = %d  rate K\'/N_L = %.4f  %d iterations  alpha %d/16  beta %d'
          % (code, z, m, rate, ITERATIONS, alpha, beta))
    print('%8s %8s' % ('Eb/N0', 'Es/N0') + ''.join(' %10s' % d for d in decoders))
    for n, ebn0 in enumerate(points):
        esn0 = ebn0 + 10 * math.log10(rate)
        row = ''.join(' %10.4f' % curves[(code, d, alpha, beta)][n] for d in decoders)
        print('%8.2f %8.2f%s' % (ebn0, esn0, row))
    cross = {d: crossing(points, curves[(code, d, alpha, beta)]) for d in decoders}
    print('%17s' % 'BLER 0.1 at' + ''.join(' %10s' % text(cross[d]) for d in decoders))
    return cross


def main():
    parser = argparse.ArgumentParser(description='LDPC decoder accuracy study over BPSK and AWGN.')
    parser.add_argument('--quick', action='store_true', help='few blocks, coarse grid, no sweep')
    parser.add_argument('--wide', action='store_true', help='also run APP 9 bits and C2V 7 bits')
    parser.add_argument('--no-sweep', action='store_true')
    parser.add_argument('--blocks', type=int)
    parser.add_argument('--step', type=float)
    parser.add_argument('--alpha', type=int, default=13, help='sixteenths, for the targets')
    parser.add_argument('--beta', type=int, default=1, help='quarters of an LLR, for the targets')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    args = parser.parse_args()

    blocks = args.blocks or (100 if args.quick else BLOCKS)
    step = args.step or (0.2 if args.quick else 0.1)
    sweep = not (args.quick or args.no_sweep)
    decoders = DECODERS + (('fixed-wide',) if args.wide else ())
    start = time.time()

    points = {code: grid(*CODES[code][3], step) for code in CODES}
    alpha, beta = args.alpha, args.beta
    requests = [(code, d, alpha, beta, points[code]) for code in CODES for d in decoders]
    if sweep:
        requests += [('BG1', 'fixed', a, b, points['BG1']) for a in SWEEP_ALPHAS for b in SWEEP_BETAS
                     if (a, b) != (alpha, beta)]
    curves = run_curves(requests, blocks, CHUNK, args.jobs)

    print('BPSK over AWGN, %d blocks per point, noise from Eb/N0 with the code rate K\'/N_L' % blocks)
    crossings = {code: print_table(code, points[code], curves, decoders, alpha, beta) for code in CODES}

    # losses and targets
    print()
    print('%-5s %12s %12s %12s' % ('code', 'quant loss', 'algo loss', 'wide loss'))
    failed = []
    for code in CODES:
        cross = crossings[code]
        quant = None if None in (cross['fixed'], cross['float-ms']) else cross['fixed'] - cross['float-ms']
        algo = None if None in (cross['fixed'], cross['float-sp']) else cross['fixed'] - cross['float-sp']
        wide = None
        if args.wide and None not in (cross['fixed-wide'], cross['float-ms']):
            wide = cross['fixed-wide'] - cross['float-ms']
        print('%-5s %9s dB %9s dB %9s dB' % (code, text(quant), text(algo), text(wide)))
        if quant is None or quant > QUANT_LOSS_MAX:
            failed.append('%s quantization loss %s dB above %.1f dB' % (code, text(quant), QUANT_LOSS_MAX))
        if code == 'BG1' and (algo is None or algo > ALGO_LOSS_MAX):
            failed.append('%s algorithm loss %s dB above %.1f dB' % (code, text(algo), ALGO_LOSS_MAX))

    # alpha and beta
    if sweep:
        print()
        print('BG1 fixed-point crossing (dB) by alpha and beta')
        print('%6s' % 'alpha' + ''.join(' %8s' % ('beta %d' % b) for b in SWEEP_BETAS))
        best = None
        for a in SWEEP_ALPHAS:
            row = []
            for b in SWEEP_BETAS:
                value = crossing(points['BG1'], curves[('BG1', 'fixed', a, b)])
                row.append(text(value))
                if value is not None and (best is None or value < best[0]):
                    best = (value, a, b)
            print('%6d' % a + ''.join(' %8s' % r for r in row))
        if best:
            print('lowest crossing: alpha %d, beta %d at %.2f dB' % (best[1], best[2], best[0]))

    print()
    for line in failed:
        print('MISSED: ' + line)
    print('%s in %.0f s' % ('targets missed' if failed else 'targets met', time.time() - start))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())

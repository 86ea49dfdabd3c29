#!/usr/bin/env python3
# =============================================================================
# accuracy.py : polar block-error rates of the fixed and float decoders
# =============================================================================

import argparse
import math
import multiprocessing
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np

import nr_polar
import polar_float
import polar_model

# =============================================================================
# Study settings
# =============================================================================

LIST       = 8
TARGET     = 0.1
SEED       = 38212
STEP       = 0.05
JOBS       = 4

QUANT_LOSS_MAX = 0.1
ALGO_LOSS_MAX  = 0.2

# name: A, E, blocks per point, chunk, Es/N0 grid in dB (first, last),
# whether the exact decoder target applies
POINTS = {
    'A501_E1024': (501, 1024, 400,  50,  (-2.40, -1.50), True),
    'A200_E400':  (200, 400,  400,  100, (-2.00, -0.80), True),
    'A40_E200':   (40,  200,  1000, 200, (-7.00, -5.00), False),
    'A16_E240':   (16,  240,  1000, 200, (-12.40, -9.60), False),
}

# widths (CH_W, LLR_W) and input scale of the specified decoder
WIDTHS = (polar_model.CH_W, polar_model.LLR_W)
SCALE  = 3.0

# sweep: width pairs smallest total first, then input scales
SWEEP_WIDTHS = ((5, 6), (5, 7), (6, 7), (5, 8), (6, 8), (7, 8))
SWEEP_SCALES = (2.0, 3.0, 4.0, 6.0, 8.0)

# Es/N0 of the RTL blocks per point, near its 10% block-error figure
RTL_SNR = {
    'A501_E1024': -1.85,
    'A200_E400':  -1.30,
    'A40_E200':   -5.55,
    'A16_E240':   -10.75,
}


# =============================================================================
# One chunk of blocks
# =============================================================================

def draw_blocks(point, snr, chunk, count):
    """Payloads and float codeword LLRs of one chunk; every decoder sees these."""
    a, e = POINTS[point][:2]
    rng = np.random.default_rng([SEED, a, e, int(round(snr * 1000)) % 100000, chunk])
    payload = rng.integers(0, 2, (count, a)).astype(np.uint8)
    soft = nr_polar.noisy_codeword_llrs(a, e, payload, snr, rng)
    return payload, soft


def chunk_errors(task):
    """Block errors of each decoder on one chunk at one Es/N0."""
    point, snr, chunk, count, fixed, floats = task
    a, e = POINTS[point][:2]
    cons = nr_polar.construct(a, e)
    payload, soft = draw_blocks(point, snr, chunk, count)

    errors = {}
    for ch_w, llr_w, scale in fixed:
        arith = polar_model.FixedPoint(ch_w, llr_w)
        ch = polar_model.channel_values(cons, nr_polar.quantize(soft, scale), arith)
        decoded = polar_model.decode(cons, ch, LIST, arith)
        errors[('fixed', ch_w, llr_w, scale)] = int(polar_float.payload_errors(decoded, payload).sum())
    if 'float-ms' in floats:
        decoded = polar_float.decode_min_sum(cons, soft, LIST)
        errors[('float-ms',)] = int(polar_float.payload_errors(decoded, payload).sum())
    if 'float-exact' in floats:
        decoded = polar_float.decode_exact(cons, soft, LIST)
        errors[('float-exact',)] = int(polar_float.payload_errors(decoded, payload).sum())
    return task, errors


# =============================================================================
# Curves and crossings
# =============================================================================

def grid(first, last, step):
    count = int(round((last - first) / step)) + 1
    return [round(first + n * step, 3) for n in range(count)]


def crossing(points, bler, target=TARGET):
    """Es/N0 where the curve first falls below target, interpolated in log BLER."""
    for (x0, y0), (x1, y1) in zip(zip(points, bler), zip(points[1:], bler[1:])):
        if y0 >= target > y1:
            if y1 > 0:
                t = (math.log10(y0) - math.log10(target)) / (math.log10(y0) - math.log10(y1))
            else:
                t = (y0 - target) / (y0 - y1)
            return x0 + t * (x1 - x0)
    return None


def run_points(requests, step, scale_blocks, jobs):
    """BLER curves: requests maps point to (fixed configs, float decoders)."""
    tasks = []
    grids = {}
    for point, (fixed, floats) in requests.items():
        a, e, blocks, chunk, span, _ = POINTS[point]
        blocks = max(chunk // 4, int(blocks * scale_blocks))
        chunk = min(chunk, blocks)
        grids[point] = grid(span[0], span[1], step)
        for snr in grids[point]:
            for start in range(0, blocks, chunk):
                tasks.append((point, snr, start // chunk, min(chunk, blocks - start), tuple(fixed), tuple(floats)))

    # long chunks first, so the pool ends evenly
    tasks.sort(key=lambda task: -nr_polar.derive(*POINTS[task[0]][:2]).size * task[3])
    counts = {}
    totals = {}
    with multiprocessing.Pool(jobs) as pool:
        for task, errors in pool.imap_unordered(chunk_errors, tasks):
            point, snr, _, count = task[:4]
            totals[(point, snr)] = totals.get((point, snr), 0) + count
            for decoder, value in errors.items():
                key = (point, decoder, snr)
                counts[key] = counts.get(key, 0) + value

    curves = {}
    for point, (fixed, floats) in requests.items():
        decoders = [('fixed',) + tuple(config) for config in fixed] + [(name,) for name in floats]
        for decoder in decoders:
            curves[(point, decoder)] = [counts[(point, decoder, snr)] / totals[(point, snr)] for snr in grids[point]]
    return grids, curves, totals


def text(value, form='%.2f'):
    return '-' if value is None else form % value


def label(decoder):
    if decoder[0] == 'fixed':
        return 'fx%d/%d@%g' % decoder[1:]
    return decoder[0]


# =============================================================================
# Report
# =============================================================================

def print_curves(point, snrs, curves, decoders, totals):
    a, e = POINTS[point][:2]
    p = nr_polar.derive(a, e)
    print()
    print('%s  K = %d  N = %d  %s  list %d  %d blocks per Es/N0'
          % (point, p.k, p.size, p.mode, LIST, totals[(point, snrs[0])]))
    print('%8s' % 'Es/N0' + ''.join(' %12s' % label(d) for d in decoders))
    for n, snr in enumerate(snrs):
        print('%8.2f' % snr + ''.join(' %12.4f' % curves[(point, d)][n] for d in decoders))
    cross = {d: crossing(snrs, curves[(point, d)]) for d in decoders}
    print('%8s' % 'BLER 0.1' + ''.join(' %12s' % text(cross[d]) for d in decoders))
    return cross


def study(args, points):
    """The fixed decoder of the specified widths against both float decoders."""
    config = (args.ch_w, args.llr_w, args.scale)
    requests = {point: ([config], ['float-ms', 'float-exact']) for point in points}
    grids, curves, totals = run_points(requests, args.step, args.block_scale, args.jobs)

    fixed = ('fixed',) + config
    decoders = [fixed, ('float-ms',), ('float-exact',)]
    failed = []
    rows = []
    for point in points:
        cross = print_curves(point, grids[point], curves, decoders, totals)
        quant = None if None in (cross[fixed], cross[('float-ms',)]) else cross[fixed] - cross[('float-ms',)]
        algo = None if None in (cross[fixed], cross[('float-exact',)]) else cross[fixed] - cross[('float-exact',)]
        rows.append((point, cross[fixed], cross[('float-ms',)], cross[('float-exact',)], quant, algo))
        if quant is None or quant > QUANT_LOSS_MAX:
            failed.append('%s quantization loss %s dB above %.1f dB' % (point, text(quant), QUANT_LOSS_MAX))
        if POINTS[point][5] and (algo is None or algo > ALGO_LOSS_MAX):
            failed.append('%s loss to exact CA-SCL %s dB above %.1f dB' % (point, text(algo), ALGO_LOSS_MAX))

    print()
    print('Es/N0 at BLER 0.1 (dB), CH_W %d, LLR_W %d, scale %g' % config)
    print('%-11s %8s %8s %8s %10s %10s' % ('point', 'fixed', 'float-ms', 'exact', 'fix-ms', 'fix-exact'))
    for point, fx, ms, ex, quant, algo in rows:
        print('%-11s %8s %8s %8s %10s %10s' % (point, text(fx), text(ms), text(ex), text(quant), text(algo)))
    return failed


def sweep(args, points):
    """Every width pair and scale against the float decoder of the same algorithm."""
    configs = [(c, l, s) for c, l in SWEEP_WIDTHS for s in SWEEP_SCALES]
    requests = {point: (configs, ['float-ms']) for point in points}
    grids, curves, totals = run_points(requests, args.step, args.block_scale, args.jobs)

    reference = {point: crossing(grids[point], curves[(point, ('float-ms',))]) for point in points}
    print()
    print('Loss to the float min-sum decoder at BLER 0.1 (dB), %d blocks per Es/N0 on the first point'
          % totals[(points[0], grids[points[0]][0])])
    print('%-6s %-6s %6s' % ('CH_W', 'LLR_W', 'scale') + ''.join(' %11s' % point for point in points) + ' %8s' % 'worst')
    print('%-20s' % 'float-ms at' + ''.join(' %11s' % text(reference[point]) for point in points))
    chosen = None
    for ch_w, llr_w, scale in configs:
        losses = []
        for point in points:
            cross = crossing(grids[point], curves[(point, ('fixed', ch_w, llr_w, scale))])
            losses.append(None if None in (cross, reference[point]) else cross - reference[point])
        worst = None if None in losses else max(losses)
        print('%-6d %-6d %6g' % (ch_w, llr_w, scale) + ''.join(' %11s' % text(x) for x in losses)
              + ' %8s' % text(worst))
        if chosen is None and worst is not None and worst <= QUANT_LOSS_MAX:
            chosen = (ch_w, llr_w, scale, worst)
    print()
    if chosen:
        print('smallest widths within %.1f dB: CH_W %d, LLR_W %d at scale %g (worst loss %.2f dB)'
              % ((QUANT_LOSS_MAX,) + chosen))
        return []
    return ['no swept width pair within %.1f dB at every point' % QUANT_LOSS_MAX]


# =============================================================================
# Blocks for the RTL
# =============================================================================

def blocks_for_rtl(count=10, scale=SCALE):
    """Per point (A, E, list, LLR bytes of count blocks x N), the first blocks
    the study draws at the point's RTL_SNR."""
    for point, snr in RTL_SNR.items():
        a, e = POINTS[point][:2]
        _, soft = draw_blocks(point, snr, 0, POINTS[point][3])
        yield a, e, LIST, nr_polar.quantize(soft[:count], scale)


def accuracy40(scale=SCALE):
    """The 40 RTL blocks one at a time as (A, E, list, LLR bytes)."""
    for a, e, lst, llrs in blocks_for_rtl(10, scale):
        for values in llrs:
            yield a, e, lst, values


def main():
    parser = argparse.ArgumentParser(description='Polar decoder accuracy study over BPSK and AWGN.')
    parser.add_argument('--quick', action='store_true', help='a tenth of the blocks, 0.2 dB steps')
    parser.add_argument('--sweep', action='store_true', help='width pairs and scales instead of the targets')
    parser.add_argument('--points', nargs='+', choices=sorted(POINTS), help='points to run, all by default')
    parser.add_argument('--step', type=float)
    parser.add_argument('--blocks', type=float, dest='block_scale', help='fraction of the blocks per point')
    parser.add_argument('--ch-w', type=int, default=WIDTHS[0])
    parser.add_argument('--llr-w', type=int, default=WIDTHS[1])
    parser.add_argument('--scale', type=float, default=SCALE)
    parser.add_argument('--jobs', type=int, default=JOBS)
    args = parser.parse_args()

    args.step = args.step or (0.2 if args.quick else STEP)
    args.block_scale = args.block_scale or (0.1 if args.quick else 1.0)
    points = [point for point in POINTS if not args.points or point in args.points]
    start = time.time()
    print('BPSK over AWGN, Es/N0 per sent bit, list %d, paired noise, step %.2f dB' % (LIST, args.step))

    failed = sweep(args, points) if args.sweep else study(args, points)

    print()
    for line in failed:
        print('MISSED: ' + line)
    print('%s in %.0f s' % ('targets missed' if failed else 'targets met', time.time() - start))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())

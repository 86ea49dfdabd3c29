#!/usr/bin/env python3
# =============================================================================
# accuracy.py : BLER of the fixed-point model against float Log-MAP
# =============================================================================

import argparse
import math
import multiprocessing
import os
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import numpy as np

import dzg_float
import dzg_model
import lte

# =============================================================================
# Setup
# =============================================================================

K          = 1024
F1, F2     = lte.qpp_coeffs(K)
ITERATIONS = 6
BLOCKS     = 400
SEED       = 1024
RATE       = K / (3 * K + 12)
POINTS     = [0.2, 0.4, 0.6, 0.8, 1.0, 1.2, 1.4, 1.6, 1.8]
TARGET     = 0.1
VECTOR_BLOCKS = 40

# name: (kind, alg, channel scale, workers)
DECODERS = {
    "float Log-MAP":         ("float", 0, 1.0, 0),
    "Log-MAP":               ("fixed", 0, 1.0, 32),
    "Log-MAP scale 0.5":     ("fixed", 0, 0.5, 32),
    "Log-MAP scale 0.75":    ("fixed", 0, 0.75, 32),
    "Log-MAP scale 1.25":    ("fixed", 0, 1.25, 32),
    "Log-MAP scale 1.5":     ("fixed", 0, 1.5, 32),
    "max-log-MAP":           ("fixed", 1, 1.0, 32),
    "Log-MAP 8 workers":     ("fixed", 0, 1.0, 8),
    "Log-MAP 1 worker":      ("fixed", 0, 1.0, 1),
}
MAIN, REFERENCE = "Log-MAP", "float Log-MAP"

# =============================================================================
# Blocks
# =============================================================================

def blocks(point, ebn0_db, count):
    """Transmitted blocks (B, K) with CRC24B and their real channel LLRs."""
    rng = np.random.default_rng([SEED, point])
    payload = rng.integers(0, 2, (count, K - 24))
    bits = np.array([lte.crc_attach(p.tolist(), dzg_model.POLY_B) for p in payload])
    coded = np.array([lte.code_bits(b.tolist(), F1, F2) for b in bits])
    _, llr = lte.channel_llrs(coded, ebn0_db, RATE, rng, return_float=True)
    return bits.astype(bool), llr


def decode(name, llr):
    kind, alg, scale, workers = DECODERS[name]
    if kind == "float":
        return dzg_float.decode(llr, K, F1, F2, ITERATIONS)
    q = lte.quantize(llr, scale)
    for _, hard in dzg_model.iterate(q, K, 0, F1, F2, alg, 2 * ITERATIONS, workers):
        pass
    return hard


def task(args):
    name, point, count = args
    bits, llr = blocks(point, POINTS[point], count)
    hard = decode(name, llr)
    return name, point, int(np.sum(np.any(hard != bits, axis=1)))

# =============================================================================
# Results
# =============================================================================

def crossing(ebn0, bler, count):
    """Eb/N0 of TARGET BLER by log-linear interpolation, and a note."""
    floor = 0.5 / count
    for i in range(len(ebn0) - 1):
        if bler[i] >= TARGET > bler[i + 1]:
            lo, hi = math.log10(bler[i]), math.log10(max(bler[i + 1], floor))
            x = ebn0[i] + (ebn0[i + 1] - ebn0[i]) * (lo - math.log10(TARGET)) / (lo - hi)
            return x, "" if bler[i + 1] > 0 else " (next point error-free)"
    if bler[0] < TARGET:
        return None, " (below the first point)"
    return None, " (not reached)"


def report(counts, names, count):
    lines = []
    header = "%-6s" % "Eb/N0" + "".join("%22s" % n for n in names)
    lines.append("BLER, K = %d, %d iterations, %d blocks per point" % (K, ITERATIONS, count))
    lines.append(header)
    for p, eb in enumerate(POINTS):
        lines.append("%-6.1f" % eb + "".join("%22.4f" % (counts[n][p] / count) for n in names))

    lines.append("")
    lines.append("Eb/N0 at BLER %.2f" % TARGET)
    cross = {}
    for n in names:
        x, note = crossing(POINTS, [c / count for c in counts[n]], count)
        cross[n] = x
        lines.append("%-22s %s%s" % (n, "%.3f dB" % x if x is not None else "-", note))

    if cross.get(MAIN) is not None and cross.get(REFERENCE) is not None:
        gap = cross[MAIN] - cross[REFERENCE]
        lines.append("")
        lines.append("gap %s to %s: %.3f dB (target at most 0.2 dB): %s"
                     % (MAIN, REFERENCE, gap, "met" if gap <= 0.2 else "NOT met"))
    return "\n".join(lines)

# =============================================================================
# Vector set
# =============================================================================

def vector_jobs(count):
    """First blocks of every point, channel scale 1, as decoder jobs."""
    per_point = -(-VECTOR_BLOCKS // len(POINTS))
    jobs, hards = [], []
    for p, eb in enumerate(POINTS):
        bits, llr = blocks(p, eb, count)
        hard = decode(MAIN, llr)
        q = lte.quantize(llr, 1.0)
        for b in range(per_point):
            if len(jobs) == VECTOR_BLOCKS:
                break
            jobs.append(dzg_model.Job(
                tag=(p << 8) | b, k=K, fill=0, f1=F1, f2=F2,
                max_iter=ITERATIONS, alg=0, crc_sel=2, stop_mode=0,
                llrs=q[b].tolist(), bits=bits[b].astype(int).tolist()))
            hards.append(hard[b].astype(int).tolist())
    return jobs, hards


def write_vector_set(out_dir, count):
    import vectors
    jobs, hards = vector_jobs(count)
    results = vectors.write_vectors(jobs, out_dir)

    # the batch run and the job model must agree block by block
    for job, res, hard in zip(jobs, results, hards):
        if res.bits != hard or res.halves != 2 * ITERATIONS:
            raise SystemExit("vector block 0x%04x differs from the batch run" % job.tag)
    failed = sum(res.bits != job.bits for job, res in zip(jobs, results))
    return len(jobs), failed

# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", type=int, default=BLOCKS)
    parser.add_argument("--jobs", type=int, default=min(8, os.cpu_count() or 1))
    parser.add_argument("--decoders", default=",".join(DECODERS))
    parser.add_argument("--out", default=None, help="file for the table")
    parser.add_argument("--vectors", default=None, help="folder for in.hex, out.hex")
    args = parser.parse_args()

    names = [n.strip() for n in args.decoders.split(",")]
    for n in names:
        if n not in DECODERS:
            raise SystemExit("unknown decoder %r" % n)

    start = time.time()
    work = [(n, p, args.blocks) for n in names for p in range(len(POINTS))]
    counts = {n: [0] * len(POINTS) for n in names}
    with multiprocessing.Pool(args.jobs) as pool:
        for name, point, errors in pool.imap_unordered(task, work):
            counts[name][point] = errors

    text = report(counts, names, args.blocks)
    text += "\n\nrun time %.0f s on %d processes" % (time.time() - start, args.jobs)
    print(text)
    if args.out:
        os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
        with open(args.out, "w") as f:
            f.write(text + "\n")

    if args.vectors:
        written, failed = write_vector_set(args.vectors, args.blocks)
        print("vector set: %d blocks in %s (%d decoded in error)"
              % (written, args.vectors, failed))


if __name__ == "__main__":
    main()

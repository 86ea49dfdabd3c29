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
import dzg_sched_float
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
GAP_MAX    = 0.2
SPREAD_MAX = 511
VECTOR_BLOCKS = 40

QUICK_POINTS = [0, 2, 4, 6]
QUICK_BLOCKS = 48

Variant = dzg_model.Variant
SPEC    = dzg_model.SPEC
EXT_15  = Variant(ext_mult=15, ext_shift=4)
NII_8   = Variant(bnd_min=-128, bnd_max=127, known=-128)

Schedule  = dzg_model.Schedule
MIRROR    = dzg_model.SCHEDULE
PREVIOUS  = dzg_model.PREVIOUS
PREV_ACQ  = {n: Schedule(forms=("previous",), seg_acq=n) for n in (4, 6, 8)}
OPPOSITE  = Schedule(forms=("opposite",))
ALTERNATE = Schedule(forms=("opposite", "mirror"))
OPP_ACQ_6 = Schedule(forms=("opposite",), stream_acq=6, fixup=9, short_last=True)
OPP_ACQ_8 = Schedule(forms=("opposite",), stream_acq=8, fixup=7, short_last=True)

# name: (kind, alg, channel scale, workers, variant, schedule)
DECODERS = {
    "float Log-MAP":                ("float", 0,  1.0,  0, SPEC,   MIRROR),
    "Log-MAP":                      ("fixed", 0,  1.0, 32, SPEC,   MIRROR),
    "Log-MAP 16 workers":           ("fixed", 0,  1.0, 16, SPEC,   MIRROR),
    "Log-MAP 8 workers":            ("fixed", 0,  1.0,  8, SPEC,   MIRROR),
    "Log-MAP 1 worker":             ("fixed", 0,  1.0,  1, SPEC,   MIRROR),
    "Log-MAP scale 0.5":            ("fixed", 0,  0.5, 32, SPEC,   MIRROR),
    "Log-MAP scale 0.75":           ("fixed", 0, 0.75, 32, SPEC,   MIRROR),
    "Log-MAP scale 1.25":           ("fixed", 0, 1.25, 32, SPEC,   MIRROR),
    "Log-MAP scale 1.5":            ("fixed", 0,  1.5, 32, SPEC,   MIRROR),
    "max-log-MAP":                  ("fixed", 1,  1.0, 32, SPEC,   MIRROR),
    "Log-MAP E 15/16":              ("fixed", 0,  1.0, 32, EXT_15, MIRROR),
    "Log-MAP NII 8 bits":           ("fixed", 0,  1.0, 32, NII_8,  MIRROR),
    "float mirror":                 ("sched", 0,  1.0, 32, SPEC,   MIRROR),
    "previous":                     ("fixed", 0,  1.0, 32, SPEC,   PREVIOUS),
    "previous 16 workers":          ("fixed", 0,  1.0, 16, SPEC,   PREVIOUS),
    "previous 8 workers":           ("fixed", 0,  1.0,  8, SPEC,   PREVIOUS),
    "previous 1 worker":            ("fixed", 0,  1.0,  1, SPEC,   PREVIOUS),
    "previous acq 4":               ("fixed", 0,  1.0, 32, SPEC,   PREV_ACQ[4]),
    "previous acq 6":               ("fixed", 0,  1.0, 32, SPEC,   PREV_ACQ[6]),
    "previous acq 6 16 workers":    ("fixed", 0,  1.0, 16, SPEC,   PREV_ACQ[6]),
    "previous acq 6 8 workers":     ("fixed", 0,  1.0,  8, SPEC,   PREV_ACQ[6]),
    "previous acq 6 1 worker":      ("fixed", 0,  1.0,  1, SPEC,   PREV_ACQ[6]),
    "previous acq 8":               ("fixed", 0,  1.0, 32, SPEC,   PREV_ACQ[8]),
    "float previous":               ("sched", 0,  1.0, 32, SPEC,   PREVIOUS),
    "float previous 1 worker":      ("sched", 0,  1.0,  1, SPEC,   PREVIOUS),
    "float previous acq 8":         ("sched", 0,  1.0, 32, SPEC,   PREV_ACQ[8]),
    "Log-MAP opposite":             ("fixed", 0,  1.0, 32, SPEC,   OPPOSITE),
    "Log-MAP alternating":          ("fixed", 0,  1.0, 32, SPEC,   ALTERNATE),
    "Log-MAP opposite acq 6":       ("fixed", 0,  1.0, 32, SPEC,   OPP_ACQ_6),
    "Log-MAP opposite acq 8":       ("fixed", 0,  1.0, 32, SPEC,   OPP_ACQ_8),
    "float opposite":               ("sched", 0,  1.0, 32, SPEC,   OPPOSITE),
    "float alternating":            ("sched", 0,  1.0, 32, SPEC,   ALTERNATE),
    "float opposite acq 6":         ("sched", 0,  1.0, 32, SPEC,   OPP_ACQ_6),
}
DEFAULT = list(DECODERS)
QUICK = ["float Log-MAP", "Log-MAP"]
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


def decode(name, llr, probe=None):
    kind, alg, scale, workers, variant, schedule = DECODERS[name]
    if kind == "float":
        return dzg_float.decode(llr, K, F1, F2, ITERATIONS)
    if kind == "sched":
        return dzg_sched_float.decode(llr, K, F1, F2, ITERATIONS, schedule, workers)
    q = lte.quantize(llr, scale)
    for _, hard in dzg_model.iterate(q, K, 0, F1, F2, alg, 2 * ITERATIONS,
                                     workers, variant, probe, schedule):
        pass
    return hard


def task(args):
    name, point, count = args
    start = time.process_time()
    bits, llr = blocks(point, POINTS[point], count)
    probe = {}
    hard = decode(name, llr, probe)
    errors = int(np.sum(np.any(hard != bits, axis=1)))
    return name, point, errors, probe.get("spread", 0), time.process_time() - start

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


def report(counts, names, count, points):
    lines = []
    width = max(len(n) for n in names) + 2
    lines.append("BLER, K = %d, %d iterations, %d blocks per point" % (K, ITERATIONS, count))
    lines.append("%-*s" % (width, "Eb/N0 (dB)")
                 + "".join("%8.1f" % POINTS[p] for p in points))
    for n in names:
        lines.append("%-*s" % (width, n)
                     + "".join("%8.4f" % (counts[n][p] / count) for p in points))

    lines.append("")
    lines.append("Eb/N0 at BLER %.2f" % TARGET)
    cross, notes = {}, {}
    for n in names:
        cross[n], notes[n] = crossing([POINTS[p] for p in points],
                                      [counts[n][p] / count for p in points], count)
    for n in names:
        x, gap = cross[n], ""
        if x is not None and cross.get(REFERENCE) is not None and n != REFERENCE:
            gap = "   gap %.3f dB" % (x - cross[REFERENCE])
        lines.append("%-*s %s%s%s" % (width, n, "%.3f dB" % x if x is not None else "-",
                                      notes[n], gap))
    return "\n".join(lines), cross


def target_verdict(cross):
    """Line on the gap of MAIN to REFERENCE, and whether it is met."""
    if cross.get(MAIN) is None or cross.get(REFERENCE) is None:
        return "gap %s to %s: no crossing to compare" % (MAIN, REFERENCE), False
    gap = cross[MAIN] - cross[REFERENCE]
    met = gap <= GAP_MAX
    return ("gap %s to %s: %.3f dB (target at most %.1f dB): %s"
            % (MAIN, REFERENCE, gap, GAP_MAX, "met" if met else "NOT met")), met


def quick_checks(counts, count):
    """Failures of the smoke run: waterfall in place, float no worse than fixed."""
    failures = []
    first, last = QUICK_POINTS[0], QUICK_POINTS[-1]
    for n in QUICK:
        if counts[n][first] < count // 4:
            failures.append("%s: BLER %.3f at %.1f dB, expected at least 0.25"
                            % (n, counts[n][first] / count, POINTS[first]))
        if counts[n][last] > count // 20:
            failures.append("%s: BLER %.3f at %.1f dB, expected at most 0.05"
                            % (n, counts[n][last] / count, POINTS[last]))
    for p in QUICK_POINTS:
        if counts[MAIN][p] + 3 < counts[REFERENCE][p]:
            failures.append("%s beats %s at %.1f dB (%d against %d errors)"
                            % (MAIN, REFERENCE, POINTS[p], counts[MAIN][p],
                               counts[REFERENCE][p]))
    return failures


def job_model_checks(names, count, blocks_per_decoder=2):
    """Failures where decode_job and the batch run disagree."""
    failures = []
    p = QUICK_POINTS[1]
    bits, llr = blocks(p, POINTS[p], count)
    for n in names:
        kind, alg, scale, workers, variant, schedule = DECODERS[n]
        if kind != "fixed" or variant != SPEC or schedule != MIRROR:
            continue
        q = lte.quantize(llr, scale)
        hard = decode(n, llr)
        for b in range(blocks_per_decoder):
            job = dzg_model.Job(tag=b, k=K, fill=0, f1=F1, f2=F2,
                                max_iter=ITERATIONS, alg=alg, crc_sel=2,
                                stop_mode=0, llrs=q[b].tolist())
            res = dzg_model.decode_job(job, nw=workers)
            if res.bits != hard[b].astype(int).tolist():
                failures.append("%s: block %d of decode_job differs from the batch run"
                                % (n, b))
    return failures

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
    parser = argparse.ArgumentParser(description="BLER of the fixed-point model")
    parser.add_argument("--quick", action="store_true",
                        help="smoke run on %d blocks at %d points"
                        % (QUICK_BLOCKS, len(QUICK_POINTS)))
    parser.add_argument("--blocks", type=int, default=None)
    parser.add_argument("--jobs", type=int, default=min(8, os.cpu_count() or 1))
    parser.add_argument("--decoders", default=None, help="comma-separated names")
    parser.add_argument("--points", default=None, help="comma-separated point indices")
    parser.add_argument("--out", default=None, help="file for the table")
    parser.add_argument("--vectors", default=None, help="folder for in.hex, out.hex")
    args = parser.parse_args()

    count = args.blocks or (QUICK_BLOCKS if args.quick else BLOCKS)
    points = QUICK_POINTS if args.quick else list(range(len(POINTS)))
    if args.decoders:
        names = [n.strip() for n in args.decoders.split(",")]
    else:
        names = QUICK if args.quick else DEFAULT
    for n in names:
        if n not in DECODERS:
            raise SystemExit("unknown decoder %r" % n)
    if args.quick and not set(QUICK) <= set(names):
        raise SystemExit("--quick needs the decoders %s" % ", ".join(QUICK))

    if args.points:
        points = [int(p) for p in args.points.split(",")]

    # longest tasks first keeps the pool busy to the end
    start = time.time()
    work = sorted(((n, p, count) for n in names for p in points),
                  key=lambda w: (DECODERS[w[0]][3], DECODERS[w[0]][0] == "fixed"))
    counts = {n: [0] * len(POINTS) for n in names}
    spreads = {n: 0 for n in names}
    cpu = 0.0
    with multiprocessing.Pool(args.jobs) as pool:
        for name, point, errors, spread, seconds in pool.imap_unordered(task, work):
            counts[name][point] = errors
            spreads[name] = max(spreads[name], spread)
            cpu += seconds

    text, cross = report(counts, names, count, points)
    verdict, met = target_verdict(cross)
    failures = []

    # state metrics must stay within half the modulo range
    width = max(len(n) for n in names) + 2
    lines = ["", "largest state-metric spread (at most %d)" % SPREAD_MAX]
    for n in names:
        if DECODERS[n][0] == "fixed":
            lines.append("%-*s %d" % (width, n, spreads[n]))
            if spreads[n] > SPREAD_MAX:
                failures.append("%s: state-metric spread %d" % (n, spreads[n]))
    text += "\n" + "\n".join(lines)

    if args.quick:
        failures += quick_checks(counts, count)
        failures += job_model_checks(names, count)
    elif MAIN in names and REFERENCE in names:
        text += "\n\n" + verdict
        if not met:
            failures.append(verdict)

    text += ("\n\nrun time %.0f s on %d process%s, %.0f s of decoding"
             % (time.time() - start, args.jobs, "es" if args.jobs > 1 else "", cpu))
    print(text)
    if args.out:
        os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
        with open(args.out, "w") as f:
            f.write(text + "\n")

    if args.vectors:
        written, failed = write_vector_set(args.vectors, count)
        print("vector set: %d blocks in %s (%d decoded in error)"
              % (written, args.vectors, failed))

    for line in failures:
        print("FAIL " + line)
    if failures:
        raise SystemExit(1)


if __name__ == "__main__":
    main()

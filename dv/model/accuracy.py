#!/usr/bin/env python3
# =============================================================================
# accuracy.py : BLER of the fixed-point model against float Log-MAP
# =============================================================================

import argparse
import math
import multiprocessing
import os
import queue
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
SEEDS      = [1, 2, 3, 4, 5]
RATE       = K / (3 * K + 12)
POINTS     = [0.2, 0.4, 0.6, 0.8, 1.0, 1.2, 1.4, 1.6, 1.8]
TARGET     = 0.1
GAP_MAX    = 0.2
SPREAD_MAX = 511
VECTOR_BLOCKS = 40

QUICK_POINTS = [0, 2, 4, 6]
QUICK_BLOCKS = 48

SPEC      = dzg_model.SPEC
Schedule  = dzg_model.Schedule
SPECIFIED = dzg_model.SCHEDULE
MIRROR    = dzg_model.MIRROR
PREVIOUS  = dzg_model.PREVIOUS
OPP_ACQ_6 = Schedule(forms=("opposite",), stream_acq=6, fixup=9, short_last=True)

# name: (kind, alg, channel scale, workers, variant, schedule)
DECODERS = {
    "float Log-MAP":          ("float", 0, 1.0,  0, SPEC, SPECIFIED),
    "Log-MAP":                ("fixed", 0, 1.0, 32, SPEC, SPECIFIED),
    "Log-MAP 16 workers":     ("fixed", 0, 1.0, 16, SPEC, SPECIFIED),
    "Log-MAP 8 workers":      ("fixed", 0, 1.0,  8, SPEC, SPECIFIED),
    "Log-MAP 1 worker":       ("fixed", 0, 1.0,  1, SPEC, SPECIFIED),
    "float specified":        ("sched", 0, 1.0, 32, SPEC, SPECIFIED),
    "mirror":                 ("fixed", 0, 1.0, 32, SPEC, MIRROR),
    "mirror 8 workers":       ("fixed", 0, 1.0,  8, SPEC, MIRROR),
    "mirror 1 worker":        ("fixed", 0, 1.0,  1, SPEC, MIRROR),
    "float mirror":           ("sched", 0, 1.0, 32, SPEC, MIRROR),
    "previous":               ("fixed", 0, 1.0, 32, SPEC, PREVIOUS),
    "opposite acq 6":         ("fixed", 0, 1.0, 32, SPEC, OPP_ACQ_6),
}
MAIN, REFERENCE = "Log-MAP", "float Log-MAP"
DEFAULT = [REFERENCE, MAIN]
QUICK = [REFERENCE, MAIN]
STUDY = [REFERENCE, MAIN, "Log-MAP 16 workers", "Log-MAP 8 workers",
         "Log-MAP 1 worker", "float specified", "mirror", "mirror 8 workers",
         "mirror 1 worker", "float mirror", "previous", "opposite acq 6"]

# =============================================================================
# Blocks
# =============================================================================

def blocks(point, ebn0_db, count, seed=SEEDS[0]):
    """Transmitted blocks (B, K) with CRC24B and their real channel LLRs."""
    rng = np.random.default_rng([seed, point])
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
    name, seed, point, count = args
    start = time.process_time()
    bits, llr = blocks(point, POINTS[point], count, seed)
    probe = {}
    hard = decode(name, llr, probe)
    errors = int(np.sum(np.any(hard != bits, axis=1)))
    return (name, seed, point, errors, probe.get("spread", 0),
            time.process_time() - start)

def run_grid(pool, names, seeds, points, count):
    """Every point of every decoder and seed set."""
    # longest tasks first keeps the pool busy to the end
    work = sorted(((n, seed, p, count) for n in names for seed in seeds
                   for p in points),
                  key=lambda w: (DECODERS[w[0]][3], DECODERS[w[0]][0] == "fixed"))
    yield from pool.imap_unordered(task, work)


def run_bracket(pool, names, seeds, points, count, first=2):
    """Points of every decoder and seed set, walked from point first towards
    the target BLER until the two points around it are measured."""
    done = queue.Queue()
    errors = {}
    busy = 0

    def submit(name, seed, point):
        nonlocal busy
        busy += 1
        pool.apply_async(task, ((name, seed, point, count),),
                         callback=done.put, error_callback=done.put)

    for n in names:
        for seed in seeds:
            submit(n, seed, first)
    while busy:
        result = done.get()
        busy -= 1
        if isinstance(result, BaseException):
            raise result
        yield result
        name, seed, point, count_errors = result[:4]
        errors[name, seed, point] = count_errors
        step = 1 if count_errors >= TARGET * count else -1
        if point + step in points and (name, seed, point + step) not in errors:
            submit(name, seed, point + step)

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
            return x, "" if bler[i + 1] > 0 else "next point error-free"
    if bler[0] < TARGET:
        return None, "below the first point"
    return None, "not reached"


def crossings(counts, names, seeds, count, points):
    """Crossing (dB or None) and note per decoder and seed set."""
    cross, notes = {}, {}
    for n in names:
        for seed in seeds:
            measured = [p for p in points if counts[n, seed][p] is not None]
            cross[n, seed], notes[n, seed] = crossing(
                [POINTS[p] for p in measured],
                [counts[n, seed][p] / count for p in measured], count)
    return cross, notes


def gaps(cross, name, seeds):
    """Gap of a decoder to REFERENCE per seed set, None where one is missing."""
    out = []
    for seed in seeds:
        x, ref = cross.get((name, seed)), cross.get((REFERENCE, seed))
        out.append(None if x is None or ref is None else x - ref)
    return out


def figure(v, fmt="%7.3f"):
    return fmt % v if v is not None else "%7s" % "-"


def report(counts, names, seeds, count, points):
    lines = []
    width = max(len(n) for n in names) + 9
    lines.append("BLER, K = %d, %d iterations, %d blocks per point, seed sets %s"
                 % (K, ITERATIONS, count, ", ".join(map(str, seeds))))
    lines.append("%-*s" % (width, "Eb/N0 (dB)")
                 + "".join("%8.1f" % POINTS[p] for p in points))
    for n in names:
        for seed in seeds:
            row = counts[n, seed]
            lines.append("%-*s" % (width, "%s, set %d" % (n, seed))
                         + "".join("%8.4f" % (row[p] / count) if row[p] is not None
                                   else "%8s" % "-" for p in points))

    cross, notes = crossings(counts, names, seeds, count, points)
    head = "".join("%8s" % ("set %d" % seed) for seed in seeds)
    lines += ["", "Eb/N0 at BLER %.2f (dB), log-linear between the two points "
              "around it" % TARGET, "%-*s%s%8s" % (width, "", head, "mean")]
    for n in names:
        values = [cross[n, seed] for seed in seeds]
        mean = None if None in values else sum(values) / len(values)
        lines.append("%-*s" % (width, n)
                     + "".join(" " + figure(v) for v in values) + " " + figure(mean))
    for n in names:
        for seed in seeds:
            if notes[n, seed]:
                lines.append("  %s, set %d: %s" % (n, seed, notes[n, seed]))

    if REFERENCE in names:
        lines += ["", "gap to %s (dB)" % REFERENCE,
                  "%-*s%s%8s%8s%8s" % (width, "", head, "mean", "min", "max")]
        for n in names:
            if n == REFERENCE:
                continue
            values = gaps(cross, n, seeds)
            known = [v for v in values if v is not None]
            summary = [None] * 3
            if len(known) == len(values):
                summary = [sum(known) / len(known), min(known), max(known)]
            lines.append("%-*s" % (width, n)
                         + "".join(" " + figure(v) for v in values + summary))
    return "\n".join(lines), cross


def target_verdict(cross, seeds, count):
    """Lines on the gap of MAIN to REFERENCE per seed set, and whether it is met."""
    values = gaps(cross, MAIN, seeds)
    if None in values:
        missing = [str(s) for s, v in zip(seeds, values) if v is None]
        return ["gap %s to %s: no crossing to compare on seed set %s"
                % (MAIN, REFERENCE, ", ".join(missing))], False
    met = max(values) <= GAP_MAX
    lines = ["gap %s to %s on %d seed set%s of %d blocks per point, every set "
             "at most %.1f dB:" % (MAIN, REFERENCE, len(seeds),
                                   "s" if len(seeds) > 1 else "", count, GAP_MAX)]
    for seed, v in zip(seeds, values):
        lines.append("  set %d  %.3f dB%s" % (seed, v, "" if v <= GAP_MAX else "  over"))
    lines.append("  mean   %.3f dB, largest %.3f dB: %s"
                 % (sum(values) / len(values), max(values), "met" if met else "NOT met"))
    return lines, met


def quick_checks(counts, seed, count):
    """Failures of the smoke run: waterfall in place, float no worse than fixed."""
    failures = []
    first, last = QUICK_POINTS[0], QUICK_POINTS[-1]
    for n in QUICK:
        if counts[n, seed][first] < count // 4:
            failures.append("%s: BLER %.3f at %.1f dB, expected at least 0.25"
                            % (n, counts[n, seed][first] / count, POINTS[first]))
        if counts[n, seed][last] > count // 20:
            failures.append("%s: BLER %.3f at %.1f dB, expected at most 0.05"
                            % (n, counts[n, seed][last] / count, POINTS[last]))
    for p in QUICK_POINTS:
        if counts[MAIN, seed][p] + 3 < counts[REFERENCE, seed][p]:
            failures.append("%s beats %s at %.1f dB (%d against %d errors)"
                            % (MAIN, REFERENCE, POINTS[p], counts[MAIN, seed][p],
                               counts[REFERENCE, seed][p]))
    return failures


def job_model_checks(names, count, blocks_per_decoder=2):
    """Failures where decode_job and the batch run disagree."""
    failures = []
    p = QUICK_POINTS[1]
    bits, llr = blocks(p, POINTS[p], count)
    for n in names:
        kind, alg, scale, workers, variant, schedule = DECODERS[n]
        if kind != "fixed" or variant != SPEC or schedule != SPECIFIED:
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
    """First blocks of every point of seed set 1, channel scale 1, as jobs."""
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

def names_of(text):
    return [n.strip() for n in text.split(",")]


def main():
    parser = argparse.ArgumentParser(description="BLER of the fixed-point model")
    parser.add_argument("--quick", action="store_true",
                        help="smoke run on %d blocks at %d points, seed set %d"
                        % (QUICK_BLOCKS, len(QUICK_POINTS), SEEDS[0]))
    parser.add_argument("--study", action="store_true",
                        help="every decoder of the boundary schedule study, "
                        "bracketed")
    parser.add_argument("--bracket", action="store_true",
                        help="only the points around the target BLER")
    parser.add_argument("--blocks", type=int, default=None)
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--decoders", default=None, help="comma-separated names")
    parser.add_argument("--points", default=None, help="comma-separated point indices")
    parser.add_argument("--seeds", default=None, help="comma-separated seed sets")
    parser.add_argument("--out", default=None, help="file for the table")
    parser.add_argument("--vectors", default=None, help="folder for in.hex, out.hex")
    args = parser.parse_args()

    count = args.blocks or (QUICK_BLOCKS if args.quick else BLOCKS)
    points = QUICK_POINTS if args.quick else list(range(len(POINTS)))
    if args.points:
        points = [int(p) for p in args.points.split(",")]
    seeds = SEEDS[:1] if args.quick else SEEDS
    if args.seeds:
        seeds = [int(v) for v in args.seeds.split(",")]
    if args.decoders:
        names = names_of(args.decoders)
    else:
        names = QUICK if args.quick else STUDY if args.study else DEFAULT
    for n in names:
        if n not in DECODERS:
            raise SystemExit("unknown decoder %r" % n)
    if args.quick and not set(QUICK) <= set(names):
        raise SystemExit("--quick needs the decoders %s" % ", ".join(QUICK))

    start = time.time()
    counts = {(n, seed): [None] * len(POINTS) for n in names for seed in seeds}
    spreads = {n: 0 for n in names}
    cpu = 0.0
    run = run_bracket if args.bracket or args.study else run_grid
    with multiprocessing.Pool(args.jobs) as pool:
        for name, seed, point, errors, spread, seconds in run(pool, names, seeds,
                                                              points, count):
            counts[name, seed][point] = errors
            spreads[name] = max(spreads[name], spread)
            cpu += seconds

    text, cross = report(counts, names, seeds, count, points)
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
        failures += quick_checks(counts, seeds[0], count)
        failures += job_model_checks(names, count)
    elif MAIN in names and REFERENCE in names:
        verdict, met = target_verdict(cross, seeds, count)
        text += "\n\n" + "\n".join(verdict)
        if not met:
            failures.append(verdict[-1].strip())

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

#!/usr/bin/env python3
# =============================================================================
# vectors.py : stream test vectors from named job recipes
# =============================================================================

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "tests"))

import numpy as np

import dzg_model
import lte

try:
    import recipes
except ImportError:
    recipes = None

# =============================================================================
# Built-in smoke recipe
# =============================================================================

def random_job(rng, tag, k, ebn0_db, fill=0, max_iter=4, alg=0, crc_sel=2,
               stop_mode=3, poly_a=dzg_model.POLY_A, poly_b=dzg_model.POLY_B):
    f1, f2 = lte.qpp_coeffs(k)
    payload = rng.integers(0, 2, k - fill - (24 if crc_sel else 0)).tolist()
    block = [0] * fill + payload
    if crc_sel:
        poly = dzg_model.crc_poly(crc_sel, poly_a, poly_b)
        block = [0] * fill + lte.crc_attach(payload, poly)
    llrs = lte.channel_llrs(lte.code_bits(block, f1, f2), ebn0_db,
                            k / (3 * k + 12), rng)
    return dzg_model.Job(tag=tag, k=k, fill=fill, f1=f1, f2=f2,
                         max_iter=max_iter, alg=alg, crc_sel=crc_sel,
                         stop_mode=stop_mode, llrs=llrs.tolist(), bits=block)


def smoke(rng):
    jobs = [
        random_job(rng, 0x100, 40, 3.0),
        random_job(rng, 0x101, 1024, 1.0, alg=1, stop_mode=0),
        random_job(rng, 0x102, 1000, 0.8, fill=16, crc_sel=1, stop_mode=1),
        random_job(rng, 0x103, 6144, 1.0, stop_mode=2, crc_sel=0, max_iter=6),
    ]
    bad = random_job(rng, 0x104, 64, 2.0)
    bad.f1 = 8
    jobs.append(bad)
    short = random_job(rng, 0x105, 64, 2.0)
    short.length_error = -2
    jobs.append(short)
    return jobs


BUILTIN = {"smoke": smoke}

# =============================================================================
# Writers
# =============================================================================

def write_vectors(jobs, out_dir, poly_a=dzg_model.POLY_A,
                  poly_b=dzg_model.POLY_B, nw=dzg_model.NW_MAX):
    os.makedirs(out_dir, exist_ok=True)
    results = [dzg_model.decode_job(j, poly_a, poly_b, nw) for j in jobs]

    with open(os.path.join(out_dir, "in.hex"), "w") as f:
        for job in jobs:
            for last, data in dzg_model.input_beats(job):
                f.write("%d %032x\n" % (last, data))

    with open(os.path.join(out_dir, "out.hex"), "w") as f:
        for job, res in zip(jobs, results):
            for last, user, data in dzg_model.output_beats(job, res):
                f.write("%d %d %016x\n" % (last, user, data))

    with open(os.path.join(out_dir, "jobs.txt"), "w") as f:
        f.write("%-6s %5s %3s %4s %3s %6s %5s %3s\n"
                % ("tag", "K", "F", "iter", "alg", "halves", "crc", "err"))
        for job, res in zip(jobs, results):
            crc = "-" if not res.crc_checked else ("pass" if res.crc_pass else "fail")
            f.write("0x%04x %5d %3d %4d %3d %6d %5s %3d\n"
                    % (job.tag & 0xFFFF, job.k, job.fill, job.max_iter, job.alg,
                       res.halves, crc, res.err))
    return results


def build_jobs(name, seed):
    rng = np.random.default_rng(seed)
    if recipes is not None and name in recipes.NAMES:
        return recipes.build(name, rng)
    if name in BUILTIN:
        return BUILTIN[name](rng)
    known = sorted(BUILTIN) + (list(recipes.NAMES) if recipes else [])
    raise SystemExit("unknown recipe %r, known: %s" % (name, ", ".join(known)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--recipe", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--nw", type=int, default=dzg_model.NW_MAX)
    parser.add_argument("--poly-a", type=lambda s: int(s, 0), default=dzg_model.POLY_A)
    parser.add_argument("--poly-b", type=lambda s: int(s, 0), default=dzg_model.POLY_B)
    args = parser.parse_args()

    jobs = build_jobs(args.recipe, args.seed)
    results = write_vectors(jobs, args.out, args.poly_a, args.poly_b, args.nw)
    errors = sum(r.err != 0 for r in results)
    print("%s: %d jobs (%d rejected) written to %s"
          % (args.recipe, len(jobs), errors, args.out))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# gen_siso_vectors.py : SISO unit test vectors from the reference model
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

import dzg_model as model  # noqa: E402

# =============================================================================
# Cases
# =============================================================================

K_MIN = 40
K_MAX = 6144

# (W, alg, half-iterations, extra gap between half-iterations)
CASES = [
    (32, 0, 4, 0),
    (40, 1, 4, 0),
    (33, 0, 4, 0),
    (35, 1, 4, 3),
    (42, 0, 4, 0),
    (43, 1, 4, 2),
    (50, 1, 4, 0),
    (48, 0, 3, 0),
    (56, 1, 3, 0),
    (64, 1, 4, 0),
    (95, 0, 3, 0),
    (100, 0, 4, 1),
    (191, 1, 3, 0),
    (192, 1, 3, 0),
    (383, 1, 3, 0),
    (767, 0, 4, 0),
    (767, 1, 3, 0),
    (40, 0, 5, 0),
]


def vec_line(vec):
    return " ".join(str(int(v)) for v in list(vec)[1:])


def random_boundary(rng):
    vec = np.zeros(model.STATES, dtype=np.int64)
    vec[1:] = rng.integers(model.NII_MIN, model.NII_MAX + 1, model.STATES - 1)
    return vec


def opt_vec_line(vec):
    return "0" if vec is None else "1 " + vec_line(vec)


def write_case(out, rng, n_log2, worker, w, alg, halves, gap):
    n = 1 << n_log2
    first_worker = worker == 0
    last_worker = worker == n - 1
    tails = [model.tail_vector(rng.integers(-31, 32, 6)) for _ in range(2)]
    out.append(f"{n_log2} {w} {alg} {halves} {gap}")
    out.append(vec_line(tails[0]))
    out.append(vec_line(tails[1]))

    own = [None, None]
    for h in range(1, halves + 1):
        code = (h - 1) % 2
        first_of_job = h == 1
        first_of_code = h <= 2

        # stream ends of the neighbours in this half-iteration, driven on the
        # ports even where the worker must ignore them
        alpha_0 = random_boundary(rng)
        beta_w = random_boundary(rng)
        llr_sys = rng.integers(-31, 32, w)
        llr_par = rng.integers(-31, 32, w)
        ext_sys = rng.integers(-31, 32, w)
        ext_e = rng.integers(-63, 64, w)
        ext_hard = rng.integers(0, 2, w)

        ls = llr_sys if first_of_job else ext_sys
        la = np.zeros(w, dtype=np.int64) if first_of_job else ext_e
        prev = own[code]
        res = model.worker_pass(
            ls.tolist(), llr_par.tolist(), la.tolist(), alg,
            prev.alpha_mid if prev else model.UNIFORM,
            prev.beta_mid if prev else model.UNIFORM,
            None if first_worker else alpha_0,
            tails[code] if last_worker else beta_w,
            nii=prev.nii if prev else None,
            first_of_code=first_of_code,
            first_worker=first_worker,
            last_worker=last_worker,
            alpha_acq=prev.alpha_acq if prev else model.UNIFORM,
            beta_acq=prev.beta_acq if prev else model.UNIFORM)
        own[code] = res

        out.append(f"{code} {int(first_of_job)} {int(first_of_code)}")
        out.append(vec_line(alpha_0))
        out.append(vec_line(beta_w))
        for t in range(w):
            out.append(f"{llr_sys[t]} {llr_par[t]} {ext_hard[t]} {ext_sys[t]} {ext_e[t]} "
                       f"{res.e[t]} {res.hard[t]} {ls[t]}")
        out.append(vec_line(res.alpha_mid))
        out.append(vec_line(res.beta_mid))
        out.append(vec_line(res.alpha_acq))
        out.append(vec_line(res.beta_acq))
        out.append(opt_vec_line(res.alpha_w))
        out.append(opt_vec_line(res.beta_0))
        out.append(str(len(res.nii)))
        for (name, pos), vec in sorted(res.nii.items()):
            out.append(f"{int(name == 'beta')} {pos} {vec_line(vec)}")


def write_tails(path, rng, count):
    out = [str(count)]
    for _ in range(count):
        half = int(rng.integers(0, 2))
        # a quarter of the jobs carries the extreme LLRs
        if rng.integers(0, 4) == 0:
            tails = rng.choice([-31, 31], (2, 2, 6))
        else:
            tails = rng.integers(-31, 32, (2, 2, 6))
        out.append(str(half))
        for stored in range(2):
            out.append(" ".join(str(v) for v in tails[stored].reshape(-1)))
        for code in range(2):
            out.append(vec_line(model.tail_vector(tails[half][code])))
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tail-out")
    parser.add_argument("--worker", type=int, default=0)
    parser.add_argument("--n-log2", type=int, default=3)
    parser.add_argument("--nw", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    if args.tail_out:
        write_tails(args.tail_out, rng, 200)
        return

    # only sub-blocks of a legal K with exactly N workers at this build size
    n = 1 << args.n_log2
    cases = [case for case in CASES
             if K_MIN <= case[0] * n <= K_MAX and (case[0] * n) % 8 == 0
             and model.workers(case[0] * n, args.nw) == n]
    if not cases:
        parser.error("no case has N = %d at NW = %d" % (n, args.nw))
    out = [str(len(cases))]
    for w, alg, halves, gap in cases:
        write_case(out, rng, args.n_log2, args.worker, w, alg, halves, gap)
    with open(args.out, "w") as handle:
        handle.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# qpp_cases.py : QPP test cases and permutation tables
# =============================================================================
"""Writes cases.txt (K f1 f2 per line), pi_<n>.hex with one Pi(j) a line, and
order_<n>_w<W>.hex with the sub-block steps in access order: the reads of
segment 0, the reads of segment 1, the writes of segment 0 and the writes of
segment 1. An order table is written for the W of every build size.
"""

import argparse
import math
import os
import random

FIXED_K = [40, 64, 136, 248, 256, 264, 1024, 2048, 6128, 6136, 6144]
WIN_LEN = 16


def prime_factors(k):
    factors = set()
    d = 2
    while d * d <= k:
        while k % d == 0:
            factors.add(d)
            k //= d
        d += 1
    if k > 1:
        factors.add(k)
    return factors


def qpp(k, f1, f2):
    return [(f1 * j + f2 * j * j) % k for j in range(k)]


def pick_coefficients(k, rng):
    radical = math.prod(prime_factors(k))
    while True:
        f1 = rng.randrange(1, k, 2)
        if math.gcd(f1, k) != 1:
            continue
        f2 = radical * rng.randrange(1, k // radical) if k > radical else 0
        if f2 % 2:
            continue
        pi = qpp(k, f1, f2)
        if len(set(pi)) == k:
            return f1, f2, pi


def workers(k, nw):
    n = 1
    for i in range(1, 6):
        if (1 << i) <= nw and k % (1 << i) == 0 and k >> i >= 32:
            n = 1 << i
    return n


def access_orders(w):
    """Read and write step orders of both segments of a sub-block of W steps.

    Segment 0 reads from S0 - 1 down to 0, segment 1 from S0 up to W - 1. Each
    read stream is cut into windows from its start, the short window first,
    and each window is written in the reverse of its read order.
    """
    s0 = (w + 1) // 2
    reads = [list(range(s0 - 1, -1, -1)), list(range(s0, w))]
    writes = []
    for stream in reads:
        short = len(stream) % WIN_LEN or WIN_LEN
        cuts = [0] + list(range(short, len(stream) + 1, WIN_LEN))
        order = []
        for first, end in zip(cuts, cuts[1:]):
            order += stream[first:end][::-1]
        writes.append(order)
    return reads, writes


def test_ks(rng, count):
    return FIXED_K + [8 * rng.randrange(5, 769) for _ in range(count)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=10)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    ks = test_ks(rng, args.random)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "cases.txt"), "w") as cases:
        for n, k in enumerate(ks):
            f1, f2, pi = pick_coefficients(k, rng)
            cases.write(f"{k} {f1} {f2}\n")
            with open(os.path.join(args.out, f"pi_{n}.hex"), "w") as table:
                table.write("".join(f"{v:04x}\n" for v in pi))
            for w in sorted({k // workers(k, 1 << b) for b in range(6)}):
                reads, writes = access_orders(w)
                with open(os.path.join(args.out, f"order_{n}_w{w}.hex"), "w") as table:
                    table.write("".join(f"{t:04x}\n" for t in sum(reads + writes, [])))


if __name__ == "__main__":
    main()

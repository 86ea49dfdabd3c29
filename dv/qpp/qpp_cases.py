#!/usr/bin/env python3
# =============================================================================
# qpp_cases.py : QPP test cases and permutation tables
# =============================================================================
"""Writes cases.txt (K f1 f2 per line) and pi_<n>.hex, one Pi(j) a line."""

import argparse
import math
import os
import random

FIXED_K = [40, 64, 136, 248, 256, 1024, 2048, 6128, 6136, 6144]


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


if __name__ == "__main__":
    main()

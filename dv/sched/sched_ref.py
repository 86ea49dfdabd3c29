#!/usr/bin/env python3
# =============================================================================
# sched_ref.py : expected step and write-step streams
# =============================================================================
"""Writes the streams of the architecture schedule, cycles counted from c0.

Per half-iteration: a line "K N W S0 S1 code next_c0 events", then one line
per event, "0 cycle seg step seg_first seg_last win_first win_last nii_valid
nii_fold nii_row" for a step control or "1 cycle seg step win_first 0 0 0 0 0
0" for a write step at the write head.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "qpp"))
from qpp_cases import test_ks  # noqa: E402

K_MAX = 6144
WIN_LEN = 16
QPP_RD_LAT = 2
EXT_RD_LAT = 1
XBAR_RD_LAT = 2
IN_LAT = QPP_RD_LAT + EXT_RD_LAT + XBAR_RD_LAT
SISO_LAT = 9
QPP_WR_LAT = 2
XBAR_WR_LAT = 2


def geometry(k, nw):
    n = 1
    for i in range(1, 6):
        if (1 << i) <= nw and k % (1 << i) == 0 and k >> i >= 32:
            n = 1 << i
    w = k // n
    return n, w, (w + 1) // 2, w // 2


def windows(steps):
    """Windows of a segment in stream order, as (first, last) stream indices."""
    count = -(-steps // WIN_LEN)
    first = steps - WIN_LEN * (count - 1)
    bounds = []
    start = 0
    for w in range(count):
        length = first if w == 0 else WIN_LEN
        bounds.append((start, start + length - 1))
        start += length
    return bounds


def stream(seg, w, s0):
    """Sub-block steps of a segment in read order: segment 0 down, segment 1 up."""
    return list(range(s0 - 1, -1, -1)) if seg == 0 else list(range(s0, w))


def half_iteration(k, nw, code):
    n, w, s0, s1 = geometry(k, nw)
    entries = (K_MAX // nw) // WIN_LEN
    shift = s0 - s1
    inner0 = len(windows(s0)) - 1
    events = []
    for seg, steps in ((0, s0), (1, s1)):
        order = stream(seg, w, s0)
        slot_of = (lambda index: index) if seg == 0 else (lambda index: index + shift)
        for number, (first, last) in enumerate(windows(steps)):
            e = slot_of(last)
            for index in range(first, last + 1):
                q = slot_of(index)
                c = 2 * q + seg
                nii = number > 0 and index == first
                entry = (number - 1) if seg == 0 else inner0 + number - 1
                fold, row = (entry // entries, code * entries + entry % entries) if nii else (0, 0)
                events.append((c, 0, seg, order[index], int(index == 0),
                               int(index == steps - 1), int(index == first),
                               int(index == last), int(nii), fold, row))
                # written in the reverse of the read order, from the slot after the last read
                p = 2 * e + 1 - q
                c_write = 2 * p + seg
                at_head = c_write + IN_LAT + SISO_LAT - QPP_WR_LAT
                events.append((at_head, 1, seg, order[index], int(index == last),
                               0, 0, 0, 0, 0, 0))
    events.sort(key=lambda ev: (ev[0], ev[1]))
    next_c0 = (2 * s0 + 2 * (WIN_LEN - 1) + 1 + IN_LAT + SISO_LAT + XBAR_WR_LAT
               - QPP_RD_LAT + 1)
    return (n, w, s0, s1, next_c0), events


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--nw", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=10)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.out, "w") as out:
        for k in test_ks(random.Random(args.seed), args.random):
            for code in (0, 1):
                (n, w, s0, s1, next_c0), events = half_iteration(k, args.nw, code)
                out.write(f"{k} {n} {w} {s0} {s1} {code} {next_c0} {len(events)}\n")
                for ev in events:
                    out.write(" ".join(str(v) for v in ev[1:2] + ev[0:1] + ev[2:]) + "\n")


if __name__ == "__main__":
    main()

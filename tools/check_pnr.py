#!/usr/bin/env python3
# =============================================================================
# check_pnr.py : sign-off checks of a routed layout
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

FIGURE = re.compile(r"^figure (\S+)\s+(\S+)\s*$", re.M)
WALL = re.compile(r"^wall ([\d.]+) s, peak (\d+) KiB", re.M)
ELAPSED = re.compile(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec", re.M)
PORT_DELAY = re.compile(r"^set_(input|output)_delay\b.*?-(min|max)\b", re.M)

CORNERS = ("WC", "BC")

# Figures that must be exactly zero
ZERO = ("unrouted_nets", "wiring_faults", "drc_violations")


def read(path):
    try:
        return Path(path).read_text(errors="replace")
    except OSError as error:
        raise SystemExit(f"FAIL: {error}")


def wall_seconds(text):
    found = WALL.findall(text)
    return float(found[-1][0]) if found else None


def stage_seconds(folder):
    """Sum of the elapsed times that the flow's stage logs report, which a
    call with nothing left to do does not change."""
    total = 0.0
    found = False
    for log in sorted(Path(folder).glob("*.log")):
        for elapsed in ELAPSED.findall(log.read_text(errors="replace")):
            seconds = 0.0
            for part in elapsed.split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
            found = True
    return round(total, 1) if found else None


def main():
    parser = argparse.ArgumentParser(description="Check the routed layout figures.")
    parser.add_argument("timing_log")
    parser.add_argument("--stage-logs", help="the flow's log folder of the layout")
    parser.add_argument("--sdc", help="the routed constraints")
    args = parser.parse_args()

    text = read(args.timing_log)
    if "=== end ===" not in text:
        print(f"FAIL: {args.timing_log} has no end marker: the timing run did not finish")
        return 2
    figures = dict(FIGURE.findall(text))
    failures = []

    needed = ["cells_logic", "cells_all", "macros", "core_area_um2", *ZERO]
    for corner in CORNERS:
        needed += [f"setup_ws_{corner}_ps", f"hold_ws_{corner}_ps"]
    missing = [name for name in needed if name not in figures]
    if missing:
        print(f"FAIL: figures missing: {', '.join(missing)}")
        return 2

    for name, value in figures.items():
        print(f"{name:<24} {value}")
    layout_wall = stage_seconds(args.stage_logs) if args.stage_logs else None
    timing_wall = wall_seconds(text)
    print(f"{'layout_wall_s':<24} {layout_wall if layout_wall is not None else 'not found'}")
    print(f"{'timing_wall_s':<24} {timing_wall if timing_wall is not None else 'not found'}")

    for name in ZERO:
        if int(figures[name]) != 0:
            failures.append(f"{name} is {figures[name]}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = float(figures[f"{check}_ws_{corner}_ps"])
            if slack < 0:
                failures.append(f"{check} slack at {corner} is {slack} ps")

    # Both bounds on the port delays, or hold at the ports was not timed
    if args.sdc:
        bounds = set(PORT_DELAY.findall(read(args.sdc)))
        for direction in ("input", "output"):
            for bound in ("min", "max"):
                if (direction, bound) not in bounds:
                    failures.append(f"no {direction} delay with -{bound} in {args.sdc}")

    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# check_pnr.py : sign-off checks of a routed layout
# =============================================================================

import argparse
import math
import re
import sys
from pathlib import Path

from check_synth import CLOCK_MHZ, sections

FIGURE = re.compile(r"^figure (\S+)\s+(\S+)\s*$", re.M)
WALL = re.compile(r"^wall ([\d.]+) s, peak (\d+) KiB", re.M)
ELAPSED = re.compile(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec", re.M)
PORT = re.compile(r"^port (\S+) (input|output|bidirect|power|ground)$")
SETUP_WARNING = re.compile(r"^Warning: There (?:is|are) (\d+) (.+?)\.$")

# Constraints as written by the timer, one command to a line
CREATE_CLOCK = re.compile(r"^create_clock\b.*?-period ([\d.]+)\s+\[get_ports \{([^}]*)\}\]$")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s+\S+\s+(.*)\[get_ports \{([^}]*)\}\]$")
EXCEPTION = re.compile(r"^(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|"
                       r"set_disable_timing|set_case_analysis)\b")

CORNERS = ("WC", "BC")

# Figures that must be exactly zero
ZERO = ("unrouted_nets", "wiring_faults", "drc_violations")

# Timing exceptions with their reasons. The reset is asynchronous and enters
# through the reset synchronizer, whose output is timed.
ALLOWED_EXCEPTIONS = {
    "set_false_path -from [get_ports {aresetn}]",
}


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


def sdc_commands(text):
    """Commands of a written SDC with continuation lines joined."""
    commands = []
    pending = ""
    for line in text.splitlines():
        if line.lstrip().startswith("#"):
            continue
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        command = " ".join((pending + line).split())
        pending = ""
        if command:
            commands.append(command)
    return commands


# =============================================================================
# Constraints
# =============================================================================

def check_constraints(sdc_text, ports):
    failures = []
    commands = sdc_commands(sdc_text)

    # One clock at the stated frequency
    clocks = [CREATE_CLOCK.match(command) for command in commands
              if command.startswith("create_clock")]
    if len(clocks) != 1 or clocks[0] is None:
        failures.append(f"{len(clocks)} clocks found where one is expected")
        clock_ports = set()
    else:
        period = float(clocks[0].group(1))
        clock_ports = set(clocks[0].group(2).split())
        print(f"{'clock_period_ps':<24} {period}")
        if not period <= 1e6 / CLOCK_MHZ:
            failures.append(f"clock period {period} ps is longer than {CLOCK_MHZ} MHz allows")

    # A minimum and a maximum delay on every port but the clock. A command
    # without -min or -max sets both, as the timer writes equal bounds.
    bounds = {}
    for command in commands:
        match = PORT_DELAY.match(command)
        if not match:
            if command.startswith(("set_input_delay", "set_output_delay")):
                failures.append(f"port delay not parsed: {command}")
            continue
        direction, options, names = match.groups()
        words = options.split()
        given = {b for b in ("min", "max") if f"-{b}" in words} or {"min", "max"}
        for name in names.split():
            bounds.setdefault((direction, name), set()).update(given)
    if not ports:
        failures.append("no port list in the timing log")
    lacking = []
    for name, direction in ports:
        if name in clock_ports:
            continue
        if bounds.get((direction, name)) != {"min", "max"}:
            lacking.append(name)
    print(f"{'ports_without_min_max':<24} {len(lacking)}")
    if lacking:
        failures.append(f"{len(lacking)} ports lack a -min or -max delay, such as {lacking[0]}")

    # Timing exceptions
    for command in commands:
        if EXCEPTION.match(command) and command not in ALLOWED_EXCEPTIONS:
            failures.append(f"timing exception without a reason: {command}")
    return failures


def main():
    parser = argparse.ArgumentParser(description="Check the routed layout figures.")
    parser.add_argument("timing_log")
    parser.add_argument("--stage-logs", help="the flow's log folder of the layout")
    parser.add_argument("--sdc", required=True, help="the constraints written by the timing run")
    args = parser.parse_args()

    text = read(args.timing_log)
    if "=== end ===" not in text:
        print(f"FAIL: {args.timing_log} has no end marker: the timing run did not finish")
        return 2
    figures = dict(FIGURE.findall(text))
    parts = sections(text)
    failures = []

    needed = ["cells_logic", "cells_all", "macros", "core_area_um2", *ZERO]
    for corner in CORNERS:
        needed += [f"setup_ws_{corner}_ps", f"hold_ws_{corner}_ps"]
    missing = [name for name in needed if name not in figures]
    missing += [f"section {name}" for name in ("ports", "constraints") if name not in parts]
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

    # A slack of infinity means that no path was timed
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = float(figures[f"{check}_ws_{corner}_ps"])
            if not math.isfinite(slack) or abs(slack) >= 1e6:
                failures.append(f"{check} slack at {corner} is {slack} ps: no path was timed")
            elif slack < 0:
                failures.append(f"{check} slack at {corner} is {slack} ps")

    # Unclocked registers, unconstrained ends, loops
    for line in parts["constraints"]:
        match = SETUP_WARNING.match(line)
        if match:
            failures.append(f"constraint check: {match.group(1)} {match.group(2)}")
        elif line.strip() and not line.startswith(" "):
            failures.append(f"constraint check line not parsed: {line.strip()}")

    ports = []
    for line in parts["ports"]:
        match = PORT.match(line)
        if not match:
            failures.append(f"port line not parsed: {line.strip()}")
            continue
        if match.group(2) not in ("power", "ground"):
            ports.append(match.groups())
    failures += check_constraints(read(args.sdc), ports)

    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

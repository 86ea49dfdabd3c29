#!/usr/bin/env python3
# =============================================================================
# check_synth.py : checks a gatesyn log and netlist of either block
# =============================================================================

import argparse
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

# Memory arrays that must be built from macros, by instance path, per block
BLOCK_UNITS = {
    "tdec": {
        "LLR buffer": re.compile(r"^u_llrbuf\."),
        "extrinsic memory": re.compile(r"^u_extmem\."),
        "NII store": re.compile(r"^u_nii_store\."),
        "alpha LIFO": re.compile(r"^g_worker\[\d+\]\.u_siso\.u_lifo\."),
    },
    "ldpc": {
        "APP banks": re.compile(r"^u_appmem\."),
        "C2V records": re.compile(r"^u_cnu\.u_rec\."),
        "V2C FIFO": re.compile(r"^u_cnu\.u_upd\.u_fifo\."),
        "hard-bit halves": re.compile(r"^u_egress\.u_halves\."),
    },
    "polar": {
        "traceback buffers": re.compile(r"^u_egress\.u_tbufs\."),
    },
    # one polar decoder unit alone, which holds no macro
    "polar_unit": {},
}
MACRO_CELL = re.compile(r"^\s*(fake(?:ram7|regfile)_\d+x\d+)\s+\\?(\S+)")
WORKER_LIFO = re.compile(r"^g_worker\[(\d+)\]\.u_siso\.u_lifo\.")
WORKER_ANY = re.compile(r"^\s*\S+\s+\\?g_worker\[(\d+)\]\.")
REGISTER_CELL = re.compile(r"^\s*(\S*DFF\S*|\S*DHLx\S*|\S*DLLx\S*)\s+\\?(\S+)")
WRAPPER_REGISTER = re.compile(r"\.u_ram\.(?!rd_sel_q[\[$])")

# The clock of every block
CLOCK_MHZ = 384

SECTION = re.compile(r"^=== (\S+) ===$")
FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met|missed) (?:with|by) (-?\d+) ps")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)")


class CheckError(Exception):
    pass


def sections(text):
    found = defaultdict(list)
    name = None
    for line in text.splitlines():
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            # an empty section, such as no failing groups, still counts as present
            found[name] = found[name]
            continue
        if name:
            found[name].append(line)
    return found


def field(lines, key):
    for line in lines:
        words = line.split()
        if len(words) >= 2 and words[0] == key:
            return words[-1]
    raise CheckError(f"no '{key}' line in the results section")


def parse_log(path):
    text = Path(path).read_text()
    parts = sections(text)
    for name in ("results", "memories", "groups", "endpoints", "end"):
        if name not in parts:
            raise CheckError(f"section '{name}' missing: the run did not finish")

    summary = FLOW_040.search(text)
    if not summary:
        raise CheckError("no FLOW-040 summary line")
    estimate_slack = int(summary.group(6))
    if summary.group(5) == "missed":
        estimate_slack = -abs(estimate_slack)

    results = parts["results"]
    worst = field(results, "worst")
    endpoints = []
    for line in parts["endpoints"]:
        match = ENDPOINT.match(line)
        if match:
            endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    return {
        "cells": int(field(results, "cells")),
        "registers": int(field(results, "registers")),
        "area": float(field(results, "area")),
        "ideal_slack": None if worst == "none" else float(worst),
        "tns": float(field(results, "total")),
        "estimate_slack": estimate_slack,
        "period": int(summary.group(4)),
        "memories": [line for line in parts["memories"] if line.strip()],
        "endpoints": endpoints,
        "groups": [line.split() for line in parts["groups"] if line.strip()],
    }


def parse_netlist(path, units):
    macros = Counter()
    per_unit = defaultdict(Counter)
    lifo_workers = set()
    workers = set()
    wrapper_registers = []
    with open(path) as netlist:
        for line in netlist:
            match = WORKER_ANY.match(line)
            if match:
                workers.add(int(match.group(1)))
            match = MACRO_CELL.match(line)
            if match:
                cell, name = match.groups()
                macros[cell] += 1
                for unit, pattern in units.items():
                    if pattern.match(name):
                        per_unit[unit][cell] += 1
                lifo = WORKER_LIFO.match(name)
                if lifo:
                    lifo_workers.add(int(lifo.group(1)))
                continue
            match = REGISTER_CELL.match(line)
            if match and WRAPPER_REGISTER.search(match.group(2)):
                wrapper_registers.append(match.group(2))
    return macros, per_unit, lifo_workers, workers, wrapper_registers


def check(log_path, netlist_path, worst_count, block):
    units = BLOCK_UNITS[block]
    failures = []
    log = parse_log(log_path)
    macros, per_unit, lifo_workers, workers, wrapper_registers = parse_netlist(netlist_path, units)

    print(f"cells             {log['cells']}")
    print(f"registers         {log['registers']}")
    print(f"area              {log['area']:.1f} um2")
    print(f"period            {log['period']} ps")
    print(f"slack, estimate   {log['estimate_slack']} ps")
    ideal = log["ideal_slack"]
    print(f"slack, ideal      {'none' if ideal is None else f'{ideal:.1f} ps'}")
    print(f"TNS, ideal        {log['tns']:.1f} ps")

    print("macros")
    for cell, count in sorted(macros.items()):
        print(f"  {cell:<20} {count}")
    for unit in units:
        counts = ", ".join(f"{n} {c}" for c, n in sorted(per_unit[unit].items()))
        print(f"  {unit:<20} {counts or 'none'}")
        if not per_unit[unit]:
            failures.append(f"{unit}: no macro")

    # Each worker of the turbo decoder has its own LIFO
    missing = sorted(workers - lifo_workers)
    if block == "tdec" and not workers:
        failures.append("no worker instance found in the netlist")
    elif block == "tdec" and missing:
        failures.append(f"alpha LIFO without macro in workers {missing}")

    # Arrays of the four units that were built from registers
    for line in log["memories"]:
        instance = line.split()[1] if len(line.split()) > 1 else ""
        if any(p.match(instance) for p in units.values()):
            failures.append(f"memory built from registers: {line.strip()}")
    if wrapper_registers:
        failures.append(f"{len(wrapper_registers)} register bits inside RAM wrappers, "
                        f"such as {wrapper_registers[0]}")

    if log["memories"]:
        print("register memories")
        for line in log["memories"]:
            print(f"  {line.strip()}")

    failing = sum(int(group[1]) for group in log["groups"])
    print(f"failing ends, ideal  {failing} in {len(log['groups'])} groups")
    for slack, count, group in log["groups"]:
        print(f"  {float(slack):9.1f} {int(count):6d}  {group}")
    for end, slack, start in log["endpoints"][:worst_count]:
        if slack < 0:
            print(f"  {slack:9.1f}  {start} -> {end}")

    if log["period"] > 1e6 / CLOCK_MHZ:
        failures.append(f"clock period {log['period']} ps is longer than {CLOCK_MHZ} MHz allows")
    if log["estimate_slack"] < 0:
        failures.append(f"clock missed by {-log['estimate_slack']} ps")

    for failure in failures:
        print(f"FAIL: {failure}")
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Check a synthesis log and netlist.")
    parser.add_argument("log")
    parser.add_argument("netlist")
    parser.add_argument("--worst", type=int, default=10)
    parser.add_argument("--block", choices=sorted(BLOCK_UNITS), default="tdec")
    args = parser.parse_args()
    try:
        passed = check(args.log, args.netlist, args.worst, args.block)
    except (CheckError, OSError) as error:
        print(f"FAIL: {error}")
        return 2
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

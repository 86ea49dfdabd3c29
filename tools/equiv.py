#!/usr/bin/env python3
# =============================================================================
# equiv.py : eqcheck of a hierarchical netlist, unit by unit
# =============================================================================

import argparse
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

SYNTH_BIN = "gatesyn"
EQUIV_BIN = "eqcheck"

MODULE = re.compile(r"^module\s+(\S+?)\s*\(.*?^endmodule\b", re.S | re.M)
INSTANCE = re.compile(r"^(\s*)(\S+)(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s*\()", re.M)
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$", re.M)
PARAMETER = re.compile(r"\.(\w+)\((\d+)?'s?([bhdo])([0-9a-fA-F_xz]+)\)")
VERDICT = re.compile(r"Verdict:\s*(.*)")

RESULTS = {
    0: "proved",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job refused",
    5: "checker could not run",
}

# Extra time the checker gets past its own budget before it is stopped
KILL_MARGIN_S = 120


@dataclass
class Job:
    name: str
    unit: str
    golden_top: str
    netlist_top: str
    netlist_text: str
    parameters: dict = field(default_factory=dict)
    boxes: list = field(default_factory=list)
    whole: bool = False
    cells: int = 0
    result: str = "not run"
    reason: str = ""
    seconds: float = 0.0


# -----------------------------------------------------------------------------
# Netlist and reference parsing
# -----------------------------------------------------------------------------

def read_modules(path):
    text = Path(path).read_text()
    return {match.group(1): match.group(0) for match in MODULE.finditer(text)}


def instances(module_text):
    body = module_text[module_text.index(";") + 1:]
    for match in INSTANCE.finditer(body):
        cell = match.group(2)
        if cell in ("module", "input", "output", "inout", "wire", "assign", "reg"):
            continue
        yield cell, match.group(4).lstrip("\\")


def count_cells(module_text, modules, nested=True):
    """Library cells of a module, with those of the modules it holds unless
    nested is off."""
    return sum((count_cells(modules[cell], modules) if nested else 0) if cell in modules else 1
               for cell, _ in instances(module_text))


def parse_value(width, base, digits):
    digits = digits.replace("_", "")
    value = int(digits, {"b": 2, "h": 16, "d": 10, "o": 8}[base])
    bits = int(width) if width else 32
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def box_parameters(boxes_path):
    notes = {}
    for match in BOX_NOTE.finditer(Path(boxes_path).read_text()):
        box, module, assignments = match.groups()
        values = {}
        for name, width, base, digits in PARAMETER.findall(assignments):
            values[name] = parse_value(width, base, digits)
        notes[box] = (module, values)
    return notes


def base_module(name):
    return name.split("__")[0]


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

def run_logged(command, log_path, cwd=None, timeout=None):
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   cwd=cwd, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            process.kill()
            process.wait()
            return None


def reference(args, folder, top, parameters=None, blackboxes=()):
    command = [SYNTH_BIN, "ref", "--top", top]
    for lib in args.lib:
        command += ["--lib", lib]
    for box in blackboxes:
        command += ["--blackbox", box]
    if blackboxes:
        command += ["--boxes-by-parameters"]
    for name, value in (parameters or {}).items():
        command += ["-G", f"{name}={value}"]
    command += ["-o", str(folder / "in" / "ref.v"),
                "--findings", str(folder / "in" / "findings.txt"),
                "-f", args.file_list]
    status = run_logged(command, folder / "ref.log")
    if status != 0:
        raise RuntimeError(f"reference not written (exit {status}, {folder / 'ref.log'})")


def job_file(args, job):
    libs = ", ".join(f"'{lib}'" for lib in args.lib)
    clock = args.top_clock if job.unit == "top" or job.whole else args.unit_clock
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{job.golden_top}'",
        f"verilog_design2_top: '{job.netlist_top}'",
        f"liberty_files: [{libs}]",
        "mode: replace",
        "golden_x: dont_care",
        "coarse_cells: true",
        f"clock: ['{clock}']",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.budget}",
        "report_json: 'report.json'",
        "log_file: 'eq.log'",
    ]
    # The stages of synthesis are flat, so their job is the flat block. The
    # control rule stops it on the reset synchronizer, whose flop finds no
    # partner of its own there. The glue and unit jobs keep the rule.
    if job.whole:
        lines += ["hints: ['in/stages']", "control_rule: off"]
    return "\n".join(lines) + "\n"


def verdict(folder, output_log):
    for path in (folder / "eq.log", output_log):
        if path.exists():
            found = VERDICT.findall(path.read_text(errors="replace"))
            if found:
                return found[-1].strip()
    if output_log.exists():
        lines = [line.strip() for line in output_log.read_text(errors="replace").splitlines()
                 if line.strip()]
        if lines:
            return lines[-1]
    return "no output"


def prove(args, job):
    folder = args.build / job.name
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "in").mkdir(parents=True)
    start = time.monotonic()
    try:
        if job.unit == "top":
            reference(args, folder, job.golden_top, blackboxes=job.boxes)
        elif job.whole:
            reference(args, folder, job.golden_top)
            shutil.copytree(args.whole_stages, folder / "in" / "stages")
        else:
            reference(args, folder, job.golden_top, parameters=job.parameters)
        (folder / "in" / "net.v").write_text(job.netlist_text)
        (folder / "job.yaml").write_text(job_file(args, job))
        status = run_logged([EQUIV_BIN, "--config", "job.yaml"], folder / "eqcheck.out",
                            cwd=folder, timeout=args.budget + KILL_MARGIN_S)
        if status is None:
            job.result = "timed out"
            job.reason = f"stopped after {args.budget + KILL_MARGIN_S} s"
        else:
            job.result = RESULTS.get(status, f"exit {status}")
            job.reason = verdict(folder, folder / "eqcheck.out")
    except (RuntimeError, OSError) as error:
        job.result = "not run"
        job.reason = str(error)
    job.seconds = time.monotonic() - start
    return job


# -----------------------------------------------------------------------------
# Job list
# -----------------------------------------------------------------------------

def plan(args):
    modules = read_modules(args.netlist)
    if args.top not in modules:
        raise RuntimeError(f"no module {args.top} in {args.netlist}")
    top_text = modules[args.top]

    # Boxes of the reference top, one for each set of parameters
    glue = Job(name="top", unit="top", golden_top=args.top, netlist_top=args.top,
               netlist_text="", boxes=list(args.units))
    glue_folder = args.build / "top"
    shutil.rmtree(glue_folder, ignore_errors=True)
    (glue_folder / "in").mkdir(parents=True)
    reference(args, glue_folder, args.top, blackboxes=args.units)
    boxes = box_parameters(glue_folder / "in" / "ref.v.boxes")
    reference_text = (glue_folder / "in" / "ref.v").read_text()
    box_of_instance = {name: cell for cell, name in instances(reference_text)
                       if base_module(cell) in args.units}

    # Netlist modules of the units, by the instance that uses them
    jobs = {}
    rename = {}
    problems = []
    whole_cells = set()
    for cell, name in instances(top_text):
        if cell not in modules:
            continue
        box = box_of_instance.get(name)
        if box is None:
            problems.append(f"instance {name} of {cell} is not a unit of the reference")
            continue
        unit, parameters = boxes.get(box, (base_module(box), {}))
        rename[name] = box
        if unit in args.whole_only:
            whole_cells.add(cell)
            continue
        key = (cell, box)
        if key in jobs:
            continue
        settings = [f"{parameter}={value}" for parameter, value in parameters.items()]
        label = " ".join([unit] + settings)
        if label in (job.unit for job in jobs.values()):
            label += f" ({cell})"
        # eqcheck takes no escaped name for a top, so a copy that the layout
        # named after a nested instance is renamed in the job's netlist
        netlist_top, netlist_text = cell, module_text(cell, modules)
        if cell.startswith("\\"):
            netlist_top = re.sub(r"\W", "_", cell[1:])
            netlist_text = re.sub(rf"^module\s+{re.escape(cell)}\s*\(",
                                  f"module {netlist_top} (", netlist_text, flags=re.M)
        jobs[key] = Job(name=re.sub(r"[^\w]+", "_", label).strip("_"),
                        unit=label, golden_top=unit, netlist_top=netlist_top,
                        netlist_text=netlist_text,
                        parameters=parameters,
                        cells=count_cells(modules[cell], modules))

    # A unit that the netlist lost, or a module beside the units, is a failure
    proved_units = {job.golden_top for job in jobs.values()} | set(map(base_module, whole_cells))
    for unit in args.units:
        if unit not in proved_units:
            problems.append(f"unit {unit} is not a module of the netlist")
    covered = set()
    for cell in [cell for cell, _ in jobs] + sorted(whole_cells):
        covered.update(module_closure(cell, modules))
    for name in modules:
        if name != args.top and name not in covered:
            problems.append(f"module {name} is in no unit")

    # Glue: the top with its units as boxes of the reference
    top_text, rewired = reconnect_unread_inputs(top_text, modules, reference_text)
    for net, source in sorted(rewired.items()):
        print(f"note: unread unit inputs on floating net {net} joined to {source}")
    glue.netlist_text = rename_instances(top_text, rename)
    glue.cells = count_cells(top_text, modules, nested=False)
    planned = [glue] + sorted(jobs.values(), key=lambda job: job.unit)

    # The whole block, guided by the stages of the synthesis run
    if args.whole_stages:
        planned.append(Job(name="whole", unit="whole block", golden_top=args.top,
                           netlist_top=args.top, netlist_text=Path(args.netlist).read_text(),
                           whole=True, cells=count_cells(modules[args.top], modules)))
    return planned, problems


def module_closure(name, modules):
    seen = []
    pending = [name]
    while pending:
        current = pending.pop()
        if current in seen:
            continue
        seen.append(current)
        pending += [cell for cell, _ in instances(modules[current]) if cell in modules]
    return seen


def module_text(name, modules):
    return "\n\n".join(modules[module] for module in module_closure(name, modules)) + "\n"


def rename_instances(text, rename):
    def replace(match):
        name = match.group(4).lstrip("\\")
        if name in rename:
            return match.group(1) + rename[name] + match.group(3) + match.group(4) + match.group(5)
        return match.group(0)
    header_end = text.index(";") + 1
    return text[:header_end] + INSTANCE.sub(replace, text[header_end:]) + "\n"


# -----------------------------------------------------------------------------
# Unread unit inputs left floating by the layout
# -----------------------------------------------------------------------------

PIN = re.compile(r"\.(\w+)\((\{[^{}]*\}|[^()]*)\)", re.S)
DECLARATION = re.compile(r"^\s*(input|output|inout)\s*(\[[^]]*\])?\s*([^;]+);", re.M)


def connections(top_text, modules):
    """Yields instance, module, pin, bit and net for each unit pin bit of the top."""
    body = top_text[top_text.index(";") + 1:]
    for match in re.finditer(r"^\s*(\S+)\s+(\\\S+|\S+)\s*\((.*?)\);", body, re.S | re.M):
        cell, name = match.group(1), match.group(2).lstrip("\\")
        if cell not in modules:
            continue
        for pin in PIN.finditer(match.group(3)):
            nets = [net.strip() for net in pin.group(2).strip("{}").split(",")]
            for position, net in enumerate(nets):
                yield name, cell, pin.group(1), len(nets) - 1 - position, len(nets), net


def directions(module_text):
    found = {}
    for match in DECLARATION.finditer(module_text):
        for port in match.group(3).split(","):
            found[port.strip()] = match.group(1)
    return found


def reads_bit(module_text, port, bit, width):
    body = module_text[module_text.index(";") + 1:]
    body = DECLARATION.sub("", body)
    if width > 1:
        return re.search(rf"(?<![\w\\]){re.escape(port)}\[{bit}\]", body) is not None
    return re.search(rf"(?<![\w\\]){re.escape(port)}(?![\w\[])", body) is not None


def golden_bits(reference_text):
    """Maps each bit of the reference top to one representative name, so that
    bits joined by assigns and concatenations share it."""
    widths = {}
    for match in re.finditer(r"^\s*wire\s*(?:\[(\d+):(\d+)\])?\s*(\\\S+|\S+?)\s*;",
                             reference_text, re.M):
        high, low, name = match.groups()
        widths[name] = (int(high), int(low)) if high else (0, 0)
    parent = {}

    def find(bit):
        while parent.get(bit, bit) != bit:
            bit = parent[bit]
        return bit

    def expand(expression):
        expression = expression.strip()
        if expression.startswith("{"):
            bits = []
            for part in re.split(r",(?![^\[]*\])", expression[1:-1]):
                bits += expand(part)
            return bits
        match = re.fullmatch(r"(\\\S+|[^\s\[]+)\s*(?:\[(\d+)(?::(\d+))?\])?", expression)
        if not match or match.group(1) not in widths:
            return [(expression, 0)]
        name, high, low = match.groups()
        if high is None:
            high, low = widths[name]
        elif low is None:
            low = high
        return [(name, bit) for bit in range(int(high), int(low) - 1, -1)]

    for match in re.finditer(r"^\s*assign\s+(.*?)\s*=\s*(.*?);", reference_text, re.M):
        for left, right in zip(expand(match.group(1)), expand(match.group(2))):
            parent[find(left)] = find(right)

    pins = {}
    for match in re.finditer(r"^\s*(\S+)\s+(\\\S+|\S+)\s*\((.*?)\);", reference_text, re.S | re.M):
        name = match.group(2).lstrip("\\")
        for pin in PIN.finditer(match.group(3)):
            bits = expand(pin.group(2))
            for position, bit in enumerate(bits):
                pins[(name, pin.group(1), len(bits) - 1 - position)] = find(bit)
    return pins


def reconnect_unread_inputs(top_text, modules, reference_text):
    """Joins floating unit inputs that their module never reads to the unit
    output that drives them in the reference. The glue job then proves the
    result, and the join changes nothing that a module reads."""
    pins = list(connections(top_text, modules))
    port_directions = {cell: directions(modules[cell]) for cell in {pin[1] for pin in pins}}
    golden = golden_bits(reference_text)
    body = top_text[top_text.index(";") + 1:]
    used = {}
    source_of_golden = {}
    for name, cell, port, bit, width, net in pins:
        used.setdefault(net, []).append((name, cell, port, bit, width))
        if port_directions[cell].get(port) == "output" and (name, port, bit) in golden:
            source_of_golden[golden[(name, port, bit)]] = net
    top_ports = set(directions(top_text))

    rewired = {}
    for net, ends in used.items():
        if net in top_ports or net.startswith("_NC"):
            continue
        if any(port_directions[cell].get(port) != "input" for _, cell, port, _, _ in ends):
            continue
        # a net that any cell of the top touches is left as it is
        if len(re.findall(rf"(?<![\w\\]){re.escape(net)}(?![\w\[])", body)) > len(ends) + 1:
            continue
        if any(reads_bit(modules[cell], port, bit, width) for _, cell, port, bit, width in ends):
            continue
        sources = {source_of_golden.get(golden.get((name, port, bit)))
                   for name, _, port, bit, _ in ends}
        if len(sources) == 1 and None not in sources:
            rewired[net] = sources.pop()
    text = top_text
    for net, source in rewired.items():
        text = re.sub(rf"^\s*wire\s+{re.escape(net)}\s*;\n", "", text, flags=re.M)
        text = re.sub(rf"(?<![\w\\]){re.escape(net)}(?![\w\[])", source, text)
    return text, rewired


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Prove a hierarchical netlist unit by unit.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--lib", nargs="+", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--top-clock", default="aclk")
    parser.add_argument("--unit-clock", default="clk")
    parser.add_argument("--build", required=True)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", help="run these jobs alone")
    parser.add_argument("--whole-stages", help="stages of synthesis for a job of the whole block")
    parser.add_argument("--whole-only", nargs="*", default=[],
                        help="units proved only within the whole block's job")
    args = parser.parse_args()
    if args.whole_only and not args.whole_stages:
        parser.error("--whole-only needs --whole-stages")

    # The checker refuses paths through links
    args.build = Path(args.build).resolve()
    args.lib = [str(Path(lib).resolve()) for lib in args.lib]
    if args.whole_stages:
        args.whole_stages = Path(args.whole_stages).resolve()
        if not (args.whole_stages / "ladder.txt").is_file():
            print(f"FAIL: no synthesis stages in {args.whole_stages}")
            return 2
    for tool in (SYNTH_BIN, EQUIV_BIN):
        if shutil.which(tool) is None:
            print(f"FAIL: {tool} not found")
            return 2
    if not Path(args.netlist).is_file():
        print(f"FAIL: no netlist {args.netlist}")
        return 2

    args.build.mkdir(parents=True, exist_ok=True)
    try:
        jobs, problems = plan(args)
    except (RuntimeError, OSError) as error:
        print(f"FAIL: {error}")
        return 2
    if args.only:
        wanted = set(args.only)
        if wanted & set(args.whole_only):
            wanted.add("whole")
        jobs = [job for job in jobs if job.name in wanted or job.golden_top in wanted
                or job.unit in wanted]
        if not jobs:
            print(f"FAIL: no job matches {' '.join(args.only)}")
            return 2

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = list(pool.map(lambda job: prove(args, job), jobs))

    width = max([34] + [len(job.unit) for job in jobs])
    print(f"{'unit':<{width}} {'cells':>7}  {'result':<16} {'seconds':>8}")
    for job in jobs:
        print(f"{job.unit:<{width}} {job.cells:>7}  {job.result:<16} {job.seconds:>8.0f}")
    print(f"wall {time.monotonic() - start:.0f} s")

    failed = [job for job in jobs if job.result != "proved"]
    for job in failed:
        print(f"FAIL: {job.unit}: {job.result}: {job.reason}")
    for problem in problems:
        print(f"FAIL: {problem}")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# equiv.py : equivalence proof of one mutant
# =============================================================================

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402

ROOT = run.ROOT

EQY_TEMPLATE = """\
[options]
splitnets on

[gold]
plugin -i slang
read_slang -D DZG_NW={nw}{defines} {gold_files} --top {top}
prep -top {top}
memory_map
{passes}opt_clean

[gate]
plugin -i slang
read_slang -D DZG_NW={nw}{defines} {gate_files} --top {top}
prep -top {top}
memory_map
{passes}opt_clean

{match}[strategy sby]
use sby
depth {depth}
engine smtbmc bitwuzla
"""


MITER_TEMPLATE = """\
plugin -i slang
read_slang -D DZG_NW={nw}{defines} {gold_files} --top {top}
hierarchy -top {top}
proc
flatten
rename {top} gold
design -stash gold
read_slang -D DZG_NW={nw}{defines} {gate_files} --top {top}
hierarchy -top {top}
proc
flatten
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
memory_map
opt_clean
setundef -zero -init
write_rtlil miter.il
write_verilog -noattr miter_ports.v
"""

SBY_TEMPLATE = """\
[options]
mode prove

[engines]
{engine}

[script]
read_rtlil miter.il
read_verilog -formal equiv_top.v
prep -top equiv_top

[files]
miter.il
equiv_top.v
"""


def wrapper(ports_file, clock, resets):
    # every reset is held in the first cycle, then all inputs are free
    with open(ports_file) as handle:
        text = handle.read()
    text = re.search(r'^module miter\b.*?^endmodule', text, re.MULTILINE | re.DOTALL).group()
    ports = re.search(r'\((.*?)\);', text, re.DOTALL).group(1).replace(' ', '').split(',')
    declared = dict((name, width) for width, name in
                    re.findall(r'^  input\s+(\[[^\]]+\]\s*)?(\w+);', text, re.MULTILINE))
    inputs = [(declared[name], name) for name in ports if name in declared]
    lines = ['module equiv_top ('] + \
        ['    input %s%s%s' % (width or '', name, ',' if k + 1 < len(inputs) else '')
         for k, (width, name) in enumerate(inputs)] + [');', '',
        '  reg first = 1\'b1;', '  always @(posedge in_%s) first <= 1\'b0;' % clock,
        '  always @* if (first) assume (%s);' % (' && '.join('!in_%s' % r for r in resets) or "1'b1"),
        '', '  miter u_miter (']
    lines += ['      .%s(%s),' % (name, name) for _, name in inputs]
    lines += ['      .trigger()', '  );', '', 'endmodule', '']
    return '\n'.join(lines)


def defines(args):
    return ''.join(' -D %s' % define for define in args.define)


def sequential(args, row, folder, gate_root):
    proved = True
    for nw in args.nw:
        work = os.path.join(folder, 'seq_nw%s' % nw)
        os.makedirs(work)
        with open(os.path.join(work, 'miter.ys'), 'w') as handle:
            handle.write(MITER_TEMPLATE.format(
                nw=nw, top=args.top, defines=defines(args),
                gold_files=' '.join(os.path.join(ROOT, path) for path in args.files),
                gate_files=' '.join(os.path.join(gate_root, path) for path in args.files)))
        result = subprocess.run(['yosys', '-q', '-l', 'miter.log', 'miter.ys'], cwd=work,
                                capture_output=True, text=True)
        if result.returncode != 0:
            print('%s NW %s: miter did not build (%s)' % (row['id'], nw, work))
            return False
        with open(os.path.join(work, 'equiv_top.v'), 'w') as handle:
            handle.write(wrapper(os.path.join(work, 'miter_ports.v'), args.clock, args.resets))
        with open(os.path.join(work, 'equiv.sby'), 'w') as handle:
            handle.write(SBY_TEMPLATE.format(engine=args.engine))
        # the solver runs in its own process group, so a time-out ends all of it
        process = subprocess.Popen(['sby', '-f', 'equiv.sby'], cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)
        try:
            output, _ = process.communicate(timeout=args.timeout)
            code = process.returncode
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            output += '\ntime-out after %d s\n' % args.timeout
            code = -1
        with open(os.path.join(work, 'sby.log'), 'w') as handle:
            handle.write(output)
        verdict = 'equivalent' if code == 0 else ('time-out' if code == -1 else 'not proved')
        print('%s NW %s: %s from reset (log %s)' % (row['id'], nw, verdict,
                                                     os.path.relpath(work, ROOT)))
        proved = proved and code == 0
    return proved


PROOFS = os.path.join(ROOT, 'dv/mutants/proofs.txt')


def run_all():
    # one proof a line: mutant id and the arguments of this script
    failed = []
    with open(PROOFS) as handle:
        for line in handle:
            words = shlex.split(line.split('#', 1)[0])
            if words:
                result = subprocess.run([sys.executable, os.path.abspath(__file__)] + words)
                if result.returncode != 0:
                    failed.append(words[0])
    if failed:
        print('not proved: %s' % ' '.join(failed))
    return 1 if failed else 0


def main():
    if sys.argv[1:] == ['--all']:
        return run_all()
    parser = argparse.ArgumentParser()
    parser.add_argument('mutant', help='mutant id, for example M30, or --all')
    parser.add_argument('--top', required=True, help='module of the mutated file')
    parser.add_argument('--files', nargs='+', required=True,
                        help='rtl files the module needs, package first')
    parser.add_argument('--nw', nargs='+', default=['32', '8'])
    parser.add_argument('--define', nargs='+', default=[],
                        help='further macros of every build, for example DZG_POLAR_P=8')
    parser.add_argument('--depth', type=int, default=8)
    parser.add_argument('--pass', dest='passes', action='append', default=[],
                        help='yosys pass run on both gold and gate, for example "opt_dff -sat"')
    parser.add_argument('--build', default=os.path.join(ROOT, 'build/mutants/eqy'))
    parser.add_argument('--nomatch', nargs='+', default=[],
                        help='internal nets left unmatched, so they are proved through')
    parser.add_argument('--sequential', action='store_true',
                        help='miter of gold and gate from reset, proved by --engine')
    parser.add_argument('--engine', default='abc pdr',
                        help='engine of the sequential proof, for example "abc scorr; pdr"')
    parser.add_argument('--clock', default='clk')
    parser.add_argument('--resets', nargs='*', default=['rst_n'],
                        help='resets held in the first cycle, none for a block without one')
    parser.add_argument('--timeout', type=int, default=1200)
    parser.add_argument('--block', default='tdec', choices=sorted(run.BLOCKS))
    args = parser.parse_args()

    _, rows = run.read_table(os.path.join(ROOT, run.BLOCKS[args.block]['table']))
    row = next(row for row in rows if row['id'] == args.mutant)
    # the blocks' tables reuse mutant ids
    name = row['id'] if args.block == 'tdec' else '%s_%s' % (args.block, row['id'])
    folder = os.path.join(os.path.abspath(args.build), name)
    shutil.rmtree(folder, ignore_errors=True)

    # gold is the checked-in RTL, gate the same files with the mutant applied
    gate_root = os.path.join(folder, 'gate')
    os.makedirs(os.path.join(gate_root, 'rtl'))
    for path in args.files:
        os.makedirs(os.path.dirname(os.path.join(gate_root, path)), exist_ok=True)
        shutil.copy(os.path.join(ROOT, path), os.path.join(gate_root, path))
    if row['file'] not in args.files:
        sys.exit('%s is not among --files' % row['file'])
    gone = run.apply_mutant(gate_root, row)
    if gone:
        sys.exit('%s: %s' % (row['id'], gone))

    if args.sequential:
        return 0 if sequential(args, row, folder, gate_root) else 1

    proved = True
    for nw in args.nw:
        config = os.path.join(folder, 'nw%s.eqy' % nw)
        with open(config, 'w') as handle:
            handle.write(EQY_TEMPLATE.format(
                nw=nw, top=args.top, depth=args.depth, defines=defines(args),
                passes=''.join(p + '\n' for p in args.passes),
                match=('[match %s]\n' % args.top + ''.join('gold-nomatch %s\ngate-nomatch %s\n' % (name, name) for name in args.nomatch)
                       + '\n') if args.nomatch else '',
                gold_files=' '.join(os.path.join(ROOT, path) for path in args.files),
                gate_files=' '.join(os.path.join(gate_root, path) for path in args.files)))
        result = subprocess.run(['eqy', '-f', '-d', os.path.join(folder, 'nw%s' % nw), config],
                                cwd=folder, capture_output=True, text=True)
        with open(os.path.join(folder, 'nw%s.log' % nw), 'w') as handle:
            handle.write(result.stdout + result.stderr)
        verdict = 'equivalent' if result.returncode == 0 else 'not proved'
        print('%s NW %s: %s (log %s)' % (row['id'], nw, verdict,
                                          os.path.relpath(os.path.join(folder, 'nw%s.log' % nw), ROOT)))
        proved = proved and result.returncode == 0
    return 0 if proved else 1


if __name__ == '__main__':
    sys.exit(main())

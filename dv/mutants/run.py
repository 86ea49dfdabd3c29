#!/usr/bin/env python3
# =============================================================================
# run.py : apply mutants to copies and run their tests
# =============================================================================

import argparse
import concurrent.futures
import csv
import io
import os
import re
import shutil
import subprocess
import sys
import time

from blocks import BLOCKS, rtl_sources

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# a survivor with one of these statuses in the table is accepted
ACCEPTED = ('waived', 'equivalent')

CLEAN_LOGS = {}


# =============================================================================
# Table
# =============================================================================

def read_table(path):
    with open(path) as handle:
        text = handle.read()
    header = [line for line in text.split('\n') if line.startswith('#')]
    body = '\n'.join(line for line in text.split('\n') if not line.startswith('#'))
    rows = list(csv.DictReader(io.StringIO(body)))
    return header, rows


def write_status(path, results):
    # only the status column of existing rows changes
    header, rows = read_table(path)
    fields = ['id', 'file', 'line', 'unit', 'class', 'operator', 'old', 'new', 'test', 'status']
    with open(path, 'w', newline='') as handle:
        for line in header:
            handle.write(line + '\n')
        writer = csv.DictWriter(handle, fieldnames=fields, lineterminator='\n')
        writer.writeheader()
        for row in rows:
            if row['id'] in results and not row['status'].startswith(ACCEPTED):
                row['status'] = results[row['id']]
            writer.writerow(row)


def listed(tree, name, block):
    # the list that names a test, units first
    for kind, path in BLOCKS[block]['lists']:
        with open(os.path.join(tree, path)) as handle:
            for line in handle:
                words = line.split('#', 1)[0].split()
                if words and words[0] == name:
                    return kind, path
    return None, None


# =============================================================================
# Copies
# =============================================================================

def make_copy(folder):
    tree = os.path.join(folder, 'tree')
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT, tree, symlinks=True,
                    ignore=lambda path, names: [name for name in names
                                                if path == ROOT and name in ('build', '.git')])
    return tree


def apply_mutant(tree, row):
    path = os.path.join(tree, row['file'])
    if not os.path.exists(path):
        return 'line gone'
    with open(path) as handle:
        lines = handle.read().split('\n')
    number = int(row['line'])
    matches = [k for k, line in enumerate(lines, 1) if line.strip() == row['old']]
    if not matches:
        return 'line gone'
    # the RTL may have moved since the draw; the nearest exact match is taken
    number = min(matches, key=lambda k: abs(k - number))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row['new']
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines))
    return None


def slang_builds(tree, log, block):
    files = [os.path.join(tree, path) for path in rtl_sources(tree, block)]
    with open(os.path.join(tree, 'dv/macros/macros.f')) as handle:
        files += [os.path.join(tree, line.strip()) for line in handle if line.strip()]
    ok = True
    with open(log, 'w') as out:
        for define in BLOCKS[block]['defines']:
            result = subprocess.run(['slang', '--top', BLOCKS[block]['top'], '-q', define] + files,
                                    capture_output=True, text=True)
            out.write(result.stdout + result.stderr)
            ok = ok and result.returncode == 0
    return ok


# =============================================================================
# One run
# =============================================================================

def run_test(tree, test, args, timeout, clean_log=''):
    kind, path = listed(tree, test, args.block)
    if kind is None:
        return 'no such test', '', 0.0
    command = [sys.executable, os.path.join(tree, 'dv/run_tests.py'), '--list', path,
               '--build', os.path.join(tree, 'build/run'), '--only', test, '--jobs', '1',
               '--timeout', str(int(timeout)), '--known', os.devnull, '--sim', args.sim]
    if kind == 'top':
        command += ['--top', 'tb', '--files', args.top_files,
                    '--recipes', BLOCKS[args.block]['recipes']] + list(BLOCKS[args.block]['runner'])
    start = time.time()
    try:
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True,
                                timeout=timeout + 120)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return 'time-out', '', time.time() - start
    seconds = time.time() - start
    log = os.path.join(tree, 'build/run', test, 'sim.log')
    sim = open(log).read() if os.path.exists(log) else ''
    line = next((l for l in output.split('\n') if re.match(r'^(PASS|FAIL|KNOWN)\s', l)), '')
    if line.startswith('PASS'):
        return 'pass', line, seconds
    if 'wall-clock time-out' in line:
        return 'time-out', line, seconds
    if 'vector generation failed' in line:
        return 'no vectors', line, seconds
    evidence = failure_evidence(sim, clean_log)
    if evidence:
        return 'fail', evidence, seconds
    # a run that gave no verdict may not have built, so it is no kill
    return 'no verdict', line, seconds


def failure_evidence(sim, clean_log):
    # A testbench verdict, watchdog or checker message names its file under dv/.
    # Lines the unmutated run printed too are not evidence.
    clean = set(clean_log.split('\n'))
    for line in sim.split('\n'):
        if re.search(r'\bTEST \S+ FAIL', line):
            return line.strip()
    for line in sim.split('\n'):
        if line not in clean and re.search(r'\bdv/\S+:\d+', line) \
                and re.search(r'(?i)fail|error|time-?out|watchdog|mismatch|expired', line):
            return line.strip()
    return ''


def baseline(test, args):
    folder = os.path.join(args.build, 'baseline', test)
    tree = make_copy(folder)
    verdict, line, seconds = run_test(tree, test, args, args.timeout)
    log = os.path.join(tree, 'build/run', test, 'sim.log')
    CLEAN_LOGS[test] = open(log).read() if os.path.exists(log) else ''
    return test, verdict, line, seconds


STATUS_OF = {'pass': 'survived', 'fail': 'killed', 'time-out': 'time-out',
             'no such test': 'no such test', 'no vectors': 'no vectors',
             'no verdict': 'no verdict'}


def run_mutant(row, args, limits, extra):
    folder = os.path.join(args.build, row['id'])
    tree = make_copy(folder)
    gone = apply_mutant(tree, row)
    if gone:
        return row['id'], gone, ''
    if not slang_builds(tree, os.path.join(folder, 'build.log'), args.block):
        return row['id'], 'did not build', ''
    verdict, line, seconds = run_test(tree, row['test'], args,
                                      limits.get(row['test'], args.timeout),
                                      CLEAN_LOGS.get(row['test'], ''))
    status = STATUS_OF[verdict]

    # tests added for a survivor or a time-out of the drawn test
    for test in extra.get(row['id'], []):
        if status == 'killed':
            break
        verdict, line, seconds = run_test(tree, test, args, limits.get(test, args.timeout),
                                          CLEAN_LOGS.get(test, ''))
        if verdict == 'fail':
            status = 'killed by %s' % test
        else:
            line = '%s gives %s; %s' % (test, verdict, line)
    if not args.keep and status.startswith('killed'):
        shutil.rmtree(tree, ignore_errors=True)
    return row['id'], status, line


def read_extra(path):
    extra = {}
    if os.path.exists(path):
        with open(path) as handle:
            body = '\n'.join(line for line in handle if not line.startswith('#'))
        for row in csv.DictReader(io.StringIO(body)):
            extra.setdefault(row['id'], []).append(row['test'])
    return extra


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--sim', required=True, help='simulator command template')
    parser.add_argument('--top-files', required=True, help='file lists of the top-level tests')
    parser.add_argument('--block', default='tdec', choices=sorted(BLOCKS))
    parser.add_argument('--table', help='mutant table, the block\'s own by default')
    parser.add_argument('--extra', help='tests added for survivors, the block\'s own by default')
    parser.add_argument('--build', default=os.path.join(ROOT, 'build/mutants'))
    parser.add_argument('--only', nargs='*', default=[])
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--timeout', type=int, default=900, help='wall-clock seconds of a run')
    parser.add_argument('--update', action='store_true', help='write the status column')
    parser.add_argument('--keep', action='store_true', help='keep the copies of killed mutants')
    parser.add_argument('--baseline-only', action='store_true', help='run the unmutated tests only')
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.table = args.table or os.path.join(ROOT, BLOCKS[args.block]['table'])
    args.extra = args.extra or os.path.join(ROOT, BLOCKS[args.block]['extra'])

    _, rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row['id'] in args.only]

    # every test runs once unmutated, and sets the wall-clock limit of its mutants
    extra = read_extra(args.extra)
    tests = sorted({row['test'] for row in rows} |
                   {test for row in rows for test in extra.get(row['id'], [])})
    limits = {}
    clean = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, verdict, line, seconds in pool.map(lambda t: baseline(t, args), tests):
            clean[test] = verdict
            limits[test] = min(args.timeout, max(120, 10 * seconds))
            print('baseline %-20s %-12s %6.1f s  %s' % (test, verdict, seconds, line), flush=True)

    if args.baseline_only:
        return 0 if all(verdict == 'pass' for verdict in clean.values()) else 1

    results = {}
    runnable = [row for row in rows if clean[row['test']] == 'pass']
    for test, verdict in clean.items():
        if verdict != 'pass':
            for ids in extra.values():
                if test in ids:
                    ids.remove(test)
    for row in rows:
        if clean[row['test']] != 'pass':
            results[row['id']] = 'baseline %s' % clean[row['test']]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, status, line in pool.map(lambda r: run_mutant(r, args, limits, extra),
                                            runnable):
            results[ident] = status
            print('%-4s %-14s %s' % (ident, status, line), flush=True)

    survivors = []
    print()
    print('%-4s %-24s %-5s %-8s %-9s %-16s %s' % ('id', 'file', 'line', 'class', 'operator',
                                                   'test', 'result'))
    for row in rows:
        status = results.get(row['id'], '')
        accepted = row['status'].startswith(ACCEPTED)
        # a row whose line is gone or that does not build leaves the table, and a
        # run that could not be judged fails like a survivor
        if not status.startswith('killed') and status not in ('line gone', 'did not build') \
                and not accepted:
            survivors.append(row['id'])
        print('%-4s %-24s %-5s %-8s %-9s %-16s %s%s' % (
            row['id'], os.path.basename(row['file']), row['line'], row['class'][:8],
            row['operator'][:9], row['test'], status, ' (%s)' % row['status'] if accepted else ''))
    counts = {}
    for status in results.values():
        counts[status] = counts.get(status, 0) + 1
    print(', '.join('%d %s' % (count, status) for status, count in sorted(counts.items())))

    if args.update:
        write_status(args.table, results)
    if survivors:
        print('not killed: %s' % ' '.join(survivors))
        return 1
    return 0


if __name__ == '__main__':
    sys.exit(main())

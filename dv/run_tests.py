#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run testbench lists and count the results
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


# =============================================================================
# Lists
# =============================================================================

def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split('#', 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split('#', 1)[0].strip()
                if line:
                    name, _, reason = line.partition(' ')
                    known[name] = reason.strip()
    return known


# =============================================================================
# One test
# =============================================================================

def run_one(test, args):
    start = time.time()
    folder = os.path.join(args.build, test['name'])
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, 'sim.log')

    # vectors from a generator script, given as script:arg:arg with {folder}, {seed}, {nw},
    # or from a recipe of the reference model
    gen = None
    if test['recipe'].endswith('.py') or '.py:' in test['recipe']:
        words = [word.format(folder=folder, seed=test['seed'], nw=args.nw)
                 for word in test['recipe'].split(':')]
        gen = [sys.executable, os.path.join(ROOT, words[0])] + words[1:]
    elif test['recipe'] != '-':
        gen = [sys.executable, os.path.join(ROOT, args.recipes),
               '--recipe', test['recipe'], '--seed', test['seed'],
               '--out', folder, '--nw', str(args.nw)]
    if gen:
        result = subprocess.run(gen, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            with open(log, 'w') as handle:
                handle.write(result.stdout + result.stderr)
            return test['name'], False, 'vector generation failed', time.time() - start

    # F=path reads a list whose paths count from the list's own folder
    files = ' '.join('-F ' + path[2:] if path.startswith('F=') else '-f ' + path
                     for path in test['files'].split(','))
    command = args.sim.format(top=test['top'], seed=test['seed'], folder=folder,
                              name=test['name'], files=files)
    # RANDOM_STATE asks for a random initial state of the design
    random_state = getattr(args, 'random', '') or ''
    command += ' ' + ' '.join(random_state.format(seed=test['seed']) if word == 'RANDOM_STATE'
                              else word.format(folder=folder, seed=test['seed'], nw=args.nw)
                              for word in test['plusargs'])
    try:
        result = subprocess.run(shlex.split(command), cwd=ROOT, capture_output=True,
                                text=True, timeout=args.timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b'').decode(errors='replace') if isinstance(expired.stdout, bytes) \
            else (expired.stdout or '')
        output += '\nwall-clock time-out\n'
        code = -1
    with open(log, 'w') as handle:
        handle.write(output)

    # a verdict is "TEST name PASS", "TEST name FAIL: why", or a line that starts with PASS or FAIL
    # a simulator may put its own message prefix before a verdict that comes through $error
    verdicts = re.findall(r'(?:^|\bTEST (\S+) )(PASS\b.*|FAIL\b.*)$', output, re.MULTILINE)
    passed = code == 0 and len(verdicts) == 1 and verdicts[0][1].startswith('PASS')
    if passed:
        reason = ''
    elif verdicts:
        reason = verdicts[-1][1]
    elif code == -1:
        reason = 'wall-clock time-out'
    else:
        reason = 'no verdict, exit code %d' % code
    return test['name'], passed, reason, time.time() - start


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--list', required=True, action='append')
    parser.add_argument('--top', help='top of every test, for lists of name recipe seed plusargs')
    parser.add_argument('--files', help='file lists of every test, with --top')
    parser.add_argument('--sim', required=True)
    parser.add_argument('--build', required=True)
    parser.add_argument('--nw', type=int, default=32)
    parser.add_argument('--recipes', default='dv/tests/recipes.py',
                        help='recipe script of the model, relative to the repository')
    parser.add_argument('--known', default=os.path.join(ROOT, 'dv/tests/known_issues.txt'))
    parser.add_argument('--only', nargs='*', default=[])
    parser.add_argument('--skip', nargs='*', default=[])
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--random', default='', help='options for a random initial state, with {seed}')
    parser.add_argument('--timeout', type=int, default=1800)
    args = parser.parse_args()

    tests = []
    for path in args.list:
        for row in read_table(path):
            if args.top:
                row = [row[0], args.top, args.files] + row[1:]
            # name top files recipe seed plusargs...
            tests.append({'name': row[0], 'top': row[1], 'files': row[2], 'recipe': row[3],
                          'seed': row[4], 'plusargs': row[5:]})
    if args.only:
        tests = [test for test in tests if test['name'] in args.only]
    tests = [test for test in tests if test['name'] not in args.skip]
    known = read_known(args.known)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, passed, reason, seconds in pool.map(lambda test: run_one(test, args), tests):
            tag = 'PASS' if passed else ('KNOWN' if name in known else 'FAIL')
            print('%-6s %-24s %6.1f s  %s' % (tag, name, seconds, reason), flush=True)
            results.append((name, passed))

    passed = sum(1 for _, ok in results if ok)
    known_failed = [name for name, ok in results if not ok and name in known]
    failed = [name for name, ok in results if not ok and name not in known]
    for name in known_failed:
        print('known issue: %s (%s)' % (name, known[name]))
    for name in failed:
        print('failed: %s, log in %s' % (name, os.path.join(args.build, name, 'sim.log')))
    print('%d passed, %d failed' % (passed, len(failed)))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())

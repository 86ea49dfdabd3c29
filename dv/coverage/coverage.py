#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the RTL under Verilator
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shlex
import subprocess
import sys
import time
import types

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, 'dv'))
import run_tests  # noqa: E402

# The runner's nw is the build's Z_MAX for the LDPC decoder and L_MAX for the
# polar one. With cover_all the cover points are bound into the unit builds
# too, wherever their targets exist. Tests that match an unsupported pattern do
# not run under Verilator and are listed as skipped.
BLOCKS = {
    'tdec': {
        'build':      'build/coverage',
        'units':      'dv/tests/units.txt',
        'tests':      'dv/tests/tests.txt',
        'top_files':  'rtl/dzg_tdec.f,dv/macros/macros.f,dv/checkers/checkers.f,dv/tb/tb.f',
        'recipes':    'dv/tests/recipes.py',
        'known':      'dv/tests/known_issues.txt',
        'nw':         32,
        'cover_file': 'dv/coverage/dzg_cover.sv',
        'cover_inst': ['u_tdec_cover.'],
        'cover_all':  False,
        'vlt_file':   'dv/coverage/dzg_coverage.vlt',
        'exclusions': 'dv/coverage/exclusions.txt',
        'slow':       ['halfiter_sweep'],
        'rtl':        ['rtl/*'],
    },
    'ldpc': {
        'build':      'build/ldpc-coverage',
        'units':      'dv/tests/ldpc_units.txt',
        'tests':      'dv/tests/ldpc_tests.txt',
        'top_files':  'rtl/dzg_ldpc.f,dv/macros/macros.f,dv/ldpc/checkers/checkers.f,dv/ldpc/tb/tb.f',
        'recipes':    'dv/tests/ldpc_recipes.py',
        'known':      'dv/tests/ldpc_known_issues.txt',
        'nw':         384,
        'cover_file': 'dv/coverage/dzg_ldpc_cover.sv',
        'cover_inst': ['u_ldpc_cover.', 'u_issue_cover.'],
        'cover_all':  True,
        'vlt_file':   'dv/coverage/dzg_ldpc_coverage.vlt',
        'exclusions': 'dv/coverage/ldpc_exclusions.txt',
        'slow':       ['ldpc_sweep'],
        'rtl':        ['rtl/dzg_ldpc*.sv', 'rtl/dzg_ram_sp_wide.sv'],
    },
    'polar': {
        'build':      'build/polar-coverage',
        'units':      'dv/tests/polar_units.txt',
        'tests':      'dv/tests/polar_tests.txt',
        'top_files':  'rtl/dzg_polar.f,dv/macros/macros.f,dv/polar/tb/tb.f',
        'recipes':    'dv/tests/polar_recipes.py',
        'known':      'dv/tests/polar_known_issues.txt',
        'nw':         8,
        'cover_file': 'dv/coverage/dzg_polar_cover.sv',
        'cover_inst': ['u_polar_cover.', 'u_list_cover.'],
        'cover_all':  True,
        'vlt_file':   'dv/coverage/dzg_polar_coverage.vlt',
        'exclusions': 'dv/coverage/polar_exclusions.txt',
        # Verilator folds a $past of a variable index in the psum checker to X
        # unless this pass is off, and the sched checker fails either way, so
        # the top-level builds leave out the checker list.
        'options':    ['-fno-const-before-dfg'],
        # unit builds at the top-level sizes, whose lines the top-level tests reach
        'slow':       ['list_l8_mixed', 'list_l8_crc', 'list_l8_max', 'list_l8_ties', 'list_l8_small',
                       'list_l4_p16', 'list_l8_p4_n9', 'construct_n10_s1', 'construct_n10_s2'],
        'unsupported': {
            'sched_*':   'sched checker: $past of a variable index, and inside with enum items',
            'pe_*':      'pe checker: inside with enum items, without the constant pass',
            'egress_*':  'internal Verilator error on the fork of the soft-reset phase',
            'ingress_*': 'expected descriptors read back wrong from the vector file',
            'regs_s1':   'event cycles counted wrong by the testbench',
        },
        'rtl':        ['rtl/dzg_polar*.sv', 'rtl/dzg_axil_slave.sv', 'rtl/dzg_beat_packer.sv'],
    },
}

# set from --block before any build or report
BLOCK = BLOCKS['tdec']

# The testbenches print their own verdict, so lint warnings are logged and not fatal.
VERILATOR = ['verilator', '--binary', '--timing', '--assert', '-Wall', '-Wno-fatal',
             '--coverage-line', '--coverage-user', '--x-assign', 'unique', '--x-initial', 'unique']

# Compile speed matters more than run speed for these short tests.
MAKE_FLAGS = 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'


# =============================================================================
# Builds
# =============================================================================

def split_files(text):
    words = []
    for path in text.split(','):
        words += ['-F', path[2:]] if path.startswith('F=') else ['-f', path]
    return words


def split_options(words):
    build = [word for word in words if word.startswith(('-D', '-G'))]
    run = [word for word in words if not word.startswith(('-D', '-G'))]
    return build, run


def build_key(top, file_words, build_options):
    text = ' '.join([top] + file_words + sorted(build_options))
    return '%s_%s' % (top, hashlib.sha1(text.encode()).hexdigest()[:10])


def build_one(key, top, file_words, build_options, cover, longest, args):
    folder = os.path.join(args.build, 'obj', key)
    log = os.path.join(args.build, 'obj', key + '.log')
    os.makedirs(folder, exist_ok=True)
    extra = [BLOCK['cover_file']] if cover and os.path.exists(os.path.join(ROOT, BLOCK['cover_file'])) else []
    # the top-level build is the longest, so it takes the make jobs of the whole run
    make_jobs = args.jobs if longest and args.top_make_jobs else args.make_jobs
    command = VERILATOR + BLOCK.get('options', []) + [
        '--top-module', top, '-Mdir', folder, '-o', 'Vsim',
        '-j', str(make_jobs), '-MAKEFLAGS', MAKE_FLAGS, BLOCK['vlt_file']] + \
        build_options + file_words + extra
    start = time.time()
    with open(log, 'w') as handle:
        handle.write(' '.join(shlex.quote(word) for word in command) + '\n')
        handle.flush()
        code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    return key, code == 0, log, time.time() - start


# =============================================================================
# Test runs
# =============================================================================

def read_tests(args):
    tests = []
    for row in run_tests.read_table(os.path.join(ROOT, args.units)):
        tests.append({'name': row[0], 'top': row[1], 'files': row[2], 'recipe': row[3],
                      'seed': row[4], 'plusargs': row[5:], 'list': 'units'})
    for row in run_tests.read_table(os.path.join(ROOT, args.tests)):
        tests.append({'name': row[0], 'top': 'tb', 'files': args.top_files, 'recipe': row[1],
                      'seed': row[2], 'plusargs': row[3:], 'list': 'top'})
    if args.only:
        tests = [test for test in tests if test['name'] in args.only]
    unsupported = BLOCK.get('unsupported', {})
    return [test for test in tests if test['name'] not in args.skip
            and not any(fnmatch.fnmatch(test['name'], pattern) for pattern in unsupported)]


def exec_binary(argv):
    # called by run_tests.run_one in place of the simulator: --exec BUILD TOP SEED FOLDER -- files options
    build, top, seed, folder = argv[:4]
    words = argv[5:]
    file_words = []
    index = 0
    while index < len(words) and words[index] in ('-f', '-F'):
        file_words += words[index:index + 2]
        index += 2
    build_options, run_options = split_options(words[index:])
    binary = os.path.join(build, 'obj', build_key(top, file_words, build_options), 'Vsim')
    if not os.path.exists(binary):
        print('FAIL: no Verilator build for this test (%s)' % binary)
        return 1
    # Flops start at zero. With random values a SISO checker assertion fires at
    # the first clock edge, before the reset reaches it.
    command = [binary] + run_options + [
        '+verilator+seed+%s' % seed, '+verilator+rand+reset+0',
        '+verilator+coverage+file+%s' % os.path.join(folder, 'coverage.dat')]
    return subprocess.run(command, cwd=ROOT).returncode


def run_all(tests, args):
    here = os.path.relpath(os.path.abspath(__file__), ROOT)
    sim = '%s %s --exec %s {top} {seed} {folder} -- {files} +VECDIR={folder} +TEST={name}' % (
        sys.executable, here, args.build)
    options = types.SimpleNamespace(sim=sim, nw=BLOCK['nw'], timeout=args.timeout, build=None,
                                    recipes=BLOCK['recipes'])
    known = run_tests.read_known(os.path.join(ROOT, BLOCK['known']))

    def one(test):
        local = types.SimpleNamespace(**vars(options))
        local.build = os.path.join(args.build, test['list'])
        dat = os.path.join(local.build, test['name'], 'coverage.dat')
        if os.path.exists(dat):
            os.remove(dat)
        return run_tests.run_one(test, local) + (dat,)

    failed = []
    data = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, passed, reason, seconds, dat in pool.map(one, tests):
            tag = 'PASS' if passed else ('KNOWN' if name in known else 'FAIL')
            print('%-6s %-24s %7.1f s  %s' % (tag, name, seconds, reason), flush=True)
            if not passed and name not in known:
                failed.append(name)
            if os.path.exists(dat):
                data.append(dat)
            else:
                print('       %s wrote no coverage data' % name)
    return failed, data


# =============================================================================
# Coverage data
# =============================================================================

def parse_dat(path):
    points = []
    with open(path, errors='replace') as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith('# SystemC::Coverage'):
        raise ValueError('%s is not a Verilator coverage file' % path)
    for line in lines[1:]:
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise ValueError('%s: cannot parse %r' % (path, line[:80]))
        fields = {}
        for item in match.group(1).split('\x01'):
            if item:
                name, _, value = item.partition('\x02')
                fields[name] = value
        if 'f' not in fields or 'l' not in fields or 't' not in fields:
            raise ValueError('%s: point without file, line or type: %r' % (path, line[:80]))
        fields['f'] = os.path.normpath(fields['f'])
        fields['count'] = int(match.group(2))
        points.append(fields)
    return points


def source_lines(point):
    text = point.get('S')
    if not text:
        return [int(point['l'])]
    found = []
    for part in text.split(','):
        low, _, high = part.partition('-')
        found += range(int(low), int(high or low) + 1)
    return found


def read_exclusions(path):
    # file | anchor text | number of lines | kind | reason
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith('#'):
                continue
            parts = [part.strip() for part in line.split('|')]
            if len(parts) != 5 or not parts[4]:
                raise ValueError('%s:%d: expected file | anchor | lines | kind | reason' % (path, number))
            rules.append({'file': parts[0], 'anchor': parts[1], 'count': int(parts[2]),
                          'kind': parts[3], 'reason': parts[4], 'where': '%s:%d' % (path, number)})
    return rules


def locate_exclusions(rules):
    # anchors are source text, so an exclusion follows its code when lines move
    regions = []
    for rule in rules:
        with open(os.path.join(ROOT, rule['file'])) as handle:
            text = handle.read().splitlines()
        hits = [index + 1 for index, line in enumerate(text) if rule['anchor'] in line]
        if len(hits) != 1:
            raise ValueError('%s: anchor %r found %d times in %s' %
                             (rule['where'], rule['anchor'], len(hits), rule['file']))
        regions.append(dict(rule, first=hits[0], last=hits[0] + rule['count'] - 1))
    return regions


def excluded(point, regions):
    line = int(point['l'])
    for region in regions:
        if point['f'] != region['file'] or not region['first'] <= line <= region['last']:
            continue
        if region['kind'] == 'all' or point.get('o', '') in region['kind'].split(','):
            region['used'] = True
            return True
    return False


def summarize(points, regions):
    files = {}
    for point in points:
        if point['t'] not in ('line', 'branch'):
            continue
        if not any(fnmatch.fnmatch(point['f'], pattern) for pattern in BLOCK['rtl']):
            continue
        entry = files.setdefault(point['f'], {'lines': {}, 'branches': {}, 'excluded_lines': set(),
                                              'excluded_branches': 0})
        key = (point['l'], point.get('n', ''), point.get('o', ''), point.get('S', ''))
        if excluded(point, regions):
            if point['t'] == 'branch':
                entry['excluded_branches'] += 1
            entry['excluded_lines'].update(source_lines(point))
            continue
        if point['t'] == 'branch':
            entry['branches'][key] = entry['branches'].get(key, 0) + point['count']
        for line in source_lines(point):
            entry['lines'][line] = max(entry['lines'].get(line, 0), point['count'])
    for entry in files.values():
        for line in entry['excluded_lines']:
            entry['lines'].pop(line, None)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, regions, args, out):
    failed = []
    rows = []
    total = [0, 0, 0, 0]
    for name in sorted(files):
        entry = files[name]
        line_hit = sum(1 for count in entry['lines'].values() if count)
        line_total = len(entry['lines'])
        branch_hit = sum(1 for count in entry['branches'].values() if count)
        branch_total = len(entry['branches'])
        total = [total[0] + line_hit, total[1] + line_total, total[2] + branch_hit, total[3] + branch_total]
        low = percent(line_hit, line_total) < args.threshold or percent(branch_hit, branch_total) < args.threshold
        if low:
            failed.append(name)
        rows.append('%-28s %5d/%-5d %6.1f%%   %5d/%-5d %6.1f%%   %4d %4d  %s' % (
            name, line_hit, line_total, percent(line_hit, line_total), branch_hit, branch_total,
            percent(branch_hit, branch_total), len(entry['excluded_lines']), entry['excluded_branches'],
            'LOW' if low else ''))
    print('%-28s %-19s %-21s %s' % ('file', 'lines', 'branches', 'excluded'), file=out)
    for row in rows:
        print(row, file=out)
    print('%-28s %5d/%-5d %6.1f%%   %5d/%-5d %6.1f%%' % (
        'total', total[0], total[1], percent(total[0], total[1]), total[2], total[3],
        percent(total[2], total[3])), file=out)
    if percent(total[0], total[1]) < args.threshold or percent(total[2], total[3]) < args.threshold:
        failed.append('total')
    for region in regions:
        if not region.get('used'):
            print('unused exclusion %s (%s)' % (region['where'], region['anchor']), file=out)
    return failed


def cover_points(points):
    # test-plan points by instance name, checker points summed over instances
    plan = {}
    checkers = {}
    for point in points:
        if point['t'] != 'user':
            continue
        if point['f'] == BLOCK['cover_file']:
            name = point.get('h', point['o'])
            for instance in BLOCK['cover_inst']:
                name = name.split(instance, 1)[-1]
            name = name.replace('__DOT__', '.')
            plan[name] = plan.get(name, 0) + point['count']
        else:
            name = '%s:%s %s' % (os.path.basename(point['f']), point['l'], point['o'])
            checkers[name] = checkers.get(name, 0) + point['count']
    return plan, checkers


def report_covers(plan, checkers, out):
    print('\ncover points of the test plan (%d of %d hit)' %
          (sum(1 for count in plan.values() if count), len(plan)), file=out)
    for name in sorted(plan):
        print('  %-40s %8d%s' % (name, plan[name], '' if plan[name] else '  MISSED'), file=out)
    print('\ncheckers\' cover points (%d of %d hit)' %
          (sum(1 for count in checkers.values() if count), len(checkers)), file=out)
    for name in sorted(checkers):
        print('  %-50s %8d%s' % (name, checkers[name], '' if checkers[name] else '  MISSED'), file=out)
    return [name for name, count in plan.items() if not count]


def list_uncovered(files, path):
    with open(path, 'w') as handle:
        for name in sorted(files):
            with open(os.path.join(ROOT, name)) as source:
                text = source.read().splitlines()
            lines = sorted(line for line, count in files[name]['lines'].items() if not count)
            branches = sorted((int(key[0]), key[2]) for key, count in files[name]['branches'].items()
                              if not count)
            if not lines and not branches:
                continue
            handle.write('== %s\n' % name)
            for line in lines:
                handle.write('  line   %5d  %s\n' % (line, text[line - 1].strip()))
            for line, kind in branches:
                handle.write('  %-6s %5d  %s\n' % (kind, line, text[line - 1].strip()))


# =============================================================================
# Main
# =============================================================================

def main():
    if len(sys.argv) > 1 and sys.argv[1] == '--exec':
        return exec_binary(sys.argv[2:])

    global BLOCK
    parser = argparse.ArgumentParser()
    parser.add_argument('--block', default='tdec', choices=sorted(BLOCKS),
                        help='decoder whose lists, cover points and exclusions are used')
    parser.add_argument('--build', help='build folder, the block\'s own by default')
    parser.add_argument('--units', help='unit test list, the block\'s own by default')
    parser.add_argument('--tests', help='top-level test list, the block\'s own by default')
    parser.add_argument('--top-files', help='file lists of the top-level tests, the block\'s own by default')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--make-jobs', type=int, default=2)
    parser.add_argument('--top-make-jobs', action='store_true',
                        help='give the top-level build as many make jobs as --jobs')
    parser.add_argument('--timeout', type=int, default=900)
    parser.add_argument('--threshold', type=float, default=90.0)
    parser.add_argument('--only', nargs='*', default=[])
    parser.add_argument('--skip', nargs='*', help='tests left out, the block\'s slow ones by default')
    parser.add_argument('--no-build', action='store_true', help='run with the existing builds')
    parser.add_argument('--report-only', action='store_true', help='merge and report the existing data')
    args = parser.parse_args()
    BLOCK = BLOCKS[args.block]
    for name in ('build', 'units', 'tests', 'top_files'):
        if getattr(args, name) is None:
            setattr(args, name, BLOCK[name])
    if args.skip is None:
        args.skip = BLOCK['slow']
    for pattern, reason in BLOCK.get('unsupported', {}).items():
        print('SKIP   %-24s %s' % (pattern, reason))
    args.build = os.path.abspath(os.path.join(ROOT, args.build))
    os.makedirs(args.build, exist_ok=True)

    tests = read_tests(args)
    failed_tests = []
    merged = os.path.join(args.build, 'merged.dat')

    if not args.report_only:
        # one build a distinct top, file set and -D/-G options
        builds = {}
        for test in tests:
            file_words = split_files(test['files'])
            build_options, _ = split_options(test['plusargs'])
            key = build_key(test['top'], file_words, build_options)
            top_level = test['list'] == 'top'
            builds.setdefault(key, (test['top'], file_words, build_options, top_level or BLOCK['cover_all'],
                                    top_level))
        if args.no_build:
            builds = {}
        start = time.time()
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // args.make_jobs)) as pool:
            # the top-level build is the longest, so it starts first
            order = sorted(builds, key=lambda key: not builds[key][4])
            jobs = [pool.submit(build_one, key, *builds[key], args) for key in order]
            for job in concurrent.futures.as_completed(jobs):
                key, ok, log, seconds = job.result()
                print('%-6s build %-28s %7.1f s  %s' % ('OK' if ok else 'FAIL', key, seconds,
                                                        '' if ok else log), flush=True)
        print('builds took %.0f s' % (time.time() - start))

        start = time.time()
        failed_tests, data = run_all(tests, args)
        print('tests took %.0f s, %d failed' % (time.time() - start, len(failed_tests)))
        if not data:
            print('FAIL: no coverage data')
            return 1
        result = subprocess.run(['verilator_coverage', '--write', merged] + data, cwd=ROOT,
                                capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            print('FAIL: verilator_coverage could not merge the data')
            return 1
        subprocess.run(['verilator_coverage', '--annotate', os.path.join(args.build, 'annotate'),
                        '--annotate-min', '1', merged], cwd=ROOT, capture_output=True)

    try:
        points = parse_dat(merged)
        regions = locate_exclusions(read_exclusions(os.path.join(ROOT, BLOCK['exclusions'])))
    except (OSError, ValueError) as problem:
        print('FAIL: %s' % problem)
        return 1
    files = summarize(points, regions)
    if not files:
        print('FAIL: no RTL coverage points in %s' % merged)
        return 1

    with open(os.path.join(args.build, 'report.txt'), 'w') as handle:
        low = report(files, regions, args, handle)
        plan, checkers = cover_points(points)
        missed = report_covers(plan, checkers, handle)
    with open(os.path.join(args.build, 'report.txt')) as handle:
        print(handle.read(), end='')
    list_uncovered(files, os.path.join(args.build, 'uncovered.txt'))
    print('uncovered lines and branches in %s' % os.path.join(args.build, 'uncovered.txt'))

    if failed_tests:
        print('FAIL: tests failed: %s' % ' '.join(failed_tests))
    if low:
        print('FAIL: below %.0f%%: %s' % (args.threshold, ' '.join(low)))
    if not plan:
        print('FAIL: no test-plan cover points in the data')
    if missed:
        print('FAIL: test-plan cover points missed: %s' % ' '.join(sorted(missed)))
    return 1 if failed_tests or low or missed or not plan else 0


if __name__ == '__main__':
    sys.exit(main())

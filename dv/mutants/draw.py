#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and faults, write the table
# =============================================================================

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys

from blocks import BLOCKS, rtl_sources

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

SEED        = 'dziggetai-mutants-1'
PER_CLASS   = 15
OPERATORS   = ('invert_if', 'eq_ne', 'rel_edge', 'add_sub', 'bit_const', 'drop_term',
               'and_or', 'const_off', 'swap_ternary', 'bit_index', 'drop_not')

# A line is control when a signal it assigns or tests has one of these words
CONTROL_WORDS = {
    'state', 'valid', 'ready', 'en', 'enable', 'start', 'done', 'busy', 'last', 'first',
    'cnt', 'count', 'req', 'ack', 'take', 'issue', 'stop', 'launch', 'phase', 'idle',
    'fire', 'grant', 'full', 'empty', 'ptr', 'claim', 'release', 'pending', 'credit',
    'more', 'hit', 'cancel', 'landed', 'active', 'running', 'announced', 'free', 'push',
    'pop', 'wait', 'stall', 'flush', 'run', 'step', 'sel', 'we', 'ce', 'load', 'drain',
    'halves', 'beat', 'beats', 'setup', 'hold', 'ok', 'err', 'error', 'abort', 'flag',
    'emit', 'commit', 'counters', 'flight', 'armed',
}
CONTROL_SUFFIXES = ('valid', 'ready', 'last', 'full', 'empty', 'cnt', 'count')

TYPE_WORDS = {'logic', 'wire', 'reg', 'bit', 'int', 'integer', 'localparam', 'parameter',
              'genvar', 'input', 'output', 'inout', 'typedef', 'import', 'byte', 'shortint',
              'longint', 'var', 'automatic'}



# =============================================================================
# Lexer
# =============================================================================

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(\.\d+)?)
  | (?P<ident>[A-Za-z_$][\w$]*)
  | (?P<string>"[^"]*")
  | (?P<op><<<|>>>|===|!==|<=|>=|==|!=|&&|\|\||<<|>>|->|\+\+|--|\+:|-:|::|\+=|-=|.)
""", re.VERBOSE)


def strip_comments(text):
    out = []
    i = 0
    while i < len(text):
        if text.startswith('//', i):
            j = text.find('\n', i)
            j = len(text) if j < 0 else j
            out.append(' ' * (j - i))
            i = j
        elif text.startswith('/*', i):
            j = text.find('*/', i + 2)
            j = len(text) if j < 0 else j + 2
            out.append(re.sub(r'[^\n]', ' ', text[i:j]))
            i = j
        elif text[i] == '"':
            j = text.find('"', i + 1)
            j = len(text) if j < 0 else j + 1
            out.append(text[i:j])
            i = j
        else:
            out.append(text[i])
            i += 1
    return ''.join(out)


def lex(text):
    tokens = []
    line = 1
    for match in TOKEN.finditer(text):
        kind = match.lastgroup
        value = match.group()
        if kind != 'space':
            tokens.append({'kind': kind, 'text': value, 'line': line,
                           'start': match.start(), 'end': match.end()})
        line += value.count('\n')
    return tokens


# =============================================================================
# Roles of tokens
# =============================================================================

# role: 'expr' (operand of an assignment, condition, return or port), 'lhs',
# 'cond' (inside an if or case condition, also expr), or None (not mutated)

def mark_roles(tokens):
    n = len(tokens)
    role = [None] * n
    cond_of = [False] * n
    lhs_of = [False] * n
    skip = [False] * n
    index_depth = [0] * n
    i = 0
    stmt_start = True
    assigned = False
    in_return = False
    depth = 0
    brackets = 0
    paren_stack = []

    def skip_to_semicolon(k):
        level = 0
        while k < n:
            t = tokens[k]['text']
            if t in '([{':
                level += 1
            elif t in ')]}':
                level -= 1
            skip[k] = True
            if t == ';' and level <= 0:
                return k
            k += 1
        return k

    def skip_parens(k):
        level = 0
        while k < n:
            t = tokens[k]['text']
            skip[k] = True
            if t == '(':
                level += 1
            elif t == ')':
                level -= 1
                if level == 0:
                    return k
            k += 1
        return k

    while i < n:
        tok = tokens[i]
        text = tok['text']
        nxt = tokens[i + 1]['text'] if i + 1 < n else ''
        nxt2 = tokens[i + 2]['text'] if i + 2 < n else ''

        if stmt_start and depth == 0:
            in_return = False
            assigned = False
            # module and function headers
            if text == 'module':
                # name, package imports, then parameters and ports
                k = i + 2
                skip[i] = skip[i + 1] = True
                while k < n and tokens[k]['text'] == 'import':
                    k = skip_to_semicolon(k) + 1
                i = skip_to_semicolon(k) + 1
                continue
            if text in ('function', 'task', 'interface', 'package'):
                i = skip_to_semicolon(i) + 1
                continue
            if text in TYPE_WORDS or text.startswith('`'):
                i = skip_to_semicolon(i) + 1
                continue
            # declarations of a named type, and instances
            if tok['kind'] == 'ident' and text not in ('assign', 'if', 'else', 'case', 'for',
                                                        'begin', 'end', 'return', 'default',
                                                        'always_ff', 'always_comb', 'unique',
                                                        'priority', 'endcase', 'endmodule',
                                                        'endfunction', 'casez', 'while'):
                if nxt == '#':
                    i = skip_parens(i + 1) + 1
                    continue
                # past packed dimensions, a name means a declaration
                after = i + 1
                while after < n and tokens[after]['text'] == '[':
                    level = 0
                    while after < n:
                        if tokens[after]['text'] == '[':
                            level += 1
                        elif tokens[after]['text'] == ']':
                            level -= 1
                            if level == 0:
                                break
                        after += 1
                    after += 1
                if after < n and tokens[after]['kind'] == 'ident':
                    # instance: type name (ports);
                    if after == i + 1 and after + 1 < n and tokens[after + 1]['text'] == '(':
                        skip[i] = skip[i + 1] = True
                        i += 2
                        stmt_start = False
                        assigned = True
                        continue
                    i = skip_to_semicolon(i) + 1
                    continue
                if nxt == '::':
                    i = skip_to_semicolon(i) + 1
                    continue
            if text == 'for' or (text == '@'):
                i = skip_parens(i + 1) + 1
                stmt_start = True
                continue
            if text == 'return':
                in_return = True
                assigned = True
                stmt_start = False
                i += 1
                continue

        if text in ('begin', 'end', 'else', 'endcase', 'always_ff', 'always_comb',
                    'always_latch', 'initial', 'endmodule', 'endfunction', 'default',
                    'unique', 'priority', 'generate', 'endgenerate') and depth == 0:
            stmt_start = True
            assigned = False
            if text == 'begin' and nxt == ':':
                skip[i + 1] = skip[i + 2] = True
                i += 3
                continue
            i += 1
            continue

        if text in ('if', 'case', 'casez', 'while') and nxt == '(':
            close = i + 1
            level = 0
            while close < n:
                if tokens[close]['text'] == '(':
                    level += 1
                elif tokens[close]['text'] == ')':
                    level -= 1
                    if level == 0:
                        break
                close += 1
            # generate if at module level carries a block label
            generate = (close + 3 < n and tokens[close + 1]['text'] == 'begin'
                        and tokens[close + 2]['text'] == ':')
            for k in range(i + 2, close):
                if generate:
                    skip[k] = True
                else:
                    role[k] = 'cond'
                    cond_of[k] = True
            for k in range(i, close + 1):
                index_depth[k] = 0
            # mark index depth inside the condition
            level = 0
            for k in range(i + 2, close):
                if tokens[k]['text'] == '[':
                    level += 1
                elif tokens[k]['text'] == ']':
                    level -= 1
                index_depth[k] = level
            i = close + 1
            stmt_start = True
            assigned = False
            continue

        if stmt_start and depth == 0 and text == 'assign':
            i += 1
            stmt_start = False
            continue

        # case label
        if stmt_start and depth == 0 and brackets == 0 and text == ':':
            i += 1
            continue

        if text == '(':
            depth += 1
            paren_stack.append(i)
        elif text == ')':
            depth = max(0, depth - 1)
            if paren_stack:
                paren_stack.pop()
        elif text == '[':
            brackets += 1
        elif text == ']':
            brackets = max(0, brackets - 1)

        if text == ';' and depth == 0:
            stmt_start = True
            assigned = False
            in_return = False
            i += 1
            continue

        if not assigned and depth == 0 and brackets == 0 and text in ('=', '<='):
            assigned = True
            stmt_start = False
            i += 1
            continue

        stmt_start = False
        index_depth[i] = brackets
        if assigned:
            role[i] = 'expr'
        elif depth > 0 and paren_stack:
            # port connection
            role[i] = 'expr'
        else:
            role[i] = 'lhs'
            lhs_of[i] = True
        i += 1

    for k in range(n):
        if skip[k]:
            role[k] = None
    return role, index_depth


# =============================================================================
# Operators
# =============================================================================

OPERAND_END = {'&&', '||', '?', ':', ',', ';', ')', ']', '}'}
OR_END = {'||', '?', ':', ',', ';', ')', ']', '}'}


def is_operand_end(tok):
    return tok['kind'] in ('ident', 'number') or tok['text'] in (')', ']', '}')


def operand_span(tokens, idx, stop_set, line):
    # tokens from idx to the end of one operand at the same nesting level
    level = 0
    k = idx
    last = idx - 1
    while k < len(tokens) and tokens[k]['line'] == line:
        t = tokens[k]['text']
        if level == 0 and t in stop_set:
            break
        if t in '([{':
            level += 1
        elif t in ')]}':
            level -= 1
            if level < 0:
                break
        last = k
        k += 1
    return idx, last


def sites(tokens, role, index_depth, line):
    found = []
    idxs = [k for k, t in enumerate(tokens) if t['line'] == line]
    for k in idxs:
        tok = tokens[k]
        text = tok['text']
        prev = tokens[k - 1] if k > 0 else None
        binary = prev is not None and is_operand_end(prev)
        in_expr = role[k] in ('expr', 'cond') and index_depth[k] == 0

        # invert an if condition
        if text == 'if' and k + 1 < len(tokens) and tokens[k + 1]['text'] == '(' \
                and role[k + 2] == 'cond':
            level = 0
            close = k + 1
            while close < len(tokens):
                if tokens[close]['text'] == '(':
                    level += 1
                elif tokens[close]['text'] == ')':
                    level -= 1
                    if level == 0:
                        break
                close += 1
            if tokens[close]['line'] == line:
                found.append(('invert_if', [(tokens[k + 1]['start'], tokens[k + 1]['end'], '(!('),
                                            (tokens[close]['start'], tokens[close]['end'], '))')]))
        if not in_expr and not (role[k] in ('expr', 'cond', 'lhs') and text == '['):
            continue

        if in_expr and text in ('==', '!='):
            found.append(('eq_ne', [(tok['start'], tok['end'], '!=' if text == '==' else '==')]))
        if in_expr and binary and text in ('<', '<=', '>', '>='):
            swap = {'<': '<=', '<=': '<', '>': '>=', '>=': '>'}[text]
            found.append(('rel_edge', [(tok['start'], tok['end'], swap)]))
        if in_expr and binary and text in ('+', '-') and not in_width(tokens, k):
            found.append(('add_sub', [(tok['start'], tok['end'], '-' if text == '+' else '+')]))
        if in_expr and tok['kind'] == 'number' and re.fullmatch(r"1\s*'\s*[bB]\s*[01]", text):
            found.append(('bit_const', [(tok['start'], tok['end'],
                                         "1'b1" if text.endswith('0') else "1'b0")]))
        if in_expr and text in ("'0", "'1"):
            found.append(('bit_const', [(tok['start'], tok['end'],
                                         "'1" if text == "'0" else "'0")]))
        if in_expr and text in ('&&', '||') or (in_expr and binary and text in ('&', '|')):
            stop = OR_END if text in ('||', '|') else OPERAND_END | {'|', '&'}
            first, last = operand_span(tokens, k + 1, stop, line)
            if last >= first:
                found.append(('drop_term', [(tok['start'], tokens[last]['end'], '')]))
        if in_expr and text in ('&&', '||'):
            found.append(('and_or', [(tok['start'], tok['end'], '||' if text == '&&' else '&&')]))
        if in_expr and tok['kind'] == 'number' and not re.fullmatch(r"1\s*'\s*[bB]\s*[01]", text) \
                and text not in ("'0", "'1") and prev is not None and prev['text'] != "'" \
                and not in_width(tokens, k) \
                and not (k + 1 < len(tokens) and tokens[k + 1]['text'] == "'"):
            changed = off_by_one(text)
            if changed:
                found.append(('const_off', [(tok['start'], tok['end'], changed)]))
        if in_expr and text == '?':
            # condition ? a : b, both arms on this line
            first_a, last_a = operand_span(tokens, k + 1, {'?', ':', ',', ';', ')', ']', '}'}, line)
            colon = last_a + 1
            if colon < len(tokens) and tokens[colon]['text'] == ':' and tokens[colon]['line'] == line:
                first_b, last_b = operand_span(tokens, colon + 1, {',', ';', ')', ']', '}', ':'}, line)
                if last_b >= first_b and last_a >= first_a and (last_b + 1 >= len(tokens) or
                                                                 tokens[last_b + 1]['text'] != '?'):
                    a_text = (tokens[first_a]['start'], tokens[last_a]['end'])
                    b_text = (tokens[first_b]['start'], tokens[last_b]['end'])
                    found.append(('swap_ternary', [(a_text[0], a_text[1], ('@B', b_text)),
                                                   (b_text[0], b_text[1], ('@A', a_text))]))
        if text == '[' and k + 2 < len(tokens) and tokens[k + 1]['kind'] == 'number' \
                and tokens[k + 2]['text'] == ']' and tokens[k + 1]['line'] == line:
            value = tokens[k + 1]['text']
            if re.fullmatch(r'\d+', value):
                changed = str(int(value) - 1) if int(value) > 0 else '1'
                found.append(('bit_index', [(tokens[k + 1]['start'], tokens[k + 1]['end'], changed)]))
        if in_expr and text in ('!', '~') and not binary:
            found.append(('drop_not', [(tok['start'], tok['end'], '')]))
    return found


def in_width(tokens, idx):
    # constants of a cast width or a replication count are left alone
    level = 0
    k = idx - 1
    while k >= 0:
        t = tokens[k]['text']
        if t in ')]}':
            level += 1
        elif t in '([{':
            if level == 0:
                break
            level -= 1
        k -= 1
    if k < 0 or tokens[k]['text'] != '(':
        return False
    level = 0
    close = k
    while close < len(tokens):
        t = tokens[close]['text']
        if t == '(':
            level += 1
        elif t == ')':
            level -= 1
            if level == 0:
                break
        close += 1
    return close + 1 < len(tokens) and tokens[close + 1]['text'] in ("'", '{')


def off_by_one(text):
    sized = re.fullmatch(r"(\d*)\s*'([sS]?)([dD])\s*(\d+)", text)
    if sized:
        width = int(sized.group(1)) if sized.group(1) else 32
        value = int(sized.group(4))
        new = value + 1 if value + 1 < (1 << width) else value - 1
        return "%s'%s%s%d" % (sized.group(1), sized.group(2), sized.group(3), new)
    if re.fullmatch(r'\d+', text):
        return str(int(text) + 1)
    return None


def apply(source_line, line_offset, edits, full_text):
    # edits are absolute offsets into the comment-stripped file text
    pieces = []
    for start, end, new in edits:
        if isinstance(new, tuple):
            new = full_text[new[1][0]:new[1][1]]
        pieces.append((start - line_offset, end - line_offset, new))
    out = source_line
    for start, end, new in sorted(pieces, reverse=True):
        out = out[:start] + new + out[end:]
    return out


# =============================================================================
# Candidates
# =============================================================================

def words_of(name):
    return set(re.split(r'[_.]', name.lower()))


def classify(tokens, role, line):
    # a line that only tests a condition is an enable or a branch of sequencing
    if not any(role[k] in ('lhs', 'expr') for k, t in enumerate(tokens) if t['line'] == line):
        return 'control'
    names = [t['text'] for k, t in enumerate(tokens)
             if t['line'] == line and t['kind'] == 'ident' and role[k] in ('lhs', 'cond')]
    for name in names:
        words = words_of(name)
        if words & CONTROL_WORDS or any(w.endswith(CONTROL_SUFFIXES) for w in words):
            return 'control'
    return 'datapath'


def reset_lines(lines):
    # The reset test and its branch are skipped. Reset values are exercised by the
    # random initial state runs, and most reset values of data flops are never read.
    marked = set()
    number = 0
    while number < len(lines):
        code = lines[number]
        if re.search(r'\bif\s*\(\s*!\s*\w*rst_n\w*\s*\)', code):
            marked.add(number + 1)
            level = 1 if re.search(r'\bbegin\b', code) else 0
            while level > 0 and number + 1 < len(lines):
                number += 1
                code = lines[number]
                for word in re.findall(r'\b(?:begin|end)\b', code):
                    level += 1 if word == 'begin' else -1
                    if level == 0:
                        break
                if level > 0 or code.strip() == 'end':
                    marked.add(number + 1)
        number += 1
    return marked


def candidates(path):
    with open(path) as handle:
        raw = handle.read()
    text = strip_comments(raw)
    lines = raw.split('\n')
    offsets = [0]
    for line in lines:
        offsets.append(offsets[-1] + len(line) + 1)
    tokens = lex(text)
    role, index_depth = mark_roles(tokens)
    in_reset = reset_lines(text.split('\n'))
    result = []
    for number in range(1, len(lines) + 1):
        code = text[offsets[number - 1]:offsets[number] - 1]
        if not code.strip() or number in in_reset:
            continue
        found = sites(tokens, role, index_depth, number)
        if not found:
            continue
        result.append({'line': number, 'text': lines[number - 1],
                       'offset': offsets[number - 1], 'sites': found,
                       'class': classify(tokens, role, number), 'stripped': text})
    return result


# =============================================================================
# Draw
# =============================================================================

def shuf(items, seed):
    # the draw order comes from shuf with a fixed random source
    command = 'shuf --random-source=<(yes %s)' % seed
    result = subprocess.run(['bash', '-c', command], input='\n'.join(items) + '\n',
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split('\n') if line]


def unit_and_test(name, units_listed, block):
    stem = name[:-3]
    for pattern, unit, unit_tests, top_test in BLOCKS[block]['tests_of']:
        if re.fullmatch(pattern, stem):
            listed = [test for test in unit_tests if test in units_listed]
            listed += [test for test in units_listed if test.startswith(unit + '_')]
            return unit, (listed[0] if listed else top_test)
    raise ValueError('no unit for %s' % name)


def listed_tests(path):
    names = []
    with open(path) as handle:
        for line in handle:
            line = line.split('#', 1)[0].strip()
            if line:
                names.append(line.split()[0])
    return names


def builds(rtl_list, path, new_line, line_number, folder, block):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split('\n')
    lines[line_number - 1] = new_line
    copy = os.path.join(folder, os.path.basename(path))
    with open(copy, 'w') as handle:
        handle.write('\n'.join(lines))
    files = [copy if f == path else os.path.join(ROOT, f) for f in rtl_list]
    for define in BLOCKS[block]['defines']:
        result = subprocess.run(['slang', '--top', BLOCKS[block]['top'], '-q', define] + files,
                                capture_output=True, text=True)
        if result.returncode != 0:
            return False
    return True


def rtl_files(block):
    files = rtl_sources(ROOT, block)
    with open(os.path.join(ROOT, 'dv/macros/macros.f')) as handle:
        files += [line.strip() for line in handle if line.strip()]
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--block', default='tdec', choices=sorted(BLOCKS))
    parser.add_argument('--seed', default=SEED)
    parser.add_argument('--out', help='table to write, the block\'s own by default')
    parser.add_argument('--build', default=os.path.join(ROOT, 'build/mutants/draw'))
    parser.add_argument('--list', action='store_true', help='print the candidate lines only')
    args = parser.parse_args()
    block = BLOCKS[args.block]
    args.out = args.out or os.path.join(ROOT, block['table'])

    names = sorted(os.path.basename(path) for path in rtl_sources(ROOT, args.block)
                   if path.endswith('.sv') and os.path.basename(path) not in block['excluded'])
    pool = {}
    for name in names:
        path = 'rtl/' + name
        for cand in candidates(os.path.join(ROOT, path)):
            cand['file'] = path
            pool['%s:%d' % (path, cand['line'])] = cand
    if args.list:
        for key, cand in pool.items():
            print('%-9s %-28s %s' % (cand['class'], key, cand['text'].strip()))
        return 0

    units_listed = listed_tests(os.path.join(ROOT, block['lists'][0][1]))
    rtl_list = rtl_files(args.block)
    rows = []
    for klass in ('control', 'datapath'):
        keys = sorted(key for key, cand in pool.items() if cand['class'] == klass)
        taken = 0
        for key in shuf(keys, '%s-%s' % (args.seed, klass)):
            if taken == PER_CLASS:
                break
            cand = pool[key]
            rng = random.Random('%s:%s' % (args.seed, key))
            # operator first, then its site, tried in a seeded order until one builds
            operators = sorted({op for op, _ in cand['sites']}, key=OPERATORS.index)
            rng.shuffle(operators)
            chosen = None
            for operator in operators:
                edits = [e for op, e in cand['sites'] if op == operator]
                rng.shuffle(edits)
                for edit in edits:
                    new = apply(cand['text'], cand['offset'], edit, cand['stripped'])
                    if new == cand['text']:
                        continue
                    folder = os.path.join(args.build, key.replace('/', '_').replace(':', '_'))
                    if builds(rtl_list, cand['file'], new, cand['line'], folder, args.block):
                        chosen = (operator, new)
                        break
                    shutil.rmtree(folder, ignore_errors=True)
                if chosen:
                    break
            if not chosen:
                print('no building fault on %s, next line' % key, file=sys.stderr)
                continue
            taken += 1
            unit, test = unit_and_test(os.path.basename(cand['file']), units_listed, args.block)
            rows.append({'file': cand['file'], 'line': cand['line'], 'unit': unit,
                         'class': klass, 'operator': chosen[0], 'old': cand['text'].strip(),
                         'new': chosen[1].strip(), 'test': test})

    rows.sort(key=lambda row: (row['file'], row['line']))
    commit = subprocess.run(['git', 'rev-parse', '--short', 'HEAD'], cwd=ROOT,
                            capture_output=True, text=True).stdout.strip()
    dirty = subprocess.run(['git', 'status', '--porcelain', '--', 'rtl'], cwd=ROOT,
                           capture_output=True, text=True).stdout.strip()
    with open(args.out, 'w', newline='') as handle:
        handle.write('# %s : deliberate test bugs, each applied only to a copy of rtl/\n'
                     % os.path.basename(args.out))
        handle.write('# draw: python3 dv/mutants/draw.py --block %s --seed %s (shuf, %d control, '
                     '%d datapath)\n' % (args.block, args.seed, PER_CLASS, PER_CLASS))
        handle.write('# rtl/ of commit %s%s\n' % (commit, ', with local changes' if dirty else ''))
        writer = csv.writer(handle, lineterminator='\n')
        writer.writerow(['id', 'file', 'line', 'unit', 'class', 'operator', 'old', 'new',
                         'test', 'status'])
        for number, row in enumerate(rows, 1):
            writer.writerow(['M%02d' % number, row['file'], row['line'], row['unit'],
                             row['class'], row['operator'], row['old'], row['new'],
                             row['test'], 'drawn'])
    print('%d rows written to %s' % (len(rows), os.path.relpath(args.out, ROOT)))
    return 0


if __name__ == '__main__':
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# dzg_ldpc_graph_gen.py : edge order search and graph table generator
# =============================================================================

import argparse
import difflib
import re
import sys
import time
from pathlib import Path

import numpy as np

ROOT       = Path(__file__).resolve().parents[2]
DATA_PATH  = ROOT / 'dv' / 'tests' / 'fixtures' / 'nr_ldpc_base_graphs.txt'
PKG_PATH   = ROOT / 'rtl' / 'dzg_ldpc_pkg.sv'
TABLE_PATH = ROOT / 'rtl' / 'dzg_ldpc_graph_table.sv'
COMMAND    = 'python3 rtl/gen/dzg_ldpc_graph_gen.py'

# =============================================================================
# Base graphs
# =============================================================================

# rows, columns, information columns, entries
GRAPH_SHAPE = {
    1: (46, 68, 22, 316),
    2: (42, 52, 10, 197),
}

SET_BASES  = (2, 3, 5, 7, 9, 11, 13, 15)
Z_LIMIT    = 384
M_MIN      = 4
ITERATIONS = 8
COLS       = 68
DEG_MIN    = 3
DEG_MAX    = 19

# largest lifting size of each set of Table 5.3.2-1
SET_Z_MAX = tuple(max(base << j for j in range(9) if base << j <= Z_LIMIT) for base in SET_BASES)

# package constants the search and the table depend on
PACKAGE_NAMES = ('P_PIPE', 'LAYERS_INFLIGHT', 'EDGES_INFLIGHT', 'COL_W', 'SHIFT_W', 'LAYER_W',
                 'EDGE_W')

# =============================================================================
# Search settings
# =============================================================================

# Largest batch of joint swaps in two neighbouring layers
PAIR_LIMIT = 3000

# Weight of each M in the search, before normalisation by its edge count.
# Base graph 1 at M = 46 sets the product throughput, M = 4 the shortest
# blocks. Every other M of both graphs gets a small equal share.
PRIORITY_MAIN = {(1, 46): 40, (1, 4): 20}
PRIORITY_REST = 1

# Iterations simulated per candidate. The eight-iteration block is estimated
# from the first iteration and the steady second one.
SEARCH_ITERATIONS = 2

NEVER = -(1 << 40)


# =============================================================================
# Input files
# =============================================================================

def read_graphs(path):
    """Return {bg: list of rows, each a list of (col, (v0..v7))} in file order."""
    graphs = {bg: [[] for _ in range(shape[0])] for bg, shape in GRAPH_SHAPE.items()}
    keys = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith('#'):
                continue
            try:
                fields = [int(word) for word in text.split()]
            except ValueError:
                fields = []
            if len(fields) != 11 or fields[0] not in graphs:
                raise SystemExit('%s:%d: malformed entry' % (path, number))
            bg, row, col = fields[:3]
            values = tuple(fields[3:])
            rows, cols, _, _ = GRAPH_SHAPE[bg]
            if not (0 <= row < rows and 0 <= col < cols):
                raise SystemExit('%s:%d: row or column out of range' % (path, number))
            for index, value in enumerate(values):
                if not 0 <= value < SET_Z_MAX[index]:
                    raise SystemExit('%s:%d: V of set %d out of range' % (path, number, index))
            keys.append((bg, row, col))
            graphs[bg][row].append((col, values))

    if keys != sorted(keys) or len(set(keys)) != len(keys):
        raise SystemExit('%s: entries not sorted by bg, row and col, or repeated' % path)
    for bg, rows in graphs.items():
        count = sum(len(row) for row in rows)
        if count != GRAPH_SHAPE[bg][3]:
            raise SystemExit('%s: base graph %d has %d entries, expected %d'
                             % (path, bg, count, GRAPH_SHAPE[bg][3]))
        for number, row in enumerate(rows):
            if not DEG_MIN <= len(row) <= DEG_MAX:
                raise SystemExit('%s: base graph %d row %d has degree %d'
                                 % (path, bg, number, len(row)))
            # layer M - 1 must stay inside the first kb + M columns
            if max(col for col, _ in row) >= GRAPH_SHAPE[bg][2] + max(number + 1, M_MIN):
                raise SystemExit('%s: base graph %d row %d reaches past column kb + M'
                                 % (path, bg, number))
    return graphs


def read_package(path):
    """Integer constants of the shared package that the table depends on."""
    values = {}
    pattern = re.compile(r'localparam\s+int\s+(\w+)\s*=\s*(\w+)\s*;')
    with open(path) as handle:
        for match in pattern.finditer(handle.read()):
            name, value = match.groups()
            values[name] = int(value) if value.isdigit() else values.get(value)
    rules = {name: values.get(name) for name in PACKAGE_NAMES}
    missing = [name for name, value in rules.items() if value is None]
    if missing:
        raise SystemExit('%s: no integer value for %s' % (path, ', '.join(missing)))
    return rules


def check_widths(graphs, rules):
    """The table fields must fit the package widths."""
    limits = {
        'COL_W': max(col for rows in graphs.values() for row in rows for col, _ in row),
        'SHIFT_W': max(SET_Z_MAX) - 1,
        'LAYER_W': max(len(rows) for rows in graphs.values()) - 1,
        'EDGE_W': DEG_MAX,
    }
    for name, largest in limits.items():
        if largest >= 1 << rules[name]:
            raise SystemExit('%s = %d cannot hold %d' % (name, rules[name], largest))


# =============================================================================
# Edge pipeline simulation
# =============================================================================

class Pipeline:
    """Cycle model of edge issue and layer writes, run on a batch of orders.

    Every row of `orders` is one candidate: the columns of layers 0 to
    rows - 1 in issue order, concatenated. All candidates share the layer
    degrees. Times are cycles from the first issue of the first job.
    """

    def __init__(self, degrees, rules):
        self.degrees  = list(degrees)
        self.starts   = np.concatenate([[0], np.cumsum(self.degrees)]).astype(np.int64)
        self.p_pipe   = rules['P_PIPE']
        self.layers   = rules['LAYERS_INFLIGHT']
        self.edges    = rules['EDGES_INFLIGHT']

    def run(self, orders, m, iterations, jobs=1):
        """Return per-job first issue, per-iteration last issue and the last write."""
        count = orders.shape[0]
        base = (np.arange(count, dtype=np.int64) * COLS)[:, None]
        slots = [(base + orders[:, start:start + degree], np.arange(degree))
                 for start, degree in zip(self.starts, self.degrees)]

        # times kept as the first cycle allowed after the event
        ring = np.full((count, self.edges), NEVER, dtype=np.int64)
        layer_free = [np.full(count, NEVER, dtype=np.int64)] * self.layers
        issue_next = np.zeros(count, dtype=np.int64)
        firsts = []
        lasts = []
        edge = 0

        for _ in range(jobs):
            # each job runs in the other bank, with an empty scoreboard
            ready = np.zeros(count * COLS, dtype=np.int64)
            first = None
            for _ in range(iterations):
                for layer in range(m):
                    index, offsets = slots[layer]
                    degree = len(offsets)

                    # issue: one edge a cycle, held by the scoreboard, the
                    # edges in flight and, for the last edge, the layers in flight
                    for k in range(degree):
                        issue = np.maximum(issue_next, ready[index[:, k]])
                        np.maximum(issue, ring[:, (edge + k) % self.edges], out=issue)
                        if k == degree - 1:
                            np.maximum(issue, layer_free[0], out=issue)
                        if first is None:
                            first = issue.copy()
                        issue_next = issue + 1

                    # writes in issue order, after the pipeline and the previous layer
                    write = np.maximum(issue + self.p_pipe, layer_free[-1])
                    after = write[:, None] + (offsets + 1)
                    ready[index] = after
                    ring[:, (edge + offsets) % self.edges] = after
                    layer_free = layer_free[1:] + [write + degree]
                    edge += degree
                lasts.append(issue_next - 1)
            firsts.append(first)
        return firsts, lasts, layer_free[-1] - 1

    def estimate(self, orders, m):
        """Estimated cycles of one job of ITERATIONS iterations, from a short run."""
        _, lasts, done = self.run(orders, m, SEARCH_ITERATIONS)
        steady = lasts[-1] - lasts[-2]
        return done + 1 + (ITERATIONS - SEARCH_ITERATIONS) * steady

    def measure(self, order, m):
        """Exact figures of one order: steady iteration, block, lone job."""
        orders = np.asarray(order, dtype=np.int64)[None, :]
        firsts, lasts, done = self.run(orders, m, ITERATIONS, jobs=3)
        steady = (lasts[ITERATIONS - 1] - lasts[0]) / (ITERATIONS - 1)
        block = firsts[2] - firsts[1]
        _, _, lone_done = self.run(orders, m, ITERATIONS)
        return float(steady[0]), int(block[0]), int(lone_done[0]) + 1


def chain_bound(layers, m, p_pipe):
    """Cycles per iteration that no order can beat.

    Two uses of one column, in layers a and b, are issued at least
    degree(a) + P_PIPE cycles apart, so every column's uses around one
    iteration cost the sum of that over its layers.
    """
    best = 0
    for col in range(COLS):
        total = sum(len(layers[layer]) + p_pipe for layer in range(m) if col in layers[layer])
        best = max(best, total)
    return best


# =============================================================================
# Order search
# =============================================================================

class Search:
    """Edge order of one base graph, by descent over swaps and moves."""

    def __init__(self, bg, layers, rules, log):
        self.bg = bg
        self.layers = [list(row) for row in layers]
        self.rows = len(layers)
        self.pipeline = Pipeline([len(row) for row in layers], rules)
        self.log = log
        self.m_values = list(range(M_MIN, self.rows + 1))
        edges = [sum(len(row) for row in layers[:m]) for m in range(self.rows + 1)]
        self.weights = {m: PRIORITY_MAIN.get((bg, m), PRIORITY_REST) * round((1 << 16) / edges[m])
                        for m in self.m_values}

    def flat(self, order):
        return [col for row in order for col in row]

    def greedy(self):
        """Columns shared with the next layers first, with the previous ones last."""
        order = []
        for layer, row in enumerate(self.layers):
            ahead = [set(self.layers[(layer + step) % self.rows]) for step in (1, 2)]
            behind = [set(self.layers[(layer - step) % self.rows]) for step in (1, 2)]

            def rank(col):
                score = 2 * (col in behind[0]) + (col in behind[1])
                score -= 2 * (col in ahead[0]) + (col in ahead[1])
                return (score, col)

            order.append(sorted(row, key=rank))
        return order

    def cost(self, orders, lowest_layer=0):
        """Weighted cost of every candidate over the M that see lowest_layer."""
        total = np.zeros(orders.shape[0], dtype=np.int64)
        for m in self.m_values:
            if m > lowest_layer:
                total += self.weights[m] * self.pipeline.estimate(orders, m)
        return total

    def variants(self, row, moves=True):
        """The row itself, every swap of two edges and every move of one edge."""
        degree = len(row)
        found = [list(row)]
        for i in range(degree):
            for j in range(i + 1, degree):
                swapped = list(row)
                swapped[i], swapped[j] = swapped[j], swapped[i]
                found.append(swapped)
        if moves:
            for i in range(degree):
                for j in range(degree):
                    if abs(i - j) >= 2:
                        moved = list(row)
                        moved.insert(j, moved.pop(i))
                        found.append(moved)
        return found

    def batch(self, order, changes):
        """Candidate orders, each replacing some layers of `order`."""
        orders = np.tile(np.asarray(self.flat(order), dtype=np.int64), (len(changes), 1))
        for number, change in enumerate(changes):
            for layer, row in change.items():
                start = self.pipeline.starts[layer]
                orders[number, start:start + len(row)] = row
        return orders

    def candidates(self, order, layer):
        variants = self.variants(order[layer])
        return variants, self.batch(order, [{layer: row} for row in variants])

    def descend(self, order, layers):
        """Best swap or move per layer, revisiting the neighbours of every gain."""
        pending = set(layers)
        layer = -1
        while pending:
            later = [number for number in pending if number > layer]
            layer = min(later) if later else min(pending)
            pending.discard(layer)
            while True:
                variants, orders = self.candidates(order, layer)
                costs = self.cost(orders, layer)
                best = int(np.argmin(costs))
                if costs[best] >= costs[0]:
                    break
                order[layer] = variants[best]
                pending.update(number for number in range(layer - 2, layer + 3)
                               if 0 <= number < self.rows and number != layer)
        return order

    def total(self, order):
        return int(self.cost(np.asarray([self.flat(order)], dtype=np.int64))[0])

    def pair_descent(self, order, limit):
        """Swaps in two neighbouring layers at once, for gains no single swap has."""
        improved = True
        sweep = 0
        while improved:
            improved = False
            sweep += 1
            self.log('BG%d: layer-pair sweep %d, cost %d' % (self.bg, sweep, self.total(order)))
            for layer in range(self.rows):
                after = (layer + 1) % self.rows
                first = self.variants(order[layer], moves=False)
                second = self.variants(order[after], moves=False)
                if len(first) * len(second) > limit:
                    continue
                changes = [{layer: a, after: b} for a in first for b in second]
                costs = self.cost(self.batch(order, changes), min(layer, after))
                best = int(np.argmin(costs))
                if costs[best] < costs[0]:
                    order[layer] = changes[best][layer]
                    order[after] = changes[best][after]
                    order = self.descend(order, [layer, after])
                    improved = True
        return order

    def run(self):
        start = time.time()
        order = self.greedy()
        self.log('BG%d: greedy start, cost %d' % (self.bg, self.total(order)))
        order = self.descend(order, list(range(self.rows)))
        self.log('BG%d: single-layer descent, cost %d, %.0f s'
                 % (self.bg, self.total(order), time.time() - start))
        order = self.pair_descent(order, PAIR_LIMIT)
        self.log('BG%d: layer-pair descent, cost %d, %.0f s'
                 % (self.bg, self.total(order), time.time() - start))
        return order


# =============================================================================
# Checks and report
# =============================================================================

def check_table(graphs, text):
    """Every data file entry appears exactly once in its layer of the table text."""
    degree_line = re.compile(r"^\s+\{1'b(\d), \d+'d(\d+)\s*\}: layer_degree = \d+'d(\d+);")
    entry_line = re.compile(r"^\s+\{1'b(\d), \d+'d(\d+),\s*\d+'d(\d+)\s*\}: graph_entry = "
                            r"'\{\s*(\d+), '\{([\d,\s]+)\}, ([01])\};")
    degrees = {}
    entries = {}
    for line in text.splitlines():
        match = degree_line.match(line)
        if match:
            bg, layer, degree = (int(field) for field in match.groups())
            degrees[(bg + 1, layer)] = degree
            continue
        match = entry_line.match(line)
        if match:
            bg, layer, index, col = (int(field) for field in match.groups()[:4])
            values = tuple(reversed([int(word) for word in match.group(5).split(',')]))
            entries.setdefault((bg + 1, layer), []).append((index, col, values,
                                                            int(match.group(6))))

    problems = []
    for bg, rows in graphs.items():
        for number, row in enumerate(rows):
            tag = 'BG%d layer %d' % (bg, number)
            found = entries.get((bg, number), [])
            if degrees.get((bg, number)) != len(row):
                problems.append('%s: degree %s, data file %d' % (tag, degrees.get((bg, number)),
                                                                 len(row)))
            if [index for index, _, _, _ in found] != list(range(len(row))):
                problems.append('%s: edge indices not 0 to %d in order' % (tag, len(row) - 1))
            if sorted((col, values) for _, col, values, _ in found) != sorted(row):
                problems.append('%s: entries differ from the data file' % tag)
            if [last for _, _, _, last in found] != [0] * (len(row) - 1) + [1]:
                problems.append('%s: last flag not on the final edge only' % tag)
    if len(degrees) != sum(len(rows) for rows in graphs.values()):
        problems.append('%d layer degrees in the table' % len(degrees))
    return problems


def report_lines(graphs, orders, rules):
    """Simulated cycles of the final order for every M, base graph 1 at 46 and 4 first."""
    lines = [
        'Cycles at %d iterations. iteration: steady state per iteration. block: start to'
        % ITERATIONS,
        'start of back-to-back jobs. job: a lone job, first issue to last write. bound: per',
        'iteration, no order can do better.',
        '',
        '%-4s %4s %6s %6s %10s %8s %8s' % ('BG', 'M', 'edges', 'bound', 'iteration', 'block',
                                            'job'),
    ]
    for bg in (1, 2):
        layers = [[col for col, _ in row] for row in graphs[bg]]
        pipeline = Pipeline([len(row) for row in layers], rules)
        flat = [col for row in orders[bg] for col in row]
        first = [m for m in (46, 4) if bg == 1]
        for m in first + [m for m in range(M_MIN, len(layers) + 1) if m not in first]:
            edges = sum(len(row) for row in layers[:m])
            steady, block, lone = pipeline.measure(flat, m)
            bound = chain_bound(layers, m, rules['P_PIPE'])
            lines.append('%-4s %4d %6d %6d %10.1f %8d %8d'
                         % ('BG%d' % bg, m, edges, bound, steady, block, lone))
    return lines


# =============================================================================
# Table text
# =============================================================================

def table_text(graphs, orders, rules):
    layer_w = rules['LAYER_W']
    edge_w = rules['EDGE_W']
    rule = '// ' + '=' * 77
    section = '  // ' + '=' * 75

    def degree_key(bg, layer):
        return "{1'b%d, %-5s}" % (bg - 1, "%d'd%d" % (layer_w, layer))

    def entry_key(bg, layer, index):
        return "{1'b%d, %-6s %-5s}" % (bg - 1, "%d'd%d," % (layer_w, layer),
                                       "%d'd%d" % (edge_w, index))

    out = [
        rule,
        '// dzg_ldpc_graph_table.sv : generated base-graph edge table',
        rule,
        '',
        '// Generated by rtl/gen/dzg_ldpc_graph_gen.py from the base graphs of',
        '// 3GPP TS 38.212, section 5.3.2 (dv/tests/fixtures/nr_ldpc_base_graphs.txt).',
        '// Do not edit. Regenerate with',
        '//   %s' % COMMAND,
        '// and check the committed table with',
        '//   %s --check' % COMMAND,
        '',
        'package dzg_ldpc_graph_table;',
        '',
        '  import dzg_ldpc_pkg::*;',
        '',
        '  // value holds V of sets 7 down to 0',
        '  typedef struct packed {',
        '    logic [COL_W-1:0]             col;',
        '    logic [SETS-1:0][SHIFT_W-1:0] value;',
        '    logic                         last;',
        '  } graph_entry_t;',
        '',
        '  // Each table is one flat case, which synthesis turns into a single decode.',
        '  // The formatter is off below to keep the columns.',
        '  // verilog_format: off',
        '',
        section,
        '  // Layer degrees, bg 0 is base graph 1',
        section,
        '',
        '  function automatic logic [EDGE_W-1:0] layer_degree(input logic bg,',
        '                                                     input logic [LAYER_W-1:0] layer);',
        '    case ({bg, layer})',
    ]
    for bg in (1, 2):
        for layer, row in enumerate(orders[bg]):
            out.append("      %s: layer_degree = %d'd%d;"
                       % (degree_key(bg, layer), edge_w, len(row)))
    out += [
        "      default:       layer_degree = '0;",
        '    endcase',
        '  endfunction',
        '',
        section,
        '  // Edges of each layer in issue order',
        section,
        '',
        '  function automatic graph_entry_t graph_entry(input logic bg, '
        'input logic [LAYER_W-1:0] layer,',
        '                                               input logic [EDGE_W-1:0] index);',
        '    case ({bg, layer, index})',
    ]
    for bg in (1, 2):
        by_col = [dict(row) for row in graphs[bg]]
        for layer, row in enumerate(orders[bg]):
            out.append('      // base graph %d, layer %d' % (bg, layer))
            for index, col in enumerate(row):
                values = ', '.join('%3d' % value for value in reversed(by_col[layer][col]))
                last = 1 if index == len(row) - 1 else 0
                out.append("      %s: graph_entry = '{%2d, '{%s}, %d};"
                           % (entry_key(bg, layer, index), col, values, last))
    out += [
        "      default:              graph_entry = '0;",
        '    endcase',
        '  endfunction',
        '',
        '  // verilog_format: on',
        '',
        'endpackage',
    ]
    return '\n'.join(out) + '\n'


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description='Search the edge order and write the graph table.')
    parser.add_argument('--data', type=Path, default=DATA_PATH, help='base-graph data file')
    parser.add_argument('--package', type=Path, default=PKG_PATH, help='shared package')
    parser.add_argument('--out', type=Path, default=TABLE_PATH, help='table to write or check')
    parser.add_argument('--check', action='store_true',
                        help='regenerate in memory and fail when the table differs')
    parser.add_argument('--report', action='store_true',
                        help='print simulated cycles for every M of both graphs')
    parser.add_argument('--quiet', action='store_true', help='no progress lines')
    args = parser.parse_args()

    def log(text):
        if not args.quiet:
            print(text, flush=True)

    graphs = read_graphs(args.data)
    rules = read_package(args.package)
    check_widths(graphs, rules)
    log('rules: P_PIPE %(P_PIPE)d, LAYERS_INFLIGHT %(LAYERS_INFLIGHT)d, '
        'EDGES_INFLIGHT %(EDGES_INFLIGHT)d' % rules)

    orders = {}
    for bg in (1, 2):
        layers = [[col for col, _ in row] for row in graphs[bg]]
        orders[bg] = Search(bg, layers, rules, log).run()

    text = table_text(graphs, orders, rules)
    problems = check_table(graphs, text)
    for problem in problems:
        print('table: ' + problem, file=sys.stderr)
    if problems:
        return 1

    if args.report:
        print('\n'.join(report_lines(graphs, orders, rules)))

    if args.check:
        committed = args.out.read_text() if args.out.exists() else ''
        problems = check_table(graphs, committed)
        for problem in problems[:20]:
            print('%s: %s' % (args.out, problem), file=sys.stderr)
        if len(problems) > 20:
            print('%s: %d more problems' % (args.out, len(problems) - 20), file=sys.stderr)
        if committed != text:
            diff = difflib.unified_diff(committed.splitlines(), text.splitlines(),
                                        'committed', 'generated', lineterm='', n=1)
            for number, line in enumerate(diff):
                if number >= 40:
                    break
                print(line, file=sys.stderr)
            print('check: %s differs from the generator output' % args.out, file=sys.stderr)
            return 1
        if problems:
            return 1
        log('check: %s matches, every data file entry appears once in its layer' % args.out)
        return 0

    args.out.write_text(text)
    log('wrote %s' % args.out)
    return 0


if __name__ == '__main__':
    sys.exit(main())

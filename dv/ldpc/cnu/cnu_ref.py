#!/usr/bin/env python3
# =============================================================================
# cnu_ref.py : layered decoding stimulus and expected cnu results
# =============================================================================
"""Writes the vector file of the cnu testbench.

Random jobs of random layers are scheduled with the issue rules of ctrl, then
decoded in issue order with the offset-normalized min-sum arithmetic. Lines:

  zmax Z_MAX
  job CYCLE BANK Z ALPHA BETA          context and load of a bank
  load BANK COL WORD                   natural order, rotation 0
  edge T BANK LAYER INDEX COL SHIFT FIRST LAST FIRST_ITER SPEC WORD
  verdict CYCLE DROP
  write CYCLE BANK COL SHIFT DROPPED WORD
  layer CYCLE BANK OK DROPPED
  record ROW                           C2V record writes, in order
  end

T is the issue cycle (E0). WORD is hexadecimal, lane i in bits 8i+7..8i.
"""

import argparse
import random
import sys

# =============================================================================
# Contract values
# =============================================================================

APP_MAX = 127
C2V_MAX = 31
MAG_INIT = 127
DEG_MAX = 19
COLS = 68
LAYERS_MAX = 46
P_PIPE = 6
LAYERS_INFLIGHT = 3
EDGES_INFLIGHT = 64
SPEC_WRITE_LAT = 2


def sat(value):
    return max(-APP_MAX, min(APP_MAX, value))


def scale(mag, alpha, beta):
    return min(max(((alpha * mag + 8) >> 4) - beta, 0), C2V_MAX)


def word_hex(lanes):
    value = 0
    for lane, item in enumerate(lanes):
        value |= (item & 0xFF) << (8 * lane)
    return '%x' % value


# =============================================================================
# Jobs and layer instances
# =============================================================================

def make_job(rng, number, zmax):
    z = rng.choice([1, zmax, rng.randint(1, zmax), rng.randint(max(1, zmax // 2), zmax)])
    style = rng.choice(['random', 'random', 'positive', 'mixed', 'extreme'])
    m = rng.randint(4, 7)
    pool = rng.sample(range(COLS), rng.randint(6, 26))
    widest = rng.choice([3, 4, DEG_MAX, DEG_MAX])
    layers = []
    for _ in range(m):
        degree = rng.randint(2, min(widest, len(pool)))
        cols = rng.sample(pool, degree)
        layers.append([(col, rng.randrange(z)) for col in cols])
    iters = rng.choice([1, 2, 2, 3, 3, 4])
    return {
        'number': number,
        'bank': number & 1,
        'z': z,
        'alpha': rng.choice([16, 12, 13, 1, rng.randint(1, 16)]),
        'beta': rng.choice([0, 0, 1, 2, 15, rng.randint(0, 15)]),
        'style': style,
        'layers': layers,
        'iters': iters,
        'spec_at': {it for it in range(2, iters + 1) if rng.random() < 0.5},
        'end_drop': rng.random() < 0.5,
        'cols': sorted({col for layer in layers for col, _ in layer}),
    }


def layer_instances(job):
    result = []
    m = len(job['layers'])
    for it in range(1, job['iters'] + 1):
        for row in range(m):
            spec = row == 0 and it in job['spec_at']
            result.append({'job': job, 'iter': it, 'row': row, 'spec': spec, 'drop': False})
    if job['end_drop']:
        result.append({'job': job, 'iter': job['iters'] + 1, 'row': 0, 'spec': True, 'drop': True})
    return result


def initial_value(rng, style):
    if style == 'positive':
        return rng.randint(1, APP_MAX)
    if style == 'mixed':
        return rng.choice([rng.randint(-4, 4), rng.randint(1, 40), rng.randint(1, APP_MAX)])
    if style == 'extreme':
        return rng.choice([APP_MAX, -APP_MAX, rng.randint(-3, 3), APP_MAX - rng.randint(0, 20),
                           -APP_MAX + rng.randint(0, 20)])
    return rng.randint(-APP_MAX, APP_MAX)


# =============================================================================
# Issue schedule and write cycles
# =============================================================================

def schedule(rng, jobs, instances):
    """Issue cycles of every edge and write cycles of every layer instance."""
    last_write = {}           # (bank, col) -> write cycle of the latest edge
    issued = []               # write cycle per issued edge, None while unknown
    done_layers = []          # last write cycle per finished layer instance
    prev_issue = 8
    prev_layer_end = -1
    spec_kinds = ['early', 'late', 'near', 'late', 'early', 'near']
    spec_count = 0
    job_ready = {}            # job number -> earliest first issue
    job_end = {}              # job number -> last write cycle
    job_last_issue = {}
    after_verdict = None

    for position, inst in enumerate(instances):
        job = inst['job']
        bank = job['bank']
        edges = job['layers'][inst['row']]
        first_of_job = position == 0 or instances[position - 1]['job'] is not job
        inst['edges'] = []
        current = []

        for index, (col, shift) in enumerate(edges):
            t = prev_issue + 1
            if index == 0 and first_of_job:
                t = max(t, job_ready.get(job['number'], 0))
                if rng.random() < 0.5:
                    t += rng.randint(0, 6)
            if index == 0 and after_verdict is not None:
                t = max(t, after_verdict + 1)
                after_verdict = None
            if index == 0 and inst['spec']:
                inst['kind'] = spec_kinds[spec_count % len(spec_kinds)]
                spec_count += 1
                if inst['kind'] == 'early':
                    t = max(t, prev_layer_end - 1)
            if rng.random() < 0.15:
                t += rng.randint(1, 3)
            elif rng.random() < 0.01:
                t += rng.randint(10, 40)
            t = max(t, last_write.get((bank, col), -10) + 1)
            issued = [w for w in issued if w >= t]
            done_layers = [w for w in done_layers if w >= t]
            while True:
                flying = sum(1 for w in issued if w >= t) + len(current)
                busy = sum(1 for w in done_layers if w >= t)
                if flying < EDGES_INFLIGHT and (index < len(edges) - 1 or busy < LAYERS_INFLIGHT):
                    break
                t += 1
            current.append(t)
            inst['edges'].append({'t': t, 'col': col, 'shift': shift, 'index': index})
            prev_issue = t

        # writes of the layer
        t_first = current[0]
        t_last = current[-1]
        u = max(t_last + P_PIPE, prev_layer_end + 1)
        if inst['spec']:
            # early: before the first tag reaches E2, late: after the record at E4
            if inst['kind'] == 'early':
                delay = rng.randint(0, 1)
            elif inst['kind'] == 'late':
                delay = t_last - t_first + rng.randint(6, 30)
            else:
                delay = rng.randint(0, 4)
            inst['verdict'] = max(t_first, prev_layer_end) + delay
            u = max(u, inst['verdict'] + SPEC_WRITE_LAT)
            after_verdict = inst['verdict']
        for offset, edge in enumerate(inst['edges']):
            edge['u'] = u + offset
            last_write[(bank, edge['col'])] = edge['u']
            issued.append(edge['u'])
        prev_layer_end = u + len(edges) - 1
        done_layers.append(prev_layer_end)
        inst['end'] = prev_layer_end

        job_end[job['number']] = prev_layer_end
        job_last_issue[job['number']] = t_last
        nxt = job['number'] + 1
        start = t_last + 1
        if inst['spec'] and inst['drop']:
            start = max(start, inst['verdict'] + 1)
        if nxt - 2 in job_end:
            start = max(start, job_end[nxt - 2] + 1)
        job_ready[nxt] = start

    return prev_layer_end


# =============================================================================
# Layered min-sum decoding in issue order
# =============================================================================

def decode(rng, zmax, jobs, instances, lines):
    store = {}                # (bank, col) -> natural-order lanes
    records = {}              # (job number, row) -> per-lane record
    rec_rows = []
    writes = []
    layer_events = []
    edge_lines = []
    loaded = set()

    for inst in instances:
        job = inst['job']
        bank, z = job['bank'], job['z']
        if job['number'] not in loaded:
            loaded.add(job['number'])
            lines.append('job %d %d %d %d %d' % (inst['edges'][0]['t'], bank, z, job['alpha'],
                                                 job['beta']))
            for col in job['cols']:
                nat = [initial_value(rng, job['style']) for _ in range(z)]
                store[(bank, col)] = nat
                lines.append('load %d %d %s' % (bank, col, word_hex(nat + [0] * (zmax - z))))

        first_iter = inst['iter'] == 1
        old = None if first_iter else records[(job['number'], inst['row'])]
        degree = len(inst['edges'])

        # V2C per edge and lane
        v2c = []
        hard = []
        for k, edge in enumerate(inst['edges']):
            nat = store[(bank, edge['col'])]
            rotated = [nat[(i + edge['shift']) % z] if i < z else 0 for i in range(zmax)]
            edge['word'] = rotated
            row_v2c = []
            for i in range(zmax):
                c2v_old = 0
                if old is not None:
                    m1, m2, idx, signs = old[i]
                    mag = m2 if k == idx else m1
                    negative = (sum(signs) - signs[k]) & 1
                    c2v_old = -mag if negative else mag
                row_v2c.append(sat(rotated[i] - c2v_old))
            v2c.append(row_v2c)
            hard.append([1 if value < 0 else 0 for value in rotated])

        # record per lane
        record = []
        for i in range(zmax):
            mags = [abs(v2c[k][i]) for k in range(degree)]
            order = sorted(range(degree), key=lambda k: mags[k])
            min1 = mags[order[0]]
            min2 = mags[order[1]] if degree > 1 else MAG_INIT
            signs = [1 if v2c[k][i] < 0 else 0 for k in range(degree)]
            record.append((scale(min1, job['alpha'], job['beta']),
                           scale(min2, job['alpha'], job['beta']), order[0], signs))

        # updates
        parity_bad = any(sum(hard[k][i] for k in range(degree)) & 1 for i in range(z))
        changed = False
        for k, edge in enumerate(inst['edges']):
            new = []
            for i in range(zmax):
                m1, m2, idx, signs = record[i]
                mag = m2 if k == idx else m1
                negative = (sum(signs) & 1) ^ signs[k]
                new.append(sat(v2c[k][i] + (-mag if negative else mag)))
            if any((new[i] < 0) != (edge['word'][i] < 0) for i in range(z)):
                changed = True
            if not inst['drop']:
                nat = store[(bank, edge['col'])]
                for i in range(z):
                    nat[(i + edge['shift']) % z] = new[i]
            writes.append('write %d %d %d %d %d %s' % (edge['u'], bank, edge['col'], edge['shift'],
                                                       int(inst['drop']), word_hex(new)))
            edge_lines.append('edge %d %d %d %d %d %d %d %d %d %d %s' % (
                edge['t'], bank, inst['row'], k, edge['col'], edge['shift'], int(k == 0),
                int(k == degree - 1), int(first_iter), int(inst['spec']),
                word_hex(edge['word'])))
        ok = not inst['drop'] and not parity_bad and not changed
        layer_events.append('layer %d %d %d %d' % (inst['end'], bank, int(ok), int(inst['drop'])))
        if not inst['drop']:
            records[(job['number'], inst['row'])] = record
            rec_rows.append('record %d' % inst['row'])

    return edge_lines, writes, layer_events, rec_rows


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--zmax', type=int, default=8)
    parser.add_argument('--jobs', type=int, default=10)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    jobs = [make_job(rng, number, args.zmax) for number in range(args.jobs)]
    instances = [inst for job in jobs for inst in layer_instances(job)]
    schedule(rng, jobs, instances)

    lines = ['zmax %d' % args.zmax]
    edge_lines, writes, layer_events, rec_rows = decode(rng, args.zmax, jobs, instances, lines)
    lines += edge_lines
    lines += ['verdict %d %d' % (inst['verdict'], int(inst['drop']))
              for inst in instances if inst['spec']]
    lines += writes + layer_events + rec_rows + ['end']
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')

    spec = [inst for inst in instances if inst['spec']]
    drop = sum(1 for inst in spec if inst['drop'])
    early = sum(1 for inst in spec if inst['verdict'] < inst['edges'][0]['t'] + 2)
    late = sum(1 for inst in spec if inst['verdict'] > inst['edges'][-1]['t'] + 4)
    ok = sum(1 for line in layer_events if line.split()[3] == '1')
    print('%d jobs, %d layers, %d edges, %d ok layers' % (len(jobs), len(instances), len(writes), ok))
    print('%d speculative layers, %d dropped, %d verdicts before E2, %d after E4' % (
        len(spec), drop, early, late))
    return 0


if __name__ == '__main__':
    sys.exit(main())

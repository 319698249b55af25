#!/usr/bin/env python3
# GMD accuracy and schedule study
"""Accuracy and schedule of GMD on the bit-exact model."""

import argparse
import collections
import csv
import math
import os
import sys
import time

import numpy as np
import scipy.linalg
import scipy.stats

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))

from um_model import fp, gmd, job  # noqa: E402

GAUSSIAN_COUNT = 300
ORDER_COUNT = 100
FIXED_COND_COUNT = 50
FLAT_COUNT = 20
COND_LIMIT = 1000.0
SEED = 20261220
DIAGONAL_BOUND = 2.0 ** -11
FACTOR_BOUND = 2.0 ** -12
TARGET_SHARE = 0.99

# Schedule
T_DEPENDENT = 34
ISSUE_GAP = 4
DECIDE_CYCLES = 2
GROUPS_PER_STEP = 4
PES_PER_ARRAY = 16
CONTEXTS = 16
BATCH = 64
TARGET_CYCLES = 250
VALUE_READ_ONLY = {'EQA', 'EQB'}


def complex_gaussian(generator, n):
    return (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n))) / math.sqrt(2)


def gaussian_set(generator, n, count):
    matrices = []
    while len(matrices) < count:
        h = complex_gaussian(generator, n)
        if np.linalg.cond(h) <= COND_LIMIT:
            matrices.append(h)
    return matrices


def spectrum_set(seed, n, count, flat):
    """U diag(s) V^H of condition 1,000 with Haar unitaries U and V."""
    generator = np.random.default_rng(seed)
    matrices = []
    for _ in range(count):
        u = scipy.stats.unitary_group.rvs(n, random_state=generator)
        v = scipy.stats.unitary_group.rvs(n, random_state=generator)
        if flat:
            inner = np.ones(n - 2)
        else:
            inner = np.sort(10.0 ** generator.uniform(-3, 0, n - 2))[::-1]
        singular = np.concatenate([[1.0], inner, [1.0 / COND_LIMIT]])
        matrices.append(u @ np.diag(singular) @ v.conj().T)
    return matrices


def study_one(h):
    n = h.shape[0]
    desc, data = job.make_job(h, job.IN_B32, job.OUT_B32)
    loaded = job.load(desc, data)
    submitted = np.frombuffer(data[:n * n * 8], dtype='<f4').astype(np.float64)
    submitted = (submitted[0::2] + 1j * submitted[1::2]).reshape(n, n)

    result = gmd.run(loaded.words, n)
    r_words = result.r
    if any(r_words[i][j] != (0, 0) for i in range(n) for j in range(i)):
        raise AssertionError("R is not upper triangular")
    if any(r_words[i][i][1] != 0 for i in range(n)):
        raise AssertionError("diagonal of R is not real")

    r = job.words_to_numpy(r_words, loaded.scale)
    q = job.words_to_numpy(result.q)
    p = job.words_to_numpy(result.p)
    singular = scipy.linalg.svdvals(submitted)
    mean = float(np.exp(np.mean(np.log(singular))))
    diagonal = np.real(np.diag(r))
    eye = np.eye(n)
    return {
        'order': n,
        'cond': float(singular[0] / singular[-1]),
        'diagonal': float(np.max(np.abs(diagonal - mean)) / mean),
        'mean': abs(math.exp(fp.to_float(result.mean)) * 2.0 ** loaded.scale - mean) / mean,
        'reconstruction': float(np.linalg.norm(submitted - q @ r @ p.conj().T)
                                / np.linalg.norm(submitted)),
        'unitarity': float(max(np.max(np.abs(q.conj().T @ q - eye)),
                               np.max(np.abs(p.conj().T @ p - eye)))),
        'rounds': result.rounds,
        'flags': result.flags,
        'trace': result.trace,
    }


def passes(item):
    return (item['diagonal'] <= DIAGONAL_BOUND and item['reconstruction'] <= FACTOR_BOUND
            and item['unitarity'] <= FACTOR_BOUND)


def log2(value):
    return math.log2(value) if value > 0 else float('-inf')


def summarize(name, results):
    count = len(results)
    within = sum(passes(item) for item in results)
    share = within / count
    diagonal = np.array([item['diagonal'] for item in results])
    rounds = collections.Counter(item['rounds'] for item in results)
    capped = sum(1 for item in results if item['flags'] >> job.FLAG_ROUND_CAP & 1)
    fallback = sum(1 for item in results
                   if item['flags'] & (1 << job.FLAG_RANK_FALLBACK | 1 << job.FLAG_ZERO_LINE))
    row = {
        'set': name,
        'matrices': count,
        'within': within,
        'share': share,
        'diagonal_median': float(np.median(diagonal)),
        'diagonal_p99': float(np.percentile(diagonal, 99)),
        'diagonal_max': float(np.max(diagonal)),
        'mean_p99': float(np.percentile([item['mean'] for item in results], 99)),
        'reconstruction': max(item['reconstruction'] for item in results),
        'unitarity': max(item['unitarity'] for item in results),
        'rounds': dict(sorted(rounds.items())),
        'capped': capped,
    }
    print(f"{name}: {count} matrices, largest condition {max(i['cond'] for i in results):.0f}")
    print(f"  diagonal error median 2^{log2(row['diagonal_median']):.2f},"
          f" p99 2^{log2(row['diagonal_p99']):.2f}, max 2^{log2(row['diagonal_max']):.2f};"
          f" p99 of exp(m) alone 2^{log2(row['mean_p99']):.2f}")
    print(f"  max reconstruction 2^{log2(row['reconstruction']):.2f},"
          f" max unitarity 2^{log2(row['unitarity']):.2f}")
    print("  rounds: " + ", ".join(f"{key}: {value}" for key, value in row['rounds'].items())
          + f"; round cap {capped}, fallback {fallback}")
    print(f"  all bounds met: {within} of {count} ({100 * share:.1f} %),"
          f" target {100 * TARGET_SHARE:.0f} %: {'met' if share >= TARGET_SHARE else 'MISSED'}")
    misses = [(index, item) for index, item in enumerate(results) if not passes(item)]
    for index, item in misses:
        print(f"  miss: matrix {index} cond {item['cond']:.1f} rounds {item['rounds']}"
              f" flags 0x{item['flags']:02x} diagonal 2^{log2(item['diagonal']):.2f}"
              f" reconstruction 2^{log2(item['reconstruction']):.2f}"
              f" unitarity 2^{log2(item['unitarity']):.2f}")
    if not misses:
        print("  no misses")
    return row


def run_set(name, matrices):
    print(f"running {name} ({len(matrices)} matrices)")
    results = []
    start = time.time()
    for index, h in enumerate(matrices):
        results.append(study_one(h))
        if (index + 1) % 100 == 0:
            print(f"  {index + 1} done, {time.time() - start:.0f} s")
    return results


# Schedule

def _footprint(group, n):
    touched = {('V',) + element for element in group.value}
    touched |= {('L', i, c) for c in group.left for i in range(n)}
    touched |= {('P', i, c) for c in group.right for i in range(n)}
    touched |= {('S', entry) for entry in group.reads + group.writes}
    written = {('S', entry) for entry in group.writes}
    written |= {item for item in touched if item[0] in 'LP'}
    if group.name not in VALUE_READ_ONLY:
        written |= {('V',) + element for element in group.value}
    banks = {
        'V': {gmd.value_bank(r, c, n) for r, c in group.value},
        'L': {gmd.value_bank(i, c, n) for c in group.left for i in range(n)},
        'P': {gmd.value_bank(i, c, n) for c in group.right for i in range(n)},
    }
    reads = {entry % gmd.SCALAR_BANKS: entry for entry in group.reads}
    writes = {entry % gmd.SCALAR_BANKS for entry in group.writes}
    return touched, written, banks, reads, writes


class Step:
    def __init__(self):
        self.groups = []
        self.value_pes = 0
        self.basis_pes = 0
        self.touched = set()
        self.written = set()
        self.banks = {'V': set(), 'L': set(), 'P': set()}
        self.reads = {}
        self.writes = set()

    def fits(self, group, footprint):
        touched, _, banks, reads, writes = footprint
        if len(self.groups) >= GROUPS_PER_STEP:
            return False
        if self.value_pes + group.value_pes > PES_PER_ARRAY:
            return False
        if self.basis_pes + group.basis_pes > PES_PER_ARRAY:
            return False
        if any(self.banks[memory] & banks[memory] for memory in banks):
            return False
        if any(self.reads.get(bank, entry) != entry for bank, entry in reads.items()):
            return False
        if self.writes & writes:
            return False
        return not touched & self.written

    def add(self, group, footprint):
        touched, written, banks, reads, writes = footprint
        self.groups.append(group)
        self.value_pes += group.value_pes
        self.basis_pes += group.basis_pes
        self.touched |= touched
        self.written |= written
        for memory in banks:
            self.banks[memory] |= banks[memory]
        self.reads.update(reads)
        self.writes |= writes


def pack(trace, n):
    """Steps and decision points in issue order."""
    items = []
    step = None
    for entry in trace:
        if isinstance(entry, gmd.Decision):
            inputs = {('V',) + element for element in entry.value}
            inputs |= {('S', scalar) for scalar in entry.entries}
            items.append(('decide', inputs))
            step = None
            continue
        footprint = _footprint(entry, n)
        if step is None or not step.fits(entry, footprint):
            step = Step()
            items.append(('step', step))
        step.add(entry, footprint)
    return items


def transfer_steps(n):
    return 1 if n <= 4 else 4


class ContextTimer:
    """Issue times of one context's steps: in order, hazards by touched items."""

    def __init__(self, items, n, t_dependent=T_DEPENDENT, gap=ISSUE_GAP,
                 decide=DECIDE_CYCLES):
        self.items = items
        self.n = n
        self.t_dependent = t_dependent
        self.gap = gap
        self.decide = decide
        self.position = 0
        self.release = {}
        self.floor = 0
        self.last_issue = None
        self.loads = transfer_steps(n)
        self.stores = transfer_steps(n)
        self.done = False

    def _skip_decisions(self):
        while self.position < len(self.items) and self.items[self.position][0] == 'decide':
            inputs = self.items[self.position][1]
            ready = max((self.release.get(item, 0) for item in inputs), default=0)
            self.floor = max(self.floor, ready + self.decide)
            self.position += 1

    def earliest(self, now):
        """Earliest cycle of the next step, or None when finished."""
        if self.done:
            return None
        base = now if self.last_issue is None else max(now, self.last_issue + self.gap)
        if self.loads:
            return base
        self._skip_decisions()
        if self.position < len(self.items):
            step = self.items[self.position][1]
            ready = max((self.release.get(item, 0) for item in step.touched), default=0)
            return max(base, ready, self.floor)
        ready = max(self.release.values(), default=0)
        return max(base, ready, self.floor)

    def issue(self, cycle):
        self.last_issue = cycle
        if self.loads:
            self.loads -= 1
            if not self.loads:
                self.floor = cycle + self.t_dependent
            return 'load'
        if self.position < len(self.items):
            step = self.items[self.position][1]
            for item in step.touched:
                self.release[item] = cycle + self.t_dependent
            self.position += 1
            return 'compute'
        self.release = {}
        self.stores -= 1
        if not self.stores:
            self.done = True
        return 'store'


def single_job(items, n):
    """(compute steps, dependency depth in T, cycles from first load to last store)."""
    compute = sum(1 for kind, _ in items if kind == 'step')
    depth_timer = ContextTimer(items, n, t_dependent=1, gap=0, decide=0)
    depth_timer.loads = 0
    depth = 0
    while True:
        level = depth_timer.earliest(0)
        if depth_timer.issue(level) != 'compute':
            break
        depth = max(depth, level + 1)
    timer = ContextTimer(items, n)
    cycle = 0
    while True:
        cycle = timer.earliest(cycle)
        if cycle is None:
            break
        timer.issue(cycle)
        last = cycle
    return compute, depth, last + 1


def batch(jobs, n, contexts=CONTEXTS):
    """Cycles from the first load step to the last store step of a batch on shared issue."""
    queue = collections.deque(jobs)
    running = [None] * contexts
    completions = []
    cycle = 0
    pointer = 0
    for index in range(contexts):
        if queue:
            running[index] = ContextTimer(queue.popleft(), n)
    while any(running):
        ready = []
        for index, timer in enumerate(running):
            if timer is not None:
                ready.append((timer.earliest(cycle), index))
        soonest = min(time_ for time_, _ in ready)
        cycle = max(cycle, soonest)
        candidates = sorted(index for time_, index in ready if time_ <= cycle)
        chosen = next((i for i in candidates if i >= pointer), candidates[0])
        pointer = (chosen + 1) % contexts
        timer = running[chosen]
        timer.issue(cycle)
        if timer.done:
            completions.append(cycle)
            running[chosen] = ContextTimer(queue.popleft(), n) if queue else None
            if running[chosen] is not None:
                running[chosen].last_issue = cycle
        cycle += 1
    return completions


def schedule_report(results):
    n = results[0]['order']
    packed = [pack(item['trace'], n) for item in results]
    singles = [single_job(items, n) for items in packed]
    by_rounds = collections.defaultdict(list)
    for item, single in zip(results, singles):
        by_rounds[item['rounds']].append(single)
    print(f"schedule of {n}x{n} GMD, T = {T_DEPENDENT}, {CONTEXTS} contexts,"
          f" {transfer_steps(n)} load and {transfer_steps(n)} store steps per job")
    for rounds in sorted(by_rounds):
        group = by_rounds[rounds]
        steps = np.mean([s[0] for s in group])
        depth = np.mean([s[1] for s in group])
        cycles = np.mean([s[2] for s in group])
        print(f"  {rounds} rounds ({len(group)} jobs): {steps:.1f} compute steps,"
              f" depth {depth:.1f} T, one job alone {cycles:.0f} cycles,"
              f" {cycles / CONTEXTS:.0f} cycles per job with {CONTEXTS} contexts if depth-bound")
    first = results[0]['trace']
    phases = collections.Counter()
    for entry in first:
        if isinstance(entry, gmd.Group):
            phases['bidiagonalization' if entry.name[0] in 'LR' else
                   'geometric mean' if entry.name[:2] in ('HL', 'GM') else 'equalization'] += 1
    print("  groups of job 0: " + ", ".join(f"{key} {value}" for key, value in phases.items()))
    jobs = [packed[index % len(packed)] for index in range(BATCH)]
    completions = batch(jobs, n)
    per_job = (completions[-1] + 1) / BATCH
    steady = (completions[-1] - completions[0]) / (BATCH - 1)
    print(f"  batch of {BATCH} jobs: {completions[-1] + 1} cycles from the first load step,"
          f" {per_job:.0f} cycles per job ({steady:.0f} between first and last completion),"
          f" target {TARGET_CYCLES}: {'met' if per_job <= TARGET_CYCLES else 'MISSED'}")
    print("  (memory latency, the job queue and the store unit are not modelled)")
    return per_job


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--csv', help="write per-matrix results to this file")
    parser.add_argument('--count', type=int, default=GAUSSIAN_COUNT)
    parser.add_argument('--order-count', type=int, default=ORDER_COUNT)
    parser.add_argument('--fixed-count', type=int, default=FIXED_COND_COUNT)
    args = parser.parse_args()

    generator = np.random.default_rng(SEED)
    sets = [('8x8 gaussian cond <= 1000', gaussian_set(generator, 8, args.count)),
            ('8x8 cond = 1000', spectrum_set(SEED + 1, 8, args.fixed_count, False)),
            ('8x8 cond = 1000, seven equal', spectrum_set(SEED + 2, 8, FLAT_COUNT, True))]
    for n in range(2, 8):
        sets.append((f"{n}x{n} gaussian cond <= 1000",
                     gaussian_set(np.random.default_rng(SEED + 10 + n), n, args.order_count)))

    rows = []
    all_results = []
    for name, matrices in sets:
        results = run_set(name, matrices)
        rows.append(summarize(name, results))
        all_results += [(name, index, item) for index, item in enumerate(results)]
        if name == sets[0][0]:
            per_job = schedule_report(results)

    if args.csv:
        os.makedirs(os.path.dirname(os.path.abspath(args.csv)), exist_ok=True)
        with open(args.csv, 'w', newline='') as handle:
            writer = csv.writer(handle)
            writer.writerow(['set', 'index', 'cond', 'rounds', 'flags', 'diagonal',
                             'reconstruction', 'unitarity'])
            for name, index, item in all_results:
                writer.writerow([name, index, f"{item['cond']:.3f}", item['rounds'],
                                 item['flags'], f"{item['diagonal']:.6e}",
                                 f"{item['reconstruction']:.6e}", f"{item['unitarity']:.6e}"])
        print(f"per-matrix results in {args.csv}")

    missed = [row['set'] for row in rows if row['share'] < TARGET_SHARE]
    if missed:
        print(f"{100 * TARGET_SHARE:.0f} % not reached by: {', '.join(missed)}")
    required = rows[0]
    if required['share'] < TARGET_SHARE or per_job > TARGET_CYCLES:
        print(f"requirement missed on the {required['set']} set")
        return 1
    print(f"requirement met on the {required['set']} set: {100 * required['share']:.1f} %"
          f" within the bounds, {per_job:.0f} cycles per job")
    return 0


if __name__ == '__main__':
    sys.exit(main())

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
T_DEPENDENT = 32
ISSUE_GAP = 3
ISSUE_LEAD = 4
WRITEBACK = 33
STORE_AFTER_COMPUTE = 34
PACK_TO_SELECT = 8
PACK_CHAIN = 7
REQUEST_AFTER_ISSUE = -1
ANSWER_AFTER_REQUEST = 4
ANSWER_AFTER_SUM = 5
ANSWER_AFTER_V = 8
DECIDE_CYCLES = 2
GROUPS_PER_STEP = 4
PES_PER_ARRAY = 16
CONTEXTS = 16
BATCH = 64
TARGET_CYCLES = 250
VALUE_READ_ONLY = {'EQA', 'EQB'}
V_ENTRIES = range(1, 8)
DEPTH_BASE = 54
DEPTH_PER_ROUND = 8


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

def _footprint(group, n, gmd_rules=False):
    touched = {('V',) + element for element in group.value}
    touched |= {('L', i, c) for c in group.left for i in range(n)}
    touched |= {('P', i, c) for c in group.right for i in range(n)}
    touched |= {('S', entry) for entry in group.reads + group.writes}
    written = {('S', entry) for entry in group.writes}
    if group.name not in VALUE_READ_ONLY:
        written |= {('V',) + element for element in group.value}

    # Share the bits of V with P and leave L without bits in GMD groups
    pending = touched
    if gmd_rules:
        pending = {item for item in touched if item[0] in 'VS'}
        pending |= {('V', i, c) for c in group.right for i in range(n)}
    banks = {
        'V': {gmd.value_bank(r, c, n) for r, c in group.value},
        'L': {gmd.value_bank(i, c, n) for c in group.left for i in range(n)},
        'P': {gmd.value_bank(i, c, n) for c in group.right for i in range(n)},
        'S': {entry % gmd.SCALAR_BANKS for entry in group.reads + group.writes},
    }
    return touched, written, pending, banks


class Step:
    def __init__(self):
        self.groups = []
        self.value_pes = 0
        self.basis_pes = 0
        self.touched = set()
        self.written = set()
        self.pending = set()
        self.banks = {'V': set(), 'L': set(), 'P': set(), 'S': set()}

    def fits(self, group, footprint):
        touched, _, _, banks = footprint
        if len(self.groups) >= GROUPS_PER_STEP:
            return False
        if self.value_pes + group.value_pes > PES_PER_ARRAY:
            return False
        if self.basis_pes + group.basis_pes > PES_PER_ARRAY:
            return False
        if any(self.banks[memory] & banks[memory] for memory in banks):
            return False
        return not touched & self.touched

    def add(self, group, footprint):
        touched, written, pending, banks = footprint
        self.groups.append(group)
        self.value_pes += group.value_pes
        self.basis_pes += group.basis_pes
        self.touched |= touched
        self.written |= written
        self.pending |= pending
        for memory in banks:
            self.banks[memory] |= banks[memory]


class GmdWait:
    """Writes that um_gmd waits for before it answers, with the answer's delay after each."""

    def __init__(self, delays):
        self.delays = delays


def _gmd_wait(decision, first_round):
    if decision.name != 'ROUND':
        return GmdWait({})
    delays = {}
    for entry in decision.entries:
        if entry not in V_ENTRIES:
            delays[('S', entry)] = ANSWER_AFTER_SUM
        elif not first_round:
            delays[('S', entry)] = ANSWER_AFTER_V
    return GmdWait(delays)


def pack(trace, n, gmd_rules=False):
    """Steps and decision points in issue order.

    With gmd_rules, groups take no pending bits for the left basis, and decisions wait as
    um_gmd does."""
    items = []
    step = None
    rounds = 0
    for entry in trace:
        if isinstance(entry, gmd.Decision):
            if not gmd_rules:
                inputs = {('V',) + element for element in entry.value}
                inputs |= {('S', scalar) for scalar in entry.entries}
                items.append(('decide', inputs))
                step = None
                continue

            # Issue an empty marked step between two decisions
            if step is None and items and items[-1][0] == 'decide':
                items.append(('step', Step()))
            items.append(('decide', _gmd_wait(entry, rounds == 0)))
            rounds += entry.name == 'ROUND'
            step = None
            continue
        footprint = _footprint(entry, n, gmd_rules)
        if step is None or not step.fits(entry, footprint):
            step = Step()
            items.append(('step', step))
        step.add(entry, footprint)
    return items


def transfer_steps(n):
    return 1 if n <= 4 else 4


class ContextTimer:
    """Issue times of one context's steps: in order, against pending bits, packs and answers.

    With depth set, times are counted in T, and packs and answers take no time."""

    def __init__(self, items, n, depth=False):
        self.items = items
        self.n = n
        self.depth = depth
        self.t_dependent = 1 if depth else T_DEPENDENT
        self.writeback = 1 if depth else WRITEBACK
        self.gap = 0 if depth else ISSUE_GAP
        self.position = 0
        self.release = {}
        self.landed = {}
        self.floor = 0
        self.store_floor = 0
        self.last_issue = None
        self.last_compute = None
        self.run_start = None
        self.picks = []
        self.selects = []
        self.loads = 0 if depth else transfer_steps(n)
        self.stores = transfer_steps(n)
        self.done = False

    def _answer(self, wait):
        """Cycle in which the answer is applied and the next pack is picked."""
        if self.depth:
            return max((self.landed.get(key, 0) for key in wait.delays), default=0)
        answer = self.last_compute + REQUEST_AFTER_ISSUE + ANSWER_AFTER_REQUEST
        for key, delay in wait.delays.items():
            answer = max(answer, self.landed.get(key, 0) + delay)
        return answer + 1

    def _skip_decisions(self):
        while self.position < len(self.items) and self.items[self.position][0] == 'decide':
            payload = self.items[self.position][1]
            if isinstance(payload, GmdWait):
                pick = self._answer(payload)
                lead = 0 if self.depth else PACK_TO_SELECT + ISSUE_LEAD
                self.floor = max(self.floor, pick + lead)
                self.store_floor = max(self.store_floor, pick + (0 if self.depth else ISSUE_LEAD))
            else:
                ready = max((self.release.get(item, 0) for item in payload), default=0)
                pick = ready + (0 if self.depth else DECIDE_CYCLES - PACK_TO_SELECT - ISSUE_LEAD)
                self.floor = max(self.floor, ready + (0 if self.depth else DECIDE_CYCLES))
                self.store_floor = max(self.store_floor, self.floor)
            self.run_start = pick
            self.picks = []
            self.selects = []
            self.position += 1

    def _pick(self):
        """Least pick of the next compute step: packs chain, and need a free place."""
        if not self.picks:
            return self.run_start
        pick = self.picks[-1] + PACK_CHAIN
        if len(self.selects) >= 2:
            pick = max(pick, self.selects[-2])
        return pick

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
            keys = getattr(step, 'pending', step.touched)
            ready = max((self.release.get(item, 0) for item in keys), default=0)
            if not self.depth:
                ready = max(ready, self._pick() + PACK_TO_SELECT + ISSUE_LEAD)
            return max(base, ready, self.floor)
        return max(base, self.store_floor)

    def issue(self, cycle):
        if self.run_start is None:
            self.run_start = cycle
        self.last_issue = cycle
        if self.loads:
            self.loads -= 1
            if not self.loads:
                self.floor = cycle + self.t_dependent
            return 'load'
        if self.position < len(self.items):
            step = self.items[self.position][1]
            for item in getattr(step, 'pending', step.touched):
                self.release[item] = cycle + self.t_dependent
            for item in getattr(step, 'written', ()):
                self.landed[item] = cycle + self.writeback
            if not self.depth:
                self.picks.append(self._pick())
                self.selects.append(cycle - ISSUE_LEAD)
            self.last_compute = cycle
            self.store_floor = max(self.store_floor, cycle + STORE_AFTER_COMPUTE)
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
    depth_timer = ContextTimer(items, n, depth=True)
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
    packed = [pack(item['trace'], n, gmd_rules=True) for item in results]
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
    steps = np.mean([sum(1 for kind, _ in items if kind == 'step') for items in jobs])
    print(f"  batch of {BATCH} jobs ({steps + 2 * transfer_steps(n):.0f} steps per job):"
          f" {completions[-1] + 1} cycles from the first load step,"
          f" {per_job:.0f} cycles per job ({steady:.0f} between first and last completion),"
          f" target {TARGET_CYCLES}: {'met' if per_job <= TARGET_CYCLES else 'MISSED'}")
    print("  (memory latency, the job queue, the store unit, the packer's choice among contexts"
          " and the pick order of um_gmd are not modelled)")
    return per_job


def depth_report(results):
    """Dependency depth by rounds over every order-8 set."""
    by_rounds = collections.defaultdict(list)
    for item in results:
        items = pack(item['trace'], item['order'], gmd_rules=True)
        shared = any(kind == 'step' and {'EQA', 'EQU1'} <= {group.name for group in step.groups}
                     for kind, step in items)
        by_rounds[item['rounds']].append((single_job(items, item['order'])[1], shared))
    print(f"depth of the {len(results)} jobs of the 8x8 sets,"
          f" against {DEPTH_BASE} + {DEPTH_PER_ROUND}R T")
    for rounds in sorted(by_rounds):
        jobs = by_rounds[rounds]
        base = DEPTH_BASE + DEPTH_PER_ROUND * rounds
        parts = []
        for depth in sorted({depth for depth, _ in jobs}):
            count = sum(1 for job_depth, _ in jobs if job_depth == depth)
            shared = sum(1 for job_depth, step in jobs if job_depth == depth and step)
            parts.append(f"{depth - base} T more: {count} ({shared} with EQA and EQU1 in a step)")
        print(f"  {rounds} rounds ({len(jobs)} jobs): " + ", ".join(parts))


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
    order_eight = []
    for name, matrices in sets:
        results = run_set(name, matrices)
        rows.append(summarize(name, results))
        all_results += [(name, index, item) for index, item in enumerate(results)]
        if name == sets[0][0]:
            per_job = schedule_report(results)
        if results[0]['order'] == 8:
            order_eight += results
    depth_report(order_eight)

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

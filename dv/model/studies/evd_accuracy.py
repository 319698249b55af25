#!/usr/bin/env python3
# EVD accuracy and schedule study
"""Accuracy, iterations and schedule of EVD on the bit-exact model."""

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
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from um_model import evd, job  # noqa: E402
from gmd_diag import (COND_LIMIT, GAUSSIAN_COUNT, SEED, GmdWait, gaussian_set,  # noqa: E402
                      single_job)

ORDER_COUNT = 100
FACTOR_BOUND = 2.0 ** -12
TARGET_SHARE = 0.99
SHIFTS = {'Rayleigh': evd.RAYLEIGH, 'Wilkinson': evd.WILKINSON}
HERM_SHIFT = job.HERM_SHIFT_RESET
GROUPS_PER_STEP = 4
PES_PER_ARRAY = 16
REDUCTION_GROUPS = {'TC2R', 'TR2Z', 'CC2R', 'CR2Z'}
ANSWER_AFTER_WRITEBACK = 9


def log2(value):
    return math.log2(value) if value > 0 else float('-inf')


def load_evd(c, shift, cap):
    desc, data = job.make_job(c, job.IN_B32, job.OUT_B32, mode=job.MODE_EVD,
                              iter_cap=cap, shift_sel=shift)
    return job.load(desc, data, HERM_SHIFT)


def study_one(c, shift, cap=evd.ITER_CAP_MAX):
    """Run one covariance; the references come from the Hermitian part the load unit writes."""
    n = c.shape[0]
    loaded = load_evd(c, shift, cap)
    if loaded.status != job.ST_OK:
        return {'order': n, 'status': loaded.status}
    result = evd.run(loaded.words, n, shift, cap)
    value = result.value

    # Shape: real diagonal, zeros outside the tridiagonal, symmetric
    for i in range(n):
        if value[i][i][1]:
            raise AssertionError("diagonal not real")
        for j in range(n):
            if abs(i - j) > 1 and value[i][j] != (0, 0):
                raise AssertionError("nonzero element outside the tridiagonal")
            if abs(i - j) == 1 and (value[i][j] != value[j][i] or value[i][j][1]):
                raise AssertionError("off-diagonal element not real and symmetric")

    hermitian = job.words_to_numpy(loaded.words, loaded.scale)
    lam = job.words_to_numpy(value, loaded.scale)
    u = job.words_to_numpy(result.left)
    scale = np.linalg.norm(hermitian)
    reference = scipy.linalg.eigh(hermitian, eigvals_only=True)
    eigen = np.sort(np.real(np.diag(lam)))
    largest = float(np.max(np.abs(reference)))
    return {
        'order': n,
        'status': job.ST_OK,
        'cond': float(np.linalg.cond(c)),
        'reconstruction': float(np.linalg.norm(hermitian - u @ lam @ u.conj().T) / scale)
        if scale else float(np.linalg.norm(u @ lam @ u.conj().T)),
        'unitarity': float(np.max(np.abs(u.conj().T @ u - np.eye(n)))),
        'eigenvalues': float(np.max(np.abs(eigen - reference)) / largest) if largest else
        float(np.max(np.abs(eigen))),
        'iterations': result.iterations,
        'flags': result.flags,
        'trace': result.trace,
    }


def passes(item):
    return item['reconstruction'] <= FACTOR_BOUND and item['unitarity'] <= FACTOR_BOUND


def summarize(name, results):
    count = len(results)
    within = sum(passes(item) for item in results)
    share = within / count
    iterations = collections.Counter(item['iterations'] for item in results)
    capped = sum(1 for item in results if item['flags'] >> job.FLAG_ITER_CAP & 1)
    eigen = np.array([item['eigenvalues'] for item in results])
    print(f"{name}: {count} matrices")
    print(f"  max reconstruction 2^{log2(max(i['reconstruction'] for i in results)):.2f},"
          f" max unitarity 2^{log2(max(i['unitarity'] for i in results)):.2f}")
    print(f"  eigenvalue error against eigh (relative to the largest |lambda|):"
          f" median 2^{log2(float(np.median(eigen))):.2f},"
          f" max 2^{log2(float(np.max(eigen))):.2f}")
    print("  iterations: " + ", ".join(f"{key}: {value}" for key, value in
                                      sorted(iterations.items()))
          + f"; mean {np.mean([i['iterations'] for i in results]):.2f}; cap reached {capped}")
    print(f"  both bounds met: {within} of {count} ({100 * share:.1f} %),"
          f" target {100 * TARGET_SHARE:.0f} %: {'met' if share >= TARGET_SHARE else 'MISSED'}")
    misses = [(index, item) for index, item in enumerate(results) if not passes(item)]
    for index, item in misses:
        print(f"  miss: matrix {index} iterations {item['iterations']} flags"
              f" 0x{item['flags']:02x} reconstruction 2^{log2(item['reconstruction']):.2f}"
              f" unitarity 2^{log2(item['unitarity']):.2f}")
    if not misses:
        print("  no misses")
    return share


def run_set(name, covariances, shift):
    print(f"running {name} ({len(covariances)} matrices)")
    results = []
    start = time.time()
    for index, c in enumerate(covariances):
        results.append(study_one(c, shift))
        if (index + 1) % 100 == 0:
            print(f"  {index + 1} done, {time.time() - start:.0f} s")
    return results


# Special cases

def haar(generator, n):
    return scipy.stats.unitary_group.rvs(n, random_state=generator)


def special_cases(generator):
    q8 = haar(generator, 8)
    h = generator.standard_normal((8, 3)) + 1j * generator.standard_normal((8, 3))
    spectrum = np.array([1.0, 1e-3, 1e-6, 0, 0, 0, 0, 0])
    toeplitz = np.array([[2.0, 1, 0, 0], [1, 2, 1, 0], [0, 1, 2, 1], [0, 0, 1, 2]])
    none = ()
    rayleigh = ('Rayleigh',)
    return [
        ('diag(-1, -2), cap 1', np.diag([-1.0, -2.0]), 1, none),
        ('diag(-1, ..., -8), cap 1', np.diag(-np.arange(1.0, 9.0)), 1, none),
        ('diag(3, -2, 0.5)', np.diag([3.0, -2.0, 0.5]), 64, none),
        ('8x8 identity', np.eye(8), 64, none),
        ('all-zero 8x8', np.zeros((8, 8)), 64, none),
        ('[[0, 1], [1, 0]]', np.array([[0.0, 1.0], [1.0, 0.0]]), 64, none),
        ('negative definite 8x8', q8 @ np.diag(-np.arange(1.0, 9.0)) @ q8.conj().T, 64, none),
        ('indefinite 8x8', q8 @ np.diag([1.0, -2, 3, -4, 5, -6, 7, -8]) @ q8.conj().T, 64, none),
        ('rank 3 covariance 8x8', h @ h.conj().T, 64, none),
        ('graded rank 3, 8x8', q8 @ np.diag(spectrum) @ q8.conj().T, 64, none),
        ('eigenvalue 2 four times', q8 @ np.diag([2.0] * 4 + [1.0] * 4) @ q8.conj().T, 64, none),
        ('eigenvalue 1 seven times', q8 @ np.diag([1.0] * 7 + [0.5]) @ q8.conj().T, 64, none),
        ('all-ones 8x8', np.ones((8, 8)), 64, none),
        ('two equal Toeplitz blocks', np.kron(np.eye(2), toeplitz), 64, rayleigh),
    ]


def run_special(generator):
    print("special cases (a MISS is a bound missed or an unexpected cap result)")
    missed = 0
    for name, c, cap, expected in special_cases(generator):
        for shift_name, shift in SHIFTS.items():
            item = study_one(np.asarray(c, dtype=complex), shift, cap)
            capped = item['flags'] >> job.FLAG_ITER_CAP & 1
            ok = passes(item) and capped == (shift_name in expected)
            missed += not ok
            print(f"  {name:28s} {shift_name:9s} iterations {item['iterations']:2d}"
                  f" cap {capped} reconstruction 2^{log2(item['reconstruction']):.2f}"
                  f" unitarity 2^{log2(item['unitarity']):.2f}"
                  f" eigenvalues 2^{log2(item['eigenvalues']):.2f}"
                  f"{'' if ok else '  MISS'}")
    return missed


def asymmetry_cases(generator):
    """Covariances with one pair off by just less, exactly and just more than 2^-h."""
    h = (generator.standard_normal((8, 8)) + 1j * generator.standard_normal((8, 8))) / 4
    c = h @ h.conj().T
    c /= 2.0 ** math.floor(math.log2(np.max(np.abs(np.concatenate([c.real, c.imag])))))
    c = np.round(c * 2 ** 12) / 2 ** 12
    limit = 2.0 ** -HERM_SHIFT
    cases = []
    for label, delta in (('2^-h - 2^-16 (inside)', limit - 2 ** -16),
                         ('2^-h exactly (inside)', limit),
                         ('2^-h + 2^-16 (outside)', limit + 2 ** -16)):
        for part in ('real', 'imaginary', 'diagonal'):
            skewed = c.copy()
            if part == 'real':
                skewed[1, 6] += delta
            elif part == 'imaginary':
                skewed[1, 6] += 1j * delta
            else:
                skewed[3, 3] += 1j * delta
            cases.append((f"{label}, {part}", skewed, delta <= limit))
    return cases


def run_asymmetry(generator):
    print(f"asymmetry against the screen (h = {HERM_SHIFT}, largest part in [1, 2))")
    wrong = 0
    for name, c, inside in asymmetry_cases(generator):
        for shift_name, shift in SHIFTS.items():
            item = study_one(c, shift)
            accepted = item['status'] == job.ST_OK
            ok = accepted == inside and (not accepted or passes(item))
            wrong += not ok
            detail = (f"iterations {item['iterations']} reconstruction"
                      f" 2^{log2(item['reconstruction']):.2f}" if accepted else
                      f"status {job.STATUS_NAMES.get(item['status'], item['status'])}")
            print(f"  {name:34s} {shift_name:9s} {'accepted' if accepted else 'rejected'}"
                  f" {detail}{'' if ok else '  WRONG'}")
    return wrong


# Schedule

def _footprint(group, n):
    touched = {('V',) + element for element in group.value}
    touched |= {('L', c) for c in group.left}
    touched |= {('S', entry) for entry in group.scalar_reads + group.scalar_writes}
    touched |= {('D', entry) for entry in group.dir_reads + group.dir_writes}
    banks = {
        'V': {evd.value_bank(r, c, n) for r, c in group.value},
        'L': {evd.value_bank(i, c, n) for c in group.left for i in range(n)},
        'S': {entry % evd.SCALAR_BANKS for entry in group.scalar_reads + group.scalar_writes},
        'D': {entry % evd.DIR_BANKS for entry in group.dir_reads + group.dir_writes},
    }
    return touched, banks


class EvdWait(GmdWait):
    """Writeback of the marked step, which um_evd waits for before it answers."""


class Step:
    def __init__(self):
        self.groups = []
        self.value_pes = 0
        self.basis_pes = 0
        self.touched = set()
        self.banks = collections.defaultdict(set)

    @property
    def written(self):
        """Items whose landing the timer records, all at the step's writeback."""
        return self.touched

    def fits(self, group, footprint):
        touched, banks = footprint
        return (len(self.groups) < GROUPS_PER_STEP
                and self.value_pes + group.value_pes <= PES_PER_ARRAY
                and self.basis_pes + group.basis_pes <= PES_PER_ARRAY
                and not any(self.banks[memory] & banks[memory] for memory in banks)
                and not touched & self.touched)

    def add(self, group, footprint):
        touched, banks = footprint
        self.groups.append(group)
        self.value_pes += group.value_pes
        self.basis_pes += group.basis_pes
        self.touched |= touched
        for memory in banks:
            self.banks[memory] |= banks[memory]


def pack(trace, n):
    """Steps and decisions in issue order, in the form the GMD study's timer takes."""
    items = []
    step = None
    for entry in trace:
        if isinstance(entry, evd.Decision):
            if step is None:
                raise AssertionError("decision without a marked step")

            # Answer 9 cycles after the writeback of the marked step
            # The 8 cycles after the request always end earlier, so the timer's shorter
            # GMD request term never decides the answer.
            items.append(('decide', EvdWait({item: ANSWER_AFTER_WRITEBACK
                                             for item in step.touched})))
            step = None
            continue
        footprint = _footprint(entry, n)
        if step is None or not step.fits(entry, footprint):
            step = Step()
            items.append(('step', step))
        step.add(entry, footprint)
    return items


def reduction_items(items):
    """Items up to the first decision."""
    first = next(index for index, (kind, _) in enumerate(items) if kind == 'decide')
    return items[:first + 1]


def schedule_report(results, shift_name):
    n = results[0]['order']
    packed = [pack(item['trace'], n) for item in results]
    reduction = single_job(reduction_items(packed[0]), n)
    print(f"schedule of {n}x{n} EVD, {shift_name} shift")
    groups = sum(1 for group in results[0]['trace']
                 if isinstance(group, evd.Group) and group.name in REDUCTION_GROUPS)
    print(f"  tridiagonal reduction: {groups} groups, {reduction[0]} compute steps,"
          f" depth {reduction[1]} T")
    by_iterations = collections.defaultdict(list)
    for item, items in zip(results, packed):
        by_iterations[item['iterations']].append(single_job(items, n))
    for iterations in sorted(by_iterations):
        group = by_iterations[iterations]
        print(f"  {iterations} iterations ({len(group)} jobs): "
              f"{np.mean([s[0] for s in group]):.1f} compute steps,"
              f" depth {np.mean([s[1] for s in group]):.1f} T,"
              f" one job alone {np.mean([s[2] for s in group]):.0f} cycles")
    everything = [single_job(items, n) for items in packed]
    print(f"  all jobs: mean {np.mean([s[0] for s in everything]):.1f} compute steps,"
          f" mean depth {np.mean([s[1] for s in everything]):.1f} T,"
          f" one job alone {np.mean([s[2] for s in everything]):.0f} cycles")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--csv', help="write per-matrix results to this file")
    parser.add_argument('--count', type=int, default=GAUSSIAN_COUNT)
    parser.add_argument('--order-count', type=int, default=ORDER_COUNT)
    args = parser.parse_args()

    generator = np.random.default_rng(SEED)
    channels = gaussian_set(generator, 8, args.count)
    covariances = [h @ h.conj().T for h in channels]
    print(f"{len(channels)} Gaussian 8x8 channels of condition <= {COND_LIMIT:.0f} (seed {SEED}),"
          f" covariances C = H H^H")

    shares = {}
    rows = []
    for shift_name, shift in SHIFTS.items():
        results = run_set(f"8x8 covariances, {shift_name}", covariances, shift)
        shares[shift_name] = summarize(f"8x8 covariances, {shift_name}", results)
        schedule_report(results, shift_name)
        rows += [(shift_name, 8, index, item) for index, item in enumerate(results)]

    for n in range(2, 8):
        order_generator = np.random.default_rng(SEED + 10 + n)
        order_covariances = [h @ h.conj().T for h in gaussian_set(order_generator, n,
                                                                   args.order_count)]
        for shift_name, shift in SHIFTS.items():
            name = f"{n}x{n} covariances, {shift_name}"
            results = run_set(name, order_covariances, shift)
            summarize(name, results)
            rows += [(shift_name, n, index, item) for index, item in enumerate(results)]

    special_misses = run_special(np.random.default_rng(SEED + 100))
    asymmetry_wrong = run_asymmetry(np.random.default_rng(SEED + 101))

    if args.csv:
        os.makedirs(os.path.dirname(os.path.abspath(args.csv)), exist_ok=True)
        with open(args.csv, 'w', newline='') as handle:
            writer = csv.writer(handle)
            writer.writerow(['shift', 'order', 'index', 'iterations', 'flags', 'reconstruction',
                             'unitarity', 'eigenvalues'])
            for shift_name, n, index, item in rows:
                writer.writerow([shift_name, n, index, item['iterations'], item['flags'],
                                 f"{item['reconstruction']:.6e}", f"{item['unitarity']:.6e}",
                                 f"{item['eigenvalues']:.6e}"])
        print(f"per-matrix results in {args.csv}")

    failed = [name for name, share in shares.items() if share < TARGET_SHARE]
    if failed or special_misses or asymmetry_wrong:
        print(f"requirement missed: shifts below {100 * TARGET_SHARE:.0f} %: {failed or 'none'},"
              f" special-case misses {special_misses}, screen errors {asymmetry_wrong}")
        return 1
    print("requirement met on the 8x8 covariance set with both shifts, special cases and"
          " screen as expected")
    return 0


if __name__ == '__main__':
    sys.exit(main())

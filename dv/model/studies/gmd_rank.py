#!/usr/bin/env python3
# GMD rank test study
"""GMD rank test on singular and full-rank inputs, with the plain diagonal threshold beside it."""

import argparse
import csv
import math
import multiprocessing
import os
import sys
import time

import numpy as np
import scipy.linalg
import scipy.stats

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from um_model import fp, gmd, job  # noqa: E402
from gmd_diag import (COND_LIMIT, FLAT_COUNT, GAUSSIAN_COUNT, ORDER_COUNT,  # noqa: E402
                      SEED, FIXED_COND_COUNT, gaussian_set, spectrum_set)

ORDERS = range(2, 9)
COPY_COUNT = 200
SCALED_COUNT = 50
PRODUCT_COUNT = 100
SPECTRUM_COUNT = 50
SWEEP_COUNT = 40
SHIFTS = range(8, 19)
SWEEP_SHIFTS = range(10, 17)
FORMATS = {job.IN_B32: 'binary32', job.IN_B16: 'binary16', job.IN_FIXED: 'fixed'}
SCALES = {job.IN_B32: (-100, 0, 100), job.IN_B16: (-8, 0, 6), job.IN_FIXED: (-40, 0, 40)}

# Kinds of set: exactly singular, rounded from a singular matrix, full rank of
# condition at most 1,000, and the condition sweep above it
SINGULAR, ROUNDED, FULL, SWEEP = 'singular', 'rounded', 'full rank', 'sweep'


def complex_gaussian(generator, n, deviation=1.0 / math.sqrt(2)):
    return deviation * (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n)))


def copy_row(generator, n, columns=False):
    """Entries of deviation 0.2 per part, one row (or column) an exact copy of another."""
    h = complex_gaussian(generator, n, 0.2)
    source, target = generator.choice(n, 2, replace=False)
    h[target] = h[source]
    return h.T.copy() if columns else h


def integer_product(generator, n, rank):
    """Zero-free product of integer N x rank and rank x N factors, exact in every input format."""
    while True:
        left = generator.integers(-4, 5, (n, rank)) + 1j * generator.integers(-4, 5, (n, rank))
        right = generator.integers(-4, 5, (rank, n)) + 1j * generator.integers(-4, 5, (rank, n))
        h = left @ right
        if np.all(h != 0):
            return h


def gaussian_product(generator, n, rank):
    """Product of Gaussian factors, singular before the input rounding only."""
    left = generator.standard_normal((n, rank)) + 1j * generator.standard_normal((n, rank))
    right = generator.standard_normal((rank, n)) + 1j * generator.standard_normal((rank, n))
    return left @ right / rank


def diagonal_set(generator, n, count):
    """Diagonals of condition 1,000 with random phases and order."""
    matrices = []
    for _ in range(count):
        singular = np.logspace(0, -3, n)
        phases = np.exp(2j * math.pi * generator.random(n))
        matrices.append(np.diag(generator.permutation(singular) * phases))
    return matrices


def one_large_set(generator, n, count):
    """U diag(1, 10^-3, ..., 10^-3) V^H with Haar unitaries."""
    matrices = []
    for _ in range(count):
        u = scipy.stats.unitary_group.rvs(n, random_state=generator)
        v = scipy.stats.unitary_group.rvs(n, random_state=generator)
        singular = np.concatenate([[1.0], np.full(n - 1, 1.0 / COND_LIMIT)])
        matrices.append(u @ np.diag(singular) @ v.conj().T)
    return matrices


def sweep_set(generator, n, cond, count):
    """U diag(s) V^H of the given condition, inner values log-uniform."""
    matrices = []
    for _ in range(count):
        u = scipy.stats.unitary_group.rvs(n, random_state=generator)
        v = scipy.stats.unitary_group.rvs(n, random_state=generator)
        inner = np.sort(cond ** -generator.uniform(0, 1, n - 2))[::-1]
        singular = np.concatenate([[1.0], inner, [1.0 / cond]])
        matrices.append(u @ np.diag(singular) @ v.conj().T)
    return matrices


def build_sets(args):
    """(name, kind, input format, matrices) of every set."""
    sets = []

    # Exactly singular inputs
    for n in ORDERS:
        generator = np.random.default_rng(SEED + 100 + n)
        for in_fmt in FORMATS:
            for exponent in SCALES[in_fmt]:
                count = args.copy_count if exponent == 0 else args.scaled_count
                matrices = [copy_row(generator, n) * 2.0 ** exponent for _ in range(count)]
                sets.append((f"{n}x{n} row copy, {FORMATS[in_fmt]}, 2^{exponent}", SINGULAR,
                             in_fmt, matrices))
        matrices = [copy_row(generator, n, columns=True) for _ in range(args.scaled_count)]
        sets.append((f"{n}x{n} column copy, binary32", SINGULAR, job.IN_B32, matrices))
        for in_fmt in FORMATS:
            for rank in (n - 1, n - 2):
                if rank < 1:
                    continue
                exponent = SCALES[in_fmt][0] if rank == n - 2 else 0
                matrices = [integer_product(generator, n, rank) * 2.0 ** exponent
                            for _ in range(args.product_count)]
                sets.append((f"{n}x{n} rank {rank} product, {FORMATS[in_fmt]}, 2^{exponent}",
                             SINGULAR, in_fmt, matrices))

    # Singular products rounded to the input format
    for n in ORDERS:
        generator = np.random.default_rng(SEED + 200 + n)
        for in_fmt in FORMATS:
            matrices = [gaussian_product(generator, n, n - 1) for _ in range(args.product_count)]
            sets.append((f"{n}x{n} rank {n - 1} Gaussian product, {FORMATS[in_fmt]}", ROUNDED,
                         in_fmt, matrices))

    # Accuracy sets of the GMD study
    first = gaussian_set(np.random.default_rng(SEED), 8, args.count)
    for in_fmt in FORMATS:
        sets.append((f"8x8 gaussian cond <= 1000, {FORMATS[in_fmt]}", FULL, in_fmt, first))
    sets.append(("8x8 cond = 1000", FULL, job.IN_B32,
                 spectrum_set(SEED + 1, 8, FIXED_COND_COUNT, False)))
    sets.append(("8x8 cond = 1000, seven equal", FULL, job.IN_B32,
                 spectrum_set(SEED + 2, 8, FLAT_COUNT, True)))
    for n in range(2, 8):
        sets.append((f"{n}x{n} gaussian cond <= 1000", FULL, job.IN_B32,
                     gaussian_set(np.random.default_rng(SEED + 10 + n), n, args.order_count)))

    # Condition exactly 1,000 at every order
    for n in ORDERS:
        generator = np.random.default_rng(SEED + 300 + n)
        if n < 8:
            sets.append((f"{n}x{n} cond = 1000", FULL, job.IN_B32,
                         spectrum_set(SEED + 300 + n, n, args.spectrum_count, False)))
        sets.append((f"{n}x{n} cond = 1000, one large", FULL, job.IN_B32,
                     one_large_set(generator, n, FLAT_COUNT)))
        sets.append((f"{n}x{n} cond = 1000, diagonal", FULL, job.IN_B32,
                     diagonal_set(generator, n, FLAT_COUNT)))
        for in_fmt in (job.IN_B16, job.IN_FIXED):
            sets.append((f"{n}x{n} cond = 1000, {FORMATS[in_fmt]}", FULL, in_fmt,
                         spectrum_set(SEED + 400 + n, n, FLAT_COUNT, False)))

    # Condition above the bound
    for n in (4, 8):
        generator = np.random.default_rng(SEED + 500 + n)
        for bits in range(10, 17):
            sets.append((f"{n}x{n} cond = 2^{bits}", SWEEP, job.IN_B32,
                         sweep_set(generator, n, 2.0 ** bits, args.sweep_count)))
    return sets


def plain_deficient(diagonal, rank_shift):
    """The former rank test: b_min < 2^-p b_max on the diagonal of B, for comparison."""
    keys = [(fp.unpack(d)[1], fp.unpack(d)[2]) for d in diagonal]
    top = max(keys)
    low = min(keys)
    if top[0] == 0 or low[0] == 0:
        return True
    return (low[0] + rank_shift, low[1]) < top


def rank_ratio(task):
    """S - M of the rank test, log2(b_min / b_max) of B and the loaded matrix's sigma ratio."""
    in_fmt, h = task
    n = h.shape[0]
    desc, data = job.make_job(h, in_fmt, job.OUT_B32, mode=job.MODE_GMD)
    loaded = job.load(desc, data)
    if loaded.status != job.ST_OK:
        return ('status', loaded.status, None, None, None)
    if loaded.flags & 1 << job.FLAG_ZERO_LINE:
        return ('zero line', None, None, None, None)

    # Bidiagonalize as um_gmd sees it
    context = gmd._Context(loaded.words, n)
    context.bidiagonalize()
    diagonal = [context.value[k][k][0] for k in range(n)]
    superdiagonal = [context.value[k][k + 1] for k in range(n - 1)]
    magnitudes = [abs(fp.to_float(word)) for word in diagonal]
    top, low = max(magnitudes), min(magnitudes)
    ratio = math.log2(low / top) if low > 0 else float('-inf')
    exponents = [fp.unpack(word)[1] for word in diagonal]
    above = [max(fp.unpack(part)[1] for part in element) for element in superdiagonal]
    estimate = exponent_estimate(exponents, above)

    # Cross-check both tests against the figures the study reports
    for shift in SHIFTS:
        if gmd.rank_deficient(diagonal, superdiagonal, shift) != (estimate < -shift):
            raise AssertionError(f"rank test and S - M disagree at p = {shift}")
        if plain_deficient(diagonal, shift) != (ratio < -shift):
            raise AssertionError(f"plain test and ratio disagree at p = {shift}")

    singular = scipy.linalg.svdvals(job.words_to_numpy(loaded.words))
    input_ratio = math.log2(singular[-1] / singular[0]) if singular[-1] > 0 else float('-inf')
    element_magnitudes = [abs(fp.cpx_to_complex(element)) for element in superdiagonal]
    return ('ok', ratio, input_ratio, estimate_ratio(magnitudes, element_magnitudes), estimate)


def estimate_ratio(diagonal, superdiagonal):
    """log2 of the smallest-singular-value estimate of B over its largest element.

    The estimate is the recurrence mu_k = d_k mu_(k-1) / (mu_(k-1) + e_(k-1)) of the bidiagonal
    SVD of LAPACK, which lies within sqrt(N) of the smallest singular value either way.
    """
    mu = smallest = diagonal[0]
    for d, e in zip(diagonal[1:], superdiagonal):
        mu = d * mu / (mu + e) if mu + e > 0 else 0.0
        smallest = min(smallest, mu)
    top = max(diagonal + superdiagonal)
    return math.log2(smallest / top) if smallest > 0 else float('-inf')


def exponent_estimate(diagonal, superdiagonal):
    """S - M of the rank test, l_k = d_k - max(0, e_(k-1) - l_(k-1)) on biased exponents.

    The superdiagonal exponent is that of its larger part. A zero diagonal element gives -inf,
    which falls back at every p.
    """
    if 0 in diagonal:
        return float('-inf')
    level = smallest = diagonal[0]
    for d, e in zip(diagonal[1:], superdiagonal):
        level = d - max(0, e - level)
        smallest = min(smallest, level)
    return smallest - max(diagonal + superdiagonal)


def run_all(sets, jobs):
    tasks = [(in_fmt, h) for _, _, in_fmt, matrices in sets for h in matrices]
    print(f"running {len(tasks)} bidiagonalizations in {len(sets)} sets on {jobs} processes",
          flush=True)
    start = time.time()
    outcomes = []
    with multiprocessing.Pool(jobs) as pool:
        for index, outcome in enumerate(pool.imap(rank_ratio, tasks, chunksize=32)):
            outcomes.append(outcome)
            if (index + 1) % 1000 == 0:
                print(f"  {index + 1} done, {time.time() - start:.0f} s", flush=True)
    results = []
    position = 0
    for name, kind, in_fmt, matrices in sets:
        results.append((name, kind, outcomes[position:position + len(matrices)]))
        position += len(matrices)
    return results


def text(value):
    return '-inf' if value == float('-inf') else f"{value:.2f}"


def steps(value):
    return '-inf' if value == float('-inf') else f"{int(value)}"


def report_sets(results):
    print("per set: S - M of the rank test and log2(b_min / b_max) of the plain test; singular"
          " sets give the largest (worst) values, full-rank sets the smallest")
    for name, kind, outcomes in results:
        estimates = np.array([o[4] for o in outcomes if o[0] == 'ok'])
        ratios = np.array([o[1] for o in outcomes if o[0] == 'ok'])
        inputs = np.array([o[2] for o in outcomes if o[0] == 'ok'])
        others = len(outcomes) - len(ratios)
        zero = int(np.sum(~np.isfinite(ratios)))
        if kind in (SINGULAR, ROUNDED):
            finite = estimates[np.isfinite(estimates)]
            middle = np.median(finite) if len(finite) else float('-inf')
            print(f"  {name}: {len(ratios)} matrices, S - M worst {steps(np.max(estimates))},"
                  f" median {steps(middle)}; ratio worst {text(np.max(ratios))},"
                  f" b_min = 0 in {zero}"
                  + (f", {others} not bidiagonalized" if others else "")
                  + (f"; input sigma ratio worst {text(np.max(inputs))}" if kind == ROUNDED
                     else ""))
        else:
            print(f"  {name}: {len(ratios)} matrices, S - M worst {steps(np.min(estimates))},"
                  f" median {steps(np.median(estimates))}; ratio worst {text(np.min(ratios))},"
                  f" median {text(np.median(ratios))}; input sigma ratio worst"
                  f" {text(np.min(inputs))}"
                  + (f", {others} not bidiagonalized" if others else ""))


def pooled(results, kind, position):
    return np.array([o[position] for _, k, outcomes in results if k == kind
                     for o in outcomes if o[0] == 'ok'])


def shift_table(results, position, title, unit, number):
    """Counts and margins per p of one test; position 4 is S - M, position 1 the ratio."""
    singular = pooled(results, SINGULAR, position)
    rounded = pooled(results, ROUNDED, position)
    full = pooled(results, FULL, position)
    worst_singular = np.max(singular)
    worst_full = np.min(full)
    print(f"{title}: {len(singular)} exactly singular inputs, worst {number(worst_singular)};"
          f" {len(full)} full-rank inputs of condition <= 1000, worst {number(worst_full)};"
          f" gap {number(worst_full - worst_singular)} {unit}")
    print(f"  per p: singular inputs that pass, full-rank inputs that fall back, margins in {unit}"
          " (singular side / full-rank side), rounded products that fall back")
    rows = []
    for shift in SHIFTS:
        row = {'p': shift, 'missed': int(np.sum(singular >= -shift)),
               'false': int(np.sum(full < -shift)),
               'singular_margin': -shift - worst_singular, 'full_margin': worst_full + shift,
               'rounded': int(np.sum(rounded < -shift))}
        rows.append(row)
        marker = ' (reset)' if shift == gmd.RANK_SHIFT_RESET else ''
        print(f"  p = {shift:2d}{marker}: pass {row['missed']:5d} of {len(singular)},"
              f" fall back {row['false']:4d} of {len(full)},"
              f" margins {number(row['singular_margin'])} / {number(row['full_margin'])},"
              f" rounded products falling back {row['rounded']} of {len(rounded)}")
    return rows


def report_shifts(results):
    rows = shift_table(results, 4, "rank test, S - M", "steps", steps)
    plain_rows = shift_table(results, 1, "plain test for comparison, log2(b_min / b_max)", "bits",
                             text)

    # Show where each test starts to fall back above the condition bound
    print("inputs of the condition sweep that fall back, per p, rank test / plain test")
    for name, kind, outcomes in results:
        if kind != SWEEP:
            continue
        estimates = np.array([o[4] for o in outcomes if o[0] == 'ok'])
        ratios = np.array([o[1] for o in outcomes if o[0] == 'ok'])
        shares = ", ".join(f"{shift}: {int(np.sum(estimates < -shift))}"
                           f" / {int(np.sum(ratios < -shift))}" for shift in SWEEP_SHIFTS)
        print(f"  {name} ({len(ratios)}): S - M worst {steps(np.min(estimates))}, median"
              f" {steps(np.median(estimates))}; fall back at p = {shares}")

    # Compare with the recurrence on the values, which no test uses
    singular = pooled(results, SINGULAR, 3)
    rounded = pooled(results, ROUNDED, 3)
    full = pooled(results, FULL, 3)
    print("the recurrence on the values, smallest-singular-value estimate of B over its largest"
          f" element, log2: singular inputs at most {text(np.max(singular))}, full-rank inputs at"
          f" least {text(np.min(full))}, gap {np.min(full) - np.max(singular):.2f} bits; rounded"
          f" products median {text(np.median(rounded))}, largest {text(np.max(rounded))}")
    return rows, plain_rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--csv', help="write per-matrix ratios to this file")
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--count', type=int, default=GAUSSIAN_COUNT)
    parser.add_argument('--order-count', type=int, default=ORDER_COUNT)
    parser.add_argument('--copy-count', type=int, default=COPY_COUNT)
    parser.add_argument('--scaled-count', type=int, default=SCALED_COUNT)
    parser.add_argument('--product-count', type=int, default=PRODUCT_COUNT)
    parser.add_argument('--spectrum-count', type=int, default=SPECTRUM_COUNT)
    parser.add_argument('--sweep-count', type=int, default=SWEEP_COUNT)
    args = parser.parse_args()

    sets = build_sets(args)
    results = run_all(sets, args.jobs)
    report_sets(results)
    rows, _ = report_shifts(results)

    if args.csv:
        os.makedirs(os.path.dirname(os.path.abspath(args.csv)), exist_ok=True)
        with open(args.csv, 'w', newline='') as handle:
            writer = csv.writer(handle)
            writer.writerow(['set', 'kind', 'index', 'outcome', 'ratio_log2', 'input_log2',
                             'estimate_log2', 'exponent_s_minus_m'])
            for name, kind, outcomes in results:
                for index, outcome in enumerate(outcomes):
                    writer.writerow([name, kind, index, *outcome])
        print(f"per-matrix figures in {args.csv}")

    default = next(row for row in rows if row['p'] == gmd.RANK_SHIFT_RESET)
    if default['missed'] or default['false']:
        print(f"FAIL: rank test at the reset value p = {gmd.RANK_SHIFT_RESET}:"
              f" {default['missed']} singular inputs pass, {default['false']} full-rank inputs"
              " fall back")
        return 1
    print(f"rank test at the reset value p = {gmd.RANK_SHIFT_RESET} separates the sets, margins"
          f" {steps(default['singular_margin'])} and {steps(default['full_margin'])} steps")
    return 0


if __name__ == '__main__':
    sys.exit(main())

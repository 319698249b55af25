#!/usr/bin/env python3
# SVD accuracy and sweep study
"""Accuracy, sweeps and ordering of SVD on the bit-exact model."""

import argparse
import collections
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

from um_model import fp, job, svd  # noqa: E402
from gmd_diag import (CONTEXTS, GAUSSIAN_COUNT, SEED, T_DEPENDENT, batch,  # noqa: E402
                      gaussian_set, pack, single_job, spectrum_set)

ORDER_COUNT = 100
STRESS_COUNT = 20
FACTOR_BOUND = 2.0 ** -12
SINGULAR_BOUND = 2.0 ** -11
TARGET_SHARE = 0.99
REQUIRED = '8x8 gaussian cond <= 1000'
BATCH = 64

# Node rule and ordering of each variant; the first is the specification
VARIANTS = {
    'retarget': (svd.NODE_RETARGET, svd.ORDER_ROUNDS, False),
    'direct': (svd.NODE_DIRECT, svd.ORDER_ROUNDS, False),
    'direct-floor': (svd.NODE_DIRECT, svd.ORDER_ROUNDS, True),
    'direct-floor-map': (svd.NODE_DIRECT, svd.ORDER_MAP, True),
}


def log2(value):
    return math.log2(value) if value > 0 else float('-inf')


def haar_pair(generator, n):
    return (scipy.stats.unitary_group.rvs(n, random_state=generator),
            scipy.stats.unitary_group.rvs(n, random_state=generator))


def with_spectrum(generator, singular, count):
    matrices = []
    for _ in range(count):
        u, v = haar_pair(generator, len(singular))
        matrices.append(u @ np.diag(singular) @ v.conj().T)
    return matrices


def complex_gaussian(generator, shape):
    real = generator.standard_normal(shape)
    return (real + 1j * generator.standard_normal(shape)) / math.sqrt(2)


def fill_in(diagonal, row, column):
    h = np.diag(np.asarray(diagonal, dtype=float)).astype(complex)
    h[row, column] = 1.0
    return h


def stress_sets():
    """Named stress sets, each a list of matrices."""
    generator = np.random.default_rng(SEED + 200)
    sets = []

    # Repeated, clustered and one small among equal
    sets.append(('repeated (1 x 3, 0.5 x 3, 0.2 x 2)',
                 with_spectrum(generator, [1, 1, 1, 0.5, 0.5, 0.5, 0.2, 0.2], STRESS_COUNT)))
    sets.append(('repeated pairs (1, 1/2, 1/4, 1/8, each twice)',
                 with_spectrum(generator, [1, 1, 0.5, 0.5, 0.25, 0.25, 0.125, 0.125],
                               STRESS_COUNT)))
    sets.append(('clustered (1 + 2^-14 i)',
                 with_spectrum(generator, 1 + 2.0 ** -14 * np.arange(8), STRESS_COUNT)))
    sets.append(('two clusters (1 + 2^-12 i, 0.01 + 2^-20 i)',
                 with_spectrum(generator, np.concatenate([1 + 2.0 ** -12 * np.arange(4),
                                                          0.01 + 2.0 ** -20 * np.arange(4)]),
                               STRESS_COUNT)))
    sets.append(('(1 x 7, 0.001)', spectrum_set(SEED + 2, 8, STRESS_COUNT, True)))

    # Zero lines and rank 1
    zero_lines = []
    for index in range(STRESS_COUNT):
        h = complex_gaussian(generator, (8, 8))
        rows = generator.choice(8, size=1 + index % 3, replace=False)
        columns = generator.choice(8, size=index % 2, replace=False)
        h[rows, :] = 0
        h[:, columns] = 0
        zero_lines.append(h)
    sets.append(('zero rows and columns', zero_lines))
    sets.append(('rank 1', [complex_gaussian(generator, (8, 1))
                            @ complex_gaussian(generator, (1, 8)) for _ in range(STRESS_COUNT)]))
    sets.append(('rank 2 to 7', [complex_gaussian(generator, (8, rank))
                                 @ complex_gaussian(generator, (rank, 8))
                                 for rank in range(2, 8) for _ in range(4)]))
    tiny = []
    for n in (4, 8):
        for small in (1e-7, 1e-10, 1e-30):
            singular = np.array([1.0, small] * (n // 2))
            tiny.append(np.diag(singular).astype(complex))
            tiny += with_spectrum(generator, singular, 2)
    sets.append(('tiny pairs (1, s) with s = 1e-7, 1e-10, 1e-30', tiny))
    sets.append(('all zero', [np.zeros((n, n), complex) for n in (2, 3, 8)]))

    # Diagonal inputs and fill-in far from a sorted diagonal
    phases = [np.diag(np.exp(2j * np.pi * generator.uniform(size=8)) * np.arange(8, 0, -1))
              for _ in range(4)]
    sets.append(('diagonal and identity',
                 [np.eye(n, dtype=complex) for n in (2, 3, 8)]
                 + [np.diag(np.arange(1.0, 9.0)).astype(complex),
                    np.diag(np.arange(8.0, 0.0, -1.0)).astype(complex),
                    np.diag([2.0, 2, 1, 1, 1, 0.5, 0.5, 0.5]).astype(complex)] + phases))
    sets.append(('sorted diagonal with fill-in',
                 [fill_in([3, 2, 1], 0, 2), fill_in([1, 2, 3], 0, 2),
                  fill_in(np.arange(8, 0, -1), 0, 5), fill_in(np.arange(1, 9), 0, 5),
                  fill_in(np.arange(8, 0, -1), 0, 7), fill_in(np.arange(1, 9), 0, 7)]))

    # Condition 1,000
    sets.append(('log-spaced, cond 1000',
                 with_spectrum(generator, np.logspace(0, -3, 8), STRESS_COUNT)))
    sets.append(('log-uniform, cond 1000', spectrum_set(SEED + 1, 8, 50, False)))
    return sets


def order_sets(count):
    return [(f"{n}x{n} gaussian cond <= 1000",
             gaussian_set(np.random.default_rng(SEED + 10 + n), n, count)) for n in range(2, 8)]


def study_one(task):
    """Run one matrix as a binary32 job; the references come from the submitted binary32 input."""
    variant, name, index, h, svd_shift = task
    node_rule, ordering, floor = VARIANTS[variant]
    n = h.shape[0]
    desc, data = job.make_job(h, job.IN_B32, job.OUT_B32)
    loaded = job.load(desc, data)
    submitted = np.frombuffer(data[:n * n * 8], dtype='<f4').astype(np.float64)
    submitted = (submitted[0::2] + 1j * submitted[1::2]).reshape(n, n)
    item = {'variant': variant, 'set': name, 'index': index, 'order': n}
    try:
        result = svd.run(loaded.words, n, svd_shift, ordering=ordering, node_rule=node_rule,
                         floor=floor)
    except AssertionError as error:
        item.update(error=str(error))
        return item

    # Shape: real diagonal, zero elsewhere
    shape_ok = all(result.sigma[i][j] == (0, 0) for i in range(n) for j in range(n) if i != j)
    shape_ok &= all(result.sigma[i][i][1] == 0 for i in range(n))
    sigma, u, v = svd.to_numpy(result, loaded.scale)
    values = np.real(np.diag(sigma))
    reference = scipy.linalg.svd(submitted, compute_uv=False)
    largest = reference[0]
    norm = np.linalg.norm(submitted)
    eye = np.eye(n)
    identity = [[(fp.ONE if r == c else 0, 0) for c in range(n)] for r in range(n)]
    exact_identity = result.u == identity and result.v == identity
    item.update(
        cond=float(largest / reference[-1]) if reference[-1] else float('inf'),
        rounds=result.rounds, sweeps=result.sweeps, order_rounds=result.order_rounds,
        flags=(loaded.flags | result.flags),
        reconstruction=float(np.linalg.norm(submitted - u @ sigma @ v.conj().T) / norm)
        if norm else float(np.linalg.norm(u @ sigma @ v.conj().T)),
        unitarity_u=float(np.max(np.abs(u.conj().T @ u - eye))),
        unitarity_v=float(np.max(np.abs(v.conj().T @ v - eye))),
        singular=float(np.max(np.abs(values - reference)) / largest) if largest
        else float(np.max(np.abs(values))),
        negative=int(np.sum(values < 0)), signs=result.signs,
        descending=bool(np.all(np.diff(values) <= 0)),
        inversion=float(max(0.0, np.max(np.diff(values), initial=0.0)) / largest) if largest
        else 0.0,
        residual=float(np.max(np.abs(np.triu(job.words_to_numpy(result.iterate, loaded.scale), 1)))
                       / largest) if largest else 0.0,
        shape=shape_ok, exact_identity=exact_identity, zero_sigma=not np.any(values))

    # Schedule of the order-8 set
    if name == REQUIRED:
        items = pack(result.trace, n)
        item['steps'], item['depth'], item['alone'] = single_job(items, n)
        if index < BATCH:
            item['packed'] = items
    return item


def misses(item):
    """Bounds a result misses, as short labels."""
    if 'error' in item:
        return [item['error']]
    found = []
    if item['reconstruction'] > FACTOR_BOUND:
        found.append('reconstruction')
    if max(item['unitarity_u'], item['unitarity_v']) > FACTOR_BOUND:
        found.append('unitarity')
    if item['singular'] > SINGULAR_BOUND:
        found.append('singular values')
    if item['negative']:
        found.append('negative value')
    if not item['descending']:
        found.append('order')
    if not item['shape']:
        found.append('shape')
    if item['flags'] >> job.FLAG_ITER_CAP & 1:
        found.append('sweep cap')
    if item['set'] == 'all zero' and not (item['exact_identity'] and item['zero_sigma']
                                          and item['flags'] & 1 << job.FLAG_ZERO_LINE):
        found.append('all-zero result')
    return found


def summarize(name, results):
    count = len(results)
    failed = [item for item in results if misses(item)]
    within = count - len(failed)
    share = within / count
    good = [item for item in results if 'error' not in item]
    row = {'set': name, 'matrices': count, 'within': within, 'share': share}
    print(f"{name}: {count} matrices, {within} within every bound ({100 * share:.1f} %)")
    if good:
        sweeps = collections.Counter(item['sweeps'] for item in good)
        rounds = [item['rounds'] for item in good]
        ordering = [item['order_rounds'] for item in good]
        sweep_share = np.mean([item['rounds'] / item['order'] for item in good])
        over = sum(1 for item in good if item['order_rounds'] > item['order'] + 2)
        row.update(
            sweeps=dict(sorted(sweeps.items())),
            rounds_mean=float(np.mean(rounds)), rounds_max=max(rounds),
            order_mean=float(np.mean(ordering)), order_max=max(ordering), order_over=over,
            reconstruction=max(item['reconstruction'] for item in good),
            unitarity=max(max(item['unitarity_u'], item['unitarity_v']) for item in good),
            singular=max(item['singular'] for item in good),
            negative=sum(item['negative'] for item in good),
            unordered=sum(not item['descending'] for item in good))
        print("  sweeps: " + ", ".join(f"{key} ({value})" for key, value in row['sweeps'].items())
              + f"; sweep rounds mean {row['rounds_mean']:.1f} ({sweep_share:.2f} sweeps),"
              f" max {row['rounds_max']}")
        print(f"  ordering rounds mean {row['order_mean']:.1f}, max {row['order_max']},"
              f" {over} jobs above N + 2")
        print(f"  worst reconstruction 2^{log2(row['reconstruction']):.2f},"
              f" unitarity 2^{log2(row['unitarity']):.2f}"
              f" (U 2^{log2(max(i['unitarity_u'] for i in good)):.2f},"
              f" V 2^{log2(max(i['unitarity_v'] for i in good)):.2f}),"
              f" singular values 2^{log2(row['singular']):.2f} of the largest")
        print(f"  largest element cleared above the diagonal"
              f" 2^{log2(max(item['residual'] for item in good)):.2f} of the largest value")
        print(f"  negative values {row['negative']}, jobs out of order {row['unordered']},"
              f" sweep cap {sum(1 for i in good if i['flags'] >> job.FLAG_ITER_CAP & 1)},"
              f" zero-line flag {sum(1 for i in good if i['flags'] & 1 << job.FLAG_ZERO_LINE)},"
              f" sign groups {sum(i['signs'] for i in good)}"
              f" (in {sum(1 for i in good if i['signs'])} jobs)")
    for item in failed:
        if 'error' in item:
            print(f"  miss: matrix {item['index']}: {item['error']}")
            continue
        print(f"  miss: matrix {item['index']} ({', '.join(misses(item))}) cond {item['cond']:.1f}"
              f" sweeps {item['sweeps']} ordering {item['order_rounds']}"
              f" flags 0x{item['flags']:02x}"
              f" reconstruction 2^{log2(item['reconstruction']):.2f}"
              f" unitarity 2^{log2(max(item['unitarity_u'], item['unitarity_v'])):.2f}"
              f" singular 2^{log2(item['singular']):.2f}")
    if not failed:
        print("  no misses")
    return row


def run_all(variants, sets, jobs, svd_shift):
    tasks = [(variant, name, index, h, svd_shift) for variant in variants
             for name, matrices in sets for index, h in enumerate(matrices)]
    results = collections.defaultdict(list)
    start = time.time()
    print(f"running {len(tasks)} jobs ({len(sets)} sets, variants {', '.join(variants)})"
          f" on {jobs} processes")
    if jobs > 1:
        pool = multiprocessing.Pool(jobs)
        outcomes = pool.imap(study_one, tasks, chunksize=4)
    else:
        pool = None
        outcomes = map(study_one, tasks)
    for done, item in enumerate(outcomes, 1):
        results[item['variant'], item['set']].append(item)
        if done % 100 == 0 or done == len(tasks):
            print(f"  {done} of {len(tasks)} done, {time.time() - start:.0f} s", flush=True)
    if pool is not None:
        pool.close()
        pool.join()
    return results


def schedule_report(results):
    """Compute steps, depth and a 64-job batch of the order-8 set."""
    good = [item for item in results if 'depth' in item]
    if not good:
        return
    steps = np.array([item['steps'] for item in good])
    depth = np.array([item['depth'] for item in good])
    alone = np.array([item['alone'] for item in good])
    rounds = np.array([item['rounds'] + item['order_rounds'] for item in good])
    print(f"  schedule (T = {T_DEPENDENT}): compute steps mean {steps.mean():.0f},"
          f" max {steps.max()};"
          f" depth mean {depth.mean():.0f} T, max {depth.max()} T;"
          f" one job alone mean {alone.mean():.0f} cycles, max {alone.max()}")
    slope = np.polyfit(rounds, depth, 1)[0] if len(set(rounds)) > 1 else float('nan')
    print(f"  depth grows by {slope:.2f} T per round (sweep and ordering rounds)")
    ordered = sorted(good, key=lambda item: item['index'])
    packed = [item['packed'] for item in ordered if 'packed' in item]
    if packed:
        jobs = [packed[index % len(packed)] for index in range(BATCH)]
        completions = batch(jobs, 8)
        print(f"  batch of {BATCH} jobs on {CONTEXTS} contexts: {completions[-1] + 1} cycles"
              f" from the first load step, {(completions[-1] + 1) / BATCH:.0f} cycles per job"
              f" (no target; memory, job queue and store unit not modelled)")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--csv', help="write per-matrix results to this file")
    parser.add_argument('--count', type=int, default=GAUSSIAN_COUNT)
    parser.add_argument('--order-count', type=int, default=ORDER_COUNT)
    parser.add_argument('--jobs', type=int, default=2, help="worker processes (default 2)")
    parser.add_argument('--svd-shift', type=int, default=svd.SVD_SHIFT_RESET,
                        help="TOL.SVD_SHIFT (default: the reset value)")
    parser.add_argument('--no-stress', action='store_true', help="run the 8x8 set alone")
    parser.add_argument('--variants', default=','.join(VARIANTS),
                        help="comma-separated variants to run (default: all; 'retarget' is"
                             " the mode as specified)")
    args = parser.parse_args()
    variants = [name for name in args.variants.split(',') if name]
    unknown = [name for name in variants if name not in VARIANTS]
    if unknown:
        parser.error(f"unknown variant {', '.join(unknown)}")

    start = time.time()
    print(f"SVD study: TOL.SVD_SHIFT {args.svd_shift}, sweep cap {svd.ITER_CAP_MAX},"
          f" seed {SEED}")
    sets = [(REQUIRED, gaussian_set(np.random.default_rng(SEED), 8, args.count))]
    if not args.no_stress:
        sets += stress_sets() + order_sets(args.order_count)
    results = run_all(variants, sets, max(1, args.jobs), args.svd_shift)

    outcome = {}
    for variant in variants:
        node_rule, ordering, floor = VARIANTS[variant]
        print(f"\n=== variant {variant}: node rule {node_rule}, ordering {ordering},"
              f" absolute floor {'2^-(d + %d)' % svd.FLOOR_MARGIN if floor else 'none'} ===")
        rows = []
        for name, _ in sets:
            rows.append(summarize(name, results[variant, name]))
            if name == REQUIRED:
                schedule_report(results[variant, name])
        required = rows[0]
        met = required['share'] >= TARGET_SHARE
        stress_missed = [row['set'] for row in rows[1:] if row['within'] < row['matrices']]
        outcome[variant] = met and not stress_missed
        print(f"{variant}: {REQUIRED} {100 * required['share']:.1f} % within the bounds, target"
              f" {100 * TARGET_SHARE:.0f} %: {'met' if met else 'MISSED'};"
              f" stress misses in: {', '.join(stress_missed) if stress_missed else 'none'}")

    if args.csv:
        os.makedirs(os.path.dirname(os.path.abspath(args.csv)), exist_ok=True)
        fields = ['variant', 'set', 'index', 'order', 'cond', 'rounds', 'sweeps', 'order_rounds',
                  'flags', 'reconstruction', 'unitarity_u', 'unitarity_v', 'singular', 'negative',
                  'descending', 'residual', 'signs', 'steps', 'depth', 'error']
        with open(args.csv, 'w', newline='') as handle:
            writer = csv.DictWriter(handle, fields, extrasaction='ignore')
            writer.writeheader()
            for variant in variants:
                for name, _ in sets:
                    for item in results[variant, name]:
                        writer.writerow(item)
        print(f"per-matrix results in {args.csv}")

    print("\n" + ", ".join(f"{variant}: {'all bounds met' if ok else 'MISSED'}"
                           for variant, ok in outcome.items()))
    print(f"wall time {time.time() - start:.0f} s")
    return 0 if outcome.get(variants[0], False) else 1


if __name__ == '__main__':
    sys.exit(main())

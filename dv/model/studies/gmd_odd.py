#!/usr/bin/env python3
# GMD of orders 3, 5, 6 and 7
"""Accuracy and rounds of GMD of orders 3, 5, 6 and 7 on the bit-exact model."""

import argparse
import collections
import math
import os
import sys
import time

import numpy as np
import scipy.linalg

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from um_model import gmd, job  # noqa: E402
from gmd_diag import COND_LIMIT, SEED, complex_gaussian, gaussian_set  # noqa: E402

ORDERS = (3, 5, 6, 7)
ORDER_COUNT = 100
CI_COUNT = 8
DIAGONAL_BOUND = 2.0 ** -11
FACTOR_BOUND = 2.0 ** -12
# Outliers of the diagonal inputs, placed where a round of one parity leaves the element alone
OUTLIERS = (64.0, 1.0 / 64.0)
LONE_SEED = 6101
CAP_SEED = 6102
CAP_COUNT = 40
CAP_EXPONENT = 15
# The cap set is nearly singular, so it runs with a rank shift above the reset value
CAP_RANK_SHIFT = 16


def order_set(n, count):
    """The accuracy set of one order, as gmd_diag.py and tests/test_gmd.py draw it."""
    return gaussian_set(np.random.default_rng(SEED + 10 + n), n, count)


def lone_set(n):
    """Diagonal inputs with one outlier at the first or the last position, random phases."""
    generator = np.random.default_rng(LONE_SEED + n)
    matrices = []
    for position in (0, n - 1):
        for outlier in OUTLIERS:
            diagonal = np.ones(n)
            diagonal[position] = outlier
            phases = np.exp(2j * math.pi * generator.uniform(size=n))
            matrices.append(np.diag(diagonal * phases))
    return matrices


def cap_set(n, count):
    """Matrices with singular values spread log-evenly from 1 to 2^-15."""
    generator = np.random.default_rng(CAP_SEED + n)
    matrices = []
    for _ in range(count):
        u, _ = np.linalg.qr(complex_gaussian(generator, n))
        v, _ = np.linalg.qr(complex_gaussian(generator, n))
        singular = np.logspace(0, -CAP_EXPONENT * math.log10(2), n)
        matrices.append((u * singular) @ v.conj().T)
    return matrices


def study_one(h, rank_shift=gmd.RANK_SHIFT_RESET):
    """Whole job path with binary32 input and output, bypassing the build's order check."""
    n = h.shape[0]
    desc, data = job.make_job(h, job.IN_B32, job.OUT_B32, mode=job.MODE_GMD)
    loaded = job.load(desc, data)
    result = gmd.run(loaded.words, n, rank_shift)
    region, _ = job.store_region([result.r, result.q, result.p], job.OUT_B32, loaded.scale)
    r, q, p = job.decode_region(region, job.MODE_GMD, n, job.OUT_B32)

    # Compare with the input after conversion, as the top-level test does
    reference = job.words_to_numpy(loaded.words, loaded.scale)
    singular = scipy.linalg.svdvals(reference)
    mean = float(np.exp(np.mean(np.log(singular))))
    eye = np.eye(n)
    return {
        'order': n,
        'cond': float(singular[0] / singular[-1]),
        'diagonal': float(np.max(np.abs(np.real(np.diag(r)) - mean)) / mean),
        'reconstruction': float(np.linalg.norm(reference - q @ r @ p.conj().T)
                                / np.linalg.norm(reference)),
        'unitarity': float(max(np.max(np.abs(q.conj().T @ q - eye)),
                               np.max(np.abs(p.conj().T @ p - eye)))),
        'rounds': result.rounds,
        'flags': result.flags | loaded.flags,
    }


def passes(item):
    return (not item['flags'] and item['diagonal'] <= DIAGONAL_BOUND
            and item['reconstruction'] <= FACTOR_BOUND and item['unitarity'] <= FACTOR_BOUND)


def log2(value):
    return math.log2(value) if value > 0 else float('-inf')


def summarize(name, results, misses_allowed):
    count = len(results)
    within = sum(passes(item) for item in results)
    diagonal = [item['diagonal'] for item in results]
    rounds = collections.Counter(item['rounds'] for item in results)
    flagged = collections.Counter(item['flags'] for item in results if item['flags'])
    print(f"{name}: {within} of {count} within the bounds"
          f" (at most {misses_allowed} misses allowed)")
    print(f"  diagonal error median 2^{log2(float(np.median(diagonal))):.2f},"
          f" max 2^{log2(max(diagonal)):.2f};"
          f" max reconstruction 2^{log2(max(i['reconstruction'] for i in results)):.2f},"
          f" max unitarity 2^{log2(max(i['unitarity'] for i in results)):.2f}")
    print("  rounds: " + ", ".join(f"{key} ({value})" for key, value in sorted(rounds.items()))
          + "; flags: " + (", ".join(f"0x{key:02x} ({value})" for key, value in
                                     sorted(flagged.items())) or "none"))
    for index, item in enumerate(results):
        if not passes(item):
            print(f"  miss: matrix {index} cond {item['cond']:.1f} rounds {item['rounds']}"
                  f" flags 0x{item['flags']:02x} diagonal 2^{log2(item['diagonal']):.2f}"
                  f" reconstruction 2^{log2(item['reconstruction']):.2f}"
                  f" unitarity 2^{log2(item['unitarity']):.2f}")
    return count - within <= misses_allowed


def run_set(matrices, rank_shift=gmd.RANK_SHIFT_RESET):
    return [study_one(h, rank_shift) for h in matrices]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--count', type=int, default=ORDER_COUNT)
    args = parser.parse_args()
    failed = []

    # Run the accuracy sets, whose first matrices are the CI set of the top-level test
    for n in ORDERS:
        start = time.time()
        print(f"order {n}: running {args.count} Gaussian matrices of condition at most "
              f"{COND_LIMIT:.0f}", flush=True)
        results = run_set(order_set(n, args.count))
        print(f"order {n}: {time.time() - start:.0f} s")
        first = results[:CI_COUNT]
        if not summarize(f"{n}x{n} first {len(first)}", first, len(first) // 100):
            failed.append(f"{n}x{n} first {len(first)}")
        if not summarize(f"{n}x{n} all {len(results)}", results, len(results) // 100):
            failed.append(f"{n}x{n} all {len(results)}")

    # Run the outlier at the element that one round parity leaves alone
    for n in ORDERS:
        results = run_set(lone_set(n))
        labels = [f"{'first' if position == 0 else 'last'} x {outlier:g}"
                  for position in (0, n - 1) for outlier in OUTLIERS]
        print(f"{n}x{n} lone outlier: " + ", ".join(
            f"{label} {item['rounds']} rounds diagonal 2^{log2(item['diagonal']):.2f}"
            for label, item in zip(labels, results)))
        if not all(passes(item) for item in results):
            failed.append(f"{n}x{n} lone outlier")

    # Look for the round cap at condition 2^15
    for n in (3, 5, 7):
        results = run_set(cap_set(n, CAP_COUNT), CAP_RANK_SHIFT)
        capped = [item for item in results if item['flags'] >> job.FLAG_ROUND_CAP & 1]
        rounds = collections.Counter(item['rounds'] for item in results)
        worst = max((max(i['reconstruction'], i['unitarity']) for i in capped), default=0.0)
        print(f"{n}x{n} condition 2^{CAP_EXPONENT}, rank shift {CAP_RANK_SHIFT}: {len(capped)} of"
              f" {len(results)} reach the cap of {2 * n} rounds (worst reconstruction or unitarity"
              f" among them 2^{log2(worst):.2f}); rounds " +
              ", ".join(f"{key} ({value})" for key, value in sorted(rounds.items())))
        if not capped:
            print(f"  no job of order {n} reached the cap")

    if failed:
        print("bounds missed by: " + ", ".join(failed))
        return 1
    print("every set within its bounds")
    return 0


if __name__ == '__main__':
    sys.exit(main())

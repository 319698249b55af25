#!/usr/bin/env python3
# GMD diagonal accuracy study
"""Accuracy of the GMD geometric mean r with the bit-exact PE model.

Each matrix is converted as a binary32 job input (conversion and block
normalization of the load unit), then bidiagonalized and reduced to r:

For k = 0 to N - 1:

1. Left groups on column k, exactly as in QRD: C2R(r, k) for r = k to N - 1,
   then the R2Z tree over rows k to N - 1 with row k surviving. Active
   columns are k + 1 to N - 1. Q rotates as in QRD (C2R mirrored, R2Z not).
2. For k <= N - 2, right groups on row k, the transpose of step 1:
   C2R on element (k, c) for c = k + 1 to N - 1 in that order, a column
   operation (CVEC on the element, CROT in lockstep on (Re, Im) of rows
   k + 1 to N - 1 of column c). Then the R2Z tree over columns k + 1 to N - 1
   with column k + 1 surviving, built by the QRD tree rule with parity(k + 1)
   (CVEC on (Re a_ks, Re a_kt), two CROT per active row k + 1 to N - 1).
   P takes the same rotations on its columns, not mirrored: with
   H = Q B P^H a column operation A G on the value matrix needs P G.

This leaves a real non-negative upper bidiagonal B with H = Q B P^H. Then:

3. HLOG of each diagonal element b_kk (the log is z_o).
4. A sum tree of PRE with the halving option: pairs (0, 1), (2, 3), (4, 5),
   (6, 7), then (01, 23), (45, 67), then the last pair. Three halving levels
   form the mean of the eight logs, so 1/N needs no multiply for N = 8.
5. HEXP of the mean gives r of the normalized matrix, and r x 2^S is
   compared with the geometric mean of SciPy's singular values of the job
   input (the binary32 matrix).
"""

import argparse
import csv
import math
import os
import sys
import time

import numpy as np
import scipy.linalg
import scipy.stats

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))

from um_model import fp, job, pe, qrd  # noqa: E402

ORDER = 8
GAUSSIAN_COUNT = 300
FIXED_COND_COUNT = 50
COND_LIMIT = 1000.0
SEED = 20261220
BOUND = 2.0 ** -11
TARGET_SHARE = 0.99


def right_c2r(value, right, k, c, rows, mirror):
    """Make element (k, c) real with a column operation on column c."""
    vec = pe.vpe('CVEC', value[k][c][0], value[k][c][1])
    value[k][c] = [vec.x, 0]
    for r in rows:
        rot = pe.vpe('CROT', value[r][c][0], value[r][c][1], dir_word=vec.dir)
        value[r][c] = [rot.x, rot.y]
    for row in right:
        row[c][0], row[c][1] = pe.bpe(row[c][0], row[c][1], vec.dir, mirror)


def right_r2z(value, right, k, s, t, rows, mirror):
    """Null element (k, t) against pivot (k, s) with a rotation of columns s and t."""
    vec = pe.vpe('CVEC', value[k][s][0], value[k][t][0])
    value[k][s][0] = vec.x
    value[k][t] = [0, 0]
    for r in rows:
        for part in (0, 1):
            rot = pe.vpe('CROT', value[r][s][part], value[r][t][part], dir_word=vec.dir)
            value[r][s][part] = rot.x
            value[r][t][part] = rot.y
    for row in right:
        for part in (0, 1):
            row[s][part], row[t][part] = pe.bpe(row[s][part], row[t][part], vec.dir, mirror)


def bidiagonalize(words, n, p_mirror=False):
    value = qrd.as_matrix(words, n)
    left = qrd.identity(n)
    right = qrd.identity(n)
    for k in range(n):
        columns = range(k + 1, n)
        for r in range(k, n):
            qrd.c2r(value, left, r, k, columns)
        for pairs in qrd.r2z_tree(range(k, n), k):
            for s, t in pairs:
                qrd.r2z(value, left, s, t, k, columns)
        if k >= n - 1:
            continue
        rows = range(k + 1, n)
        for c in range(k + 1, n):
            right_c2r(value, right, k, c, rows, p_mirror)
        for pairs in qrd.r2z_tree(range(k + 1, n), k + 1):
            for s, t in pairs:
                right_r2z(value, right, k, s, t, rows, p_mirror)
    return qrd.frozen(value), qrd.frozen(left), qrd.frozen(right)


def geometric_mean(diagonal):
    """r of the normalized matrix from HLOG leaves, a halving PRE tree and HEXP."""
    level = [pe.vpe('HLOG', d, 0).z for d in diagonal]
    while len(level) > 1:
        if len(level) % 2:
            raise ValueError("the halving tree needs a power-of-two order")
        level = [pe.vpe('PRE', level[i], level[i + 1], half=True).x for i in range(0, len(level), 2)]
    return pe.vpe('HEXP', level[0], 0).x


def complex_gaussian(generator, n):
    return (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n))) / math.sqrt(2)


def gaussian_set(generator, count):
    matrices = []
    while len(matrices) < count:
        h = complex_gaussian(generator, ORDER)
        if np.linalg.cond(h) <= COND_LIMIT:
            matrices.append(h)
    return matrices


def fixed_cond_set(seed, count):
    """U diag(s) V^H with Haar unitaries, s_0 = 1, s_7 = 1e-3 and six log-uniform values between."""
    generator = np.random.default_rng(seed)
    matrices = []
    for _ in range(count):
        u = scipy.stats.unitary_group.rvs(ORDER, random_state=generator)
        v = scipy.stats.unitary_group.rvs(ORDER, random_state=generator)
        inner = np.sort(10.0 ** generator.uniform(-3, 0, ORDER - 2))[::-1]
        singular = np.concatenate([[1.0], inner, [1.0 / COND_LIMIT]])
        matrices.append(u @ np.diag(singular) @ v.conj().T)
    return matrices


def study_one(h):
    desc, data = job.make_job(h, job.IN_B32, job.OUT_B32)
    loaded = job.load(desc, data)
    submitted = np.frombuffer(data[:ORDER * ORDER * 8], dtype='<f4').astype(np.float64)
    submitted = (submitted[0::2] + 1j * submitted[1::2]).reshape(ORDER, ORDER)
    internal = job.words_to_numpy(loaded.words, loaded.scale)

    b_words, q_words, p_words = bidiagonalize(loaded.words, ORDER)
    diagonal = [b_words[i][i][0] for i in range(ORDER)]
    r_word = geometric_mean(diagonal)
    r = math.ldexp(fp.to_float(r_word), loaded.scale)

    def gm(matrix):
        return float(np.exp(np.mean(np.log(scipy.linalg.svdvals(matrix)))))

    r_ref = gm(submitted)
    b = job.words_to_numpy(b_words, loaded.scale)
    q = job.words_to_numpy(q_words)
    p = job.words_to_numpy(p_words)
    d_logs = np.log(np.abs(np.diag(b)))
    return {
        'cond': float(np.linalg.cond(submitted)),
        'error': abs(r - r_ref) / r_ref,
        'error_internal': abs(r - gm(internal)) / gm(internal),
        'error_exact_mean': abs(math.exp(np.mean(d_logs)) - r_ref) / r_ref,
        'reconstruction': float(np.linalg.norm(internal - q @ b @ p.conj().T) / np.linalg.norm(internal)),
        'unitarity': float(max(np.max(np.abs(q.conj().T @ q - np.eye(ORDER))),
                               np.max(np.abs(p.conj().T @ p - np.eye(ORDER))))),
        'bidiagonal': all(b_words[i][j] == (0, 0) for i in range(ORDER) for j in range(ORDER)
                          if j < i or j > i + 1) and all(b_words[i][i][1] == 0 for i in range(ORDER)),
    }


def summarize(name, results):
    errors = np.array([item['error'] for item in results])
    within = int(np.sum(errors <= BOUND))
    share = within / len(errors)
    row = {
        'set': name,
        'matrices': len(errors),
        'median': float(np.median(errors)),
        'p99': float(np.percentile(errors, 99)),
        'max': float(np.max(errors)),
        'within': within,
        'share': share,
        'internal_p99': float(np.percentile([item['error_internal'] for item in results], 99)),
        'exact_mean_p99': float(np.percentile([item['error_exact_mean'] for item in results], 99)),
        'reconstruction': max(item['reconstruction'] for item in results),
        'unitarity': max(item['unitarity'] for item in results),
    }
    print(f"{name}: {len(errors)} matrices")
    print(f"  |r - r_ref| / r_ref  median {row['median']:.3e} (2^{math.log2(row['median']):.2f})"
          f"  p99 {row['p99']:.3e} (2^{math.log2(row['p99']):.2f})"
          f"  max {row['max']:.3e} (2^{math.log2(row['max']):.2f})")
    print(f"  within 2^-11: {within} of {len(errors)} ({100 * share:.1f} %),"
          f" target {100 * TARGET_SHARE:.0f} %: {'met' if share >= TARGET_SHARE else 'MISSED'}")
    print(f"  p99 against the 18-bit internal input 2^{math.log2(row['internal_p99']):.2f},"
          f" p99 of exp(mean ln |b_kk|) in double 2^{math.log2(row['exact_mean_p99']):.2f}")
    print(f"  max reconstruction |H - Q B P^H| / |H| 2^{math.log2(row['reconstruction']):.2f},"
          f" max unitarity of Q and P 2^{math.log2(row['unitarity']):.2f}")
    misses = [(index, item) for index, item in enumerate(results) if item['error'] > BOUND]
    for index, item in misses:
        print(f"  miss: matrix {index} cond {item['cond']:.1f} error {item['error']:.3e}"
              f" (2^{math.log2(item['error']):.2f})")
    if not misses:
        print("  no misses")
    return row


def run_set(name, matrices):
    print(f"running {name} ({len(matrices)} matrices)")
    results = []
    start = time.time()
    for index, h in enumerate(matrices):
        item = study_one(h)
        if not item['bidiagonal']:
            raise AssertionError(f"{name} matrix {index}: result is not a real bidiagonal")
        results.append(item)
        if (index + 1) % 50 == 0:
            print(f"  {index + 1} done, {time.time() - start:.0f} s")
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--csv', help="write per-matrix results to this file")
    parser.add_argument('--count', type=int, default=GAUSSIAN_COUNT)
    parser.add_argument('--fixed-count', type=int, default=FIXED_COND_COUNT)
    args = parser.parse_args()

    generator = np.random.default_rng(SEED)
    sets = [('gaussian cond <= 1000', gaussian_set(generator, args.count)),
            ('cond = 1000', fixed_cond_set(SEED + 1, args.fixed_count))]
    rows = []
    all_results = []
    for name, matrices in sets:
        results = run_set(name, matrices)
        rows.append(summarize(name, results))
        all_results += [(name, index, item) for index, item in enumerate(results)]

    if args.csv:
        os.makedirs(os.path.dirname(os.path.abspath(args.csv)), exist_ok=True)
        with open(args.csv, 'w', newline='') as handle:
            writer = csv.writer(handle)
            writer.writerow(['set', 'index', 'cond', 'error', 'error_internal', 'error_exact_mean',
                             'reconstruction', 'unitarity'])
            for name, index, item in all_results:
                writer.writerow([name, index, f"{item['cond']:.3f}", f"{item['error']:.6e}",
                                 f"{item['error_internal']:.6e}", f"{item['error_exact_mean']:.6e}",
                                 f"{item['reconstruction']:.6e}", f"{item['unitarity']:.6e}"])
        print(f"per-matrix results in {args.csv}")

    missed = [row['set'] for row in rows if row['share'] < TARGET_SHARE]
    if missed:
        print(f"target of {100 * TARGET_SHARE:.0f} % within 2^-11 missed for: {', '.join(missed)}")
        return 1
    print(f"target of {100 * TARGET_SHARE:.0f} % within 2^-11 met for every set")
    return 0


if __name__ == '__main__':
    sys.exit(main())

# GMD model checks

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))

from um_model import fp, gmd, job, pe, sqrd  # noqa: E402

SEED = 4712
MATRICES_PER_ORDER = 12
DIAGONAL_BOUND = 2.0 ** -11
FACTOR_BOUND = 2.0 ** -12


def gaussian(generator, n):
    return (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n))) / math.sqrt(2)


def words_of(matrix):
    n = matrix.shape[0]
    words = [[fp.cpx_from_complex(matrix[r][c]) for c in range(n)] for r in range(n)]
    return fp.normalize_matrix(words)[0]


def check_factors(words, result, n, context):
    h = job.words_to_numpy(words)
    r = job.words_to_numpy(result.r)
    q = job.words_to_numpy(result.q)
    p = job.words_to_numpy(result.p)
    eye = np.eye(n)
    assert all(result.r[i][j] == (0, 0) for i in range(n) for j in range(i)), \
        f"{context}: R not upper triangular"
    assert all(result.r[i][i][1] == 0 for i in range(n)), f"{context}: diagonal not real"
    unitarity = max(np.max(np.abs(q.conj().T @ q - eye)), np.max(np.abs(p.conj().T @ p - eye)))
    assert unitarity <= FACTOR_BOUND, f"{context}: unitarity {unitarity:.2e}"
    reconstruction = np.linalg.norm(h - q @ r @ p.conj().T) / np.linalg.norm(h)
    assert reconstruction <= FACTOR_BOUND, f"{context}: reconstruction {reconstruction:.2e}"
    return np.real(np.diag(r))


def test_scale():
    print("SCALE: constants and results against 2^(L - 1) / N (x + y)")
    for n, constant in pe.SCALE_CONSTANTS.items():
        levels = math.ceil(math.log2(n))
        assert constant == round(2 ** (levels - 1) / n * 2 ** 24) and constant < 1 << 24
        generator = np.random.default_rng(SEED + n)
        for _ in range(200):
            x, y = (fp.from_float(value) for value in generator.uniform(-40, 4, 2))
            expected = (fp.to_float(x) + fp.to_float(y)) * 2 ** (levels - 1) / n
            result = fp.to_float(pe.scale(x, y, n).x)
            largest = max(abs(fp.to_float(x)), abs(fp.to_float(y)))
            assert abs(result - expected) <= 2 ** -17 * largest
    assert pe.scale(0, 0, 3).x == 0


def test_orders():
    print(f"structure: {MATRICES_PER_ORDER} Gaussian matrices of every order 2 to 8")
    generator = np.random.default_rng(SEED)
    for n in range(2, 9):
        for index in range(MATRICES_PER_ORDER):
            h = gaussian(generator, n)
            words = words_of(h)
            result = gmd.run(words, n)
            context = f"N = {n} matrix {index}"
            assert result.flags == 0 and result.perm == 0, f"{context}: flags {result.flags}"
            assert 1 <= result.rounds <= 2 * n, f"{context}: {result.rounds} rounds"
            diagonal = check_factors(words, result, n, context)
            singular = np.linalg.svd(job.words_to_numpy(words), compute_uv=False)
            mean = math.exp(np.mean(np.log(singular)))
            error = np.max(np.abs(diagonal - mean)) / mean
            assert error <= DIAGONAL_BOUND, f"{context}: diagonal error {error:.2e}"
            spread = np.max(np.abs(np.log(diagonal) - np.log(diagonal[0])))
            assert spread < 2 * 2.0 ** -gmd.TOL_EXP + 2 ** -16, f"{context}: spread {spread:.2e}"


def test_sequence():
    print("sequence: bidiagonalization pairs of opposite parity, 113 groups for N = 8")
    groups = gmd.bidiagonal_sequence(8)
    assert len(groups) == 113
    for group in groups:
        if group[0] in ('LR2Z', 'RR2Z'):
            first, second = group[1:3] if group[0] == 'LR2Z' else group[2:4]
            assert (first - second) % 2 == 1, f"{group} pairs equal parity"
    right = [group[2:] for group in groups if group[0] == 'RR2Z' and group[1] == 0]
    assert right == [(2, 3), (5, 4), (6, 7), (1, 2), (6, 5), (1, 6)]


def test_fallbacks():
    print("fallbacks: zero row, rank deficiency, all zero")
    generator = np.random.default_rng(SEED + 1)
    n = 6
    h = gaussian(generator, n)
    h[3, :] = 0
    result = gmd.run(words_of(h), n)
    assert result.flags == 1 << job.FLAG_ZERO_LINE and result.rounds == 0
    check_factors(words_of(h), result, n, "zero row")

    low = gaussian(generator, n)[:, :3] @ gaussian(generator, n)[:3, :]
    result = gmd.run(words_of(low), n)
    assert result.flags == 1 << job.FLAG_RANK_FALLBACK, f"rank 3: flags {result.flags}"
    check_factors(words_of(low), result, n, "rank 3")

    zero = [[(0, 0)] * n for _ in range(n)]
    result = gmd.run(zero, n)
    assert result.flags == 1 << job.FLAG_ZERO_LINE
    assert result.perm == sqrd.encode_perm(range(n))
    assert all(result.r[i][j] == (0, 0) for i in range(n) for j in range(n))


def test_rank_test():
    print("rank test: exponent recurrence against 2^-p times the largest exponent")
    one = fp.ONE
    zero = (0, 0)
    edge = fp.pack(0, fp.BIAS - 13, 0)
    edge_full = fp.pack(0, fp.BIAS - 13, fp.FRAC_MASK)
    below = fp.pack(0, fp.BIAS - 14, fp.FRAC_MASK)

    # Diagonal alone: S + p against M, significands ignored
    assert not gmd.rank_deficient([one, edge], [zero], 13)
    assert not gmd.rank_deficient([one, edge_full], [zero], 13)
    assert gmd.rank_deficient([one, below], [zero], 13)
    assert not gmd.rank_deficient([one, below], [zero], 14)

    # A large superdiagonal lowers the estimate and raises the largest exponent
    large = fp.pack(0, fp.BIAS + 6, 0)
    assert not gmd.rank_deficient([one, one], [(large, 0)], 13)
    assert gmd.rank_deficient([one, one], [(large, 0)], 11)
    assert gmd.rank_deficient([one, one], [(0, fp.pack(1, fp.BIAS + 7, 0))], 13)
    assert not gmd.rank_deficient([one, one], [(0, fp.pack(1, fp.BIAS + 7, 0))], 14)

    # A small superdiagonal leaves l_k = D_k
    assert not gmd.rank_deficient([one, one, one], [(edge, 0), (edge, 0)], 0)

    # The minimum is taken over every l_k, not only the last
    dip = fp.pack(0, fp.BIAS - 14, 0)
    assert gmd.rank_deficient([one, dip, one], [zero, zero], 13)
    assert not gmd.rank_deficient([one, dip, one], [zero, zero], 14)

    # Any zero diagonal element falls back whatever p is
    assert gmd.rank_deficient([one, 0], [zero], 63)
    assert gmd.rank_deficient([0, 0], [zero], 63)


def main():
    tests = [value for name, value in globals().items() if name.startswith('test_')]
    for test in tests:
        test()
    print(f"{len(tests)} GMD checks passed")


if __name__ == '__main__':
    main()

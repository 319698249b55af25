# EVD model checks

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))

from um_model import evd, fp, job, pe  # noqa: E402

SEED = 5120
MATRICES_PER_ORDER = 6
FACTOR_BOUND = 2.0 ** -12
EIGEN_BOUND = 2.0 ** -14


def covariance(generator, n, rank=None):
    columns = n if rank is None else rank
    h = generator.standard_normal((n, columns)) + 1j * generator.standard_normal((n, columns))
    return h @ h.conj().T / (2 * columns)


def loaded(c, shift=evd.RAYLEIGH, cap=evd.ITER_CAP_MAX):
    desc, data = job.make_job(c, mode=job.MODE_EVD, iter_cap=cap, shift_sel=shift)
    result = job.load(desc, data)
    assert result.status == job.ST_OK
    return result


def check(c, shift, cap=evd.ITER_CAP_MAX, context=""):
    n = c.shape[0]
    load = loaded(c, shift, cap)
    result = evd.run(load.words, n, shift, cap)
    value = result.value

    # Real symmetric tridiagonal with zeros outside it
    for i in range(n):
        assert value[i][i][1] == 0, f"{context}: diagonal {i} not real"
        for j in range(n):
            if abs(i - j) > 1:
                assert value[i][j] == (0, 0), f"{context}: element ({i}, {j}) not zero"
            elif abs(i - j) == 1:
                assert value[i][j] == value[j][i] and value[i][j][1] == 0, \
                    f"{context}: off-diagonal ({i}, {j}) not real and symmetric"

    hermitian = job.words_to_numpy(load.words, load.scale)
    lam = job.words_to_numpy(value, load.scale)
    u = job.words_to_numpy(result.left)
    unitarity = np.max(np.abs(u.conj().T @ u - np.eye(n)))
    assert unitarity <= FACTOR_BOUND, f"{context}: unitarity {unitarity:.2e}"
    scale = np.linalg.norm(hermitian)
    if scale:
        reconstruction = np.linalg.norm(hermitian - u @ lam @ u.conj().T) / scale
        assert reconstruction <= FACTOR_BOUND, f"{context}: reconstruction {reconstruction:.2e}"
    return result, hermitian, lam


def test_orders():
    print("EVD: every order and both shifts against eigh")
    generator = np.random.default_rng(SEED)
    for n in range(2, 9):
        for shift in (evd.RAYLEIGH, evd.WILKINSON):
            for index in range(MATRICES_PER_ORDER):
                c = covariance(generator, n)
                result, hermitian, lam = check(c, shift, context=f"N={n} shift {shift} #{index}")
                assert result.flags == 0 and 0 < result.iterations < evd.ITER_CAP_MAX
                eigen = np.sort(np.real(np.diag(lam)))
                reference = np.linalg.eigvalsh(hermitian)
                error = np.max(np.abs(eigen - reference)) / np.max(np.abs(reference))
                assert error <= EIGEN_BOUND, f"N={n}: eigenvalue error {error:.2e}"
                assert all(result.value[i + 1][i] == (0, 0) for i in range(n - 1))


def test_diagonal_inputs():
    print("EVD: diagonal inputs end at the first decision, without the cap")
    for shift in (evd.RAYLEIGH, evd.WILKINSON):
        for diagonal in ([-1.0, -2.0], [-1.0, -2.0, -3.0], [2.0, -0.5, 1.0, 0.0],
                         [-1.0, -2.0, -3.0, -4.0, -5.0, -6.0, -7.0, -8.0]):
            c = np.diag(diagonal).astype(complex)
            result, _, lam = check(c, shift, cap=1, context=f"diag{diagonal}")
            assert result.iterations == 0 and result.flags == 0
            assert np.allclose(np.real(np.diag(lam)), diagonal, atol=2.0 ** -16)
            order = len(diagonal)
            assert all(result.left[i][j] == (fp.ONE if i == j else 0, 0)
                       for i in range(order) for j in range(order))


def test_cap():
    print("EVD: a cap of 1 returns the first iterate with FLAG_ITER_CAP")
    generator = np.random.default_rng(SEED + 1)
    for n in (3, 5, 8):
        for shift in (evd.RAYLEIGH, evd.WILKINSON):
            c = covariance(generator, n)
            result, _, _ = check(c, shift, cap=1, context=f"cap 1 N={n}")
            assert result.iterations == 1
            assert result.flags == 1 << job.FLAG_ITER_CAP
            free = evd.run(loaded(c, shift).words, n, shift)
            assert free.iterations > 1


def test_rayleigh_stall():
    print("EVD: two equal Toeplitz blocks run the Rayleigh shift to its cap")
    toeplitz = np.array([[2.0, 1, 0, 0], [1, 2, 1, 0], [0, 1, 2, 1], [0, 0, 1, 2]])
    c = np.kron(np.eye(2), toeplitz).astype(complex)
    result, _, _ = check(c, evd.RAYLEIGH, context="Toeplitz, Rayleigh")
    assert result.iterations == evd.ITER_CAP_MAX
    assert result.flags == 1 << job.FLAG_ITER_CAP
    result, _, _ = check(c, evd.WILKINSON, context="Toeplitz, Wilkinson")
    assert result.flags == 0


def test_crotz():
    print("CROTZ: zero pass for the word of two zeros, CROT otherwise")
    generator = np.random.default_rng(SEED + 4)
    zero_word = pe.vpe('CVEC', 0, 0).dir
    for _ in range(200):
        x, y = (fp.from_float(value) for value in generator.uniform(-3, 3, 2))
        word = pe.vpe('CVEC', *(fp.from_float(v) for v in generator.uniform(-1, 1, 2))).dir
        for mirror in (False, True):
            assert pe.crotz(x, y, word, mirror) == pe.vpe('CROT', x, y, dir_word=word,
                                                          mirror=mirror)
            passed = pe.crotz(x, y, zero_word, mirror)
            larger = x if fp.unpack(x)[1] >= fp.unpack(y)[1] else y
            assert larger in (passed.x, passed.y)
            assert abs(fp.to_float(passed.x) - fp.to_float(x)) <= 2.0 ** -21 * 4
            assert abs(fp.to_float(passed.y) - fp.to_float(y)) <= 2.0 ** -21 * 4
    assert pe.crotz(0, 0, zero_word) == pe.ZERO_RESULT


def test_special():
    print("EVD: zero matrix, rank-deficient and repeated eigenvalues")
    generator = np.random.default_rng(SEED + 2)
    for shift in (evd.RAYLEIGH, evd.WILKINSON):
        zero = np.zeros((4, 4), dtype=complex)
        result, _, lam = check(zero, shift, context="zero")
        assert result.iterations == 0 and not lam.any()
        assert np.array_equal(job.words_to_numpy(result.left), np.eye(4))
        result, _, _ = check(covariance(generator, 8, rank=3), shift, context="rank 3")
        assert result.flags == 0
        square = generator.standard_normal((6, 6)) + 1j * generator.standard_normal((6, 6))
        q, _ = np.linalg.qr(square)
        repeated = q @ np.diag([1.5, 1.5, 1.5, -0.25, -0.25, 0.75]) @ q.conj().T
        result, _, lam = check(repeated, shift, context="repeated")
        assert result.flags == 0
        assert np.allclose(np.sort(np.real(np.diag(lam))), [-0.25, -0.25, 0.75, 1.5, 1.5, 1.5],
                           atol=2.0 ** -14)


def test_deflation_test():
    print("EVD: deflation test on exact boundaries")
    one = fp.ONE
    quarter = fp.pack(0, fp.BIAS - 2, 0)
    at_limit = fp.pack(0, fp.BIAS - 18 + 1, 0)
    above = fp.pack(0, fp.BIAS - 18 + 1, 1)
    assert evd.deflates(at_limit, one, one, 18)
    assert not evd.deflates(above, one, one, 18)
    assert evd.deflates(at_limit, one ^ 1 << fp.SIGN_BIT, one ^ 1 << fp.SIGN_BIT, 18)
    assert evd.deflates(0, 0, 0, 18)
    assert not evd.deflates(quarter, 0, 0, 18)
    assert evd.deflates(fp.pack(0, fp.BIAS - 19, 0), one, 0, 18)
    assert not evd.deflates(fp.pack(0, fp.BIAS - 18, 1), one, 0, 18)
    # The smaller magnitude is truncated to the larger exponent
    tiny = fp.pack(0, fp.BIAS - 30, 0)
    assert not evd.deflates(fp.pack(0, fp.BIAS - 18, 1), one, tiny, 18)


def test_bit_exact_repeat():
    print("EVD: the model is deterministic and its groups respect the bank rule")
    generator = np.random.default_rng(SEED + 3)
    c = covariance(generator, 8)
    words = loaded(c).words
    first = evd.run(words, 8, evd.WILKINSON)
    second = evd.run(words, 8, evd.WILKINSON)
    assert first.value == second.value and first.left == second.left
    names = {group.name for group in first.trace if isinstance(group, evd.Group)}
    assert {'TC2R', 'TR2Z', 'CC2R', 'CR2Z', 'WMID', 'WRAD', 'WPICK', 'SHIFT', 'CHAIN',
            'REPLAY', 'UNSHIFT'} <= names
    assert math.isfinite(sum(fp.to_float(word) for word in first.eigenvalues))


def main():
    tests = [value for name, value in globals().items() if name.startswith('test_')]
    for test in tests:
        test()
    print(f"{len(tests)} EVD checks passed")


if __name__ == '__main__':
    main()

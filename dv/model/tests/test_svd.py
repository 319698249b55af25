# SVD model checks

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))

from um_model import fp, job, svd  # noqa: E402

SEED = 6230
FACTOR_BOUND = 2.0 ** -12
SINGULAR_BOUND = 2.0 ** -11
WINDOW = (0, 1 << 20)


def gaussian(generator, n):
    real = generator.standard_normal((n, n))
    return (real + 1j * generator.standard_normal((n, n))) / math.sqrt(2)


def loaded(h):
    desc, data = job.make_job(h, mode=svd.MODE_SVD, iter_cap=svd.ITER_CAP_MAX)
    result = job.load(desc, data)
    assert result.status == job.ST_OK
    return result


def identity_words(n):
    return [[(fp.ONE if r == c else 0, 0) for c in range(n)] for r in range(n)]


def check(h, context, **options):
    """Run one matrix and check shape, order, signs and the bounds; returns the result."""
    n = h.shape[0]
    load = loaded(h)
    result = svd.run(load.words, n, **options)
    assert not result.flags >> job.FLAG_ITER_CAP & 1, f"{context}: sweep cap"
    for i in range(n):
        assert result.sigma[i][i][1] == 0, f"{context}: Sigma {i} not real"
        for j in range(n):
            if i != j:
                assert result.sigma[i][j] == (0, 0), f"{context}: Sigma ({i}, {j}) not zero"

    words = job.words_to_numpy(load.words, load.scale)
    sigma, u, v = svd.to_numpy(result, load.scale)
    values = np.real(np.diag(sigma))
    assert np.all(values >= 0), f"{context}: negative value"
    assert np.all(np.diff(values) <= 0), f"{context}: values not descending"
    eye = np.eye(n)
    unitarity = max(np.max(np.abs(u.conj().T @ u - eye)), np.max(np.abs(v.conj().T @ v - eye)))
    assert unitarity <= FACTOR_BOUND, f"{context}: unitarity {unitarity:.2e}"
    scale = np.linalg.norm(words)
    if scale:
        reconstruction = np.linalg.norm(words - u @ sigma @ v.conj().T) / scale
        assert reconstruction <= FACTOR_BOUND, f"{context}: reconstruction {reconstruction:.2e}"
        reference = np.linalg.svd(words, compute_uv=False)
        error = np.max(np.abs(values - reference)) / reference[0]
        assert error <= SINGULAR_BOUND, f"{context}: singular values {error:.2e}"
    return result, load


def test_orders():
    print("orders: two Gaussian matrices of every order 2 to 8, with each node rule")
    generator = np.random.default_rng(SEED)
    for n in range(2, 9):
        for index in range(2):
            h = gaussian(generator, n)
            for rule in (svd.NODE_RETARGET, svd.NODE_DIRECT):
                result, _ = check(h, f"N = {n} matrix {index} {rule}", node_rule=rule)
                assert result.flags == 0 and 1 <= result.sweeps <= 6, \
                    f"N = {n}: flags {result.flags}, {result.sweeps} sweeps"
                assert result.order_rounds <= n + 2, \
                    f"N = {n}: {result.order_rounds} ordering rounds"


def test_all_zero():
    print("all zero: Sigma = 0 and U = V = I exactly, FLAG_ZERO_LINE, for every variant")
    for n in (2, 3, 8):
        h = np.zeros((n, n), complex)
        for rule in (svd.NODE_RETARGET, svd.NODE_DIRECT):
            for ordering in (svd.ORDER_ROUNDS, svd.ORDER_MAP):
                result = svd.run(loaded(h).words, n, node_rule=rule, ordering=ordering)
                assert result.flags == 1 << job.FLAG_ZERO_LINE, f"N = {n}: flags {result.flags}"
                assert all(word == (0, 0) for row in result.sigma for word in row)
                assert result.u == identity_words(n) and result.v == identity_words(n), \
                    f"N = {n}: U or V is not the identity"
                assert result.sweeps == 1


def test_identity_and_diagonal():
    print("identity and diagonal inputs: one sweep for the identity, bounds for both")
    for n in (2, 3, 8):
        result, _ = check(np.eye(n, dtype=complex), f"identity N = {n}")
        assert result.sweeps == 1 and result.rounds == n - 1, \
            f"identity N = {n}: {result.rounds} rounds"
        assert all(abs(fp.to_float(value) - 1) <= 2 ** -17 for value in result.singular_values)
    generator = np.random.default_rng(SEED + 1)
    phases = np.exp(2j * np.pi * generator.uniform(size=8))
    check(np.diag(phases * np.arange(1, 9)), "diagonal with phases")


def test_fill_in():
    print("fill-in far from a sorted diagonal: diag(3, 2, 1) with (0, 2) set, and its mirror")
    for diagonal in ([3.0, 2, 1], [1.0, 2, 3]):
        h = np.diag(diagonal).astype(complex)
        h[0, 2] = 1
        check(h, f"diag{tuple(diagonal)} with (0, 2)")


def test_zero_line_and_rank_one():
    print("zero row, zero column and rank 1: flags, non-negative zero values")
    generator = np.random.default_rng(SEED + 2)
    h = gaussian(generator, 6)
    h[2, :] = 0
    result, load = check(h, "zero row")
    assert load.flags == 1 << job.FLAG_ZERO_LINE and result.flags == 1 << job.FLAG_ZERO_LINE
    h = gaussian(generator, 5)
    h[:, 4] = 0
    check(h, "zero column")
    x = generator.standard_normal((8, 1)) + 1j * generator.standard_normal((8, 1))
    y = generator.standard_normal((1, 8)) + 1j * generator.standard_normal((1, 8))
    result, _ = check(x @ y, "rank 1")
    assert result.flags == 0


def test_sweep_cap():
    print("sweep cap: the last iterate unordered with FLAG_ITER_CAP, still a factorization")
    generator = np.random.default_rng(SEED + 3)
    h = gaussian(generator, 8)
    load = loaded(h)
    result = svd.run(load.words, 8, iter_cap=1)
    assert result.flags == 1 << job.FLAG_ITER_CAP and result.sweeps == 1 and result.rounds == 8
    assert result.order_rounds == 0
    value, u, v = svd.to_numpy(result, load.scale)
    assert np.any(np.triu(value, 1)), "the capped iterate should keep its off-diagonal elements"
    assert not np.any(np.tril(value, -1)), "the iterate is not upper triangular"
    words = job.words_to_numpy(load.words, load.scale)
    reconstruction = np.linalg.norm(words - u @ value @ v.conj().T) / np.linalg.norm(words)
    assert reconstruction <= FACTOR_BOUND, f"reconstruction {reconstruction:.2e}"


def test_convergence_test():
    print("convergence test: exact comparison with 2^-d (|a| + |c|), zero b passes")
    one = fp.ONE
    limit = fp.pack(0, fp.BIAS - 15, 0)
    above = fp.pack(1, fp.BIAS - 15, 1)
    assert svd.node_passes(one, limit, one, 16)
    assert svd.node_passes(one ^ (1 << fp.SIGN_BIT), limit ^ (1 << fp.SIGN_BIT), one, 16)
    assert not svd.node_passes(one, above, one, 16)
    assert svd.node_passes(0, 0, 0, 16)
    assert not svd.node_passes(0, limit, 0, 16)


def test_job_level():
    print("job level: SVD validation, region and record, mode 4 still rejected by job.validate")
    generator = np.random.default_rng(SEED + 4)
    h = gaussian(generator, 4)
    desc, data = job.make_job(h, mode=svd.MODE_SVD, iter_cap=64, out_addr=4096)
    assert job.validate(desc, *WINDOW) == job.ST_BAD_MODE
    assert svd.validate(desc, *WINDOW) == job.ST_OK
    desc.iter_cap = 0
    assert svd.validate(desc, *WINDOW) == job.ST_BAD_ITER_CAP
    desc.iter_cap = 64

    def read(addr, length):
        return data[addr:addr + length]

    sigma_words, _, _, sweeps, flags = svd.svd_decompose(job.load(desc, data).words, 4)
    assert flags == 0 and sweeps >= 1
    result = svd.run_job(desc, read, *WINDOW, index=7)
    assert result.factors['Sigma'] == sigma_words
    assert result.status == job.ST_OK and result.record.status == job.ST_OK
    assert result.record.iterations == result.factors['sweeps'] and result.record.index == 7
    assert len(result.region) == svd.region_size(4, job.OUT_B32)
    sigma, u, v = svd.decode_region(result.region, 4, job.OUT_B32)
    submitted = np.frombuffer(data[:128], dtype='<f4').astype(np.float64)
    submitted = (submitted[0::2] + 1j * submitted[1::2]).reshape(4, 4)
    reconstruction = np.linalg.norm(submitted - u @ sigma @ v.conj().T) / np.linalg.norm(submitted)
    assert reconstruction <= FACTOR_BOUND, f"reconstruction {reconstruction:.2e}"


def test_repeated_pairs():
    print("repeated pairs: the direct rule leaves nothing above the diagonal beyond 2^-16")
    generator = np.random.default_rng(SEED + 31)
    u, v = (np.linalg.qr(gaussian(generator, 8))[0] for _ in range(2))
    h = u @ np.diag([1, 1, 0.5, 0.5, 0.25, 0.25, 0.125, 0.125]) @ v.conj().T

    def residual(result):
        iterate = job.words_to_numpy(result.iterate)
        return np.max(np.abs(np.triu(iterate, 1))) / np.max(np.abs(np.diag(iterate)))

    # The ordering map runs no ordering rounds, which could hide the fill-in
    result, _ = check(h, "repeated pairs", node_rule=svd.NODE_DIRECT, ordering=svd.ORDER_MAP)
    assert residual(result) <= 2.0 ** -16, f"direct rule leaves {residual(result):.2e}"

    # Report the retarget rule, whose pairs of equal values can stay unswapped
    result = svd.run(loaded(h).words, 8, node_rule=svd.NODE_RETARGET, ordering=svd.ORDER_MAP)
    print(f"  known issue of the retarget rule: 2^{math.log2(residual(result)):.2f} of the"
          " largest value left above the diagonal (studies README, Findings)")


def test_tiny_pairs():
    print("tiny pairs: diag(1, 1e-10, 1, 1e-10) ends without the cap with the absolute floor")
    h = np.diag([1, 1e-10, 1, 1e-10]).astype(complex)
    result, _ = check(h, "tiny pairs", node_rule=svd.NODE_DIRECT, floor=True)
    assert result.sweeps <= 3, f"tiny pairs: {result.sweeps} sweeps"

    # Report the relative test alone, which pairs of noise-level values do not pass
    result = svd.run(loaded(h).words, 4)
    print(f"  known issue of the relative test alone: {result.sweeps} sweeps,"
          f" flags 0x{result.flags:02x} (studies README, Findings)")


def test_ordering_map():
    print("ordering map: descending Sigma and the map in the record's perm field")
    generator = np.random.default_rng(SEED + 5)
    h = gaussian(generator, 8)
    result, _ = check(h, "map", node_rule=svd.NODE_DIRECT, ordering=svd.ORDER_MAP)
    assert result.order_rounds == 0
    column_map = [result.perm >> (3 * j) & 7 for j in range(8)]
    assert sorted(column_map) == list(range(8))


def main():
    tests = [value for name, value in globals().items() if name.startswith('test_')]
    for test in tests:
        test()
    print(f"{len(tests)} SVD checks passed")


if __name__ == '__main__':
    main()

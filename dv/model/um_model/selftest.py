# Model self-test against floating point

import cmath
import math
import random
import sys

import numpy as np
import scipy.linalg

from . import evd, fp, job, pe, qrd, sqrd

SEED = 20261220
SAMPLES = 4000
QRD_MATRICES = 100
QRD_BOUND = 2.0 ** -12
SQRD_MATRICES = 50
# Pivot order may break by the rounding of the downdated norms, relative to the column norm
PIVOT_SLACK = 2.0 ** -10
# Diagonal elements that rank deficiency makes zero, relative to the matrix norm
RANK_BOUND = 2.0 ** -14
EVD_MATRICES = 16
EVD_BOUND = 2.0 ** -12
# Eigenvalues against eigh, relative to the largest magnitude
EIGEN_BOUND = 2.0 ** -14

FLT_MIN = 2.0 ** (1 - fp.BIAS)
FLT_MAX = math.ldexp(2 ** 19 - 1, 255 - fp.BIAS - 18)
SATURATED = fp.pack(0, fp.EXP_MAX, fp.FRAC_MASK)

LN2_ERROR = abs(pe.LN2 - math.log(2) * 2 ** 22)

# Error bounds from the datapath analysis, in ulps of the larger operand
# (2^(R - 145)) unless named otherwise
BOUNDS = {
    'CVEC magnitude': 2.5,
    'CVEC residual': 3.0,
    'CVEC angle (2^-22 rad)': 24.0,  # beyond the rounding of z_o
    'CROT': 2.5,
    'CROT mirrored': 2.5,
    'CROTA': 4.0,
    'BPE': 2.5,
    'HLOG |ln x| < 1 (2^-22)': 65.0,
    'HLOG |ln x| >= 1 (ulp)': 1.0,  # beyond 64 + |e - 127| * LN2 error
    'HGM (ulp of result)': 2.0,
    'HEXP |x| <= 2 (ulp)': 4.0,
    'HEXP |x| < 88 (ulp)': 4.0 + 4 * LN2_ERROR,
    'PRE': 1.1,
    'PRE halved': 1.1,
}


class Tally:
    def __init__(self):
        self.worst = {name: 0.0 for name in BOUNDS}
        self.count = {name: 0 for name in BOUNDS}
        self.failures = []

    def add(self, name, error, context):
        self.count[name] += 1
        if error > self.worst[name]:
            self.worst[name] = error
        if error > BOUNDS[name] and len(self.failures) < 20:
            self.failures.append((name, error, context))


def random_word(rng, exponent, sign=None):
    if sign is None:
        sign = rng.randrange(2)
    return fp.pack(sign, exponent, rng.randrange(1 << fp.FRAC_W))


def exponent_pairs(rng):
    """Reference exponents from both extremes and the middle, with random gaps."""
    for _ in range(SAMPLES):
        choice = rng.random()
        if choice < 0.1:
            reference = rng.choice([1, 2, 3])
        elif choice < 0.2:
            reference = rng.choice([253, 254, 255])
        else:
            reference = rng.randrange(100, 155)
        gap = rng.choice([0, 0, 1, 2, rng.randrange(31)])
        other = max(1, reference - gap)
        if rng.randrange(2):
            yield reference, other
        else:
            yield other, reference


def quadrant_operands(rng):
    signs = [(0, 0), (0, 1), (1, 0), (1, 1)]
    for index, (exp_x, exp_y) in enumerate(exponent_pairs(rng)):
        sign_x, sign_y = signs[index % 4]
        yield random_word(rng, exp_x, sign_x), random_word(rng, exp_y, sign_y)


def scale_ulp(x, y):
    reference = max(fp.unpack(x)[1], fp.unpack(y)[1])
    return math.ldexp(1.0, reference - fp.BIAS - fp.FRAC_W)


def result_ulp(value):
    if value == 0:
        return math.ldexp(1.0, -fp.BIAS - fp.FRAC_W)
    return math.ldexp(1.0, math.frexp(abs(value))[1] - 1 - fp.FRAC_W)


def word_error(word, expected, unit):
    """Error in units, where a flush or saturation that the range forces counts as exact."""
    got = fp.to_float(word)
    if word == 0 and abs(expected) < FLT_MIN:
        return 0.0
    if fp.unpack(word)[1] == fp.EXP_MAX and fp.unpack(word)[2] == fp.FRAC_MASK \
            and abs(expected) >= FLT_MAX * (1 - 2 ** -17):
        return 0.0
    return abs(got - expected) / unit


def clockwise(x, y, angle):
    return (x * math.cos(angle) + y * math.sin(angle),
            -x * math.sin(angle) + y * math.cos(angle))


def check_conversions(rng):
    print("conversions: binary16 in, every pattern")
    checked = 0
    for bits in range(1 << 16):
        word, nonfinite = fp.from_b16(bits)
        value = np.array([bits], dtype=np.uint16).view(np.float16)[0]
        if not np.isfinite(value):
            assert nonfinite, hex(bits)
            continue
        assert not nonfinite and fp.to_float(word) == float(value), hex(bits)
        checked += 1
    print(f"  {checked} finite patterns exact")

    print("conversions: binary32 in, random patterns")
    for _ in range(50000):
        bits = rng.getrandbits(32)
        word, nonfinite = fp.from_b32(bits)
        value = np.array([bits], dtype=np.uint32).view(np.float32)[0]
        if not np.isfinite(value):
            assert nonfinite
        elif abs(float(value)) < 2.0 ** -126:
            assert word == 0
        else:
            assert word == fp.from_float(float(value)), hex(bits)
    print("  50000 patterns match round-to-nearest-even")

    print("conversions: fixed in, every pattern at block exponents -20, 0, 7")
    for block_exp in (-20, 0, 7):
        for bits in range(1 << 16):
            word, _ = fp.from_fixed(bits, block_exp & 0xFF)
            value = (bits - 65536 if bits & 0x8000 else bits) * 2.0 ** (block_exp - 15)
            assert fp.to_float(word) == value, (bits, block_exp)
    print("  exact")

    print("conversions: binary32 and binary16 out")
    saturated = underflowed = 0
    for _ in range(50000):
        word = random_word(rng, rng.randrange(1, 256))
        scale = rng.choice([0, 0, rng.randrange(-140, 141)])
        value = math.ldexp(fp.to_float(word), scale)
        bits, sat, under = fp.to_b32(word, scale)
        exponent = fp.unpack(word)[1] + scale
        if exponent > 254:
            assert sat and bits & 0x7FFFFFFF == 0x7F7FFFFF
            saturated += 1
        elif exponent < 1:
            assert under and bits & 0x7FFFFFFF == 0
            underflowed += 1
        else:
            got = np.array([bits], dtype=np.uint32).view(np.float32)[0]
            assert float(got) == value and not sat and not under
        bits, sat, under = fp.to_b16(word, scale)
        reference = np.float16(value) if abs(value) < 65520 else np.float16(np.inf)
        if not np.isfinite(reference) or abs(float(reference)) > 65504:
            assert sat and bits & 0x7FFF == 0x7BFF
        elif abs(value) < 2.0 ** -14:
            # Round to 11 bits first, so only a carry reaches the smallest normal
            assert (under and bits & 0x7FFF == 0) or (not under and bits & 0x7FFF == 0x0400)
        else:
            got = np.array([bits], dtype=np.uint16).view(np.float16)[0]
            assert got == reference and not sat and not under, (hex(word), scale)
    assert fp.to_b32(0, 5) == (0, False, False) and fp.to_b16(0, 5) == (0, False, False)
    print(f"  50000 words match NumPy ({saturated} saturated, {underflowed} underflowed in binary32)")

    print("conversions: block normalization")
    for _ in range(2000):
        exponents = [rng.randrange(1, 256) for _ in range(8)]
        words = [(random_word(rng, e), random_word(rng, max(1, e - rng.randrange(40)))) for e in exponents]
        normalized, scale = fp.normalize_matrix(words)
        assert scale == max(max(fp.unpack(p)[1] for p in w) for w in words) - fp.BIAS
        top = max(max(abs(fp.to_float(p)) for p in w) for w in normalized)
        assert 1.0 <= top < 2.0
        for before, after in zip(words, normalized):
            for part_before, part_after in zip(before, after):
                if part_after:
                    assert fp.to_float(part_after) == math.ldexp(fp.to_float(part_before), -scale)
                else:
                    assert fp.unpack(part_before)[1] - scale < 1
    assert fp.normalize_matrix([[(0, 0)]]) == ([[(0, 0)]], 0)
    print("  2000 matrices, largest part in [1, 2)")


def check_circular(rng, tally):
    print("PE: CVEC, CROT, CROTA, basis CROT in four quadrants")
    for x, y in quadrant_operands(rng):
        unit = scale_ulp(x, y)
        fx, fy = fp.to_float(x), fp.to_float(y)

        vec = pe.vpe('CVEC', x, y)
        tally.add('CVEC magnitude', word_error(vec.x, math.hypot(fx, fy), unit), (x, y))
        tally.add('CVEC residual', abs(fp.to_float(vec.y)) / unit, (x, y))
        angle = math.atan2(fy, fx)
        if angle < -math.pi / 2:
            angle += 2 * math.pi
        # Count the angle error beyond the rounding of z_o, whose ulp reaches 2^-16
        angle_error = abs(fp.to_float(vec.z) - angle) - 0.5 * result_ulp(angle)
        tally.add('CVEC angle (2^-22 rad)', max(0.0, angle_error) * 2 ** 22, (x, y))
        assert (vec.dir >> pe.QUAD_BIT) == (1 if fx < 0 else 0)

        source = pe.vpe('CVEC', random_word(rng, 127), random_word(rng, rng.randrange(110, 128)))
        for mirror, name in ((False, 'CROT'), (True, 'CROT mirrored')):
            rot = pe.vpe('CROT', x, y, dir_word=source.dir, mirror=mirror)
            ex, ey = clockwise(fx, fy, pe.direction_angle(source.dir, mirror))
            tally.add(name, max(word_error(rot.x, ex, unit), word_error(rot.y, ey, unit)), (x, y, source.dir))
            bx, by = pe.bpe(x, y, source.dir, mirror)
            assert (bx, by) == (rot.x, rot.y)
            tally.add('BPE', max(word_error(bx, ex, unit), word_error(by, ey, unit)), (x, y))

        theta = rng.uniform(-math.pi / 2, 3 * math.pi / 2)
        rota = pe.vpe('CROTA', x, y, z=fp.from_float(theta))
        theta = fp.to_float(fp.from_float(theta))
        ex, ey = clockwise(fx, fy, -theta)
        tally.add('CROTA', max(word_error(rota.x, ex, unit), word_error(rota.y, ey, unit)), (x, y, theta))
        replay = pe.vpe('CROT', x, y, dir_word=rota.dir)
        assert (replay.x, replay.y) == (rota.x, rota.y)

    print("PE: C2R sweep of the unit circle")
    for step in range(3600):
        value = cmath.rect(1.5, math.radians(step / 10))
        x, y = fp.from_float(value.real), fp.from_float(value.imag)
        vec = pe.vpe('CVEC', x, y)
        tally.add('CVEC magnitude', word_error(vec.x, abs(complex(fp.to_float(x), fp.to_float(y))),
                                               scale_ulp(x, y)), (x, y))
        tally.add('CVEC residual', abs(fp.to_float(vec.y)) / scale_ulp(x, y), (x, y))


def check_hyperbolic(rng, tally):
    print("PE: HLOG, HGM, HEXP")
    for _ in range(SAMPLES):
        exponent = rng.choice([1, 2, 254, 255, rng.randrange(1, 256), 126, 127, 128])
        x = random_word(rng, exponent, 0)
        expected = math.log(fp.to_float(x))
        got = fp.to_float(pe.vpe('HLOG', x, 0).z)
        if abs(expected) < 1:
            tally.add('HLOG |ln x| < 1 (2^-22)', abs(got - expected) * 2 ** 22, x)
        else:
            excess = abs(got - expected) - (64 + abs(exponent - fp.BIAS) * LN2_ERROR) * 2 ** -22
            tally.add('HLOG |ln x| >= 1 (ulp)', max(0.0, excess) / result_ulp(expected), x)

        ex, ey = rng.randrange(1, 256), rng.randrange(1, 256)
        if rng.random() < 0.5:
            ey = max(1, min(255, ex + rng.randrange(-3, 4)))
        x, y = random_word(rng, ex, 0), random_word(rng, ey, 0)
        expected = math.sqrt(fp.to_float(x) * fp.to_float(y))
        tally.add('HGM (ulp of result)', word_error(pe.vpe('HGM', x, y).x, expected, result_ulp(expected)), (x, y))

        value = rng.choice([rng.uniform(-2, 2), rng.uniform(-87, 88), rng.uniform(-1e-3, 1e-3)])
        x = fp.from_float(value)
        value = fp.to_float(x)
        expected = math.exp(value)
        error = word_error(pe.vpe('HEXP', x, 0).x, expected, result_ulp(expected))
        tally.add('HEXP |x| <= 2 (ulp)' if abs(value) <= 2 else 'HEXP |x| < 88 (ulp)', error, x)

    assert pe.vpe('HLOG', fp.from_float(-1.0), 0) == pe.ZERO_RESULT
    assert pe.vpe('HGM', fp.from_float(2.0), 0) == pe.ZERO_RESULT
    assert pe.vpe('HEXP', fp.from_float(200.0), 0).x == SATURATED
    assert pe.vpe('HEXP', fp.from_float(-200.0), 0).x == 0
    assert abs(fp.to_float(pe.vpe('HEXP', 0, 0).x) - 1.0) <= 4 * 2 ** -18


def check_pre(rng, tally):
    print("PE: PRE and COPY")
    for x, y in quadrant_operands(rng):
        unit = scale_ulp(x, y)
        fx, fy = fp.to_float(x), fp.to_float(y)
        result = pe.vpe('PRE', x, y)
        tally.add('PRE', max(word_error(result.x, fx + fy, unit), word_error(result.y, fx - fy, unit)), (x, y))
        result = pe.vpe('PRE', x, y, half=True)
        tally.add('PRE halved', max(word_error(result.x, (fx + fy) / 2, unit),
                                    word_error(result.y, (fx - fy) / 2, unit)), (x, y))
        assert pe.vpe('COPY', x, y) == pe.Result(x, y, 0, 0)


def check_zero_operands():
    print("PE: zero operands")
    one = fp.from_float(1.0)
    assert pe.vpe('CVEC', 0, 0) == pe.Result(0, 0, 0, pe.DIR_MASK)
    assert pe.vpe('CROT', 0, 0, dir_word=0x12345) == pe.ZERO_RESULT
    assert pe.vpe('PRE', 0, 0) == pe.ZERO_RESULT
    rota = pe.vpe('CROTA', 0, 0, z=one)
    assert rota.x == rota.y == 0 and rota.dir == pe.vpe('CROTA', one, 0, z=one).dir
    vec = pe.vpe('CVEC', fp.from_float(-1.0), 0)
    assert vec.dir >> pe.QUAD_BIT == 1 and abs(fp.to_float(vec.z) - math.pi) < 2 ** -18
    assert abs(fp.to_float(vec.x) - 1.0) <= 2 ** -17 and abs(fp.to_float(vec.y)) <= 2 ** -17


def words_from_numpy(matrix):
    words = [[fp.cpx_from_complex(v) for v in row] for row in matrix]
    return fp.normalize_matrix(words)[0]


def numpy_from_words(words):
    return np.array([[fp.cpx_to_complex(w) for w in row] for row in words])


def qrd_errors(words, n):
    """Reconstruction, unitarity and distance to NumPy's R for one model QRD."""
    r_words, q_words = qrd.qrd(words, n)
    a = numpy_from_words(words)
    r = numpy_from_words(r_words)
    q = numpy_from_words(q_words)
    for i in range(n):
        assert r_words[i][i][1] == 0 and r[i, i].real >= 0
        for j in range(i):
            assert r_words[i][j] == (0, 0)
    norm_a = np.linalg.norm(a)
    reconstruction = np.linalg.norm(a - q @ r) / norm_a
    unitarity = np.max(np.abs(q.conj().T @ q - np.eye(n)))
    q_ref, r_ref = np.linalg.qr(a)
    phases = np.diag(r_ref) / np.abs(np.diag(r_ref))
    r_ref = phases.conj()[:, None] * r_ref
    distance = np.linalg.norm(r - r_ref) / norm_a
    return reconstruction, unitarity, distance, np.linalg.cond(a)


def check_qrd(seed):
    print(f"QRD: {QRD_MATRICES} complex Gaussian matrices per order against numpy.linalg.qr")
    generator = np.random.default_rng(seed)
    print(f"  {'N':>2s} {'max recon':>10s} {'max unit':>10s} {'max |R-Rnp|':>12s} {'log2 worst':>11s}")
    passed = True
    figures = {}
    for n in range(2, 9):
        worst = np.zeros(3)
        for _ in range(QRD_MATRICES):
            a = (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n))) / np.sqrt(2)
            errors = qrd_errors(words_from_numpy(a), n)
            worst = np.maximum(worst, errors[:3])
        figures[n] = worst
        print(f"  {n:2d} {worst[0]:10.3e} {worst[1]:10.3e} {worst[2]:12.3e} {np.log2(max(worst[:2])):11.2f}")
        if max(worst[:2]) > QRD_BOUND:
            passed = False
    return passed, figures


def reference_order(a):
    """Pivot order of sorted QRD in double precision, with residual norms recomputed."""
    n = a.shape[0]
    remaining = list(range(n))
    order = []
    basis = np.zeros((n, 0), dtype=complex)
    for _ in range(n):
        residual = a[:, remaining] - basis @ (basis.conj().T @ a[:, remaining])
        norms = np.linalg.norm(residual, axis=0)
        position = int(np.argmin(norms))
        order.append(remaining.pop(position))
        column = residual[:, position]
        if np.linalg.norm(column) > 0:
            basis = np.column_stack([basis, column / np.linalg.norm(column)])
    return order, norms


class SortedTally:
    def __init__(self):
        self.worst = np.zeros(2)
        self.pivot_slips = 0
        self.checked = 0
        self.pivot_worst = 0.0
        self.order_differs = 0
        self.order_gap = 0.0
        self.decreasing = 0
        self.increasing = 0
        self.failures = []

    def fail(self, message):
        if len(self.failures) < 20:
            self.failures.append(message)


def sqrd_check(words, n, tally, label):
    """Structure, reconstruction, unitarity and pivot order of one model sorted QRD."""
    result = sqrd.run(words, n)
    column_map = result.column_map
    if sorted(column_map) != list(range(n)):
        tally.fail(f"{label}: map {column_map} is not a permutation")
        return result
    if result.perm >> (3 * n) or sqrd.decode_perm(result.perm, n) != column_map:
        tally.fail(f"{label}: perm 0x{result.perm:06x} does not encode {column_map}")

    # Check the structure of R bit for bit
    r_words = result.r
    for i in range(n):
        if r_words[i][i][1] != 0 or fp.unpack(r_words[i][i][0])[0]:
            tally.fail(f"{label}: diagonal element {i} is not real and non-negative")
        if any(r_words[i][j] != (0, 0) for j in range(i)):
            tally.fail(f"{label}: row {i} of R is not zero below the diagonal")

    # Reconstruct A P and check Q
    a = numpy_from_words(words)
    r = numpy_from_words(r_words)
    q = numpy_from_words(result.left)
    norm_a = np.linalg.norm(a)
    reconstruction = np.linalg.norm(a[:, column_map] - q @ r) / norm_a if norm_a else \
        np.linalg.norm(r)
    unitarity = np.max(np.abs(q.conj().T @ q - np.eye(n)))
    tally.worst = np.maximum(tally.worst, [reconstruction, unitarity])
    if max(reconstruction, unitarity) > QRD_BOUND:
        tally.fail(f"{label}: reconstruction {reconstruction:.3g} unitarity {unitarity:.3g}")

    # Check that each pivot had the least remaining norm
    slipped = False
    for k in range(n - 1):
        for j in range(k + 1, n):
            rest = np.linalg.norm(r[k:, j])
            if abs(r[k, k]) > rest:
                slipped = True
                excess = (abs(r[k, k]) - rest) / np.linalg.norm(r[:, j])
                tally.pivot_worst = max(tally.pivot_worst, excess)
                if excess > PIVOT_SLACK:
                    tally.fail(f"{label}: pivot {k} exceeds the rest of position {j} by "
                               f"{excess:.3g} of its norm")
    tally.pivot_slips += slipped
    tally.checked += 1
    return result


def order_gap(a, column_map):
    """Relative norm gap between the model's pivot and double precision's, where they first differ."""
    order, _ = reference_order(a)
    if order == column_map:
        return None
    j = next(i for i in range(len(order)) if order[i] != column_map[i])
    taken = column_map[:j]
    basis, _ = np.linalg.qr(a[:, taken]) if taken else (np.zeros((a.shape[0], 0)), None)
    residual = lambda c: np.linalg.norm(a[:, c] - basis @ (basis.conj().T @ a[:, c]))
    return abs(residual(column_map[j]) - residual(order[j])) / np.linalg.norm(a[:, order[j]])


def tie_matrices(generator, n):
    """Copies, sign flips and i-multiples of a column, each as a pair of equal norms."""
    for kind in ('copy', 'negated', 'times i'):
        a = (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n))) / np.sqrt(2)
        low, high = sorted(generator.choice(n, 2, replace=False))
        factor = {'copy': 1, 'negated': -1, 'times i': 1j}[kind]
        a[:, high] = factor * a[:, low]
        yield kind, a, int(low), int(high)


def rank_deficient(generator, n, rank):
    left = generator.standard_normal((n, rank)) + 1j * generator.standard_normal((n, rank))
    right = generator.standard_normal((rank, n)) + 1j * generator.standard_normal((rank, n))
    return left @ right / np.sqrt(2 * rank)


def check_sqrd_special(generator, tally):
    print("sorted QRD: ties, zero columns, the zero matrix and rank deficiency")
    counts = {'tie': 0, 'zero column': 0, 'zero': 0, 'rank': 0}
    for n in range(2, 9):
        # Ties between exact copies go to the lower index
        for kind, a, low, high in tie_matrices(generator, n):
            words = words_from_numpy(a)
            result = sqrd_check(words, n, tally, f"N={n} {kind} tie {low},{high}")
            column_map = result.column_map
            first, second = column_map.index(low), column_map.index(high)
            if kind == 'copy' and first > second:
                tally.fail(f"N={n} copy tie: column {high} before {low} in {column_map}")
            counts['tie'] += 1

        # Zero columns are chosen first, lower index first
        a = (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n))) / np.sqrt(2)
        zeros = sorted(int(c) for c in generator.choice(n, min(2, n - 1), replace=False))
        a[:, zeros] = 0
        result = sqrd_check(words_from_numpy(a), n, tally, f"N={n} zero columns {zeros}")
        if result.column_map[:len(zeros)] != zeros:
            tally.fail(f"N={n} zero columns {zeros}: map {result.column_map}")
        if any(result.r[i][j] != (0, 0) for i in range(n) for j in range(len(zeros))):
            tally.fail(f"N={n} zero columns {zeros}: R columns not zero")
        counts['zero column'] += 1

        # The zero matrix keeps the identity map and the Q of zero operands
        zero = [[(0, 0)] * n for _ in range(n)]
        result = sqrd_check(zero, n, tally, f"N={n} zero matrix")
        if result.column_map != list(range(n)) or result.perm != sqrd.encode_perm(range(n)):
            tally.fail(f"N={n} zero matrix: map {result.column_map}")
        if any(word != (0, 0) for row in result.r for word in row):
            tally.fail(f"N={n} zero matrix: R not zero")
        if result.left != qrd.qrd(zero, n)[1]:
            tally.fail(f"N={n} zero matrix: Q differs from that of QRD")
        counts['zero'] += 1

        # Rank deficiency leaves the last diagonal elements near zero
        for rank in (n - 1, n - 2):
            if rank < 1:
                continue
            for _ in range(4):
                a = rank_deficient(generator, n, rank)
                words = words_from_numpy(a)
                result = sqrd_check(words, n, tally, f"N={n} rank {rank}")
                r = numpy_from_words(result.r)
                tail = np.abs(np.diag(r)[rank:])
                limit = RANK_BOUND * np.linalg.norm(numpy_from_words(words))
                if np.any(tail > limit):
                    tally.fail(f"N={n} rank {rank}: diagonal tail {tail} above {limit:.3g}")
                counts['rank'] += 1
    print(f"  {counts['tie']} tie, {counts['zero column']} zero-column, {counts['zero']} zero and "
          f"{counts['rank']} rank-deficient matrices")


def check_sqrd(seed):
    print(f"sorted QRD: {SQRD_MATRICES} complex Gaussian matrices per order, A P = Q R")
    generator = np.random.default_rng(seed + 1)
    tally = SortedTally()
    print(f"  {'N':>2s} {'max recon':>10s} {'max unit':>10s} {'log2 worst':>11s}")
    for n in range(2, 9):
        before = tally.worst
        tally.worst = np.zeros(2)
        for index in range(SQRD_MATRICES):
            a = (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n))) / np.sqrt(2)
            words = words_from_numpy(a)
            result = sqrd_check(words, n, tally, f"N={n} Gaussian {index}")
            diagonal = np.abs(np.diag(numpy_from_words(result.r)))
            tally.decreasing += bool(np.all(np.diff(diagonal) <= 0))
            tally.increasing += bool(np.all(np.diff(diagonal) >= 0))
            gap = order_gap(numpy_from_words(words), result.column_map)
            if gap is not None:
                tally.order_differs += 1
                tally.order_gap = max(tally.order_gap, gap)
                if gap > PIVOT_SLACK:
                    tally.fail(f"N={n} Gaussian {index}: order {result.column_map} against "
                               f"double precision with a norm gap of {gap:.3g}")
        print(f"  {n:2d} {tally.worst[0]:10.3e} {tally.worst[1]:10.3e} "
              f"{np.log2(max(tally.worst)):11.2f}")
        tally.worst = np.maximum(before, tally.worst)
    check_sqrd_special(generator, tally)
    total = 7 * SQRD_MATRICES
    print(f"  pivot order against double precision: {tally.order_differs} of {total} Gaussian "
          f"matrices differ, largest norm gap {tally.order_gap:.3g} of the column norm")
    # Least-norm pivoting bounds each pivot by the remaining norms, not by the next pivot
    print(f"  diagonal magnitudes non-increasing in {tally.decreasing} and non-decreasing in "
          f"{tally.increasing} of {total} Gaussian matrices (not required)")
    print(f"  matrices with a pivot above a later remaining norm: {tally.pivot_slips} of "
          f"{tally.checked}, worst "
          f"{tally.pivot_worst:.3g} of the column norm (slack {PIVOT_SLACK:.3g})")
    for message in tally.failures:
        print(f"FAIL sorted QRD {message}")
    return not tally.failures


def evd_covariance(generator, n, kind):
    """Hermitian test input of one kind: covariance, rank N - 1, indefinite or negative definite."""
    if kind == 'indefinite' or kind == 'negative':
        basis, _ = np.linalg.qr(generator.standard_normal((n, n))
                                + 1j * generator.standard_normal((n, n)))
        spectrum = generator.uniform(0.1, 1.0, n)
        if kind == 'negative':
            spectrum = -spectrum
        else:
            spectrum[::2] = -spectrum[::2]
        c = basis @ np.diag(spectrum) @ basis.conj().T
    else:
        columns = n - 1 if kind == 'rank' else n
        h = generator.standard_normal((n, columns)) + 1j * generator.standard_normal((n, columns))
        c = h @ h.conj().T
    return (c + c.conj().T) / 2


def evd_errors(c, shift):
    """Errors of one model EVD against scipy.linalg.eigh of the loaded Hermitian part."""
    n = c.shape[0]
    desc, data = job.make_job(c, mode=job.MODE_EVD, iter_cap=evd.ITER_CAP_MAX, shift_sel=shift)
    loaded = job.load(desc, data)
    assert loaded.status == job.ST_OK
    result = evd.run(loaded.words, n, shift)
    hermitian = job.words_to_numpy(loaded.words, loaded.scale)
    value = job.words_to_numpy(result.value, loaded.scale)
    u = job.words_to_numpy(result.left)
    norm = np.linalg.norm(hermitian)
    reconstruction = np.linalg.norm(hermitian - u @ value @ u.conj().T) / norm
    unitarity = np.max(np.abs(u.conj().T @ u - np.eye(n)))
    reference, vectors = scipy.linalg.eigh(hermitian)
    eigen = np.real(np.diag(value))
    order = np.argsort(eigen)
    largest = np.max(np.abs(reference))
    eigen_error = np.max(np.abs(eigen[order] - reference)) / largest

    # Compare each eigenvector that has a clear gap to the others, by the sine of its angle
    angle_excess = 0.0
    for j in range(n):
        gap = np.min(np.abs(np.delete(reference, j) - reference[j]))
        if gap < largest * 2.0 ** -6:
            continue
        column = u[:, order[j]]
        across = column - vectors[:, j] * np.vdot(vectors[:, j], column)
        sine = np.linalg.norm(across) / np.linalg.norm(column)
        angle_excess = max(angle_excess, sine / (EVD_BOUND * norm / gap))
    return result, reconstruction, unitarity, eigen_error, angle_excess


def check_evd(seed):
    print(f"EVD: {EVD_MATRICES} covariances per order, rank N - 1, indefinite and negative "
          f"definite inputs, both shifts, against scipy.linalg.eigh")
    generator = np.random.default_rng(seed)
    kinds = ['covariance'] * EVD_MATRICES + ['rank', 'indefinite', 'negative']
    print(f"  {'N':>2s} {'shift':>9s} {'max recon':>10s} {'max unit':>10s} {'max eig':>10s} "
          f"{'vector':>7s} {'iterations':>10s}  (vector: eigenvector angle over its bound)")
    failures = []
    for n in range(2, 9):
        matrices = [(kind, evd_covariance(generator, n, kind)) for kind in kinds]
        for shift, name in ((evd.RAYLEIGH, 'Rayleigh'), (evd.WILKINSON, 'Wilkinson')):
            worst = np.zeros(4)
            iterations = []
            for index, (kind, c) in enumerate(matrices):
                result, *errors = evd_errors(c, shift)
                worst = np.maximum(worst, errors)
                iterations.append(result.iterations)
                where = f"N={n} {name} {kind} #{index}"
                if result.flags:
                    failures.append(f"{where}: flags 0x{result.flags:02x}")
                if max(errors[:2]) > EVD_BOUND or errors[2] > EIGEN_BOUND or errors[3] > 1.0:
                    failures.append(f"{where}: reconstruction {errors[0]:.3g}, unitarity "
                                    f"{errors[1]:.3g}, eigenvalues {errors[2]:.3g}, "
                                    f"eigenvector angle {errors[3]:.3g} of its bound")
            print(f"  {n:2d} {name:>9s} {worst[0]:10.3e} {worst[1]:10.3e} {worst[2]:10.3e} "
                  f"{worst[3]:7.3f} {min(iterations):4d} to {max(iterations):2d}")
    for message in failures[:20]:
        print(f"FAIL EVD {message}")
    return not failures


def main():
    rng = random.Random(SEED)
    pe.STRICT = True
    tally = Tally()
    check_conversions(rng)
    check_zero_operands()
    check_circular(rng, tally)
    check_hyperbolic(rng, tally)
    check_pre(rng, tally)
    qrd_passed, _ = check_qrd(SEED)
    sqrd_passed = check_sqrd(SEED)
    evd_passed = check_evd(SEED)

    print(f"{'check':28s} {'samples':>8s} {'max error':>10s} {'bound':>7s}")
    for name in BOUNDS:
        print(f"{name:28s} {tally.count[name]:8d} {tally.worst[name]:10.3f} {BOUNDS[name]:7.2f}")
    for name, error, context in tally.failures:
        print(f"FAIL {name}: error {error:.3f} for {context}")
    if not qrd_passed:
        print(f"FAIL QRD error above {QRD_BOUND}")
    if not sqrd_passed:
        print("FAIL sorted QRD")
    if not evd_passed:
        print(f"FAIL EVD error above its bound ({EVD_BOUND} for the factors, {EIGEN_BOUND} for "
              f"the eigenvalues)")
    if tally.failures or not qrd_passed or not sqrd_passed or not evd_passed:
        print("selftest FAILED")
        return 1
    print("selftest passed")
    return 0


if __name__ == '__main__':
    sys.exit(main())

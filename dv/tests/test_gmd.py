"""GMD tests at the top level"""

import collections
import math
import os
import sys
from dataclasses import dataclass, field

import cocotb
import pytest
import numpy as np
from cocotb.triggers import RisingEdge
from scipy.linalg import svdvals

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from mdp import (ACCURACY_BOUND, HALF_BOUND, LONG, NUM_RINGS, STATUS, STATUS_ABORTING,  # noqa: E402
                 STATUS_BUSY, TOL, Bench, BenchError, accuracy_matrices, conditioned, gaussian,
                 gmd_errors, job, rank_deficient, scaled, sqrd)
from um_model import fp, gmd  # noqa: E402
import decomp_bench  # noqa: E402
from decomp_bench import (FORMATS_IN, FORMATS_OUT, ORDERS, STORE_FLAGS, ZERO_LINE,  # noqa: E402
                          mode_overlaps, power_text, run_cases, start_rings, status_miss)

POWER_ORDERS = (2, 4, 8)
# Orders that run every pair of input and output format in CI
FULL_ORDERS = (5, 8)
# Orders whose mean tree ends in SCALE
SCALE_ORDERS = (3, 5, 6, 7)
# Seed of the GMD study, whose order sets the odd-order accuracy test draws again
STUDY_SEED = 20261220
COND_LIMIT = 1000.0
DIAGONAL_BOUND = 2.0 ** -11
# Diagonal elements that rank deficiency makes zero, relative to the input norm
RANK_BOUND = 2.0 ** -12
MEMORY_LATENCY = 100
RATE_BATCH = 64
# Batches of the rate tests, the eight of seeds 1 to 120 that need the most rounds in the model,
# ties to the lower seed
RATE_SEEDS = (93, 30, 57, 79, 14, 25, 27, 34)
RATE_SEED_RANGE = range(1, 121)
# Submission and completion rings of the rate tests
RATE_RING_LOG2 = 10
# Heaviest-draw batch: entries with a standard deviation of 0.25 per part, the one batch of
# HEAVY_SEED_RANGE whose jobs need the most rounds in the model, and that round count
HEAVY_DEVIATION = 0.25
HEAVY_SEED_RANGE = range(7001, 7121)
HEAVY_SEED = 7095
HEAVY_ROUNDS = 236
TARGET_GMD8_CYCLES = 250
SLOT_BATCH = 546
TARGET_SLOT_CYCLES = 136_500
# Correlated batches: H = L G L^H, with G of deviation HEAVY_DEVIATION per part and L the
# Cholesky factor of rho^|i - j|. The seeds of each rho are the first four of a range of
# their own, taken in order rather than by their rounds.
CORRELATED_SEEDS = {0.7: (7201, 7202, 7203, 7204), 0.9: (7301, 7302, 7303, 7304)}
# Slot of correlated jobs, half on each of rings 0 and 1
SLOT_RHO = 0.9
SLOT_CORRELATED_SEED = 7401
SLOT_RINGS = (0, 1)
# Read latency that keeps a re-read outstanding while the test aborts its ring
REREAD_LATENCY = 3_000
# More failing re-reads than order-8 contexts, so that a leak of each would stall the block
REREAD_VICTIMS = 20
FALLBACK = 1 << job.FLAG_RANK_FALLBACK
ROUND_CAP = 1 << job.FLAG_ROUND_CAP
# Diagonal outliers at the element that a round of one parity leaves alone
LONE_SEED = 6101
LONE_OUTLIERS = (64.0, 1.0 / 64.0)
# Rounds that the spread inputs must need, drawn at condition 1,000
SPREAD_ROUNDS = {3: 3, 5: 4, 6: 5, 7: 5}
SPREAD_FORMATS = ((job.IN_B32, job.OUT_B32), (job.IN_B32, job.OUT_B32),
                  (job.IN_FIXED, job.OUT_B16), (job.IN_B16, job.OUT_B32))
# Condition at which each order reaches the round cap in a few draws
CAP_CONDITION = {2: 2.0 ** 14, 3: 2.0 ** 15, 4: 2.0 ** 15, 5: 2.0 ** 16, 7: 2.0 ** 16}
# The round-cap inputs are nearly singular (S - M of the rank test -13 to -15), so they run with
# a rank shift that keeps them at least 3 steps clear of the fallback
CAP_RANK_SHIFT = 18
# Exactly singular inputs and their full-rank counterparts at condition 1,000
SINGULAR_SEED = 8600
SINGULAR_SCALE = 0.2 * math.sqrt(2)
# Standard deviation of the integer factors of the singular products
SINGULAR_INTEGER = 8
SINGULAR_POOL = 200 if LONG else 40
SINGULAR_KEEP = {"row copy": 4 if LONG else 2, "column copy": 2 if LONG else 1,
                 "product": 2 if LONG else 1}
SINGULAR_RANDOM = 4 if LONG else 0
# Singular draws whose b_min / b_max in the model exceeds 2^-13, found by searching 1,500 draws
# of each kind at orders 2 to 5 and 500 at orders 6 to 8 from the seeds 9000 + 10 N + kind
SINGULAR_KINDS = ("row copy", "column copy", "product")
SINGULAR_HARDEST = ((3, "product", 137), (4, "column copy", 1193), (4, "product", 979),
                    (5, "row copy", 885), (6, "row copy", 275), (7, "column copy", 44),
                    (7, "column copy", 65), (7, "column copy", 204), (7, "column copy", 298),
                    (7, "column copy", 376), (7, "column copy", 424), (7, "column copy", 478),
                    (8, "row copy", 39), (8, "row copy", 157), (8, "row copy", 377),
                    (8, "column copy", 350), (8, "column copy", 468), (8, "product", 265))
FULL_RANK_POOL = 100 if LONG else 20
FULL_RANK_KEEP = 4 if LONG else 2
# Orders that no accuracy test draws Gaussian inputs for
FULL_RANK_GAUSSIAN = {2: 12 if LONG else 4, 4: 12 if LONG else 4}


@dataclass
class Case:
    ring: int
    matrix: np.ndarray
    in_fmt: int = job.IN_B32
    out_fmt: int = job.OUT_B32
    mode: int = job.MODE_GMD
    kind: str = "gaussian"
    detail: dict = field(default_factory=dict)


def odd_accuracy_matrices(n, count):
    """Gaussian matrices of condition at most 1,000, drawn as the GMD study draws its order sets."""
    rng = np.random.default_rng(STUDY_SEED + 10 + n)
    matrices = []
    while len(matrices) < count:
        matrix = gaussian(rng, n)
        if np.linalg.cond(matrix) <= COND_LIMIT:
            matrices.append(matrix)
    return matrices


def spread_matrix(rng, n):
    """U diag(s) V^H with s from 1 to 1/1,000 and the inner values log-uniform."""
    left, _ = np.linalg.qr(gaussian(rng, n))
    right, _ = np.linalg.qr(gaussian(rng, n))
    inner = np.sort(10.0 ** rng.uniform(-math.log10(COND_LIMIT), 0, n - 2))[::-1]
    singular = np.concatenate([[1.0], inner, [1.0 / COND_LIMIT]])
    return (left * singular) @ right.conj().T


def lone_matrices(n):
    """Diagonal inputs with one outlier at the first or the last element, random phases."""
    rng = np.random.default_rng(LONE_SEED + n)
    cases = []
    for position in (0, n - 1):
        for outlier in LONE_OUTLIERS:
            diagonal = np.ones(n)
            diagonal[position] = outlier
            phases = np.exp(2j * math.pi * rng.uniform(size=n))
            cases.append((position, outlier, np.diag(diagonal * phases)))
    return cases


def model_job(case, rank_shift=job.RANK_SHIFT_RESET):
    desc, data = job.make_job(case.matrix, case.in_fmt, case.out_fmt, 0x1000, 0x10000, 1,
                              case.mode)
    return job.run_job(desc, lambda addr, length: data[addr - 0x1000:addr - 0x1000 + length],
                       0, 1 << 20, rank_shift=rank_shift)


def model_gmd(matrix, in_fmt=job.IN_B32, rank_shift=job.RANK_SHIFT_RESET):
    """Flags and rounds of GMD in the model, for every order whatever the build supports."""
    desc, data = job.make_job(matrix, in_fmt, job.OUT_B32, mode=job.MODE_GMD)
    loaded = job.load(desc, data)
    result = gmd.run(loaded.words, matrix.shape[0], rank_shift)
    return loaded.flags | result.flags, result.rounds


def draw_until(rng, make, accept, tries, what, in_fmt=job.IN_B32,
               rank_shift=job.RANK_SHIFT_RESET):
    """Draw matrices until the model accepts the flags and rounds, so that a plan keeps its case."""
    for _ in range(tries):
        matrix = make(rng)
        if accept(*model_gmd(matrix, in_fmt, rank_shift)):
            return matrix
    raise BenchError(f"plan: no {what} in {tries} draws")


def case_adder(cases):
    """add(ring, kind, matrix, in_fmt, out_fmt, **detail), which appends a case."""
    def add(ring, kind, matrix, in_fmt=job.IN_B32, out_fmt=job.OUT_B32, **detail):
        cases.append(Case(ring, matrix, in_fmt, out_fmt, kind=kind, detail=detail))
    return add


def add_zero_matrices(add, n, out_fmt):
    """The zero matrix in every input format on ring 1."""
    for in_fmt in FORMATS_IN:
        add(1, "zero matrix", np.zeros((n, n), complex), in_fmt, out_fmt)


def add_equal(add, rng, n):
    """Equal singular values, which need no round, in binary32 and fixed point on ring 0."""
    for in_fmt in (job.IN_B32, job.IN_FIXED):
        unitary, _ = np.linalg.qr(gaussian(rng, n))
        add(0, "equal", 0.75 * unitary, in_fmt)


def zero_line(rng, n, axis):
    """Gaussian matrix with one zero row (axis 0) or column (axis 1)."""
    matrix = gaussian(rng, n)
    if axis == 0:
        matrix[int(rng.integers(n)), :] = 0
    else:
        matrix[:, int(rng.integers(n))] = 0
    return matrix


def has_flags(wanted):
    return lambda flags, rounds: flags & wanted == wanted


def expected_status(case):
    if case.mode == job.MODE_GMD and case.matrix.shape[0] not in job.SUPPORTED_GMD_ORDERS:
        return job.ST_UNSUPPORTED
    return job.ST_OK


# Plans

def plan_orders():
    rng = np.random.default_rng(81)
    cases = []
    for n in ORDERS:
        for position, in_fmt in enumerate(FORMATS_IN):
            # Alternate the output format in CI, except on the orders that run every pair
            if LONG or n in FULL_ORDERS:
                outputs = FORMATS_OUT * (2 if LONG else 1)
            else:
                outputs = (FORMATS_OUT[(n + position) % 2],)
            for out_fmt in outputs:
                cases.append(Case(len(cases) % NUM_RINGS, scaled(rng, n, in_fmt), in_fmt,
                                  out_fmt))
    return cases


def plan_special():
    rng = np.random.default_rng(82)
    cases = []
    add = case_adder(cases)

    for n in POWER_ORDERS:
        add_equal(add, rng, n)
        add_zero_matrices(add, n, FORMATS_OUT[n % 3 % 2])

        # Zero row and zero column
        matrix = zero_line(rng, n, 0)
        add(0, "zero row", matrix)
        add(1, "zero row", matrix, job.IN_FIXED, job.OUT_B16)
        add(1, "zero column", zero_line(rng, n, 1))

        # Rank N - 1 and N - 2 in binary32, where the rank survives the conversion
        for rank in (n - 1, n - 2):
            if rank >= 1:
                add(0, "rank", rank_deficient(rng, n, rank), rank=rank)
                add(1, "rank", rank_deficient(rng, n, rank), job.IN_B32, job.OUT_B16, rank=rank)
    return cases


def plan_odd():
    rng = np.random.default_rng(84)
    cases = []

    def add(matrix, kind, in_fmt=job.IN_B32, out_fmt=job.OUT_B32, **detail):
        cases.append(Case(len(cases) % NUM_RINGS, matrix, in_fmt, out_fmt, kind=kind,
                          detail=detail))

    for n in SCALE_ORDERS:
        # Put the outlier where odd or even rounds leave it alone
        for position, outlier, matrix in lone_matrices(n):
            add(matrix, "lone", rounds=2, diagonal=True, position=position, outlier=outlier)

        # Spread the singular values until the model needs several rounds
        for in_fmt, out_fmt in SPREAD_FORMATS:
            least = SPREAD_ROUNDS[n]
            matrix = draw_until(rng, lambda g: spread_matrix(g, n),
                                lambda flags, rounds: not flags and rounds >= least, 80,
                                f"order-{n} input that needs {least} rounds", in_fmt)
            add(matrix, "spread", in_fmt, out_fmt, rounds=least, diagonal=True)
    return cases


def plan_odd_special():
    rng = np.random.default_rng(85)
    cases = []
    add = case_adder(cases)

    for n in SCALE_ORDERS:
        add_equal(add, rng, n)

        # The zero matrix in every format, a zero row and a zero column
        add_zero_matrices(add, n, FORMATS_OUT[n % 2])
        add(2, "zero row", zero_line(rng, n, 0), job.IN_FIXED, job.OUT_B16)
        add(3, "zero column", zero_line(rng, n, 1))

        # Rank N - 1 and, at orders 5 and 7, N - 2
        for rank in (n - 1, n - 2) if n in (5, 7) else (n - 1,):
            add(2, "rank", rank_deficient(rng, n, rank), rank=rank)
            add(3, "rank", rank_deficient(rng, n, rank), job.IN_B32, job.OUT_B16, rank=rank)
    return cases


def plan_round_cap():
    rng = np.random.default_rng(86)
    cases = []
    add = case_adder(cases)

    # Reach the round cap from near-singular matrices
    for n in sorted(CAP_CONDITION):
        matrix = draw_until(rng, lambda g: conditioned(g, n, CAP_CONDITION[n]),
                            has_flags(ROUND_CAP), 80, f"round cap of order {n}",
                            rank_shift=CAP_RANK_SHIFT)
        add(n % NUM_RINGS, "round cap", matrix)

    # Converge in the last round before the cap, which must not set the flag
    matrix = draw_until(rng, lambda g: conditioned(g, 3, CAP_CONDITION[3]),
                        lambda flags, rounds: not flags and rounds == 6, 400,
                        "order-3 input that converges in round 6", rank_shift=CAP_RANK_SHIFT)
    add(1, "last round", matrix)
    return cases


def plan_odd_accuracy(count):
    cases = []
    for n in SCALE_ORDERS:
        for matrix in odd_accuracy_matrices(n, count):
            cases.append(Case(len(cases) % NUM_RINGS, matrix))
    return cases


def plan_mixed():
    rng = np.random.default_rng(83)
    count = 48 if LONG else 14
    cases = []
    modes = (job.MODE_QRD, job.MODE_SQRD, job.MODE_GMD)
    for r in range(NUM_RINGS):
        # Put long GMD jobs of each odd order ahead of short jobs so that they are overtaken
        for n in np.roll(SCALE_ORDERS, r):
            cases.append(Case(r, scaled(rng, int(n), job.IN_B32)))
            cases.append(Case(r, scaled(rng, 2, job.IN_B16), job.IN_B16, job.OUT_B16,
                              modes[r % 2]))

        for index in range(count):
            mode = modes[(index + r) % 3] if r < 2 else modes[int(rng.integers(3))]
            n = int(rng.integers(2, 9))
            in_fmt = FORMATS_IN[int(rng.integers(3))]
            cases.append(Case(r, scaled(rng, n, in_fmt), in_fmt,
                              FORMATS_OUT[int(rng.integers(2))], mode))
    return cases


def rank_ratio(matrix):
    """log2 of b_min / b_max on the diagonal of the model's B, as a plain rank threshold sees it."""
    desc, data = job.make_job(matrix, job.IN_B32, job.OUT_B32, mode=job.MODE_GMD)
    n = matrix.shape[0]
    context = gmd._Context(job.load(desc, data).words, n)
    context.bidiagonalize()
    values = []
    for k in range(n):
        _, exponent, fraction = fp.unpack(context.value[k][k][0])
        values.append(math.ldexp(1 + fraction / fp.HIDDEN, exponent) if exponent else 0.0)
    return math.log2(min(values) / max(values)) if min(values) else -math.inf


def integer_product(rng, n):
    """Product of N x (N - 1) and (N - 1) x N small Gaussian integers, without a zero element.

    Every element is an integer that binary32 holds exactly, so the rank stays N - 1."""
    while True:
        parts = [np.rint(SINGULAR_INTEGER * (rng.standard_normal(shape)
                                            + 1j * rng.standard_normal(shape)))
                 for shape in ((n, n - 1), (n - 1, n))]
        matrix = parts[0] @ parts[1]
        if np.all(matrix != 0):
            return matrix


def singular_matrix(rng, n, construction):
    """A matrix of rank N - 1 in binary32 without a zero element."""
    if construction == "product":
        return integer_product(rng, n)
    matrix = gaussian(rng, n, SINGULAR_SCALE)
    if construction == "row copy":
        matrix[n - 1, :] = matrix[0, :]
    else:
        source, target = rng.choice(n, 2, replace=False)
        matrix[:, target] = matrix[:, source]
    return matrix


def kept_draws(rng, make, count, keep, hardest_first):
    """Draw count matrices and keep those whose rank ratio is nearest the threshold."""
    draws = [(rank_ratio(matrix), index, matrix)
             for index, matrix in ((index, make(rng)) for index in range(count))]
    draws.sort(key=lambda draw: draw[0], reverse=hardest_first)
    return draws[:keep]


def plan_singular():
    """Exactly singular inputs of every order, and inputs of condition 1,000 that must not
    fall back, each pool searched for the draws nearest a plain threshold on b_min / b_max."""
    cases = []

    def add(kind, n, ratio, index, matrix, **detail):
        cases.append(Case(len(cases) % NUM_RINGS, matrix, kind=kind,
                          detail=dict(detail, ratio=ratio, draw=index)))

    for n in ORDERS:
        for number, (construction, keep) in enumerate(SINGULAR_KEEP.items()):
            rng = np.random.default_rng(SINGULAR_SEED + 10 * n + number)
            make = lambda g, c=construction: singular_matrix(g, n, c)  # noqa: E731
            for ratio, index, matrix in kept_draws(rng, make, SINGULAR_POOL, keep, True):
                add("rank", n, ratio, index, matrix, rank=n - 1, construction=construction)
            for index in range(SINGULAR_RANDOM):
                matrix = make(rng)
                add("rank", n, rank_ratio(matrix), SINGULAR_POOL + index, matrix, rank=n - 1,
                    construction=construction)

        # Condition 1,000, where the ratio is the lowest that must still pass
        rng = np.random.default_rng(SINGULAR_SEED + 10 * n + 5)
        make = lambda g: conditioned(g, n, COND_LIMIT)  # noqa: E731
        for ratio, index, matrix in kept_draws(rng, make, FULL_RANK_POOL, FULL_RANK_KEEP, False):
            add("full rank", n, ratio, index, matrix, construction="condition 1,000")
        for index in range(FULL_RANK_GAUSSIAN.get(n, 0)):
            matrix = gaussian(rng, n)
            while np.linalg.cond(matrix) > COND_LIMIT:
                matrix = gaussian(rng, n)
            add("full rank", n, rank_ratio(matrix), index, matrix,
                construction="Gaussian, condition at most 1,000")
    return cases


def hardest_seed(n, construction):
    return 9000 + 10 * n + SINGULAR_KINDS.index(construction)


def plan_singular_hardest():
    """The singular draws of SINGULAR_HARDEST, replayed from their seeds."""
    cases = []
    for n, construction, draw in SINGULAR_HARDEST:
        rng = np.random.default_rng(hardest_seed(n, construction))
        for _ in range(draw + 1):
            matrix = singular_matrix(rng, n, construction)
        cases.append(Case(len(cases) % NUM_RINGS, matrix, kind="rank",
                          detail=dict(rank=n - 1, construction=construction, draw=draw,
                                      ratio=rank_ratio(matrix))))
    return cases


def singular_misses(items, log):
    """Log every singular input and full-rank input with its flags, and return the misses."""
    misses = []
    for where, case, outcome in items:
        n = case.matrix.shape[0]
        flags = outcome.flags & ~STORE_FLAGS
        wanted = FALLBACK if case.kind == "rank" else 0
        text = (f"{where}: {case.detail['construction']}, draw {case.detail['draw']}, "
                f"b_min / b_max 2^{case.detail['ratio']:.2f} in the model, "
                f"{job.STATUS_NAMES.get(outcome.status)} flags 0x{flags:02x} "
                f"{outcome.record.iterations} rounds")
        if outcome.status == job.ST_OK and flags == wanted:
            log(text)
            continue
        if outcome.status == job.ST_OK and case.out_fmt == job.OUT_B32:
            value = job.decode_region(outcome.region, job.MODE_GMD, n, case.out_fmt)[0]
            diagonal = np.abs(np.diag(value))
            text += (f", diagonal of R from {diagonal.min():.3g} to {diagonal.max():.3g}, "
                     f"singular values of H down to "
                     f"{svdvals(job.words_to_numpy(outcome.words, outcome.scale)).min():.3g}")
        log(f"miss: {text}, expected ST_OK with flags 0x{wanted:02x}")
        misses.append(where)
    return misses


def plan_batch(batch, seed):
    rng = np.random.default_rng(seed)
    return [Case(0, gaussian(rng, 8)) for _ in range(batch)]


def plan_heavy_batch(seed):
    rng = np.random.default_rng(seed)
    return [Case(0, HEAVY_DEVIATION * (rng.standard_normal((8, 8)) +
                                       1j * rng.standard_normal((8, 8))))
            for _ in range(RATE_BATCH)]


def exponential_factor(rho, n=8):
    """Lower Cholesky factor of the exponential correlation matrix rho^|i - j|."""
    index = np.arange(n)
    return np.linalg.cholesky(rho ** np.abs(index[:, None] - index[None, :]))


def correlated_matrix(rng, factor):
    """L G L^H, drawn again while its condition number is above 1,000."""
    n = factor.shape[0]
    while True:
        inner = HEAVY_DEVIATION * (rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n)))
        matrix = factor @ inner @ factor.conj().T
        if np.linalg.cond(matrix) <= COND_LIMIT:
            return matrix


def plan_correlated(rho, seed, count=RATE_BATCH, rings=(0,)):
    """Correlated 8x8 jobs, the first count / len(rings) on the first ring and so on."""
    rng = np.random.default_rng(seed)
    factor = exponential_factor(rho)
    share = count // len(rings)
    return [Case(rings[index // share], correlated_matrix(rng, factor), kind="correlated",
                 detail=dict(rho=rho))
            for index in range(count)]


def plan_accuracy(count):
    return [Case(index % 2, matrix) for index, matrix in enumerate(accuracy_matrices(count))]


# Checks on outcomes, from the bench or from the model alone

def check_status(where, case, outcome):
    wanted = expected_status(case)
    if outcome.status != wanted:
        raise BenchError(f"{where}: {job.STATUS_NAMES.get(outcome.status)}, expected "
                         f"{job.STATUS_NAMES[wanted]}")


def check_gmd(where, case, outcome):
    """Factors, flags, perm and iterations of one GMD job that ended ST_OK."""
    n = case.matrix.shape[0]
    record = outcome.record
    flags = outcome.flags & ~STORE_FLAGS
    errors = gmd_errors(outcome)
    bound = ACCURACY_BOUND if case.out_fmt == job.OUT_B32 else HALF_BOUND
    if not errors.triangular:
        raise BenchError(f"{where}: R is not upper triangular with a real non-negative diagonal")
    if not outcome.flags & STORE_FLAGS and max(errors.recon, errors.left, errors.right) > bound:
        raise BenchError(f"{where}: H = Q R P^H to {errors.recon:.3g}, unitarity of Q "
                         f"{errors.left:.3g} and of P {errors.right:.3g}, bound {bound:.3g}")

    if flags & FALLBACK:
        column_map = sqrd.decode_perm(record.perm, n)
        if sorted(column_map) != list(range(n)) or record.perm >> (3 * n) or record.iterations:
            raise BenchError(f"{where}: fallback with perm 0x{record.perm:06x} and "
                             f"{record.iterations} iterations")
        _, _, right = job.decode_region(outcome.region, job.MODE_GMD, n, case.out_fmt)
        wanted = np.zeros((n, n))
        wanted[column_map, range(n)] = 1
        if np.any(right != wanted):
            raise BenchError(f"{where}: P is not the permutation of perm {column_map}")
    else:
        if record.perm or not 0 <= record.iterations <= 2 * n:
            raise BenchError(f"{where}: perm 0x{record.perm:06x}, {record.iterations} rounds")

        # A job may converge in round 2N, so only the flag implies the count
        if flags & ROUND_CAP and record.iterations != 2 * n:
            raise BenchError(f"{where}: {record.iterations} rounds with flags 0x{flags:02x}")

    # Check what each kind of input must give
    kind = case.kind
    if kind == "equal" and (flags or record.iterations):
        raise BenchError(f"{where}: equal singular values gave flags 0x{flags:02x} and "
                         f"{record.iterations} rounds")
    if kind.startswith("zero") and flags != ZERO_LINE | FALLBACK:
        raise BenchError(f"{where}: flags 0x{flags:02x}, expected zero line and fallback")
    if kind == "zero matrix":
        value, left, right = job.decode_region(outcome.region, job.MODE_GMD, n, case.out_fmt)
        if np.any(value != 0) or np.any(right != np.eye(n)):
            raise BenchError(f"{where}: zero matrix with a nonzero R or P other than I")
    if kind == "rank":
        if flags != FALLBACK:
            raise BenchError(f"{where}: rank {case.detail['rank']} gave flags 0x{flags:02x}")
        if case.out_fmt == job.OUT_B32:
            value = job.decode_region(outcome.region, job.MODE_GMD, n, case.out_fmt)[0]
            norm = np.linalg.norm(job.words_to_numpy(outcome.words, outcome.scale))
            # Least norm comes first, so a column that its twin leaves at zero is taken next
            # and its zero can stand anywhere on the diagonal
            tail = np.sort(np.abs(np.diag(value)))[:n - case.detail["rank"]] / norm
            if np.any(tail > RANK_BOUND):
                raise BenchError(f"{where}: smallest diagonal elements {tail} of the input norm")
    if kind == "round cap" and (flags != ROUND_CAP or record.iterations != 2 * n):
        raise BenchError(f"{where}: flags 0x{flags:02x} and {record.iterations} rounds, "
                         f"expected the cap of {2 * n}")
    if kind in ("gaussian", "correlated", "lone", "spread", "last round", "full rank") and \
            flags:
        raise BenchError(f"{where}: {kind} input gave flags 0x{flags:02x}")
    if kind == "last round" and record.iterations != 2 * n:
        raise BenchError(f"{where}: {record.iterations} rounds, expected {2 * n} without the cap")
    least = case.detail.get("rounds", 0)
    if record.iterations < least:
        raise BenchError(f"{where}: {record.iterations} rounds, the plan needs at least {least}")

    # Check the diagonal against SciPy where the output format can hold the bound
    if case.detail.get("diagonal") and case.out_fmt == job.OUT_B32 and \
            not outcome.flags & STORE_FLAGS:
        diagonal = diagonal_error(outcome, errors)
        if diagonal > DIAGONAL_BOUND:
            raise BenchError(f"{where}: diagonal of R 2^{math.log2(diagonal):.2f} from the "
                             f"geometric mean after {record.iterations} rounds")
    return errors


def check_all(items, log):
    """Status of every job and the GMD rules of every GMD job that ended ST_OK."""
    return decomp_bench.check_items(items, log, check_status, job.MODE_GMD, check_gmd)


def require_gmd_ran(items):
    """Every GMD job of the plan must run, whatever order the build supports."""
    refused = collections.Counter(case.matrix.shape[0] for _, case, outcome in items
                                  if case.mode == job.MODE_GMD and
                                  outcome.status == job.ST_UNSUPPORTED)
    if refused:
        raise BenchError("GMD must run every order from 2 to 8, but ended ST_UNSUPPORTED at "
                         + ", ".join(f"order {n} ({count} jobs)"
                                     for n, count in sorted(refused.items())))


def diagonal_error(outcome, errors):
    """Largest relative distance of R's diagonal from the geometric mean of the singular values."""
    singular = svdvals(job.words_to_numpy(outcome.words, outcome.scale))
    mean = math.exp(np.mean(np.log(singular)))
    return float(np.max(np.abs(errors.diagonal - mean)) / mean)


def accuracy_misses(items, log):
    """Print every matrix that misses a bound and return the number of misses."""
    misses = 0
    worst = [0.0, 0.0, 0.0]
    for where, case, outcome in items:
        if status_miss(where, outcome, log):
            misses += 1
            continue
        errors = gmd_errors(outcome)
        diagonal = diagonal_error(outcome, errors)
        unitarity = max(errors.left, errors.right)
        worst = [max(worst[0], errors.recon), max(worst[1], unitarity), max(worst[2], diagonal)]
        if errors.recon > ACCURACY_BOUND or unitarity > ACCURACY_BOUND or \
                diagonal > DIAGONAL_BOUND:
            misses += 1
            log(f"miss: {where} reconstruction 2^{math.log2(errors.recon):.2f} unitarity "
                f"2^{math.log2(unitarity):.2f} diagonal 2^{math.log2(diagonal):.2f} "
                f"({outcome.record.iterations} rounds)")
    count = len(items)
    log(f"accuracy: {count - misses} of {count} matrices within the bounds, worst "
        f"reconstruction {power_text(worst[0])}, unitarity {power_text(worst[1])}, diagonal "
        f"{power_text(worst[2])}")
    return misses


def odd_accuracy_check(items, log):
    """The bounds of the requirements applied to each order alone."""
    failures = []
    for n in SCALE_ORDERS:
        own = [item for item in items if item[1].matrix.shape[0] == n]
        log(f"order {n}:")
        misses = accuracy_misses(own, log)
        if misses > len(own) // 100:
            failures.append(f"{misses} of {len(own)} matrices of order {n}")
    if failures:
        raise BenchError("bounds missed by " + ", ".join(failures))


# Bench helpers

def submit(bench, cases, sq_log2=7, cq_log2=7):
    """Define the rings of the cases and queue every case."""
    bench.cases = {}
    bench.covered = {}
    decomp_bench.submit_cases(bench, cases, sq_log2, cq_log2)


def describe(r, k, case):
    return (f"ring {r} job {k} ({case.kind}, mode {case.mode}, N={case.matrix.shape[0]}, "
            f"in {case.in_fmt}, out {case.out_fmt})")


def cover_gmd(bench, case, outcome):
    """Plan cover points of a GMD job that ended ST_OK, counted once per record."""
    if case.mode != job.MODE_GMD or outcome.status != job.ST_OK or id(outcome) in bench.covered:
        return
    bench.covered[id(outcome)] = outcome
    n = case.matrix.shape[0]
    flags = outcome.flags & ~STORE_FLAGS
    iterations = outcome.record.iterations
    if flags & ZERO_LINE:
        bench.cover.hit("gmd_zero_line")
        return
    if flags & FALLBACK:
        bench.cover.hit(f"gmd_rank_fallback_n{n}")
        return
    bench.cover.hit(f"gmd_order_{n}")
    if flags & ROUND_CAP:
        bench.cover.hit(f"gmd_round_cap_n{n}")
    elif iterations == 2 * n:
        bench.cover.hit("gmd_last_round")
    if not iterations:
        bench.cover.hit("gmd_zero_iterations")
    if case.kind == "lone" and n % 2:
        bench.cover.hit("gmd_odd_lone_" + ("first" if case.detail["position"] == 0 else "last"))


def bench_items(bench, count=None):
    """(where, case, outcome) of every published job; count is the number expected."""
    return decomp_bench.bench_items(bench, describe, count,
                                    visit=lambda case, outcome: cover_gmd(bench, case, outcome))


def model_items(cases):
    """The same items from the model alone."""
    return decomp_bench.model_items(cases, describe, model_job)


def log_of(bench):
    return bench.log.info


# Orders and formats

@cocotb.test()
async def test_orders_and_formats(dut):
    cases = plan_orders()
    bench = await run_cases(dut, cases, submit, 40, 3_000_000, 2_500_000,
                            "%d GMD jobs over orders 2 to 8 (this build runs %s), 3 input and 2 "
                            "output formats", len(cases), sorted(job.SUPPORTED_GMD_ORDERS))
    items = bench_items(bench, len(cases))
    ran = collections.Counter(case.matrix.shape[0] for _, case, outcome in items
                              if outcome.status == job.ST_OK)
    bench.log.info("jobs that ran, by order: %s", dict(sorted(ran.items())))
    check_all(items, log_of(bench))
    require_gmd_ran(items)


# Equal singular values, zero inputs, rank deficiency and the round cap

@cocotb.test()
async def test_special_inputs(dut):
    cases = plan_special()
    bench = await run_cases(dut, cases, submit, 20, 3_000_000, 2_500_000,
                            "%d GMD jobs with equal singular values, zero lines, zero matrices "
                            "and rank deficiency", len(cases))
    kinds = check_all(bench_items(bench, len(cases)), log_of(bench))
    if not kinds["rank ST_OK"]:
        raise BenchError("the rank fallback was not reached")


@cocotb.test()
async def test_round_cap(dut):
    cases = plan_round_cap()
    bench = Bench(dut, read_latency=20, write_latency=20, watchdog=3_000_000)
    submit(bench, cases)
    for state in bench.rings.values():
        state.model.rank_shift = CAP_RANK_SHIFT
    await bench.start()

    # Raise the rank shift before the rings start
    value = job.HERM_SHIFT_RESET | job.DEFL_SHIFT_RESET << 8 | CAP_RANK_SHIFT << 16
    await bench.write(TOL, value)
    if await bench.read(TOL) != value:
        raise BenchError(f"TOL does not read 0x{value:08x} after the write")
    for r in sorted(bench.rings):
        await bench.setup_ring(r)
    bench.log.info("%d near-singular GMD jobs of orders %s with TOL.RANK_SHIFT = %d",
                   len(cases), sorted(CAP_CONDITION), CAP_RANK_SHIFT)
    await bench.drain(cycles=2_500_000)
    await bench.finish()
    items = bench_items(bench, len(cases))
    log_rounds(bench, items)
    kinds = check_all(items, log_of(bench))
    require_gmd_ran(items)
    for kind in ("round cap", "last round"):
        if not kinds[f"{kind} ST_OK"]:
            raise BenchError(f"no {kind} job ended ST_OK")


@cocotb.test()
async def test_singular_fallback(dut):
    cases = plan_singular()
    singular = sum(1 for case in cases if case.kind == "rank")
    await run_singular(dut, cases, f"{singular} exactly singular and {len(cases) - singular} of "
                       f"condition at most 1,000 over orders 2 to 8, binary32, TOL at reset")


async def run_singular(dut, cases, what):
    bench = await run_cases(dut, cases, submit, 40, 3_000_000, 2_500_000, "%d GMD jobs: %s",
                            len(cases), what)
    items = bench_items(bench, len(cases))
    misses = singular_misses(items, log_of(bench))
    for n in ORDERS:
        caught = sum(1 for _, case, outcome in items if case.kind == "rank" and
                     case.matrix.shape[0] == n and outcome.flags & FALLBACK)
        bench.cover.hit(f"gmd_exact_singular_n{n}", caught)
    if misses:
        raise BenchError(f"{len(misses)} of {len(cases)} jobs missed the rank rule, first: "
                         f"{misses[0]}")
    check_all(items, log_of(bench))


@cocotb.test()
async def test_singular_hardest(dut):
    await run_singular(dut, plan_singular_hardest(),
                       "exactly singular binary32 inputs with the largest b_min / b_max, found "
                       "by a search through the model, TOL at reset")


# Orders 3, 5, 6 and 7

def log_rounds(bench, items):
    """Rounds of each job by order and kind, from the records."""
    rounds = collections.defaultdict(list)
    for _, case, outcome in items:
        if outcome.status == job.ST_OK:
            rounds[(case.matrix.shape[0], case.kind)].append(outcome.record.iterations)
    for (n, kind), values in sorted(rounds.items()):
        bench.log.info("order %d %s: rounds %s", n, kind, values)


@cocotb.test()
async def test_odd_orders(dut):
    cases = plan_odd()
    bench = await run_cases(dut, cases, submit, 40, 3_000_000, 2_500_000,
                            "%d GMD jobs of orders %s: a diagonal outlier at the element that odd "
                            "or even rounds leave alone, and spread singular values that need "
                            "several rounds", len(cases), SCALE_ORDERS)
    items = bench_items(bench, len(cases))
    log_rounds(bench, items)
    check_all(items, log_of(bench))
    require_gmd_ran(items)


@cocotb.test()
async def test_odd_special(dut):
    cases = plan_odd_special()
    bench = await run_cases(dut, cases, submit, 20, 3_000_000, 2_500_000,
                            "%d GMD jobs of orders %s with equal singular values, zero inputs "
                            "and rank deficiency", len(cases), SCALE_ORDERS)
    items = bench_items(bench, len(cases))
    log_rounds(bench, items)
    kinds = check_all(items, log_of(bench))
    require_gmd_ran(items)
    for kind in ("equal", "zero matrix", "zero row", "zero column", "rank"):
        if not kinds[f"{kind} ST_OK"]:
            raise BenchError(f"no {kind} job ended ST_OK")


# GMD, QRD and sorted QRD together

def overtaken_gmd(bench):
    """GMD jobs of each order whose output a younger job of their ring wrote first."""
    first_write = {}
    for burst in bench.monitor.writes:
        if burst.id < 16:
            first_write.setdefault(burst.addr, burst.cycle)
    overtaken = collections.Counter()
    for r, state in bench.rings.items():
        written = {k: first_write.get(outcome.desc.out_addr)
                   for k, outcome in state.outcomes.items() if outcome.status == job.ST_OK}
        for k, cycle in written.items():
            case = bench.cases[(r, k)]
            if case.mode != job.MODE_GMD or cycle is None:
                continue
            if any(j > k and other is not None and other < cycle for j, other in written.items()):
                overtaken[case.matrix.shape[0]] += 1
    return overtaken


@cocotb.test()
async def test_mixed_modes(dut):
    cases = plan_mixed()
    bench = await run_cases(dut, cases, submit, 40, 4_000_000, 3_500_000,
                            "%d QRD, sorted QRD and GMD jobs of orders 2 to 8 mixed over %d rings",
                            len(cases), NUM_RINGS)
    items = bench_items(bench, len(cases))
    check_all(items, log_of(bench))
    require_gmd_ran(items)
    pairs = mode_overlaps(bench, job.MODE_GMD)
    passed = bench.cover.points["output_out_of_ring_order"]
    overtaken = overtaken_gmd(bench)
    bench.cover.hit("gmd_beside_other_modes", pairs)
    for n in SCALE_ORDERS:
        bench.cover.hit(f"gmd_overtaken_n{n}", overtaken[n])
    bench.log.info("%d pairs of a GMD job and another job in flight together, %d output "
                   "regions written ahead of an older job of their ring", pairs, passed)
    bench.log.info("GMD jobs overtaken by a younger job of their ring, by order: %s",
                   dict(sorted(overtaken.items())))
    if not pairs or not passed:
        raise BenchError("no GMD job overlapped another job, or every ring retired in order")
    missing = [n for n in SCALE_ORDERS if not overtaken[n]]
    if missing:
        raise BenchError(f"no GMD job of order {missing} was overtaken by a younger job")


# Accuracy

@cocotb.test()
async def test_accuracy_set(dut):
    count = 300 if LONG else 16
    bench = await run_cases(dut, plan_accuracy(count), submit, 40, 12_000_000, 10_000_000,
                            numeric=False, sq_log2=8, cq_log2=8)
    misses = accuracy_misses(bench_items(bench, count), log_of(bench))
    if misses > count // 100:
        raise BenchError(f"{misses} of {count} matrices miss the bounds")


@cocotb.test()
async def test_odd_accuracy(dut):
    count = 100 if LONG else 8
    cases = plan_odd_accuracy(count)
    bench = await run_cases(dut, cases, submit, 40, 12_000_000, 10_000_000,
                            "%d Gaussian matrices of condition at most 1,000 for each of the "
                            "orders %s", count, SCALE_ORDERS, numeric=False, sq_log2=8, cq_log2=8)
    items = bench_items(bench, len(cases))
    require_gmd_ran(items)
    odd_accuracy_check(items, log_of(bench))


# Rates at the specified memory latency

async def run_batch(dut, cases, watchdog, sq_log2=RATE_RING_LOG2):
    """8x8 GMD jobs on one ring behind one SQ_PROD write; returns the cycles per job."""
    bench = Bench(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY,
                  watchdog=watchdog)
    bench.mem.spread = 0
    submit(bench, cases, sq_log2=sq_log2, cq_log2=sq_log2)
    await start_rings(bench)
    per_matrix = await decomp_bench.batch_cycles(bench, 0, len(cases), watchdog, interval=500)
    await bench.finish()
    items = bench_items(bench, len(cases))
    check_all(items, log_of(bench))
    return bench, per_matrix, log_batch_rounds(bench, items)


def log_batch_rounds(bench, items):
    """Log the rounds per job from the records and return their sum."""
    rounds = collections.Counter(outcome.record.iterations for _, _, outcome in items)
    total = sum(value * count for value, count in rounds.items())
    bench.log.info("rounds per job: %s, %d in all", dict(sorted(rounds.items())), total)
    return total


def rate_check(bench, per_matrix, what):
    bench.log.info("8x8 GMD, binary32 Q, R and P, latency %d, %s: %.1f cycles per matrix from "
                   "the B of the SQ_PROD write to the B of the last record over %d jobs, "
                   "target %d", MEMORY_LATENCY, what, per_matrix, RATE_BATCH,
                   TARGET_GMD8_CYCLES)
    if per_matrix > TARGET_GMD8_CYCLES:
        raise BenchError(f"8x8 GMD rate of the {what}: {per_matrix:.1f} cycles per matrix, "
                         f"target {TARGET_GMD8_CYCLES}")


@cocotb.test()
async def test_gmd8_rate(dut):
    bench, per_matrix, _ = await run_batch(dut, plan_batch(RATE_BATCH, 91), 2_000_000)
    rate_check(bench, per_matrix, "batch of seed 91")


def model_rounds(cases):
    """Rounds of the jobs of a batch in the model's GMD alone."""
    return sum(model_gmd(case.matrix)[1] for case in cases)


def record_rounds(cases):
    """Rounds of the jobs of a batch from the iterations field of the model's records."""
    return sum(model_job(case).record.iterations for case in cases)


def heaviest_seeds(seeds, plan, count_rounds):
    """The seeds in order of falling round count, ties to the lower seed, with the counts."""
    rounds = {}
    for seed in seeds:
        rounds[seed] = count_rounds(plan(seed))
        print(f"seed {seed}: {rounds[seed]} rounds", flush=True)
    return sorted(rounds, key=lambda seed: (-rounds[seed], seed)), rounds


def heaviest_rate_seeds():
    """The seeds of RATE_SEED_RANGE in the order of the rate tests, with their round counts."""
    return heaviest_seeds(RATE_SEED_RANGE, lambda seed: plan_batch(RATE_BATCH, seed),
                          model_rounds)


async def rate_of_seed(dut, seed):
    """One fresh batch of the rate, which fails above the target."""
    rounds = model_rounds(plan_batch(RATE_BATCH, seed))
    bench, per_matrix, _ = await run_batch(dut, plan_batch(RATE_BATCH, seed), 2_000_000)
    rate_check(bench, per_matrix, f"batch of seed {seed} ({rounds} rounds in the model)")


@cocotb.test()
async def test_gmd8_rate_batch_1(dut):
    await rate_of_seed(dut, RATE_SEEDS[0])


@cocotb.test()
async def test_gmd8_rate_batch_2(dut):
    await rate_of_seed(dut, RATE_SEEDS[1])


@cocotb.test()
async def test_gmd8_rate_batch_3(dut):
    await rate_of_seed(dut, RATE_SEEDS[2])


@cocotb.test()
async def test_gmd8_rate_batch_4(dut):
    await rate_of_seed(dut, RATE_SEEDS[3])


@cocotb.test()
async def test_gmd8_rate_batch_5(dut):
    await rate_of_seed(dut, RATE_SEEDS[4])


@cocotb.test()
async def test_gmd8_rate_batch_6(dut):
    await rate_of_seed(dut, RATE_SEEDS[5])


@cocotb.test()
async def test_gmd8_rate_batch_7(dut):
    await rate_of_seed(dut, RATE_SEEDS[6])


@cocotb.test()
async def test_gmd8_rate_batch_8(dut):
    await rate_of_seed(dut, RATE_SEEDS[7])


@cocotb.test()
async def test_gmd8_rate_heaviest(dut):
    bench, per_matrix, rounds = await run_batch(dut, plan_heavy_batch(HEAVY_SEED), 2_000_000)

    # Check from the records that the draw is still the one chosen
    if rounds != HEAVY_ROUNDS:
        raise BenchError(f"the batch of seed {HEAVY_SEED} needed {rounds} rounds, not the "
                         f"{HEAVY_ROUNDS} of its choice")
    rate_check(bench, per_matrix, f"heaviest batch, seed {HEAVY_SEED} ({rounds} rounds)")


@cocotb.test()
async def test_gmd8_slot(dut):
    # Skip from inside, because a test that the runner names alone would run despite a skip mark
    if not LONG:
        pytest.skip("the 546-job slot runs only with UM_LONG=1")
    bench, per_matrix, _ = await run_batch(dut, plan_batch(SLOT_BATCH, 92), 4_000_000)
    cycles = round(per_matrix * SLOT_BATCH)
    bench.log.info("8x8 GMD slot of %d jobs, latency %d: %d cycles from the doorbell to the "
                   "last record, target %d", SLOT_BATCH, MEMORY_LATENCY, cycles,
                   TARGET_SLOT_CYCLES)
    if cycles > TARGET_SLOT_CYCLES:
        raise BenchError(f"slot of {SLOT_BATCH} 8x8 GMD jobs took {cycles} cycles, target "
                         f"{TARGET_SLOT_CYCLES}")


# Rates on correlated channels

async def correlated_rate(dut, rho, number):
    """The batch of the number-th seed of rho, which fails above the target."""
    seed = CORRELATED_SEEDS[rho][number - 1]
    bench, per_matrix, rounds = await run_batch(dut, plan_correlated(rho, seed), 2_000_000)
    rate_check(bench, per_matrix, f"correlated batch, rho {rho}, seed {seed} ({rounds} rounds)")


@cocotb.test()
async def test_gmd8_rate_rho7_1(dut):
    await correlated_rate(dut, 0.7, 1)


@cocotb.test()
async def test_gmd8_rate_rho7_2(dut):
    await correlated_rate(dut, 0.7, 2)


@cocotb.test()
async def test_gmd8_rate_rho7_3(dut):
    await correlated_rate(dut, 0.7, 3)


@cocotb.test()
async def test_gmd8_rate_rho7_4(dut):
    await correlated_rate(dut, 0.7, 4)


@cocotb.test()
async def test_gmd8_rate_rho9_1(dut):
    await correlated_rate(dut, 0.9, 1)


@cocotb.test()
async def test_gmd8_rate_rho9_2(dut):
    await correlated_rate(dut, 0.9, 2)


@cocotb.test()
async def test_gmd8_rate_rho9_3(dut):
    await correlated_rate(dut, 0.9, 3)


@cocotb.test()
async def test_gmd8_rate_rho9_4(dut):
    await correlated_rate(dut, 0.9, 4)


async def ring_doorbells(bench, rings):
    """Write SQ_PROD of every ring at once and return the B handshakes of the writes."""
    before = len(bench.monitor.axil["b"])
    pushes = [cocotb.start_soon(bench.push(r)) for r in rings]
    for r, push in zip(rings, pushes):
        state = bench.rings[r]
        given = await push
        if given != state.submitted or state.written != state.submitted:
            raise BenchError(f"ring {r}: SQ_PROD written with {given} of {state.submitted} jobs")

    # Take the handshakes from the monitor, which may sample the last B after its write returns
    await bench.wait_until(lambda: len(bench.monitor.axil["b"]) >= before + len(rings), 10,
                           "B of every SQ_PROD write")
    doorbells = bench.monitor.axil["b"][before:]
    if len(doorbells) != len(rings):
        raise BenchError(f"{len(doorbells)} register writes answered for {len(rings)} doorbells")
    return doorbells


async def slot_cycles(bench, rings, cycles):
    """Cycles from the B of the first SQ_PROD write to the B of the last record burst."""
    doorbells = await ring_doorbells(bench, rings)
    bench.log.info("SQ_PROD written on rings %s with %s jobs, B in cycles %s", list(rings),
                   [bench.rings[r].submitted for r in rings], doorbells)
    await bench.drain(rings=list(rings), cycles=cycles, interval=500)
    decomp_bench.check_read_latency(bench)
    ends = {r: decomp_bench.batch_end(bench.rings[r], bench.rings[r].submitted) for r in rings}
    bench.log.info("last record burst of each ring, B in cycle: %s", ends)
    return max(ends.values()) - doorbells[0]


@cocotb.test()
async def test_gmd8_slot_correlated(dut):
    # Skip from inside, because a test that the runner names alone would run despite a skip mark
    if not LONG:
        pytest.skip("the 546-job slot runs only with UM_LONG=1")
    cases = plan_correlated(SLOT_RHO, SLOT_CORRELATED_SEED, SLOT_BATCH, SLOT_RINGS)
    bench = Bench(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY,
                  watchdog=4_000_000)
    bench.mem.spread = 0
    submit(bench, cases, sq_log2=RATE_RING_LOG2, cq_log2=RATE_RING_LOG2)
    await start_rings(bench)
    cycles = await slot_cycles(bench, SLOT_RINGS, 4_000_000)
    await bench.finish()
    items = bench_items(bench, len(cases))
    check_all(items, log_of(bench))
    log_batch_rounds(bench, items)

    bench.log.info("8x8 GMD slot of %d correlated jobs (rho %s, seed %d) on rings %s, latency %d: "
                   "%d cycles from the first doorbell to the last record, target %d",
                   SLOT_BATCH, SLOT_RHO, SLOT_CORRELATED_SEED, list(SLOT_RINGS), MEMORY_LATENCY,
                   cycles, TARGET_SLOT_CYCLES)
    if cycles > TARGET_SLOT_CYCLES:
        raise BenchError(f"slot of {SLOT_BATCH} correlated 8x8 GMD jobs took {cycles} cycles, "
                         f"target {TARGET_SLOT_CYCLES}")


# Re-read of the rank fallback

def reread_cases(seed, victims, others):
    """Rank-deficient 8x8 GMD jobs on ring 0 between 4x4 QRD jobs, and a mix of orders on ring 1."""
    rng = np.random.default_rng(seed)
    cases = []
    for _ in range(victims):
        matrix = draw_until(rng, lambda g: rank_deficient(g, 8, 7), has_flags(FALLBACK), 4,
                            "rank fallback")
        cases.append(Case(0, matrix, kind="reread"))
        cases += [Case(0, gaussian(rng, 4), mode=job.MODE_QRD) for _ in range(2)]
    modes = (job.MODE_GMD, job.MODE_SQRD, job.MODE_QRD)
    for index in range(others):
        n = (8, 8, 4, 2)[index % 4]
        cases.append(Case(1, gaussian(rng, n), mode=modes[index % 3]))
    return cases


def input_reads(bench, address):
    return [b for b in bench.monitor.reads if b.id < 16 and b.addr == address]


async def wait_reads(bench, address, count, done, cycles, what):
    """The count-th input read of job 0 of ring 0, once issued or once done."""
    def seen():
        outcome = bench.rings[0].outcomes.get(0)
        if outcome is not None:
            raise BenchError(f"job 0 ended {job.STATUS_NAMES.get(outcome.status)} before its "
                             f"{what.replace(' of job 0', '')}")
        reads = input_reads(bench, address)
        return len(reads) >= count and (not done or reads[count - 1].done_cycle is not None)
    await bench.wait_until(seen, cycles, what)
    return input_reads(bench, address)[count - 1]


async def more_jobs(bench, r, seed, count):
    """Run 8x8 jobs on a ring after the failed ones, to show that their contexts came back."""
    rng = np.random.default_rng(seed)
    for index in range(count):
        mode = job.MODE_QRD if index % 4 == 3 else job.MODE_GMD
        matrix = gaussian(rng, 8)
        k = bench.add_job(r, matrix, mode=mode)
        bench.cases[(r, k)] = Case(r, matrix, mode=mode, kind="after")
    await bench.drain(cycles=1_000_000)


@cocotb.test()
async def test_reread_abort(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=4_000_000)
    submit(bench, reread_cases(95, 1, 24))
    desc = bench.rings[0].specs[0].desc
    await start_rings(bench)
    for r in (0, 1):
        await bench.push(r)

    # Slow the memory once the first read is in, so that the re-read is still out at the abort
    await wait_reads(bench, desc.in_addr, 1, True, 200_000, "first input read of job 0")
    bench.mem.read_latency = REREAD_LATENCY
    reread = await wait_reads(bench, desc.in_addr, 2, False, 200_000, "re-read of job 0")
    bench.log.info("re-read of job 0 issued in cycle %d, aborting ring 0", reread.cycle)
    await bench.abort(0)
    bench.mem.read_latency = 40
    if reread.done_cycle is not None:
        raise BenchError(f"re-read of job 0 returned in cycle {reread.done_cycle}, before the "
                         f"abort")

    # Keep ABORTING until the re-read has returned
    while reread.done_cycle is None:
        status = await bench.rread(0, STATUS)
        if not status & STATUS_ABORTING and reread.done_cycle is None:
            raise BenchError(f"ring 0 finished its abort in cycle {bench.cycle} with the "
                             f"re-read of job 0 outstanding")
    await bench.wait_status(0, STATUS_ABORTING, 0, what="end of the abort")
    bench.log.info("re-read returned in cycle %d, abort over by cycle %d", reread.done_cycle,
                   bench.cycle)
    await bench.drain(cycles=1_500_000)

    outcome = bench.rings[0].outcomes.get(0)
    seen = job.STATUS_NAMES.get(outcome.status) if outcome else "without a record"
    if seen != "ST_ABORTED":
        raise BenchError(f"job 0, aborted during its re-read, ended {seen}")
    bench.cover.hit("gmd_aborted_at_reread")
    for where, case, result in bench_items(bench):
        if case.ring == 1:
            check_status(where, case, result)

    # Start a new pass of ring 0, whose job numbers begin at 0 again
    await bench.wait_status(0, STATUS_BUSY, 0, what="idle after the abort")
    await bench.enable(0)
    bench.cases = {key: case for key, case in bench.cases.items() if key[0] != 0}
    await more_jobs(bench, 0, 96, 20)
    await bench.finish()
    check_all(bench_items(bench), log_of(bench))


async def arm_rereads(bench, addresses, faults):
    """Add a one-shot SLVERR for each address once its first input read has returned."""
    seen = 0
    waiting = []
    while len(faults) < len(addresses):
        await RisingEdge(bench.dut.clk_i)
        reads = bench.monitor.reads
        waiting += [b for b in reads[seen:] if b.id < 16 and b.addr in addresses]
        seen = len(reads)
        for burst in [b for b in waiting if b.done_cycle is not None]:
            waiting.remove(burst)
            if burst.addr not in faults:
                faults[burst.addr] = bench.env.add_fault(burst.addr, burst.addr + 32, "read",
                                                         "SLVERR")


@cocotb.test()
async def test_reread_error(dut):
    victims = REREAD_VICTIMS * (2 if LONG else 1)
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=6_000_000)
    submit(bench, reread_cases(97, victims, 24))
    state = bench.rings[0]
    addresses = {state.specs[k].desc.in_addr for (r, k), case in bench.cases.items()
                 if r == 0 and case.kind == "reread"}

    # Let the model see the first read of each victim succeed and the second fail
    plain_read = state.model.read
    calls = collections.Counter()

    def read(address, length):
        if address in addresses:
            calls[address] += 1
            if calls[address] == 2:
                raise job.AxiError()
        return plain_read(address, length)

    state.model.read = read
    faults = {}
    await start_rings(bench)
    arming = cocotb.start_soon(arm_rereads(bench, addresses, faults))
    for r in (0, 1):
        await bench.push(r)
    await bench.drain(cycles=3_000_000)
    arming.cancel()

    # Check that each re-read alone met the error and ended its job
    for (r, k), case in sorted(bench.cases.items()):
        if case.kind != "reread":
            continue
        outcome = bench.rings[r].outcomes[k]
        fault = faults.get(outcome.desc.in_addr)
        hits = fault.hits if fault else 0
        if outcome.status != job.ST_READ_ERROR or hits != 1:
            raise BenchError(f"ring {r} job {k} with SLVERR on its re-read ended "
                             f"{job.STATUS_NAMES.get(outcome.status)}, {hits} bursts faulted")
    bench.log.info("%d jobs ended ST_READ_ERROR on their re-read", victims)
    bench.cover.hit("gmd_reread_error", victims)

    # Fill every order-8 context, which a leaked context would stall
    await more_jobs(bench, 0, 98, 24)
    await bench.finish()
    check_all([item for item in bench_items(bench) if item[1].kind != "reread"], log_of(bench))


# Plans through the model alone

def model_run(names):
    plans = {"orders": plan_orders, "special": plan_special, "odd": plan_odd,
             "odd_special": plan_odd_special, "mixed": plan_mixed,
             "accuracy": lambda: plan_accuracy(300 if LONG else 16),
             "odd_accuracy": lambda: plan_odd_accuracy(100 if LONG else 8),
             "singular": plan_singular, "singular_hardest": plan_singular_hardest,
             "rate": lambda: plan_batch(RATE_BATCH, 91),
             "heavy": lambda: plan_heavy_batch(HEAVY_SEED)}

    def check(name, items):
        if name in ("orders", "odd", "odd_special", "mixed", "odd_accuracy"):
            require_gmd_ran(items)
        if name.startswith("singular"):
            misses = singular_misses(items, print)
            if misses:
                raise BenchError(f"{len(misses)} of {len(items)} jobs missed the rank rule")
        elif name == "accuracy":
            misses = accuracy_misses(items, print)
            if misses > len(items) // 100:
                raise BenchError(f"{misses} of {len(items)} matrices miss the bounds")
        elif name == "odd_accuracy":
            odd_accuracy_check(items, print)
        else:
            check_all(items, print)

    return decomp_bench.run_plans(plans, names, model_items, check)


def check_rate_seeds():
    """Draw every batch of RATE_SEED_RANGE again and compare the choice with RATE_SEEDS."""
    order, rounds = heaviest_rate_seeds()
    chosen = tuple(order[:len(RATE_SEEDS)])
    print(f"rate seeds: heaviest {chosen} with {[rounds[seed] for seed in chosen]} rounds, "
          f"RATE_SEEDS {RATE_SEEDS}", flush=True)
    return chosen == RATE_SEEDS


def check_heavy_seed():
    """Draw every batch of HEAVY_SEED_RANGE again and compare the choice with HEAVY_SEED."""
    order, rounds = heaviest_seeds(HEAVY_SEED_RANGE, plan_heavy_batch, record_rounds)
    chosen = order[0]
    print(f"heavy seed: heaviest {chosen} with {rounds[chosen]} rounds, HEAVY_SEED "
          f"{HEAVY_SEED} with {HEAVY_ROUNDS}", flush=True)
    return (chosen, rounds[chosen]) == (HEAVY_SEED, HEAVY_ROUNDS)


if __name__ == "__main__":
    if sys.argv[1:] == ["rate_seeds"]:
        sys.exit(0 if check_rate_seeds() else 1)
    if sys.argv[1:] == ["heavy_seed"]:
        sys.exit(0 if check_heavy_seed() else 1)
    sys.exit(0 if model_run(sys.argv[1:]) else 1)

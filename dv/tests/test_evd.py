"""EVD tests at the top level"""

import collections
import math
import os
import sys
from dataclasses import dataclass, field

import cocotb
import numpy as np
import scipy.linalg

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from mdp import (ACCURACY_BOUND, HALF_BOUND, LONG, NUM_RINGS, STATUS_ABORTING,  # noqa: E402
                 STATUS_BUSY, TOL, Bench, BenchError, conditioned, evd_errors, gaussian, job)
from um_model import evd  # noqa: E402
import decomp_bench  # noqa: E402
from decomp_bench import (FORMATS_IN, FORMATS_OUT, ORDERS, STORE_FLAGS, ZERO_LINE,  # noqa: E402
                          mode_overlaps, power_text, run_cases, start_rings, status_miss)

SHIFTS = (evd.RAYLEIGH, evd.WILKINSON)
SHIFT_NAMES = {evd.RAYLEIGH: "Rayleigh", evd.WILKINSON: "Wilkinson"}
CAP_MAX = evd.ITER_CAP_MAX
ACCURACY_SEED = 4242
MEMORY_LATENCY = 100
CYCLE_BATCH = 32
# Cycles per matrix that release 1.0 stated for test_evd8_cycles (Rayleigh shift only),
# measured at run seed 1
RELEASE_CYCLES = {evd.RAYLEIGH: 571.0}
RELEASE_SEED = 1
# Iterations of the Wilkinson shift on two equal Toeplitz blocks, from the EVD chapter
TOEPLITZ_WILKINSON_ITERATIONS = 12
# Eigenvalues against scipy.linalg.eigh, relative to the largest magnitude (binary32 output)
EIGEN_BOUND = 2.0 ** -14
# Null eigenvalues of a rank-deficient covariance, relative to the norm of C
RANK_BOUND = 2.0 ** -12
# Cycles that the long job of the abort test computes without a record before the abort
ABORT_DELAY = 3_000
AFTER_ABORT_JOBS = 20
HERM_SHIFT_RAISED = 10
ITER_CAP = 1 << job.FLAG_ITER_CAP


@dataclass
class Case:
    ring: int
    matrix: np.ndarray
    in_fmt: int = job.IN_B32
    out_fmt: int = job.OUT_B32
    shift: int = evd.RAYLEIGH
    cap: int = CAP_MAX
    mode: int = job.MODE_EVD
    kind: str = "covariance"
    herm_shift: int = job.HERM_SHIFT_RESET
    detail: dict = field(default_factory=dict)


# Inputs

def hermitian(c):
    """Hermitian part, with an exactly real diagonal."""
    return (c + c.conj().T) / 2


def covariance(rng, n, scale=1.0, rank=None):
    """C = H H^H / columns for a Gaussian H of n rows and rank columns."""
    columns = n if rank is None else rank
    h = rng.standard_normal((n, columns)) + 1j * rng.standard_normal((n, columns))
    return scale * hermitian(h @ h.conj().T) / (2 * columns)


def spectral(rng, spectrum):
    """Hermitian matrix with the given eigenvalues and a random unitary basis."""
    n = len(spectrum)
    basis, _ = np.linalg.qr(gaussian(rng, n))
    return hermitian(basis @ np.diag(spectrum) @ basis.conj().T)


def format_scale(rng, in_fmt):
    """A random power of two that the input format can carry."""
    if in_fmt == job.IN_B32:
        exponent = int(rng.integers(-40, 40))
    elif in_fmt == job.IN_B16:
        exponent = int(rng.integers(-4, 6))
    else:
        exponent = int(rng.integers(-30, 30))
    return 2.0 ** exponent


def toeplitz_blocks():
    """Two equal 4 x 4 tridiagonal Toeplitz blocks, which stall the Rayleigh shift."""
    block = np.array([[2.0, 1, 0, 0], [1, 2, 1, 0], [0, 1, 2, 1], [0, 0, 1, 2]])
    return np.kron(np.eye(2), block).astype(complex)


def accuracy_channels(count):
    """The channels of the QRD accuracy set: seeded 8x8 matrices of condition up to 1,000."""
    rng = np.random.default_rng(ACCURACY_SEED)
    for _ in range(count):
        cond = 10.0 ** rng.uniform(0, 3)
        yield conditioned(rng, 8, cond)


def model_job(case):
    desc, data = job.make_job(case.matrix, case.in_fmt, case.out_fmt, in_addr=0x1000,
                              out_addr=0x10000, tag=1, mode=case.mode, iter_cap=case.cap,
                              shift_sel=case.shift)
    return job.run_job(desc, lambda addr, length: data[addr - 0x1000:addr - 0x1000 + length],
                       0, 1 << 20, herm_shift=case.herm_shift)


# Plans

def plan_orders():
    rng = np.random.default_rng(101)
    cases = []

    # Give every order all three input formats, both output formats and both shifts
    for n in ORDERS:
        for index, in_fmt in enumerate(FORMATS_IN):
            cases.append(Case(len(cases) % NUM_RINGS,
                              covariance(rng, n, format_scale(rng, in_fmt)), in_fmt,
                              FORMATS_OUT[(n + index) % 2], SHIFTS[(n // 2 + index) % 2]))

    # Add random full combinations, caps included
    for _ in range(32 if LONG else 8):
        n = int(rng.integers(2, 9))
        in_fmt = FORMATS_IN[int(rng.integers(3))]
        cases.append(Case(len(cases) % NUM_RINGS, covariance(rng, n, format_scale(rng, in_fmt)),
                          in_fmt, FORMATS_OUT[int(rng.integers(2))],
                          SHIFTS[int(rng.integers(2))], int(rng.integers(2, CAP_MAX + 1)),
                          kind="random"))
    return cases


def plan_special():
    rng = np.random.default_rng(102)
    cases = []

    def add(ring, kind, matrix, in_fmt=job.IN_B32, out_fmt=job.OUT_B32, shift=evd.RAYLEIGH,
            cap=CAP_MAX, **detail):
        cases.append(Case(ring, np.asarray(matrix, dtype=complex), in_fmt, out_fmt, shift, cap,
                          kind=kind, detail=detail))

    for shift in SHIFTS:
        # Diagonal inputs, negative definite ones included, need no iteration at any cap
        for in_fmt in FORMATS_IN:
            add(0, "diagonal", np.diag([-1.0, -2.0]), in_fmt, FORMATS_OUT[shift], shift, cap=1)
        add(0, "diagonal", np.diag([-1.0, -2.0]), shift=shift)
        add(0, "diagonal", np.diag(-np.arange(1.0, 9.0)), shift=shift, cap=1)
        add(1, "diagonal", np.diag([3.0, -2.0, 0.5]), job.IN_B16, shift=shift)
        add(1, "diagonal", np.diag([0.75, -0.5, 1.5, -1.25, 0.25]), job.IN_FIXED, job.OUT_B16,
            shift, cap=1)
        add(1, "diagonal", np.eye(8), job.IN_FIXED, shift=shift)

        # Indefinite and negative definite
        for n in (3, 5, 8):
            magnitudes = rng.uniform(0.1, 1.0, n)
            add(0, "indefinite", spectral(rng, magnitudes * (-1.0) ** np.arange(n)),
                shift=shift, eigen=True)
            add(1, "negative definite", spectral(rng, -magnitudes), shift=shift, eigen=True)

        # Repeated eigenvalues split T, and the splits deflate at the first decision
        add(0, "repeated", spectral(rng, [1.5, 1.5, 1.5, -0.25, -0.25, 0.75]), shift=shift,
            eigen=True)
        add(1, "repeated", spectral(rng, [2.0] * 4 + [1.0] * 4), shift=shift, eigen=True)

    # Rank N - 1 and N - 2 covariances
    for n in ORDERS:
        for rank in (n - 1, n - 2):
            if rank >= 1:
                add(0, "rank", covariance(rng, n, rank=rank), shift=SHIFTS[(n + rank) % 2],
                    rank=rank, eigen=True)
        add(1, "rank", covariance(rng, n, rank=n - 1), FORMATS_IN[n % 3], job.OUT_B16,
            SHIFTS[n % 2], rank=n - 1)

    # The zero matrix in every input format, and a dead antenna
    for n in (2, 5, 8):
        for index, in_fmt in enumerate(FORMATS_IN):
            add(1, "zero matrix", np.zeros((n, n)), in_fmt, FORMATS_OUT[(n + index) % 2],
                SHIFTS[index % 2])
    for n, dead in ((4, 0), (6, 3), (8, 7)):
        h = gaussian(rng, n)
        h[dead, :] = 0
        add(0, "zero line", hermitian(h @ h.conj().T), shift=SHIFTS[n % 2])
    return cases


def plan_cap():
    rng = np.random.default_rng(103)
    blocks = toeplitz_blocks()
    cases = [
        Case(0, blocks, kind="toeplitz", detail=dict(flags=ITER_CAP, iterations=CAP_MAX)),
        Case(1, blocks, job.IN_FIXED, job.OUT_B16, kind="toeplitz",
             detail=dict(flags=ITER_CAP, iterations=CAP_MAX)),
        Case(2, blocks, shift=evd.WILKINSON, kind="toeplitz",
             detail=dict(flags=0, iterations=TOEPLITZ_WILKINSON_ITERATIONS)),
        Case(3, blocks, job.IN_B16, shift=evd.WILKINSON, kind="toeplitz",
             detail=dict(flags=0, iterations=TOEPLITZ_WILKINSON_ITERATIONS)),
        Case(2, blocks, cap=5, kind="toeplitz", detail=dict(flags=ITER_CAP, iterations=5)),
    ]

    # Cap of 1 on covariances that need more
    for n in (3, 5, 8):
        for shift in SHIFTS:
            cases.append(Case(len(cases) % NUM_RINGS, covariance(rng, n), shift=shift, cap=1,
                              kind="cap 1", detail=dict(flags=ITER_CAP, iterations=1)))
    return cases


def asymmetry_base(rng):
    """An 8x8 covariance on a grid of 2^-12 with its largest part in [1, 2)."""
    h = gaussian(rng, 8) / 2
    c = h @ h.conj().T
    parts = np.concatenate([c.real.ravel(), c.imag.ravel()])
    c = c / 2.0 ** math.floor(math.log2(np.max(np.abs(parts))))
    c = hermitian(np.round(c * 2 ** 12) / 2 ** 12)
    largest = np.max(np.abs(np.concatenate([c.real.ravel(), c.imag.ravel()])))
    if not 1 <= largest < 2 or abs(c[1, 6]) > 1 or abs(c[3, 3]) > 1.5:
        raise BenchError("plan: asymmetry base out of range")
    return c


def skewed(base, part, delta):
    """The base with one asymmetry of delta: the real or imaginary part of (1, 6), or Im (3, 3)."""
    c = base.copy()
    if part == "real":
        c[1, 6] += delta
    elif part == "imaginary":
        c[1, 6] += 1j * delta
    else:
        c[3, 3] += 1j * delta
    return c


def plan_asymmetry(herm_shift):
    """Asymmetry around 2^-h: inside, exactly at, and just outside, on every kind of pair."""
    base = asymmetry_base(np.random.default_rng(104))
    limit = 2.0 ** -herm_shift
    step = 2.0 ** -16
    cases = []
    if herm_shift == job.HERM_SHIFT_RESET:
        deltas = (limit - step, limit, limit + step, 2 * limit)
    else:
        deltas = (limit / 2, limit, limit + step)
    for delta in deltas:
        for part in ("real", "imaginary", "diagonal"):
            inside = delta <= limit
            cases.append(Case(0, skewed(base, part, delta), shift=SHIFTS[len(cases) % 2],
                              kind=f"asymmetry {'inside' if inside else 'outside'}",
                              herm_shift=herm_shift,
                              detail=dict(status=job.ST_OK if inside else job.ST_NOT_HERMITIAN,
                                          part=part, delta=delta)))
    return cases


def plan_mixed():
    rng = np.random.default_rng(105)
    count = 48 if LONG else 16
    modes = (job.MODE_EVD, job.MODE_QRD, job.MODE_EVD, job.MODE_SQRD, job.MODE_EVD,
             job.MODE_GMD)
    cases = []
    for r in range(NUM_RINGS):
        for index in range(count):
            mode = modes[(index + r) % len(modes)] if r < 2 else \
                modes[int(rng.integers(len(modes)))]
            in_fmt = FORMATS_IN[int(rng.integers(3))]
            scale = format_scale(rng, in_fmt)
            if mode == job.MODE_EVD:
                matrix = covariance(rng, int(rng.integers(2, 9)), scale)
            elif mode == job.MODE_GMD:
                matrix = gaussian(rng, int(rng.choice((2, 4, 8))), scale)
            else:
                matrix = gaussian(rng, int(rng.integers(2, 9)), scale)
            cases.append(Case(r, matrix, in_fmt, FORMATS_OUT[int(rng.integers(2))],
                              SHIFTS[int(rng.integers(2))], mode=mode,
                              kind="covariance" if mode == job.MODE_EVD else "other"))
    return cases


def plan_abort():
    """A capped 8x8 job at the head of ring 0 with short jobs behind it, and a mix on ring 1."""
    rng = np.random.default_rng(106)
    blocks = toeplitz_blocks()
    cases = [Case(0, blocks, kind="toeplitz", detail=dict(flags=ITER_CAP, iterations=CAP_MAX))]
    for n in (2, 3, 4, 2):
        cases.append(Case(0, covariance(rng, n), shift=evd.WILKINSON))
    cases.append(Case(0, gaussian(rng, 4), mode=job.MODE_QRD, kind="other"))
    cases.append(Case(1, blocks, kind="toeplitz", detail=dict(flags=ITER_CAP, iterations=CAP_MAX)))
    for index in range(12):
        n = (8, 5, 8, 3)[index % 4]
        if index % 3 == 2:
            cases.append(Case(1, gaussian(rng, n), mode=job.MODE_SQRD, kind="other"))
        else:
            cases.append(Case(1, covariance(rng, n), shift=SHIFTS[index % 2]))
    return cases


def plan_after_abort(seed):
    rng = np.random.default_rng(seed)
    return [Case(0, covariance(rng, 8), shift=SHIFTS[index % 2], kind="after abort")
            for index in range(AFTER_ABORT_JOBS)]


def plan_accuracy(count):
    cases = []
    for index, h in enumerate(accuracy_channels(count)):
        cases.append(Case(index % 2, hermitian(h @ h.conj().T), shift=SHIFTS[(index // 2) % 2],
                          kind="accuracy"))
    return cases


def plan_batch(shift, seed, ring=0):
    rng = np.random.default_rng(seed)
    return [Case(ring, covariance(rng, 8), shift=shift, kind="batch") for _ in range(CYCLE_BATCH)]


# Checks on outcomes, from the bench or from the model alone

def expected_status(case):
    return case.detail.get("status", job.ST_OK)


def check_status(where, case, outcome):
    wanted = expected_status(case)
    if outcome.status != wanted:
        raise BenchError(f"{where}: {job.STATUS_NAMES.get(outcome.status, outcome.status)}, "
                         f"expected {job.STATUS_NAMES[wanted]}")


def eigenvalue_error(outcome, errors):
    """Largest distance of the returned eigenvalues from eigh's, relative to the largest."""
    reference = scipy.linalg.eigh(job.words_to_numpy(outcome.words, outcome.scale),
                                  eigvals_only=True)
    largest = np.max(np.abs(reference))
    if not largest:
        return float(np.max(np.abs(errors.eigenvalues)))
    return float(np.max(np.abs(np.sort(errors.eigenvalues) - reference)) / largest)


def check_evd(where, case, outcome):
    """Factors, flags and iterations of one EVD job that ended ST_OK."""
    n = case.matrix.shape[0]
    record = outcome.record
    flags = outcome.flags & ~STORE_FLAGS
    iterations = record.iterations
    errors = evd_errors(outcome)
    bound = ACCURACY_BOUND if case.out_fmt == job.OUT_B32 else HALF_BOUND
    numeric = not outcome.flags & STORE_FLAGS

    # Rules for every job
    if not errors.tridiagonal:
        raise BenchError(f"{where}: V is not real, symmetric and tridiagonal")
    if record.perm or iterations > case.cap:
        raise BenchError(f"{where}: perm 0x{record.perm:06x}, {iterations} iterations for a cap "
                         f"of {case.cap}")
    if flags & ITER_CAP and iterations != case.cap:
        raise BenchError(f"{where}: FLAG_ITER_CAP after {iterations} iterations, cap {case.cap}")
    if not errors.diagonal and not flags & ITER_CAP:
        raise BenchError(f"{where}: off-diagonal elements left in V without FLAG_ITER_CAP")
    if flags & ~(ITER_CAP | ZERO_LINE):
        raise BenchError(f"{where}: flags 0x{flags:02x}")
    if numeric and max(errors.recon, errors.unitarity) > bound:
        raise BenchError(f"{where}: C = U V U^H to {errors.recon:.3g}, unitarity of U "
                         f"{errors.unitarity:.3g}, bound {bound:.3g}")

    # Flags and iterations that the kind of input fixes
    detail = case.detail
    kind = case.kind
    wanted_flags = detail.get("flags")
    if wanted_flags is None and kind not in ("random", "other"):
        wanted_flags = ZERO_LINE if kind in ("zero matrix", "zero line") else 0
    if wanted_flags is not None and flags != wanted_flags:
        raise BenchError(f"{where}: flags 0x{flags:02x}, expected 0x{wanted_flags:02x}")
    if kind in ("diagonal", "zero matrix"):
        detail = dict(detail, iterations=0)
    if "iterations" in detail and iterations != detail["iterations"]:
        raise BenchError(f"{where}: {iterations} iterations, expected {detail['iterations']}")
    if kind in ("covariance", "repeated", "indefinite", "negative definite", "rank",
                "accuracy", "batch") and not iterations:
        raise BenchError(f"{where}: no iteration")

    # Check the factors that the kind fixes
    value, left = job.decode_region(outcome.region, job.MODE_EVD, n, case.out_fmt)
    if kind == "diagonal":
        if np.any(left != np.eye(n)) or np.any(value != np.diag(np.diag(case.matrix))):
            raise BenchError(f"{where}: diagonal input changed, V diagonal {np.diag(value).real}, "
                             f"U the identity: {bool(np.all(left == np.eye(n)))}")
    if kind == "zero matrix" and (np.any(value != 0) or np.any(left != np.eye(n))):
        raise BenchError(f"{where}: zero matrix with a nonzero V or U other than I")
    if kind == "toeplitz" and flags & ITER_CAP and errors.diagonal:
        raise BenchError(f"{where}: capped job returned a diagonal V")
    if detail.get("eigen") and case.out_fmt == job.OUT_B32:
        error = eigenvalue_error(outcome, errors)
        if error > EIGEN_BOUND:
            raise BenchError(f"{where}: eigenvalues {error:.3g} of the largest from eigh's")
    if kind == "rank" and case.out_fmt == job.OUT_B32:
        norm = np.linalg.norm(job.words_to_numpy(outcome.words, outcome.scale))
        null = np.sort(np.abs(errors.eigenvalues))[:n - detail["rank"]] / norm
        if np.any(null > RANK_BOUND):
            raise BenchError(f"{where}: null eigenvalues {null} of the norm of C")
    if kind == "repeated":
        decisions = outcome.factors.get("decisions") or []
        if not decisions or not decisions[0].mask:
            raise BenchError(f"{where}: no element deflated at the first decision of the model")
    return errors


def check_all(items, log):
    """Status of every job and the EVD rules of every EVD job that ended ST_OK."""
    return decomp_bench.check_items(items, log, check_status, job.MODE_EVD, check_evd)


def iteration_summary(items):
    by_shift = collections.defaultdict(list)
    for _, case, outcome in items:
        if case.mode == job.MODE_EVD and outcome.status == job.ST_OK:
            by_shift[SHIFT_NAMES[case.shift]].append(outcome.record.iterations)
    return ", ".join(f"{name} {min(values)} to {max(values)} (mean {np.mean(values):.1f})"
                     for name, values in sorted(by_shift.items()))


def accuracy_misses(items, log):
    """Print every matrix that misses a bound and return the number of misses."""
    misses = 0
    worst = [0.0, 0.0, 0.0]
    for where, case, outcome in items:
        if status_miss(where, outcome, log, f" iterations {outcome.record.iterations}"):
            misses += 1
            continue
        errors = evd_errors(outcome)
        eigen = eigenvalue_error(outcome, errors)
        worst = [max(worst[0], errors.recon), max(worst[1], errors.unitarity),
                 max(worst[2], eigen)]
        if errors.recon > ACCURACY_BOUND or errors.unitarity > ACCURACY_BOUND:
            misses += 1
            log(f"miss: {where} reconstruction 2^{math.log2(errors.recon):.2f} unitarity "
                f"2^{math.log2(errors.unitarity):.2f} ({outcome.record.iterations} iterations)")
    count = len(items)
    log(f"accuracy: {count - misses} of {count} covariances within 2^-12, worst "
        f"reconstruction {power_text(worst[0])}, unitarity {power_text(worst[1])}, "
        f"eigenvalues against eigh {power_text(worst[2])} of the largest")
    log(f"iterations: {iteration_summary(items)}")
    return misses


# Bench helpers

def submit(bench, cases, sq_log2=7, cq_log2=7):
    """Define the rings of the cases and queue every case."""
    if not hasattr(bench, "cases"):
        bench.cases = {}
    decomp_bench.submit_cases(bench, cases, sq_log2, cq_log2, lambda case: {
        "iter_cap": case.cap if case.mode == job.MODE_EVD else 0, "shift_sel": case.shift})


def describe(r, k, case):
    return (f"ring {r} job {k} ({case.kind}, mode {case.mode}, N={case.matrix.shape[0]}, "
            f"in {case.in_fmt}, out {case.out_fmt}, {SHIFT_NAMES[case.shift]}, cap {case.cap})")


def bench_items(bench, count=None):
    """(where, case, outcome) of every published job; count is the number expected."""
    def cover(case, outcome):
        if case.mode == job.MODE_EVD and outcome.status == job.ST_OK:
            bench.cover.hit(f"evd_order_{case.matrix.shape[0]}")
            bench.cover.hit(f"evd_{SHIFT_NAMES[case.shift].lower()}")
            if outcome.flags & ITER_CAP:
                bench.cover.hit("evd_iter_cap")
            if not outcome.record.iterations:
                bench.cover.hit("evd_zero_iterations")
    return decomp_bench.bench_items(bench, describe, count, visit=cover)


def model_items(cases):
    """The same items from the model alone."""
    return decomp_bench.model_items(cases, describe, model_job)


async def run_plan(dut, cases, watchdog, what):
    bench = await run_cases(dut, cases, submit, 40, watchdog, watchdog - 100_000, "%d jobs: %s",
                            len(cases), what)
    items = bench_items(bench, len(cases))
    kinds = check_all(items, bench.log.info)
    bench.log.info("iterations: %s", iteration_summary(items))
    return bench, kinds


# Orders, formats and shifts

@cocotb.test()
async def test_orders_and_formats(dut):
    await run_plan(dut, plan_orders(), 2_500_000,
                   "EVD of orders 2 to 8 in every input and output format with both shifts")


# Diagonal, indefinite, rank-deficient, repeated and zero inputs

@cocotb.test()
async def test_special_inputs(dut):
    await run_plan(dut, plan_special(), 3_000_000,
                   "EVD of diagonal, indefinite, negative-definite, repeated, rank-deficient and "
                   "zero inputs")


# Iteration cap

@cocotb.test()
async def test_iteration_cap(dut):
    await run_plan(dut, plan_cap(), 2_000_000,
                   "EVD of two equal Toeplitz blocks with both shifts and caps of 64 and 5, and "
                   "covariances with a cap of 1")


# Asymmetry screen and the TOL register

def tol_value(herm_shift):
    return herm_shift | job.DEFL_SHIFT_RESET << 8 | job.RANK_SHIFT_RESET << 16


def check_screened_reads(bench):
    """Each input read once, including those of the jobs rejected by the screen."""
    for (r, k), case in bench.cases.items():
        for key in bench.rings[r].model.jobs[k].reads:
            if bench.input_reads[key] != 1:
                raise BenchError(f"input burst {key} of ring {r} job {k} read "
                                 f"{bench.input_reads[key]} times")


@cocotb.test()
async def test_asymmetry(dut):
    bench = Bench(dut, read_latency=30, write_latency=30, watchdog=1_500_000)
    first = plan_asymmetry(job.HERM_SHIFT_RESET)
    submit(bench, first)
    await start_rings(bench)
    if await bench.read(TOL) != tol_value(job.HERM_SHIFT_RESET):
        raise BenchError("TOL does not read its reset value")
    bench.log.info("%d EVD jobs with asymmetry around 2^-%d", len(first), job.HERM_SHIFT_RESET)
    await bench.drain(cycles=1_000_000)

    # Raise the tolerance, then run the second set
    await bench.write(TOL, tol_value(HERM_SHIFT_RAISED))
    bench.rings[0].model.herm_shift = HERM_SHIFT_RAISED
    second = plan_asymmetry(HERM_SHIFT_RAISED)
    submit(bench, second)
    bench.log.info("TOL.HERM_SHIFT %d, %d EVD jobs with asymmetry around 2^-%d",
                   HERM_SHIFT_RAISED, len(second), HERM_SHIFT_RAISED)
    await bench.drain(cycles=1_000_000)
    await bench.finish()
    kinds = check_all(bench_items(bench, len(first) + len(second)), bench.log.info)
    check_screened_reads(bench)
    if not kinds["asymmetry outside ST_NOT_HERMITIAN"] or not kinds["asymmetry inside ST_OK"]:
        raise BenchError("the screen neither rejected nor accepted a job")


# EVD with QRD, sorted QRD and GMD

@cocotb.test()
async def test_mixed_modes(dut):
    bench, _ = await run_plan(dut, plan_mixed(), 4_000_000,
                              "EVD, QRD, sorted QRD and GMD mixed over four rings")
    pairs = mode_overlaps(bench, job.MODE_EVD)
    passed = bench.cover.points["output_out_of_ring_order"]
    bench.cover.high("evd_other_pairs_in_flight", pairs)
    bench.log.info("%d pairs of an EVD job and another job in flight together, %d output "
                   "regions written ahead of an older job of their ring", pairs, passed)
    if not pairs or not passed:
        raise BenchError("no EVD job overlapped another job, or every ring retired in order")


# Abort while a job computes

def output_started(bench, desc):
    return any(b.id < 16 and b.addr == desc.out_addr for b in bench.monitor.writes)


@cocotb.test()
async def test_abort_at_decision(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=4_000_000)
    submit(bench, plan_abort())
    state = bench.rings[0]
    desc = state.specs[0].desc
    await start_rings(bench)
    for r in (0, 1):
        await bench.push(r)

    # Abort ring 0 once its capped job has computed for a while without a record
    def loaded():
        return any(b.id < 16 and b.addr == desc.in_addr and b.done_cycle is not None
                   for b in bench.monitor.reads)
    await bench.wait_until(loaded, 200_000, "input read of ring 0 job 0")
    start = bench.cycle
    await bench.clocks(ABORT_DELAY)
    if state.published or output_started(bench, desc):
        raise BenchError(f"ring 0 published {state.published} records or job 0 stored before "
                         f"the abort")
    bench.log.info("ring 0 job 0 (%d iterations in the model) loaded by cycle %d, aborting in "
                   "cycle %d", CAP_MAX, start, bench.cycle)
    await bench.abort(0)
    await bench.wait_status(0, STATUS_ABORTING, 0, cycles=400_000, what="end of the abort")
    bench.log.info("abort over by cycle %d", bench.cycle)
    await bench.drain(cycles=2_000_000)

    outcome = state.outcomes.get(0)
    seen = job.STATUS_NAMES.get(outcome.status) if outcome else "without a record"
    if seen != "ST_ABORTED" or output_started(bench, desc):
        raise BenchError(f"job 0, aborted while it computed, ended {seen}, output written: "
                         f"{output_started(bench, desc)}")
    bench.cover.hit("evd_aborted_computing")
    ring1 = [item for item in bench_items(bench) if item[1].ring == 1]
    check_all(ring1, bench.log.info)

    # Run more order-8 jobs than there are order-8 contexts on ring 0 again
    await bench.wait_status(0, STATUS_BUSY, 0, what="idle after the abort")
    await bench.enable(0)
    bench.cases = {key: case for key, case in bench.cases.items() if key[0] != 0}
    submit(bench, plan_after_abort(107))
    await bench.drain(cycles=1_500_000)
    await bench.finish()
    check_all(bench_items(bench), bench.log.info)


# Accuracy

@cocotb.test()
async def test_accuracy_set(dut):
    count = 300 if LONG else 16
    bench = await run_cases(dut, plan_accuracy(count), submit, 40, 12_000_000, 11_000_000,
                            "%d covariances C = H H^H of the accuracy set, both shifts", count,
                            numeric=False, sq_log2=8, cq_log2=8)
    misses = accuracy_misses(bench_items(bench, count), bench.log.info)
    if misses > count // 100:
        raise BenchError(f"{misses} of {count} covariances miss the bounds")


# Cycles per matrix at the specified memory latency

@cocotb.test()
async def test_evd8_cycles(dut):
    bench = Bench(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY,
                  watchdog=3_000_000)
    bench.mem.spread = 0
    shifts = SHIFTS if LONG else (evd.RAYLEIGH,)
    batches = {r: plan_batch(shift, 108 + r, r) for r, shift in enumerate(shifts)}
    for r, cases in batches.items():
        bench.define_ring(r, sq_log2=6, cq_log2=6)
    await start_rings(bench)

    # Run each batch alone, with one doorbell
    figures = []
    for r, cases in batches.items():
        submit(bench, cases)
        bench.log.info("%d 8x8 EVD jobs, %s shift", CYCLE_BATCH, SHIFT_NAMES[shifts[r]])
        figures.append((shifts[r], await decomp_bench.batch_cycles(bench, r, CYCLE_BATCH,
                                                                   2_000_000)))
    await bench.finish()
    items = bench_items(bench, CYCLE_BATCH * len(batches))
    check_all(items, bench.log.info)
    bench.log.info("iterations: %s", iteration_summary(items))

    # Compare with the release where it gave a figure, at its seed and to its one decimal
    seed = decomp_bench.run_seed()
    slower = []
    for shift, per_matrix in figures:
        release = RELEASE_CYCLES.get(shift)
        bench.log.info("8x8 EVD, %s shift, binary32 V and U, memory latency %d: %.1f cycles per "
                       "matrix from the doorbell to the last record over %d jobs (make test%s, "
                       "tests/test_evd.test_evd8_cycles), %s", SHIFT_NAMES[shift],
                       MEMORY_LATENCY, per_matrix, CYCLE_BATCH, " with UM_LONG=1" if LONG else "",
                       f"release 1.0 stated {release:.1f} at seed {RELEASE_SEED}"
                       if release is not None else "no release figure")
        if release is not None and seed == RELEASE_SEED and round(per_matrix, 1) > release:
            slower.append(f"{SHIFT_NAMES[shift]} shift {per_matrix:.1f} against {release:.1f}")
    if seed != RELEASE_SEED:
        bench.log.info("run seed %d: not compared with the release figures", seed)
    if slower:
        raise BenchError("8x8 EVD slower than release 1.0 stated: " + ", ".join(slower))


# Plans through the model alone

def model_run(names):
    plans = {"orders": plan_orders, "special": plan_special, "cap": plan_cap,
             "asymmetry": lambda: plan_asymmetry(job.HERM_SHIFT_RESET)
             + plan_asymmetry(HERM_SHIFT_RAISED),
             "mixed": plan_mixed, "abort": lambda: plan_abort()[1:] + plan_after_abort(107),
             "accuracy": lambda: plan_accuracy(300 if LONG else 16),
             "cycles": lambda: plan_batch(evd.RAYLEIGH, 108) + plan_batch(evd.WILKINSON, 109)}

    def check(name, items):
        if name == "accuracy":
            misses = accuracy_misses(items, print)
            if misses > len(items) // 100:
                raise BenchError(f"{misses} of {len(items)} covariances miss the bounds")
        else:
            check_all(items, print)
            print(f"iterations: {iteration_summary(items)}")

    return decomp_bench.run_plans(plans, names, model_items, check)


if __name__ == "__main__":
    sys.exit(0 if model_run(sys.argv[1:]) else 1)

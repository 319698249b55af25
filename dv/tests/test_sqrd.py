"""Sorted QRD tests at the top level"""

import math
import sys

import cocotb
import numpy as np

from decomp_bench import batch_cycles, run_seed
from mdp import (ACCURACY_BOUND, LONG, NUM_RINGS, Bench, BenchError, accuracy_matrices,
                 add_every_format, fp, gaussian, job, rank_deficient, scaled, sqrd)

FORMATS_IN = (job.IN_B16, job.IN_B32, job.IN_FIXED)
FORMATS_OUT = (job.OUT_B16, job.OUT_B32)
MEMORY_LATENCY = 100
CYCLE_BATCHES = ((4, 256), (8, 64))
# Cycles per matrix that release 1.0 stated for test_cycles, measured at run seed 1
RELEASE_CYCLES = {4: 26.46, 8: 141.34}
RELEASE_SEED = 1
RATE_BATCH = 256
RATE_RING_LOG2 = 10
# Release 1.0's stated figure for 4x4 sorted QRD
RELEASE_SQRD4_CYCLES = RELEASE_CYCLES[4]
# Diagonal elements that rank deficiency makes zero, relative to the input norm
RANK_BOUND = 2.0 ** -12


def sorted_errors(region, words, scale, perm, n):
    """Normalized reconstruction error of A P = Q R and largest unitarity error of Q."""
    value, left = job.decode_region(region, job.MODE_SQRD, n, job.OUT_B32)
    reference = job.words_to_numpy(words, scale)[:, sqrd.decode_perm(perm, n)]
    recon = np.linalg.norm(left @ value - reference) / np.linalg.norm(reference)
    unitarity = np.max(np.abs(left.conj().T @ left - np.eye(n)))
    return recon, unitarity


def outcomes(bench):
    for r, state in sorted(bench.rings.items()):
        for k, outcome in sorted(state.outcomes.items()):
            yield r, k, outcome


def require_ok(bench, expected=None):
    """Every job published and ST_OK; expected is the job count, if given."""
    count = 0
    for r, k, outcome in outcomes(bench):
        if outcome.status != job.ST_OK:
            raise BenchError(f"ring {r} job {k} mode {outcome.desc.mode}: "
                             f"{job.STATUS_NAMES.get(outcome.status, outcome.status)}")
        count += 1
    if expected is not None and count != expected:
        raise BenchError(f"{count} records published, expected {expected}")
    return count


def column_map(outcome):
    return sqrd.decode_perm(outcome.record.perm, outcome.desc.order)


# Orders and formats

def plan_orders(bench):
    return add_every_format(bench, np.random.default_rng(61), 4 if LONG else 2, job.MODE_SQRD)


def check_permutations(bench):
    """Every sorted job returns a permutation, and not always the identity."""
    moved = 0
    for r, k, outcome in outcomes(bench):
        if outcome.desc.mode != job.MODE_SQRD:
            continue
        n = outcome.desc.order
        order = column_map(outcome)
        if sorted(order) != list(range(n)) or outcome.record.perm >> (3 * n):
            raise BenchError(f"ring {r} job {k}: perm 0x{outcome.record.perm:06x} is not a "
                             f"permutation of {n} columns")
        if order != list(range(n)):
            moved += 1
            bench.cover.hit(f"sqrd_perm_moved_n{n}")
        bench.cover.hit(f"sqrd_first_pivot_{order[0]}")
    return moved


@cocotb.test()
async def test_orders_and_formats(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    count = plan_orders(bench)
    await bench.start_rings()
    bench.log.info("%d sorted QRD jobs over orders 2 to 8, 3 input and 2 output formats", count)
    await bench.drain(cycles=2_500_000)
    await bench.finish()
    require_ok(bench, count)
    moved = check_permutations(bench)
    bench.log.info("%d of %d jobs returned a permutation other than the identity", moved, count)
    if not moved:
        raise BenchError("no job moved a column")


# Ties, zero columns, the zero matrix and rank deficiency

def plan_special(bench):
    rng = np.random.default_rng(62)
    bench.define_ring(0, sq_log2=8, cq_log2=8)
    bench.define_ring(1, sq_log2=8, cq_log2=8, high=True)
    bench.cases = {}

    def add(r, kind, matrix, in_fmt, out_fmt=job.OUT_B32, **detail):
        index = bench.add_job(r, matrix, in_fmt, out_fmt, mode=job.MODE_SQRD)
        bench.cases[(r, index)] = (kind, detail)

    # Equal column norms: copies, sign flips and i-multiples
    for n in range(2, 9):
        for in_fmt in FORMATS_IN:
            matrix = gaussian(rng, n)
            low, high = sorted(int(c) for c in rng.choice(n, 2, replace=False))
            matrix[:, high] = matrix[:, low]
            add(0, "copy", matrix, in_fmt, pair=(low, high))
            matrix = gaussian(rng, n)
            matrix[:, high] = -matrix[:, low]
            add(0, "negated", matrix, in_fmt, pair=(low, high))
        matrix = gaussian(rng, n)
        matrix[:, n - 1] = 1j * matrix[:, 0]
        add(0, "times i", matrix, job.IN_B32, job.OUT_B16, pair=(0, n - 1))
        if n >= 3:
            matrix = gaussian(rng, n)
            matrix[:, 1] = matrix[:, n - 1] = matrix[:, 0]
            add(0, "three copies", matrix, job.IN_FIXED, pair=(0, 1, n - 1))

    # Columns of equal norm that are not parallel
    for n in (4, 8):
        add(0, "unit columns", np.eye(n)[:, rng.permutation(n)] * (0.5 + 0.5j), job.IN_B16)
        add(0, "equal norms", np.full((n, n), 0.25 - 0.25j) * np.sign(rng.standard_normal((n, n))),
            job.IN_B32)

    # Zero columns and zero rows
    for n in range(2, 9):
        matrix = gaussian(rng, n)
        zero = int(rng.integers(n))
        matrix[:, zero] = 0
        add(1, "zero column", matrix, FORMATS_IN[n % 3], FORMATS_OUT[n % 2], zeros=(zero,))
        if n >= 3:
            matrix = gaussian(rng, n)
            zeros = sorted(int(c) for c in rng.choice(n, 2, replace=False))
            matrix[:, zeros] = 0
            add(1, "zero columns", matrix, job.IN_B32, zeros=tuple(zeros))
        matrix = gaussian(rng, n)
        matrix[int(rng.integers(n)), :] = 0
        add(1, "zero row", matrix, job.IN_FIXED)

    # The zero matrix in every format
    for n in range(2, 9):
        for in_fmt in FORMATS_IN:
            add(1, "zero matrix", np.zeros((n, n), complex), in_fmt, FORMATS_OUT[n % 2])

    # Rank N - 1 and N - 2
    for n in range(2, 9):
        for rank in (n - 1, n - 2):
            if rank < 1:
                continue
            add(0, "rank", rank_deficient(rng, n, rank), job.IN_B32, rank=rank)
            add(1, "rank", rank_deficient(rng, n, rank), FORMATS_IN[(n + rank) % 3],
                job.OUT_B16, rank=rank)
    return len(bench.cases)


def check_special(bench):
    """Tie order, zero-line flags, the zero matrix and the tail of rank-deficient R."""
    zero_line = 1 << job.FLAG_ZERO_LINE
    for (r, k), (kind, detail) in sorted(bench.cases.items()):
        outcome = bench.rings[r].outcomes[k]
        desc = outcome.desc
        n = desc.order
        order = column_map(outcome)
        where = f"ring {r} job {k} ({kind}, N={n})"
        bench.cover.hit(f"sqrd_{kind.replace(' ', '_')}")

        if kind in ("copy", "three copies"):
            positions = [order.index(c) for c in detail["pair"]]
            if positions != sorted(positions):
                raise BenchError(f"{where}: equal columns {detail['pair']} in order {order}")

        # Columns that differ in sign have equal first norms unless a real part is zero
        if kind == "negated" and order[0] == detail["pair"][1] and \
                all(fp.unpack(outcome.words[i][detail["pair"][0]][0])[1] for i in range(n)):
            raise BenchError(f"{where}: column {order[0]} chosen before its negation "
                             f"{detail['pair'][0]}")
        if kind in ("zero column", "zero columns"):
            if tuple(order[:len(detail["zeros"])]) != detail["zeros"]:
                raise BenchError(f"{where}: zero columns {detail['zeros']} not first in {order}")
        if kind.startswith("zero") and not outcome.flags & zero_line:
            raise BenchError(f"{where}: FLAG_ZERO_LINE not set")
        if kind == "zero matrix":
            value, _ = job.decode_region(outcome.region, job.MODE_SQRD, n, desc.out_fmt)
            if order != list(range(n)) or np.any(value != 0):
                raise BenchError(f"{where}: perm {order} or a nonzero R")
        if kind == "rank" and desc.in_fmt == job.IN_B32 and desc.out_fmt == job.OUT_B32:
            value, _ = job.decode_region(outcome.region, job.MODE_SQRD, n, desc.out_fmt)
            reference = job.words_to_numpy(outcome.words, outcome.scale)
            tail = np.abs(np.diag(value)[detail["rank"]:]) / np.linalg.norm(reference)
            if np.any(tail > RANK_BOUND):
                raise BenchError(f"{where}: last diagonal elements {tail} of the input norm")


@cocotb.test()
async def test_ties_zeros_and_rank(dut):
    bench = Bench(dut, read_latency=20, write_latency=20, watchdog=2_000_000)
    count = plan_special(bench)
    await bench.start_rings()
    bench.log.info("%d sorted QRD jobs with ties, zero lines, zero matrices and rank deficiency",
                   count)
    await bench.drain(cycles=1_500_000)
    await bench.finish()
    require_ok(bench, count)
    check_special(bench)
    check_permutations(bench)


# Sorted and plain QRD together

def plan_mixed(bench):
    rng = np.random.default_rng(63)
    count = 96 if LONG else 40
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=7, cq_log2=7)

    # Ring 0 alternates, the other rings draw the mode
    for r in range(NUM_RINGS):
        for index in range(count):
            mode = index % 2 if r == 0 else int(rng.random() < 0.25 * r + 0.1)
            n = int(rng.integers(2, 9))
            in_fmt = FORMATS_IN[int(rng.integers(3))]
            out_fmt = FORMATS_OUT[int(rng.integers(2))]
            bench.add_job(r, scaled(rng, n, in_fmt), in_fmt, out_fmt,
                          mode=job.MODE_SQRD if mode else job.MODE_QRD)
    return count * NUM_RINGS


def overlaps(bench):
    """Pairs of a QRD and a sorted-QRD job that were between input read and output at once."""
    intervals = {job.MODE_QRD: [], job.MODE_SQRD: []}
    read_done = {}
    for burst in bench.monitor.reads:
        if burst.id < 16 and burst.done_cycle is not None:
            read_done.setdefault(burst.addr, burst.done_cycle)
    first_write = {}
    for burst in bench.monitor.writes:
        if burst.id < 16:
            first_write.setdefault(burst.addr, burst.cycle)
    for r, k, outcome in outcomes(bench):
        desc = outcome.desc
        start, end = read_done.get(desc.in_addr), first_write.get(desc.out_addr)
        if start is not None and end is not None:
            intervals[desc.mode].append((start, end))
    pairs = 0
    for start, end in intervals[job.MODE_QRD]:
        pairs += sum(1 for other_start, other_end in intervals[job.MODE_SQRD]
                     if other_start < end and start < other_end)
    return pairs


@cocotb.test()
async def test_mixed_with_qrd(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    count = plan_mixed(bench)
    await bench.start_rings()
    bench.log.info("%d QRD and sorted QRD jobs mixed on each of %d rings", count, NUM_RINGS)
    await bench.drain(cycles=2_500_000)
    await bench.finish()
    require_ok(bench, count)
    check_permutations(bench)
    pairs = overlaps(bench)
    bench.log.info("%d pairs of a QRD and a sorted QRD job in flight together", pairs)
    bench.cover.high("sqrd_qrd_pairs_in_flight", pairs)
    if not pairs:
        raise BenchError("no QRD job was in flight together with a sorted QRD job")


# Accuracy

def accuracy_misses(log, results, count):
    """Require the bounds on at least 99% of the matrices and print every miss."""
    misses = 0
    worst = [0.0, 0.0]
    for name, recon, unitarity in results:
        worst = [max(worst[0], recon), max(worst[1], unitarity)]
        if recon > ACCURACY_BOUND or unitarity > ACCURACY_BOUND:
            misses += 1
            log(f"miss: {name} reconstruction 2^{math.log2(recon):.2f} "
                f"unitarity 2^{math.log2(unitarity):.2f}")
    log(f"accuracy: {count - misses} of {count} matrices within 2^-12, worst reconstruction "
        f"2^{math.log2(worst[0]):.2f}, worst unitarity 2^{math.log2(worst[1]):.2f}")
    return misses


@cocotb.test()
async def test_accuracy_set(dut):
    count = 300 if LONG else 16
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=6_000_000)
    for r in range(2):
        bench.define_ring(r, sq_log2=8, cq_log2=8)
    for index, matrix in enumerate(accuracy_matrices(count)):
        bench.add_job(index % 2, matrix, job.IN_B32, job.OUT_B32, mode=job.MODE_SQRD)
    await bench.start_rings()
    await bench.drain(cycles=5_000_000)
    await bench.finish(numeric=False)
    require_ok(bench, count)
    results = [(f"ring {r} job {k}",
                *sorted_errors(outcome.region, outcome.words, outcome.scale, outcome.record.perm, 8))
               for r, k, outcome in outcomes(bench)]
    misses = accuracy_misses(bench.log.info, results, count)
    if misses > count // 100:
        raise BenchError(f"{misses} of {count} matrices miss the 2^-12 bounds")


# Cycles per matrix

@cocotb.test()
async def test_cycles(dut):
    bench = Bench(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY,
                  watchdog=3_000_000)
    rng = np.random.default_rng(64)
    for r in range(len(CYCLE_BATCHES)):
        bench.define_ring(r, sq_log2=8, cq_log2=8)
    await bench.start_rings()

    # Run each batch alone, with one doorbell
    figures = []
    for r, (n, batch) in enumerate(CYCLE_BATCHES):
        for _ in range(batch):
            bench.add_job(r, gaussian(rng, n), job.IN_B32, job.OUT_B32, mode=job.MODE_SQRD)
        figures.append((n, batch, await batch_cycles(bench, r, batch, 2_000_000)))
    await bench.finish()
    require_ok(bench, sum(batch for _, batch, _ in figures))

    # Compare with the release at the run seed that it measured, to the two decimals it gave
    seed = run_seed()
    slower = []
    for n, batch, per_matrix in figures:
        bench.log.info("%dx%d sorted QRD, binary32 Q and R, memory latency %d: %.2f cycles per "
                       "matrix from the doorbell to the last record over %d jobs (make test, "
                       "tests/test_sqrd.test_cycles), release 1.0 stated %.2f at seed %d",
                       n, n, MEMORY_LATENCY, per_matrix, batch, RELEASE_CYCLES[n], RELEASE_SEED)
        if seed == RELEASE_SEED and round(per_matrix, 2) > RELEASE_CYCLES[n]:
            slower.append(f"{n}x{n} {per_matrix:.2f} against {RELEASE_CYCLES[n]:.2f}")
    if seed != RELEASE_SEED:
        bench.log.info("run seed %d: not compared with the release figures", seed)
    if slower:
        raise BenchError("sorted QRD slower than release 1.0 stated: " + ", ".join(slower))


@cocotb.test()
async def test_sqrd4_rate(dut):
    # Answer every burst exactly at the latency
    bench = Bench(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY,
                  watchdog=2_000_000)
    bench.mem.spread = 0

    # Draw the matrices of the 4x4 batch of test_cycles, which gave the release figure
    rng = np.random.default_rng(64)
    bench.define_ring(0, sq_log2=RATE_RING_LOG2, cq_log2=RATE_RING_LOG2)
    for _ in range(RATE_BATCH):
        bench.add_job(0, gaussian(rng, 4), job.IN_B32, job.OUT_B32, mode=job.MODE_SQRD)
    await bench.start_rings()
    per_matrix = await batch_cycles(bench, 0, RATE_BATCH, 1_000_000, interval=100)
    await bench.finish()
    require_ok(bench, RATE_BATCH)
    bench.log.info("4x4 sorted QRD, binary32 in and out, latency %d: %.2f cycles per matrix "
                   "from the B of the SQ_PROD write to the B of the last record over %d jobs, "
                   "release 1.0 stated %.2f", MEMORY_LATENCY, per_matrix, RATE_BATCH,
                   RELEASE_SQRD4_CYCLES)
    if round(per_matrix, 2) > RELEASE_SQRD4_CYCLES:
        raise BenchError(f"4x4 sorted QRD rate {per_matrix:.2f} cycles per matrix, release 1.0 "
                         f"stated {RELEASE_SQRD4_CYCLES:.2f}")


# The accuracy set through the model alone

def model_accuracy(count=300):
    results = []
    for index, matrix in enumerate(accuracy_matrices(count)):
        desc, data = job.make_job(matrix, job.IN_B32, job.OUT_B32, 0, 0x10000, index,
                                  job.MODE_SQRD)
        outcome = job.run_job(desc, lambda addr, length: data[addr:addr + length], 0, 1 << 20)
        if outcome.status != job.ST_OK:
            raise BenchError(f"matrix {index}: {job.STATUS_NAMES[outcome.status]}")
        results.append((f"matrix {index}", *sorted_errors(outcome.region, outcome.words,
                                                          outcome.scale, outcome.record.perm, 8)))
        if (index + 1) % 50 == 0:
            print(f"{index + 1} of {count} matrices", flush=True)
    misses = accuracy_misses(print, results, count)
    return misses <= count // 100


if __name__ == "__main__":
    sys.exit(0 if model_accuracy(int(sys.argv[1]) if len(sys.argv) > 1 else 300) else 1)

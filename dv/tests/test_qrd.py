"""QRD tests at the top level"""

import math

import cocotb
import numpy as np

from mdp import (ACCURACY_BOUND, LONG, Bench, BenchError, add_every_format, conditioned, gaussian,
                 job)

FORMATS_IN = (job.IN_B16, job.IN_B32, job.IN_FIXED)


def b32_matrix(n, parts):
    """Raw binary32 input from a list of part bit patterns, repeated to fill the matrix."""
    words = [parts[i % len(parts)] for i in range(2 * n * n)]
    return b"".join(word.to_bytes(4, "little") for word in words)


def b16_matrix(n, parts):
    words = [parts[i % len(parts)] for i in range(2 * n * n)]
    return b"".join(word.to_bytes(2, "little") for word in words)


def plan_orders(bench):
    return add_every_format(bench, np.random.default_rng(21), 4 if LONG else 1)


def require_ok(bench):
    for r, state in bench.rings.items():
        for k, outcome in state.outcomes.items():
            if outcome.status != job.ST_OK:
                raise BenchError(f"ring {r} job {k}: {job.STATUS_NAMES[outcome.status]}")


@cocotb.test()
async def test_orders_and_formats(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=2_000_000)
    count = plan_orders(bench)
    await bench.start_rings()
    bench.log.info("%d jobs over orders 2 to 8, 3 input and 2 output formats", count)
    await bench.drain(cycles=1_500_000)
    await bench.finish()
    require_ok(bench)


def plan_special(bench):
    rng = np.random.default_rng(22)
    bench.define_ring(0)
    bench.define_ring(1, high=True)

    # Zero matrices and zero lines
    for n in (2, 5, 8):
        for in_fmt in FORMATS_IN:
            bench.add_job(0, np.zeros((n, n), complex), in_fmt, job.OUT_B32)
    for n, row, column in ((4, 2, None), (8, 7, None), (3, None, 0), (6, None, 5), (7, 0, 6)):
        matrix = gaussian(rng, n)
        if row is not None:
            matrix[row, :] = 0
        if column is not None:
            matrix[:, column] = 0
        bench.add_job(0, matrix, job.IN_B32, job.OUT_B32)
        bench.add_job(0, matrix, job.IN_FIXED, job.OUT_B16)
    single = np.zeros((5, 5), complex)
    single[3, 1] = -0.75 + 0.25j
    bench.add_job(0, single, job.IN_B16, job.OUT_B32)

    # Largest and smallest binary32 parts
    bench.add_job(1, gaussian(rng, 4, 1e38), job.IN_B32, job.OUT_B32)
    bench.add_job(1, gaussian(rng, 8, 1e38), job.IN_B32, job.OUT_B16)
    bench.add_job(1, gaussian(rng, 4, 1e-36), job.IN_B32, job.OUT_B32)
    bench.add_job(1, gaussian(rng, 4, 1e-36), job.IN_B32, job.OUT_B16)
    bench.add_raw(1, b32_matrix(3, [0x00000001, 0x807FFFFF, 0x3F800000, 0x80000000]), job.IN_B32, 3)
    bench.add_raw(1, b32_matrix(4, [0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x3F800000]), job.IN_B32, 4)
    spread = gaussian(rng, 6)
    spread[0, 0] = 2.0 ** 100
    spread[5, 5] = 2.0 ** -100
    bench.add_job(1, spread, job.IN_B32, job.OUT_B32)

    # Largest and smallest binary16 parts, subnormals included
    bench.add_raw(1, b16_matrix(4, [0x7BFF, 0xFBFF, 0x0001, 0x8200]), job.IN_B16, 4, job.OUT_B16)
    bench.add_raw(1, b16_matrix(8, [0x7BFF, 0x7800, 0xFBFF, 0x3C00]), job.IN_B16, 8, job.OUT_B16)
    bench.add_raw(1, b16_matrix(5, [0x0001, 0x8003, 0x03FF, 0x0000]), job.IN_B16, 5, job.OUT_B16)
    bench.add_raw(1, b16_matrix(5, [0x0001, 0x8003, 0x03FF, 0x0000]), job.IN_B16, 5, job.OUT_B32)

    # Block exponents at both ends of the fixed format
    for block_exp in (127, -128, 0, -15, 100):
        scale = 0.4 * 2.0 ** block_exp
        bench.add_job(1, gaussian(rng, 4, scale), job.IN_FIXED, job.OUT_B32, block_exp=block_exp)
        bench.add_job(1, gaussian(rng, 3, scale), job.IN_FIXED, job.OUT_B16, block_exp=block_exp)
    bench.add_raw(1, b16_matrix(2, [0x8000, 0x7FFF, 0x8000, 0x0001]), job.IN_FIXED, 2,
                  block_exp=127)

    # Set every reserved descriptor bit
    for n in (2, 7):
        index = bench.add_job(0, gaussian(rng, n), job.IN_B32, job.OUT_B32)
        bench.rings[0].specs[index].reserved_ones = True



def special_flags(bench):
    """Flags raised over the special jobs; every job must end ST_OK."""
    require_ok(bench)
    flags = 0
    for state in bench.rings.values():
        for outcome in state.outcomes.values():
            flags |= outcome.flags
    for flag in (job.FLAG_ZERO_LINE, job.FLAG_SATURATED, job.FLAG_UNDERFLOW):
        if not flags >> flag & 1:
            raise BenchError(f"no special job raised flag bit {flag}")
    return flags


@cocotb.test()
async def test_special_inputs(dut):
    bench = Bench(dut, read_latency=20, write_latency=20, watchdog=1_000_000)
    plan_special(bench)
    await bench.start_rings()
    bench.log.info("%d special jobs", sum(len(s.specs) for s in bench.rings.values()))
    await bench.drain(cycles=800_000)
    await bench.finish()
    special_flags(bench)


def plan_accuracy(bench):
    count = 300 if LONG else 16
    rng = np.random.default_rng(4242)
    for r in range(2):
        bench.define_ring(r, sq_log2=8, cq_log2=8)

    # Build complex 8x8 matrices with condition numbers up to 1,000
    for index in range(count):
        cond = 10.0 ** rng.uniform(0, 3)
        bench.add_job(index % 2, conditioned(rng, 8, cond), job.IN_B32, job.OUT_B32)
    return count


def accuracy_misses(bench, count):
    """Require the bounds on at least 99% of the matrices and print every miss."""
    misses = []
    worst = [0.0, 0.0]
    for r, state in bench.rings.items():
        for k, outcome in state.outcomes.items():
            value, left = job.decode_region(outcome.region, 0, 8, job.OUT_B32)
            reference = job.words_to_numpy(outcome.words, outcome.scale)
            recon = np.linalg.norm(left @ value - reference) / np.linalg.norm(reference)
            unitarity = np.max(np.abs(left.conj().T @ left - np.eye(8)))
            worst = [max(worst[0], recon), max(worst[1], unitarity)]
            if recon > ACCURACY_BOUND or unitarity > ACCURACY_BOUND:
                misses.append((r, k, recon, unitarity))
                bench.log.info("miss: ring %d job %d reconstruction 2^%.2f unitarity 2^%.2f",
                               r, k, math.log2(recon), math.log2(unitarity))
    bench.log.info("accuracy: %d of %d matrices within 2^-12, worst reconstruction 2^%.2f, "
                   "worst unitarity 2^%.2f", count - len(misses), count,
                   math.log2(worst[0] or 2.0 ** -99), math.log2(worst[1] or 2.0 ** -99))
    if len(misses) > count // 100:
        raise BenchError(f"{len(misses)} of {count} matrices miss the 2^-12 bounds")


@cocotb.test()
async def test_accuracy_set(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=4_000_000)
    count = plan_accuracy(bench)
    await bench.start_rings()
    await bench.drain(cycles=3_000_000)
    await bench.finish(numeric=False)
    accuracy_misses(bench, count)

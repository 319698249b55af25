"""Validation and screening tests"""

import cocotb
import numpy as np

from mdp import Bench, BenchError, RingSetup, gaussian, job

NAN_B32 = (0x7FC00000, 0x7F800000, 0xFF800000, 0x7F800001, 0xFFFFFFFF)
NAN_B16 = (0x7E00, 0x7C00, 0xFC00, 0x7C01, 0xFFFF)
FORMATS = (job.IN_B16, job.IN_B32, job.IN_FIXED)


def descriptor(bench, r, order=4, in_fmt=job.IN_B32, out_fmt=job.OUT_B32, mode=job.MODE_QRD,
               in_offset=0, out_offset=0, matrix=None, **fields):
    """Descriptor with fresh areas, shifted by the given offsets."""
    size_order = order if 2 <= order <= 8 else 8
    in_addr = bench.alloc(r, job.input_size(size_order, in_fmt)) + in_offset
    out_addr = bench.alloc(r, job.region_size(min(mode, 3), size_order, out_fmt)) + out_offset
    tag = 0x5000_0000 | (r << 24) | len(bench.rings[r].specs)
    desc = job.Descriptor(in_addr=in_addr, out_addr=out_addr, tag=tag, mode=mode, order=order,
                          in_fmt=in_fmt, out_fmt=out_fmt, **fields)
    if matrix is None:
        matrix = gaussian(bench.rng, size_order)
    block_exp = job.block_exp_for(matrix) if in_fmt == job.IN_FIXED else 0
    desc.block_exp = block_exp & 0xFF
    data = job.encode_input(matrix, in_fmt if in_fmt != 3 else job.IN_B32, block_exp)
    return desc, data


def add(bench, r, expected, **kwargs):
    desc, data = descriptor(bench, r, **kwargs)
    index = bench.add_descriptor(r, desc, data)
    bench.expected[(r, index)] = expected


def plan_validation(bench):
    rng = np.random.default_rng(41)
    bench.expected = {}
    bench.define_ring(0)
    setup = bench.rings[0].setup

    # Keep the start of the window free for the cases below its base
    bench.alloc(0, 0x2000)

    # One case of every class, with good jobs between them
    cases = [
        (job.ST_BAD_MODE, dict(mode=4)),
        (job.ST_BAD_MODE, dict(mode=15, order=9, in_offset=8)),
        (job.ST_BAD_MODE, dict(in_fmt=3)),
        (job.ST_BAD_ORDER, dict(order=0)),
        (job.ST_BAD_ORDER, dict(order=1)),
        (job.ST_BAD_ORDER, dict(order=9, out_offset=16)),
        (job.ST_BAD_ORDER, dict(order=15, mode=job.MODE_EVD, iter_cap=0)),
        (job.ST_BAD_ITER_CAP, dict(mode=job.MODE_EVD, iter_cap=0, in_offset=4)),
        (job.ST_BAD_ITER_CAP, dict(mode=job.MODE_EVD, iter_cap=65)),
        (job.ST_BAD_ITER_CAP, dict(mode=job.MODE_EVD, iter_cap=127)),
        (job.ST_MISALIGNED, dict(in_offset=16)),
        (job.ST_MISALIGNED, dict(out_offset=8)),
        (job.ST_MISALIGNED, dict(in_offset=1, out_offset=31)),
        (job.ST_OK, dict(iter_cap=0)),
        (job.ST_OK, dict(iter_cap=127, shift_sel=1)),
    ]
    for expected, fields in cases:
        add(bench, 0, expected, **fields)
        bench.add_job(0, gaussian(rng, int(rng.integers(2, 9))))

    # Window edges: below the base, at the limit and one beat past it
    limit = setup.win_limit
    in_size = job.input_size(4, job.IN_B32)
    out_size = job.region_size(job.MODE_QRD, 4, job.OUT_B32)
    for expected, in_addr, out_addr in (
            (job.ST_WINDOW, setup.win_base - 32, None),
            (job.ST_MISALIGNED, setup.win_base - 0x1000 - 16, None),
            (job.ST_WINDOW, None, setup.win_base - 64),
            (job.ST_OK, limit - out_size - in_size, limit - out_size)):
        desc, data = descriptor(bench, 0)
        desc.in_addr = in_addr if in_addr is not None else desc.in_addr
        desc.out_addr = out_addr if out_addr is not None else desc.out_addr
        index = bench.add_descriptor(0, desc, data)
        bench.expected[(0, index)] = expected

    # Ranges one beat past the limit, on a ring of their own so that no valid job is near them
    bench.define_ring(2)
    limit = bench.rings[2].setup.win_limit
    for in_addr, out_addr in ((limit - in_size + 32, None), (None, limit - out_size + 32)):
        desc, data = descriptor(bench, 2)
        desc.in_addr = in_addr if in_addr is not None else desc.in_addr
        desc.out_addr = out_addr if out_addr is not None else desc.out_addr
        index = bench.add_descriptor(2, desc, data)
        bench.expected[(2, index)] = job.ST_WINDOW
    add(bench, 2, job.ST_OK)

    # A window at the top of the address space, where a 40-bit sum would wrap
    top = 1 << job.ADDR_W
    bench.define_ring(1, RingSetup(sq_base=0x0500_0000, sq_log2=5, cq_base=0x0510_0000, cq_log2=5,
                                   win_base=top - 0x10_0000, win_limit=top - 32,
                                   data_base=top - 0x10_0000))
    add(bench, 1, job.ST_OK)
    desc, data = descriptor(bench, 1)
    desc.in_addr = top - 32
    index = bench.add_descriptor(1, desc)
    bench.expected[(1, index)] = job.ST_WINDOW
    desc, data = descriptor(bench, 1)
    desc.out_addr = top - 128
    index = bench.add_descriptor(1, desc, data)
    bench.expected[(1, index)] = job.ST_WINDOW
    add(bench, 1, job.ST_OK, order=8)


def plan_build_modes(bench):
    """EVD and GMD of every order, expected as the model gives them with this build's modes."""
    rng = np.random.default_rng(43)
    bench.expected = {}
    bench.define_ring(3)
    setup = bench.rings[3].setup

    def add_model(**fields):
        desc, data = descriptor(bench, 3, **fields)
        result = job.run_job(desc, lambda addr, length: data[addr - desc.in_addr:
                                                             addr - desc.in_addr + length],
                             setup.win_base, setup.win_limit)
        index = bench.add_descriptor(3, desc, data)
        bench.expected[(3, index)] = result.status

    # Reserved mode codes are rejected whatever the build runs
    for mode in range(4, 16):
        add(bench, 3, job.ST_BAD_MODE, mode=mode, order=int(rng.integers(2, 9)))

    # Hermitian inputs pass the screen, so EVD ends as validation rule 6 decides
    for order, in_fmt, fields in ((4, job.IN_B32, dict(iter_cap=1)),
                                  (4, job.IN_B16, dict(iter_cap=64, shift_sel=1)),
                                  (8, job.IN_FIXED, dict(iter_cap=20)),
                                  (3, job.IN_B32, dict(iter_cap=64, shift_sel=1))):
        h = gaussian(rng, order)
        add_model(mode=job.MODE_EVD, order=order, in_fmt=in_fmt, matrix=h @ h.conj().T,
                  **fields)

    # A Gaussian input fails the screen once EVD runs
    add_model(mode=job.MODE_EVD, order=5, iter_cap=64)

    # GMD of every order
    for order in range(2, 9):
        add_model(mode=job.MODE_GMD, order=order, in_fmt=FORMATS[order % 3],
                  out_fmt=order % 2)
        bench.add_job(3, gaussian(rng, int(rng.integers(2, 9))))


def plan_nonfinite(bench):
    rng = np.random.default_rng(42)
    bench.expected = {}
    bench.define_ring(2)

    # Put each NaN or infinity pattern at the first, an imaginary and the last part
    for n in (2, 5, 8):
        for position in (0, 3, 2 * n * n - 1):
            for pattern in NAN_B32:
                parts = np.frombuffer(job.encode_input(gaussian(rng, n), job.IN_B32), "<u4").copy()
                parts[position] = pattern
                bench.add_raw(2, parts.tobytes(), job.IN_B32, n)
                bench.expected[(2, len(bench.rings[2].specs) - 1)] = job.ST_NONFINITE
            for pattern in NAN_B16:
                parts = np.frombuffer(job.encode_input(gaussian(rng, n), job.IN_B16), "<u2").copy()
                parts[position] = pattern
                bench.add_raw(2, parts.tobytes(), job.IN_B16, n, job.OUT_B16)
                bench.expected[(2, len(bench.rings[2].specs) - 1)] = job.ST_NONFINITE
        bench.add_job(2, gaussian(rng, n))

    # Ignore NaN patterns in the padding after the last element
    for n, in_fmt in ((3, job.IN_B32), (3, job.IN_B16), (5, job.IN_B16), (7, job.IN_FIXED)):
        data = job.encode_input(gaussian(rng, n), in_fmt)
        used = n * n * job.in_element_bytes(in_fmt)
        data = data[:used] + b"\xff" * (len(data) - used)
        if len(data) == used:
            raise BenchError("case without padding")
        bench.add_raw(2, data, in_fmt, n)
        bench.expected[(2, len(bench.rings[2].specs) - 1)] = job.ST_OK

    # Fixed input has no NaN or infinity
    parts = np.array([0x7FFF, 0x8000, 0xFFFF, 0x7C00] * 8, "<u2")
    bench.add_raw(2, parts.tobytes(), job.IN_FIXED, 4)
    bench.expected[(2, len(bench.rings[2].specs) - 1)] = job.ST_OK


def check_expected(bench):
    for (r, index), expected in bench.expected.items():
        outcome = bench.rings[r].outcomes.get(index)
        if outcome is None or outcome.status != expected:
            seen = "no record" if outcome is None else job.STATUS_NAMES[outcome.status]
            raise BenchError(f"ring {r} job {index}: {seen}, expected {job.STATUS_NAMES[expected]}")
    bench.log.info("%d directed statuses as expected", len(bench.expected))


async def run_plan(dut, plan, message=None, *args):
    """Queue a plan on a new bench, run it to the end and check the expected statuses."""
    bench = Bench(dut, read_latency=30, write_latency=30, watchdog=1_500_000)
    plan(bench)
    await bench.start_rings()
    if message is not None:
        bench.log.info(message, *args)
    await bench.drain(cycles=1_000_000)
    await bench.finish()
    check_expected(bench)
    return bench


@cocotb.test()
async def test_validation(dut):
    await run_plan(dut, plan_validation)


@cocotb.test()
async def test_build_modes(dut):
    await run_plan(dut, plan_build_modes,
                   "EVD and GMD of every order with modes %s and GMD orders %s supported",
                   sorted(job.SUPPORTED_MODES), sorted(job.SUPPORTED_GMD_ORDERS))


@cocotb.test()
async def test_nonfinite(dut):
    bench = await run_plan(dut, plan_nonfinite)

    # Read each screened input exactly once
    for (r, index), expected in bench.expected.items():
        for key in bench.rings[r].model.jobs[index].reads:
            if bench.input_reads[key] != 1:
                raise BenchError(f"input burst {key} of job {index} read "
                                 f"{bench.input_reads[key]} times")

"""Flow control tests"""

import cocotb
import numpy as np

from mdp import CQ_PROD, NUM_RINGS, SCALE, SQ_CONS, Bench, BenchError, gaussian, job

RATE_SLACK = 1.15
FULL = (0, 1)
OTHERS = (2, 3)
QUOTA = 32
STALL = 4_000 * SCALE


def batch_cycles(bench, rings, first_record):
    """Cycles from the first doorbell of a batch to its last record, and first to last record."""
    start = min(bench.rings[r].doorbell_cycle for r in rings)
    records = [b.b_cycle for r in rings for b in bench.rings[r].record_bursts
               if b.first + b.count > first_record[r]]
    return max(records) - start, max(records) - min(records)


def add_batch(bench, rng, rings, count):
    for r in rings:
        for _ in range(count):
            bench.add_job(r, gaussian(rng, int(rng.integers(2, 5))), job.IN_B16, job.OUT_B32)


async def held_entries(bench, r):
    return (await bench.rread(r, SQ_CONS) - await bench.rread(r, CQ_PROD)) & 0xFFFF


@cocotb.test()
async def test_full_completion_rings(dut):
    bench = Bench(dut, read_latency=60, write_latency=60, watchdog=3_000_000)
    rng = np.random.default_rng(71)
    # Reserve a quarter of the table for each ring, so that rings 2 and 3 have the same
    # entries whether rings 0 and 1 are idle or full
    for r in FULL:
        bench.define_ring(r, sq_log2=8, cq_log2=2, quota=QUOTA)
    for r in OTHERS:
        bench.define_ring(r, sq_log2=7, cq_log2=7, quota=QUOTA)
    bench.check_quotas = True
    await bench.start_rings()

    # Measure rings 2 and 3 alone
    add_batch(bench, rng, OTHERS, 30 * SCALE)
    first = {r: 0 for r in OTHERS}
    await bench.drain(list(OTHERS), cycles=1_000_000, interval=50)
    alone, alone_span = batch_cycles(bench, OTHERS, first)
    bench.log.info("rings 2 and 3 alone: %d cycles for %d jobs, %d from first to last record",
                   alone, 60 * SCALE, alone_span)

    # Fill the completion rings of rings 0 and 1 and leave them full
    for r in FULL:
        for _ in range(50 * SCALE):
            bench.add_job(r, gaussian(rng, int(rng.integers(2, 5))))
        await bench.push(r)
    await bench.wait_until(lambda: all(bench.rings[r].published >= 4 for r in FULL), 200_000,
                           "completion rings of rings 0 and 1 full")
    await bench.clocks(3_000)

    # Run the same load on rings 2 and 3
    first = {r: bench.rings[r].submitted for r in OTHERS}
    add_batch(bench, rng, OTHERS, 30 * SCALE)
    task = cocotb.start_soon(bench.drain(list(OTHERS), cycles=1_000_000, interval=50))
    held_max = 0
    while not task.done():
        for r in FULL:
            held = await held_entries(bench, r)
            held_max = max(held_max, held)
            if held > QUOTA:
                raise BenchError(f"ring {r} holds {held} entries with a quota of {QUOTA} and "
                                 f"no shared entry")
        await bench.clocks(300)
    await task
    beside, beside_span = batch_cycles(bench, OTHERS, first)
    bench.log.info("rings 2 and 3 beside two full rings: %d cycles, %d from first to last "
                   "record; rings 0 and 1 each held up to %d entries", beside, beside_span,
                   held_max)
    for r in FULL:
        if bench.rings[r].published != 4:
            raise BenchError(f"ring {r} published {bench.rings[r].published} records into 4 slots")
    if beside > RATE_SLACK * alone:
        raise BenchError(f"rings 2 and 3 took {beside} cycles beside two full rings, "
                         f"{alone} alone")

    # Release rings 0 and 1
    await bench.drain(cycles=1_500_000, interval=50)
    await bench.finish()


@cocotb.test()
async def test_store_stall(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    rng = np.random.default_rng(72)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=6, cq_log2=6)
        for _ in range(6 * SCALE):
            bench.add_job(r, gaussian(rng, 8), job.IN_B32, job.OUT_B32)
    await bench.start_rings()
    for r in range(NUM_RINGS):
        await bench.push(r)
    write = bench.mem.write_if

    # Stall the write data channel once storing has begun
    await bench.wait_until(lambda: any(b.id < 16 for b in bench.monitor.writes), 200_000,
                           "first output burst")
    write.w_channel.pause = True
    stall = bench.cycle
    await bench.clocks(STALL)
    started = [b for b in bench.monitor.writes if b.id < 16 and b.cycle >= stall]
    bench.cover.high("output_bursts_started_in_stall", len(started))
    bench.log.info("W stalled for %d cycles, %d output bursts started meanwhile", STALL,
                   len(started))
    write.w_channel.pause = False

    # Stall both write address and data later on
    await bench.clocks(3_000)
    write.aw_channel.pause = True
    write.w_channel.pause = True
    await bench.clocks(STALL // 2)
    write.aw_channel.pause = False
    write.w_channel.pause = False

    await bench.drain(cycles=2_000_000)
    await bench.finish()
    if len(started) < 3:
        bench.log.warning("cover: fewer than three jobs began storing during the stall")

"""Flow control tests"""

import cocotb
import numpy as np

from mdp import (CNT_INDEX_ERROR, CNT_REFUSED, CQ_CONS, CQ_PROD, JOB_ENTRIES, NUM_RINGS, SCALE,
                 SQ_CONS, STATUS, STATUS_BUSY, STATUS_REFUSED, Bench, BenchError, gaussian, job)

RATE_SLACK = 1.15
FULL = (0, 1)
OTHERS = (2, 3)
QUOTA = 32
STALL = 4_000 * SCALE

# Completion-ring room
ROOM_HOLD_JOBS = 160
ROOM_BATCH = 30 * SCALE
MIXED_MODES = (job.MODE_QRD, job.MODE_SQRD, job.MODE_EVD, job.MODE_GMD)
STALE_CQ_CONS = 0x0100

# A stale CQ_CONS on a ring that holds every job-table entry behind a slow head job. Its first
# pass fills the completion ring, so that the pass ends at CQ_CONS 0x0100.
SHARED_PASS = 256
SHARED_FAR_CQ_CONS = 0x8000
SHARED_JOBS = 4
SHARED_LIMIT = 30_000

# 4x4 QRD behind a completion ring of 32 records at the rate tests' memory latency
SMALL_CQ_LOG2 = 5
SMALL_CQ_BATCH = 128
SMALL_CQ_FIRST = 32
SMALL_CQ_LAST = 96
SMALL_CQ_LIMIT = 23
MEMORY_LATENCY = 100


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


def add_mixed(bench, rng, rings, count, orders=range(2, 6)):
    """QRD, sorted-QRD, EVD and GMD jobs of random order and format."""
    orders = list(orders)
    for r in rings:
        for _ in range(count):
            n = int(rng.choice(orders))
            mode = int(rng.choice(MIXED_MODES))
            matrix = gaussian(rng, n)
            if mode == job.MODE_EVD:
                matrix = matrix @ matrix.conj().T / n
                matrix = (matrix + matrix.conj().T) / 2
            bench.add_job(r, matrix, int(rng.integers(3)), int(rng.integers(2)), mode=mode,
                          iter_cap=int(rng.integers(1, 65)), shift_sel=int(rng.integers(2)))


@cocotb.test()
async def test_full_cq_shared_table(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    rng = np.random.default_rng(74)

    # Every quota 0, and ring 0 with more jobs than the table behind 4 records
    bench.define_ring(0, sq_log2=8, cq_log2=2)
    for r in (1, 2, 3):
        bench.define_ring(r, sq_log2=7, cq_log2=7, weight=r)
    for _ in range(ROOM_HOLD_JOBS):
        bench.add_job(0, gaussian(rng, 2), job.IN_B16, job.OUT_B16)
    bench.check_quotas = True
    bench.check_room = True
    await bench.start_rings()
    state = bench.rings[0]

    # Fill ring 0's completion ring and consume nothing
    await bench.push(0)
    await bench.wait_until(lambda: state.published >= 4, 200_000, "completion ring 0 full")
    await bench.clocks(2_000)
    bench.log.info("ring 0 full with %d records, %d descriptors fetched", state.published,
                   state.fetched)

    # Run a long mixed batch on rings 1 to 3 beside it
    add_mixed(bench, rng, (1, 2, 3), ROOM_BATCH)
    await bench.drain([1, 2, 3], cycles=1_500_000, interval=50)
    fetched = await bench.rread(0, SQ_CONS)
    published = await bench.rread(0, CQ_PROD)
    bench.log.info("rings 1 to 3 completed %d jobs while ring 0 fetched %d descriptors and "
                   "published %d records", 3 * ROOM_BATCH, fetched, published)
    if published != 4:
        raise BenchError(f"ring 0 published {published} records into 4 slots")
    if fetched > 4:
        raise BenchError(f"ring 0 fetched {fetched} descriptors with no free completion slot")
    if await bench.rread(0, STATUS) & STATUS_BUSY:
        raise BenchError("ring 0 still holds a job-table entry with its completion ring full")

    # Consume ring 0 and let it finish in order
    await bench.drain(cycles=1_500_000, interval=50)
    await bench.finish()
    if state.published != ROOM_HOLD_JOBS:
        raise BenchError(f"ring 0 published {state.published} of {ROOM_HOLD_JOBS} records")


@cocotb.test()
async def test_stale_cq_cons(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    rng = np.random.default_rng(75)
    bench.define_ring(0, sq_log2=6, cq_log2=4)
    for r in (1, 2, 3):
        bench.define_ring(r, sq_log2=6, cq_log2=5)
    bench.check_quotas = True
    bench.check_room = True
    await bench.start_rings()

    # Run a first pass on ring 0, then disable it and enable it again, which clears the indices
    state = bench.rings[0]
    for _ in range(24):
        bench.add_job(0, gaussian(rng, 3), job.IN_B32, job.OUT_B16)
    await bench.drain([0], interval=50)
    old = state.cq_cons
    await bench.disable(0)
    await bench.wait_status(0, STATUS_BUSY, 0, what="ring 0 idle")
    await bench.enable(0)
    errors_before = await bench.read(CNT_INDEX_ERROR)
    refused_before = await bench.read(CNT_REFUSED)

    # Start the other rings, so that they are busy when the old value arrives
    add_mixed(bench, rng, (1, 2, 3), 20 * SCALE)
    for r in (1, 2, 3):
        await bench.push(r)
    await bench.wait_until(lambda: all(bench.rings[r].fetched for r in (1, 2, 3)), 20_000,
                           "rings 1 to 3 fetching")

    # Write the CQ_CONS of the first pass late, which the block must refuse
    if await bench.write_cq_cons(0, STALE_CQ_CONS, cq_prod=0):
        raise BenchError("the bench took a stale CQ_CONS as valid")
    readback = await bench.rread(0, CQ_CONS)
    errors = await bench.read(CNT_INDEX_ERROR) - errors_before
    bench.log.info("ring 0: CQ_CONS %d written after a pass that ended at %d, reads back %d, "
                   "%d index errors counted", STALE_CQ_CONS, old, readback, errors)
    if readback != 0:
        raise BenchError(f"ring 0 CQ_CONS reads {readback} after a refused write, expected 0")
    if errors != 1:
        raise BenchError(f"the stale CQ_CONS counted {errors} times as an index error, "
                         f"expected once")

    # Check that the refusal is not reported as a refused register write
    refused = await bench.read(CNT_REFUSED) - refused_before
    if refused or await bench.rread(0, STATUS) & STATUS_REFUSED:
        raise BenchError(f"the stale CQ_CONS shows in STATUS.REFUSED or CNT_REFUSED (+{refused})")

    # Ring 0 runs its new pass beside the busy rings
    for _ in range(16):
        bench.add_job(0, gaussian(rng, 2))
    await bench.push(0)
    await bench.drain([0], cycles=200_000, interval=50)
    others = [bench.rings[r].published for r in (1, 2, 3)]
    bench.log.info("ring 0 completed %d jobs in cycle %d, rings 1 to 3 had published %s",
                   state.published, bench.cycle, others)
    if all(bench.rings[r].published >= bench.rings[r].due() for r in (1, 2, 3)):
        bench.log.warning("rings 1 to 3 finished before ring 0, so they were not busy throughout")

    # Let everything drain, which counts no further index error
    await bench.drain(cycles=1_500_000, interval=50)
    await bench.finish()
    errors = await bench.read(CNT_INDEX_ERROR) - errors_before
    if errors != 1:
        raise BenchError(f"{errors} index errors counted after the refused write, expected 1")


@cocotb.test()
async def test_stale_cq_cons_shared_entries(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    rng = np.random.default_rng(77)
    bench.define_ring(0, sq_log2=8, cq_log2=8)
    bench.define_ring(1, sq_log2=4, cq_log2=4)
    bench.check_quotas = True
    bench.check_room = True

    # Put a slow GMD job ahead of rejected ones, whose records wait behind it in ring order
    bench.add_job(0, gaussian(rng, 8), mode=job.MODE_GMD)
    for _ in range(SHARED_PASS - 1):
        bench.add_job(0, gaussian(rng, 2), job.IN_B16, job.OUT_B16, order=9)
    for _ in range(SHARED_JOBS):
        bench.add_job(1, gaussian(rng, 2), job.IN_B16, job.OUT_B16)
    await bench.start_rings()
    state = bench.rings[0]
    head = state.specs[0].desc
    await bench.push(0)

    # Wait until ring 0 holds every entry of the table
    await bench.wait_until(lambda: len(state.model.jobs) >= JOB_ENTRIES or state.published,
                           50_000, "ring 0 holding the job table")
    await bench.clocks(200)
    fetched = await bench.rread(0, SQ_CONS)
    held = bench.held()[0]
    bench.cover.high("entries_held_at_refused_cq_cons", held)
    bench.log.info("cycle %d: ring 0 holds %d entries, SQ_CONS %d, %d records published",
                   bench.cycle, held, fetched, state.published)
    if state.published or fetched != JOB_ENTRIES or held != JOB_ENTRIES:
        raise BenchError(f"ring 0 published {state.published} records and fetched {fetched} "
                         f"descriptors, expected none and {JOB_ENTRIES} behind the head job")

    # Write a CQ_CONS far from the ring, which the block must refuse
    if await bench.write_cq_cons(0, SHARED_FAR_CQ_CONS, cq_prod=0):
        raise BenchError("the bench took a stale CQ_CONS as valid")
    readback = await bench.rread(0, CQ_CONS)
    errors = await bench.read(CNT_INDEX_ERROR)
    bench.log.info("cycle %d: CQ_CONS 0x%04x written on ring 0, reads back %d, %d index errors",
                   bench.last_axil_b(), SHARED_FAR_CQ_CONS, readback, errors)
    if readback != 0 or errors != 1:
        raise BenchError(f"ring 0 CQ_CONS reads {readback} and CNT_INDEX_ERROR {errors} after a "
                         f"refused write, expected 0 and 1")

    # Ring 1 must complete its jobs as soon as ring 0 frees entries
    await bench.push(1)
    doorbell = bench.rings[1].doorbell_cycle
    await bench.drain([1], cycles=SHARED_LIMIT, interval=50)
    last = max(b.b_cycle for b in bench.rings[1].record_bursts)
    head_stored = max((b.b_cycle for b in bench.monitor.writes
                       if b.id < 16 and b.addr == head.out_addr and b.b_cycle is not None),
                      default=None)
    bench.log.info("ring 1 completed %d jobs %d cycles after its doorbell (limit %d), ring 0's "
                   "head job stored in cycle %s", SHARED_JOBS, last - doorbell, SHARED_LIMIT,
                   head_stored)
    if last - doorbell > SHARED_LIMIT:
        raise BenchError(f"ring 1 took {last - doorbell} cycles, limit {SHARED_LIMIT}")

    # Ring 0 completes every job in ring order
    await bench.drain([0], cycles=200_000, interval=50)
    await bench.finish()
    if state.published != SHARED_PASS or state.cq_cons != SHARED_PASS:
        raise BenchError(f"ring 0 published {state.published} and consumed {state.cq_cons} "
                         f"of {SHARED_PASS} records")
    if state.outcomes[0].status != job.ST_OK:
        raise BenchError(f"ring 0 head job ended {job.STATUS_NAMES[state.outcomes[0].status]}")

    # Enable ring 0 again, keep both rings busy and write the old CQ_CONS late
    await bench.disable(0)
    await bench.wait_status(0, STATUS_BUSY, 0, what="ring 0 idle")
    await bench.enable(0)
    for _ in range(16):
        bench.add_job(0, gaussian(rng, 3), job.IN_B32, job.OUT_B16)
    for _ in range(24):
        bench.add_job(1, gaussian(rng, int(rng.integers(2, 6))))
    await bench.push(1)
    await bench.push(0)
    await bench.wait_until(lambda: state.fetched and bench.rings[1].fetched > SHARED_JOBS,
                           20_000, "both rings fetching")
    if await bench.write_cq_cons(0, STALE_CQ_CONS):
        raise BenchError("the bench took the old CQ_CONS as valid")
    readback = await bench.rread(0, CQ_CONS)
    errors = await bench.read(CNT_INDEX_ERROR)
    bench.log.info("cycle %d: old CQ_CONS 0x%04x written on ring 0 after the re-enable, reads "
                   "back %d, %d index errors", bench.last_axil_b(), STALE_CQ_CONS, readback,
                   errors)
    if readback != state.cq_cons & 0xFFFF or errors != 2:
        raise BenchError(f"ring 0 CQ_CONS reads {readback} and CNT_INDEX_ERROR {errors} after "
                         f"the old value, expected {state.cq_cons} and 2")

    # Both rings run to the end with nothing held
    start = bench.cycle
    await bench.drain(cycles=SHARED_LIMIT, interval=50)
    await bench.finish()
    bench.log.info("both rings drained %d cycles after the old CQ_CONS", bench.cycle - start)


def record_cycle(state, k):
    """B handshake of the record burst that carries record k."""
    for burst in state.record_bursts:
        if burst.first <= k < burst.first + burst.count:
            return burst.b_cycle
    raise BenchError(f"no record burst carried record {k}")


@cocotb.test()
async def test_small_cq_rate(dut):
    bench = Bench(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY,
                  watchdog=2_000_000)
    bench.mem.spread = 0
    rng = np.random.default_rng(76)
    bench.define_ring(0, sq_log2=8, cq_log2=SMALL_CQ_LOG2)
    for _ in range(SMALL_CQ_BATCH):
        bench.add_job(0, gaussian(rng, 4), job.IN_B32, job.OUT_B32)
    bench.check_room = True
    await bench.start_rings()

    # Consume every few cycles, so that only the room rule holds the ring back
    await bench.drain(cycles=1_000_000, interval=10)
    await bench.finish()
    state = bench.rings[0]
    per_matrix = (record_cycle(state, SMALL_CQ_LAST) - record_cycle(state, SMALL_CQ_FIRST)) / (
        SMALL_CQ_LAST - SMALL_CQ_FIRST)
    size = state.config.cq_size
    bench.log.info("4x4 QRD behind %d completion slots: %.2f cycles per matrix over records %d "
                   "to %d, at most %d descriptors ahead of CQ_CONS", size, per_matrix,
                   SMALL_CQ_FIRST, SMALL_CQ_LAST,
                   bench.cover.maxima.get("descriptors_ahead_of_cq_cons", 0))
    if per_matrix < SMALL_CQ_LIMIT:
        raise BenchError(f"{per_matrix:.2f} cycles per matrix behind {size} completion slots, "
                         f"faster than the {SMALL_CQ_LIMIT} that the room rule allows")

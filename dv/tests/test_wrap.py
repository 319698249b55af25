"""Ring index wrap at the top level"""

import bisect
import collections

import cocotb
import numpy as np

from mdp import (CQ_CONS, CQ_PROD, COAL_COUNT, INDEX_MASK, INT_CPL, INT_ENABLE, INT_STATUS,
                 SQ_CONS, SQ_PROD, Bench, BenchError, gaussian, job, status_name)

WRAP = 1 << 16
SQ_LOG2 = 10
CQ_LOG2 = 8
CQ_SIZE = 1 << CQ_LOG2
TAIL = 1024
TOTAL = WRAP + TAIL
RING = 0

# Ring 1 runs beside ring 0 and wraps while ring 0 runs in bulk. It fetches LEAD descriptors
# before ring 0 starts, and its tail keeps it busy until ring 0 has passed every wrap step.
OTHER = 1
OTHER_SQ_LOG2 = 9
OTHER_CQ_LOG2 = 7
OTHER_TOTAL = WRAP + 4096
LEAD = 512
OTHER_INTERVAL = 150
OTHER_COAL = 48

# Doorbells rung one at a time on both sides of the wrap, SQ_PROD = 0 among them
SQ_STEPS = (WRAP - 3, WRAP - 1, WRAP, WRAP + 1, WRAP + 6)

# CQ_CONS is held here until the completion ring is full across the wrap, then written
# with each of CQ_STEPS in turn
PAUSE = WRAP - 100
CQ_STEPS = (WRAP - 1, WRAP, WRAP + 3)

# Decompositions of order 2 checked against the model, the rest rejected at validation
REAL_JOBS = {WRAP - 160: job.MODE_QRD, WRAP - 80: job.MODE_SQRD, WRAP - 2: job.MODE_EVD,
             WRAP - 1: job.MODE_GMD, WRAP: job.MODE_QRD, WRAP + 1: job.MODE_SQRD,
             WRAP + 80: job.MODE_EVD, WRAP + 300: job.MODE_GMD, WRAP + 600: job.MODE_QRD}
REJECTED = (job.ST_BAD_MODE, job.ST_BAD_ORDER, job.ST_BAD_ITER_CAP, job.ST_MISALIGNED,
            job.ST_WINDOW)
OTHER_REAL_JOBS = {WRAP - 2: job.MODE_GMD, WRAP - 1: job.MODE_QRD, WRAP: job.MODE_SQRD,
                   WRAP + 1: job.MODE_EVD, WRAP + 2000: job.MODE_QRD}
REAL_TAG = 0x5B00_0000
REJECTED_TAG = 0x5A00_0000
OTHER_REAL_TAG = 0x5D00_0000
OTHER_REJECTED_TAG = 0x5C00_0000

COAL = 100
INTERVAL = 100
STEP_IDLE = 200
HOLD = 1_000
# Cycles allowed between a record burst's B handshake and the CQ_PROD that a read returns,
# because the interface gives no exact figure
PROD_LAG = 16
# Cycles from a record burst's B handshake to the rise of irq_o that its CPL event causes
IRQ_DELAY = range(3, PROD_LAG + 4)


class WrapBench(Bench):
    """Bench that also checks fetches against doorbells and CQ_PROD against published records."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.doorbells = collections.defaultdict(list)
        self.published_at = collections.defaultdict(list)
        self.clears = collections.defaultdict(list)
        self.coalesce = {}
        self.crossings = []

    def define_ring(self, r, setup=None, **kwargs):
        state = super().define_ring(r, setup, **kwargs)
        model_doorbell = state.model.doorbell

        # Note each doorbell before its write starts, the earliest the block could see it
        def doorbell(sq_prod):
            self.doorbells[r].append((self.cycle, state.written))
            model_doorbell(sq_prod)

        state.model.doorbell = doorbell
        return state

    def pending(self, r):
        """Descriptors given to ring r whose records are not yet published."""
        state = self.rings[r]
        return state.written - state.published

    def note_crossing(self, r, index, before, after):
        """Keep the jobs that the other rings hold when an index of ring r passes the wrap."""
        if before < WRAP <= after:
            others = {s: self.pending(s) for s in self.rings if s != r}
            self.crossings.append((r, index, self.cycle, others))
            self.log.info("ring %d: %s passes the wrap in cycle %d, other rings with %s jobs "
                          "pending", r, index, self.cycle, others)

    async def consume(self, r, upto=None):
        before = self.rings[r].cq_cons
        count = await super().consume(r, upto)
        self.note_crossing(r, "CQ_CONS", before, self.rings[r].cq_cons)
        return count

    def on_read_issue(self, burst):
        r = self.ring_of_id(burst.id)
        before = self.rings[r].fetched if r is not None and r in self.rings else None
        super().on_read_issue(burst)
        if r is None:
            return
        self.note_crossing(r, "SQ_CONS", before, self.rings[r].fetched)

        # Fetch only what a doorbell started before the AR handshake covers
        history = self.doorbells[r]
        position = bisect.bisect_left(history, (burst.cycle, -1))
        rung = history[position - 1][1] if position else 0
        if self.rings[r].fetched > rung:
            self.fail(f"ring {r}: descriptor burst in cycle {burst.cycle} fetches up to "
                      f"descriptor {self.rings[r].fetched - 1}, doorbells cover {rung}")

    def on_write_done(self, burst):
        before = self.rings[burst.ring].published if burst.ring is not None else None
        super().on_write_done(burst)
        if burst.ring is not None:
            self.note_crossing(burst.ring, "CQ_PROD", before, self.rings[burst.ring].published)
            self.published_at[burst.ring].append((burst.b_cycle,
                                                  self.rings[burst.ring].published))

    def on_irq(self, r, cycle):
        super().on_irq(r, cycle)
        if r in self.coalesce:
            cocotb.start_soon(self.clear_cpl(r))

    async def clear_cpl(self, r):
        await self.rwrite(r, INT_STATUS, INT_CPL)
        self.clears[r].append(self.cycle)

    def published_between(self, r, first, last):
        """Records published, in full, at any cycle from first to last."""
        history = self.published_at[r]
        position = bisect.bisect_right(history, (first, float("inf")))
        values = {history[position - 1][1] if position else 0}
        while position < len(history) and history[position][0] <= last:
            values.add(history[position][1])
            position += 1
        return values

    async def read_cq_prod(self, r):
        """CQ_PROD, checked against the records published around the read."""
        start = self.cycle
        prod = await super().read_cq_prod(r)
        values = self.published_between(r, start - PROD_LAG, self.cycle)
        if not any(value & INDEX_MASK == prod for value in values):
            raise BenchError(f"ring {r}: CQ_PROD reads {prod} in cycle {self.cycle}, records "
                             f"published meanwhile {sorted(values)}")
        return prod


def plan(bench, r, total, real_jobs, seed, tags, **sizes):
    rng = np.random.default_rng(seed)
    real_tag, rejected_tag = tags
    state = bench.define_ring(r, **sizes)
    setup = state.setup
    shared_input = bench.alloc(r, 64)
    shared_output = bench.alloc(r, 128)
    expected = []
    for k in range(total):
        mode = real_jobs.get(k)
        if mode is not None:
            add_real(bench, rng, r, k, mode, real_tag)
            expected.append(job.ST_OK)
            continue

        # Reject with every validation status in turn, with no memory access of the job
        status = REJECTED[k % len(REJECTED)]
        desc = job.Descriptor(in_addr=shared_input, out_addr=shared_output,
                              tag=rejected_tag | k, mode=job.MODE_QRD, order=2,
                              in_fmt=job.IN_B32, out_fmt=job.OUT_B32)
        if status == job.ST_BAD_MODE:
            desc.mode = 4 + k % 12
        elif status == job.ST_BAD_ORDER:
            desc.order = (0, 1, 9, 15)[k // 5 % 4]
        elif status == job.ST_BAD_ITER_CAP:
            desc.mode = job.MODE_EVD
            desc.iter_cap = (0, 65, 127)[k // 5 % 3]
        elif status == job.ST_MISALIGNED:
            if k // 5 % 2:
                desc.in_addr += 16
            else:
                desc.out_addr += 8
        else:
            if k // 5 % 2:
                desc.in_addr = setup.win_base - 64
            else:
                desc.out_addr = setup.win_limit - 32
        bench.add_descriptor(r, desc)
        expected.append(status)
    return expected


def add_real(bench, rng, r, k, mode, tag):
    matrix = gaussian(rng, 2)
    fields = {}
    if mode == job.MODE_EVD:
        matrix = (matrix + matrix.conj().T) / 2
        fields = {"iter_cap": 16, "shift_sel": k % 2}
    bench.add_job(r, matrix, job.IN_B32, job.OUT_B32, tag=tag | k, mode=mode, **fields)


async def service(bench, done, what, push_to, consume_to, cycles=400_000):
    """Feed descriptors up to push_to and consume records up to consume_to until done()."""
    state = bench.rings[RING]
    limit = bench.cycle + cycles
    report = bench.cycle + 10_000
    while True:
        if state.written < push_to:
            await bench.push(RING, limit=push_to - state.written)
        if state.cq_cons < consume_to:
            await bench.consume(RING, upto=consume_to)
        if await done():
            return
        if bench.cycle >= limit:
            raise BenchError(f"{what}: not reached within {cycles} cycles, {state.written} "
                             f"descriptors written, {state.fetched} fetched, "
                             f"{state.published} records published, "
                             f"{state.cq_cons} consumed")
        if bench.cycle >= report:
            report = bench.cycle + 10_000
            bench.log.info("cycle %d: %d descriptors written, %d fetched, %d records published, "
                           "%d consumed", bench.cycle, state.written, state.fetched,
                           state.published, state.cq_cons)
        await bench.clocks(INTERVAL)


async def step_doorbell(bench, target):
    """Ring the doorbell up to target and check that fetching stops exactly there."""
    state = bench.rings[RING]
    count = await bench.push(RING, limit=target - state.written)
    if state.written != target:
        raise BenchError(f"doorbell step to {target}: {count} descriptors fit, "
                         f"{state.written} written")

    async def fetched():
        return await bench.rread(RING, SQ_CONS) == target & INDEX_MASK

    await service(bench, fetched, f"SQ_CONS {target & INDEX_MASK}", target, PAUSE, 20_000)
    await bench.clocks(STEP_IDLE)
    sq_cons = await bench.rread(RING, SQ_CONS)
    if state.fetched != target or sq_cons != target & INDEX_MASK:
        raise BenchError(f"SQ_PROD {target & INDEX_MASK}: {state.fetched} descriptors fetched "
                         f"and SQ_CONS {sq_cons}, {STEP_IDLE} cycles after SQ_CONS reached it")
    bench.log.info("SQ_PROD %d: fetched up to it and no further, SQ_CONS %d in cycle %d",
                   target & INDEX_MASK, sq_cons, bench.cycle)


async def full_ring(bench):
    """Hold CQ_CONS before the wrap until the completion ring is full across it."""
    state = bench.rings[RING]
    full = (PAUSE + CQ_SIZE) & INDEX_MASK

    async def filled():
        prod = await bench.read_cq_prod(RING)
        return prod == full and state.cq_cons == PAUSE

    await service(bench, filled, f"full completion ring at CQ_PROD {full}", TOTAL, PAUSE)

    # Hold and check that neither fetching nor records move
    fetched, bursts = state.fetched, len(state.record_bursts)
    await bench.clocks(HOLD)
    prod = await bench.read_cq_prod(RING)
    sq_cons = await bench.rread(RING, SQ_CONS)
    cq_cons = await bench.rread(RING, CQ_CONS)
    occupancy = (prod - cq_cons) & INDEX_MASK
    if (prod, sq_cons, cq_cons) != (full, full, PAUSE & INDEX_MASK) or occupancy != CQ_SIZE:
        raise BenchError(f"full completion ring: CQ_PROD {prod}, SQ_CONS {sq_cons}, CQ_CONS "
                         f"{cq_cons}, expected {full}, {full} and {PAUSE & INDEX_MASK}")
    if state.fetched != fetched or len(state.record_bursts) != bursts:
        raise BenchError(f"full completion ring: {state.fetched - fetched} descriptors fetched "
                         f"and {len(state.record_bursts) - bursts} record bursts sent in "
                         f"{HOLD} cycles")
    bench.log.info("completion ring full for %d cycles with CQ_CONS %d and CQ_PROD %d",
                   HOLD, cq_cons, prod)


async def step_consumer(bench, target):
    """Free records up to target and check that the ring fills exactly to the new room."""
    state = bench.rings[RING]
    await bench.consume(RING, upto=target)
    if state.cq_cons != target:
        raise BenchError(f"CQ_CONS step to {target}: {state.cq_cons} records consumed")
    full = (target + CQ_SIZE) & INDEX_MASK

    async def refilled():
        prod = await bench.read_cq_prod(RING)
        return prod == full and await bench.rread(RING, SQ_CONS) == full

    await service(bench, refilled, f"CQ_PROD and SQ_CONS {full}", TOTAL, target, 20_000)
    bench.log.info("CQ_CONS %d: CQ_PROD and SQ_CONS reached %d in cycle %d",
                   target & INDEX_MASK, full, bench.cycle)


def check_statuses(bench, r, expected, real_jobs):
    state = bench.rings[r]
    total = len(expected)
    if state.published != total or len(state.outcomes) != total:
        raise BenchError(f"ring {r}: {state.published} records published, "
                         f"{len(state.outcomes)} checked, expected {total}")
    for k, status in enumerate(expected):
        outcome = state.outcomes[k]
        if outcome.status != status or outcome.record.index != k & INDEX_MASK:
            raise BenchError(f"ring {r} record {k}: index {outcome.record.index} "
                             f"{status_name(outcome.status)}, expected {status_name(status)}")
    counts = collections.Counter(status_name(status) for status in expected)
    bench.log.info("ring %d records: %s", r, dict(sorted(counts.items())))
    for k in sorted(real_jobs):
        bench.log.info("ring %d record %d (index %d): %s", r, k, k & INDEX_MASK,
                       state.outcomes[k].record)


def coalescing_events(bench, r, coal):
    """B handshake of the record burst that completes each COAL_COUNT of records."""
    events = []
    pending = 0
    for burst in bench.rings[r].record_bursts:
        if burst.resp != 0:
            continue
        pending += burst.count
        if pending >= coal:
            events.append((burst.b_cycle, burst.first + burst.count))
            pending = 0
    return events


def check_coalescing(bench, r, coal):
    """One irq_o rise for each CPL event, a fixed delay after the B that caused it.

    An event that comes before the clear of the previous one is written merges with it.
    """
    events = coalescing_events(bench, r, coal)
    rises = bench.monitor.irq_rises[r]
    clears = bench.clears[r]
    if not events or not rises:
        raise BenchError(f"ring {r}: {len(events)} CPL events expected and {len(rises)} irq_o "
                         f"rises seen")
    delay = rises[0] - events[0][0]
    if delay not in IRQ_DELAY:
        raise BenchError(f"ring {r}: first irq_o rise in cycle {rises[0]}, {delay} cycles after "
                         f"the B of record {events[0][1] - 1}")
    seen = set(rises)
    merged = 0
    for number, (cycle, records) in enumerate(events):
        if cycle + delay in seen:
            seen.discard(cycle + delay)
            continue
        previous = bisect.bisect_left(rises, cycle + delay) - 1
        cleared = clears[previous] if 0 <= previous < len(clears) else None
        if cleared is not None and cycle + delay <= cleared + 1:
            merged += 1
            continue
        raise BenchError(f"ring {r}: CPL event {number} after {records} records (B in cycle "
                         f"{cycle}): no irq_o rise in cycle {cycle + delay}")
    if seen:
        raise BenchError(f"ring {r}: irq_o rises in cycles {sorted(seen)[:8]} match no CPL "
                         f"event")
    across = [records for _, records in events if WRAP - coal < records <= WRAP + coal]
    bench.log.info("ring %d coalescing: %d CPL events of %d records, irq_o %d cycles after the "
                   "B, %d merged with the one before; events at records %s around the wrap",
                   r, len(events), coal, delay, merged, across)


async def run_other(bench):
    """Keep ring 1 fed and consumed until every one of its records is consumed."""
    state = bench.rings[OTHER]
    limit = bench.cycle + 500_000
    report = bench.cycle + 10_000
    while state.cq_cons < OTHER_TOTAL:
        if state.written < OTHER_TOTAL:
            await bench.push(OTHER)
        await bench.consume(OTHER)
        if bench.cycle >= limit:
            raise BenchError(f"ring {OTHER}: {state.cq_cons} of {OTHER_TOTAL} records consumed "
                             f"by cycle {bench.cycle}")
        if bench.cycle >= report:
            report = bench.cycle + 10_000
            bench.log.info("cycle %d: ring %d with %d descriptors written, %d fetched, %d "
                           "records published", bench.cycle, OTHER, state.written, state.fetched,
                           state.published)
        await bench.clocks(OTHER_INTERVAL)


def check_crossings(bench):
    """Each ring passed the wrap of SQ_CONS, CQ_PROD and CQ_CONS with the other ring busy."""
    seen = {(r, index): others for r, index, _, others in bench.crossings}
    for r in (RING, OTHER):
        for index in ("SQ_CONS", "CQ_PROD", "CQ_CONS"):
            others = seen.get((r, index))
            if others is None:
                raise BenchError(f"ring {r}: {index} never passed the wrap")
            idle = [s for s, count in others.items() if count == 0]
            if idle:
                raise BenchError(f"ring {r}: {index} passed the wrap while ring {idle[0]} had "
                                 f"no job pending")


@cocotb.test()
async def test_index_wrap(dut):
    bench = WrapBench(dut, read_latency=2, write_latency=2, watchdog=900_000)
    bench.mem.spread = 0
    bench.check_room = True
    expected = plan(bench, RING, TOTAL, REAL_JOBS, 71, (REAL_TAG, REJECTED_TAG),
                    sq_log2=SQ_LOG2, cq_log2=CQ_LOG2)
    other_expected = plan(bench, OTHER, OTHER_TOTAL, OTHER_REAL_JOBS, 72,
                          (OTHER_REAL_TAG, OTHER_REJECTED_TAG), sq_log2=OTHER_SQ_LOG2,
                          cq_log2=OTHER_CQ_LOG2)
    bench.log.info("%d jobs on ring %d, %d-descriptor submission ring, %d-record completion "
                   "ring, decompositions at %s", TOTAL, RING, 1 << SQ_LOG2, CQ_SIZE,
                   sorted(REAL_JOBS))
    bench.log.info("%d jobs on ring %d beside it, %d descriptors and %d records, "
                   "decompositions at %s", OTHER_TOTAL, OTHER, 1 << OTHER_SQ_LOG2,
                   1 << OTHER_CQ_LOG2, sorted(OTHER_REAL_JOBS))

    # Enable completion interrupts with counts that do not divide the wrap
    await bench.start()
    for r, coal in ((RING, COAL), (OTHER, OTHER_COAL)):
        await bench.setup_ring(r, enable=False)
        await bench.rwrite(r, INT_ENABLE, INT_CPL)
        await bench.rwrite(r, COAL_COUNT, coal)
        bench.coalesce[r] = coal

    # Start ring 1 ahead of ring 0, so that it wraps while ring 0 runs in bulk
    other = bench.rings[OTHER]
    await bench.enable(OTHER)
    companion = cocotb.start_soon(run_other(bench))
    await bench.wait_until(lambda: other.fetched >= LEAD, 20_000, f"ring {OTHER} lead")
    await bench.enable(RING)

    # Run up to the first doorbell step, consuming only up to the pause
    state = bench.rings[RING]

    async def first_step_fetched():
        return state.written == SQ_STEPS[0] and \
            await bench.rread(RING, SQ_CONS) == SQ_STEPS[0] & INDEX_MASK

    await service(bench, first_step_fetched, "first doorbell step", SQ_STEPS[0], PAUSE)
    bench.log.info("cycle %d: %d descriptors fetched, %d records consumed", bench.cycle,
                   state.fetched, state.cq_cons)

    # Step the doorbell over the wrap
    for target in SQ_STEPS:
        await step_doorbell(bench, target)

    # Fill the completion ring across the wrap, then free it in steps over the wrap
    await full_ring(bench)
    for target in CQ_STEPS:
        await step_consumer(bench, target)

    # Run both rings to the end
    await bench.drain([RING], cycles=400_000, interval=INTERVAL)
    await companion
    for r, total in ((RING, TOTAL), (OTHER, OTHER_TOTAL)):
        if bench.rings[r].cq_cons != total:
            raise BenchError(f"ring {r}: {bench.rings[r].cq_cons} records consumed, expected "
                             f"{total}")
        indices = [await bench.rread(r, offset) for offset in (SQ_PROD, SQ_CONS, CQ_PROD,
                                                                CQ_CONS)]
        if indices != [total & INDEX_MASK] * 4:
            raise BenchError(f"ring {r}: SQ_PROD, SQ_CONS, CQ_PROD and CQ_CONS read {indices}, "
                             f"expected {total & INDEX_MASK}")
        bench.log.info("ring %d: all %d records consumed by cycle %d, every index reads %d", r,
                       total, bench.cycle, total & INDEX_MASK)

    await bench.finish()
    check_statuses(bench, RING, expected, REAL_JOBS)
    check_statuses(bench, OTHER, other_expected, OTHER_REAL_JOBS)
    check_coalescing(bench, RING, COAL)
    check_coalescing(bench, OTHER, OTHER_COAL)
    check_crossings(bench)

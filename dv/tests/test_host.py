"""Host-side arbitration and quota tests"""

import collections

import cocotb
import numpy as np

from mdp import (CNT_REFUSED, NUM_RINGS, QUOTA, QUOTA_SUM, STATUS, STATUS_REFUSED, Bench,
                 BenchError, gaussian, job)

JOB_ENTRIES = 128

# Weighted round robin
WEIGHTS = (1, 2, 3, 4)
WRR_JOBS_PER_WEIGHT = 120
WRR_EXTRA_JOBS = 80
WRR_WARMUP = 64
DESC_BURST = 8

# Quota writes under traffic: ring, new value
QUOTA_START = (32, 32, 32, 32)
QUOTA_STEPS = ((0, 8), (1, 56), (2, 40), (3, 0), (2, 64), (3, 1), (0, 0), (1, 16), (3, 24),
               (0, 24), (1, 17), (2, 8))
QUOTA_STEP_CYCLES = 500
QUOTA_JOBS = 140

# Cycles by which a grant may precede its AR handshake, on top of the two cycles
# that a new quota takes to apply. The check uses the larger quota of that span.
GRANT_SLACK = 32


def descriptor_events(bench):
    """AR handshakes of descriptor bursts and B handshakes of record bursts, in cycle order."""
    events = []
    for burst in bench.monitor.reads:
        if burst.id >= 16:
            events.append((burst.cycle, 1, burst.id - 16, burst.beats))
    for r, state in bench.rings.items():
        for burst in state.record_bursts:
            if burst.b_cycle is not None and burst.resp == 0:
                events.append((burst.b_cycle, 0, r, burst.count))
    events.sort()
    return events


def record_events(state):
    return sorted((b.b_cycle, b.count) for b in state.record_bursts
                  if b.b_cycle is not None and b.resp == 0)


async def serve(bench, until):
    """Keep the submission rings filled and consume records until a cycle."""
    while bench.cycle < until:
        for r in bench.rings:
            state = bench.rings[r]
            if state.written < state.submitted:
                await bench.push(r)
            await bench.consume(r)
        await bench.clocks(100)


# Weighted round robin

def plan_wrr(bench):
    rng = np.random.default_rng(71)
    for r, weight in enumerate(WEIGHTS):
        bench.define_ring(r, sq_log2=10, cq_log2=10, weight=weight)
        for _ in range(WRR_JOBS_PER_WEIGHT * weight + WRR_EXTRA_JOBS):
            bench.add_job(r, gaussian(rng, 2), job.IN_B16, job.OUT_B16)


def backlog_end(bench):
    """AR handshake of the burst that fetched the last descriptor of the first ring to run dry."""
    ends = []
    for r, state in bench.rings.items():
        fetched = 0
        for burst in state.bursts:
            fetched += burst.beats
            if fetched >= state.submitted:
                ends.append((burst.cycle, r))
                break
    if len(ends) < len(bench.rings):
        raise BenchError("a ring never fetched its last descriptor")
    return min(ends)


@cocotb.test()
async def test_wrr_shares(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    plan_wrr(bench)
    await bench.start_rings()
    for r in bench.rings:
        await bench.push(r)
    start = bench.last_axil_b() + 3
    bench.log.info("weights %s, %s jobs, every ring backlogged from cycle %d", WEIGHTS,
                   [s.submitted for s in bench.rings.values()], start)
    await bench.drain(cycles=2_500_000, interval=200)
    await bench.finish()
    bench.log.info("memory: %s", bench.mem.order_report())
    end, dry = backlog_end(bench)
    bench.log.info("ring %d ran out of descriptors to fetch in cycle %d", dry, end)

    # Follow each ring's descriptors against its share over the backlogged period
    total_weight = sum(max(w, 1) for w in WEIGHTS)
    share = {r: max(w, 1) / total_weight for r, w in enumerate(WEIGHTS)}
    fetched = collections.Counter()
    total = 0
    low = {r: 0.0 for r in bench.rings}
    high = {r: 0.0 for r in bench.rings}
    for burst in sorted(bench.monitor.reads, key=lambda b: b.cycle):
        if burst.id < 16 or not start <= burst.cycle <= end:
            continue
        fetched[burst.id - 16] += burst.beats
        total += burst.beats
        for r in bench.rings:
            lead = fetched[r] - total * share[r]
            low[r] = min(low[r], lead)
            high[r] = max(high[r], lead)

    # Count the records published while every ring stayed backlogged
    published = collections.Counter()
    counted = 0
    events = sorted((cycle, r, count) for r, s in bench.rings.items()
                    for cycle, count in record_events(s))
    for cycle, r, count in events:
        counted += count
        if counted > WRR_WARMUP and cycle <= end:
            published[r] += count
    completed = sum(published.values())

    # The share is promised only while no ring waits for completion-ring room
    failures = []
    for r in bench.rings:
        room = bench.least_room(r, start, end)
        bench.log.info("ring %d: at least %d completion slots free to fetch into", r, room)
        if room < DESC_BURST:
            failures.append(f"ring {r} came within {room} slots of its completion-ring room "
                            f"while backlogged, so the share bound does not apply")
    for r, weight in enumerate(WEIGHTS):
        bound = 16 * max(weight, 1) + 112
        spread = high[r] - low[r]
        bench.log.info("ring %d weight %d: %d of %d descriptors (%.3f, share %.3f), drift %.1f "
                       "of %d allowed; %d of %d records in the window (%.3f)", r, weight,
                       fetched[r], total, fetched[r] / total if total else 0, share[r], spread,
                       bound, published[r], completed,
                       published[r] / completed if completed else 0)
        if spread > bound:
            failures.append(f"ring {r} weight {weight}: descriptors drift {spread:.1f} from "
                            f"the share {share[r]:.3f} over the backlogged period, at most "
                            f"{bound} ({fetched[r]} of {total} fetched)")
    if total < 1000:
        failures.append(f"only {total} descriptors fetched while every ring was backlogged")
    if failures:
        raise BenchError("; ".join(failures))


# Quota writes under traffic

def plan_quota(bench):
    rng = np.random.default_rng(72)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=8, cq_log2=6, quota=QUOTA_START[r])
        for k in range(QUOTA_JOBS):
            n = 8 if k % 5 == 2 else 4
            bench.add_job(r, gaussian(rng, n), job.IN_B32, job.OUT_B32)


class QuotaTimeline:
    """The quotas that the job queue may use in each cycle."""

    def __init__(self, start):
        self.changes = {r: [(0, value)] for r, value in enumerate(start)}

    def set(self, r, cycle, value):
        self.changes[r].append((cycle, value))

    def at(self, r, cycle):
        value = self.changes[r][0][1]
        for changed, new in self.changes[r]:
            if changed <= cycle:
                value = new
        return value

    def span(self, r, first, last):
        """Quotas in use at any cycle of [first, last]."""
        values = {self.at(r, first)}
        values.update(new for changed, new in self.changes[r] if first <= changed <= last)
        return values


def check_holdings(bench, timeline):
    """Descriptors issued less records published, per ring, against the quota rules."""
    held = collections.Counter()
    most = collections.Counter()
    problems = []
    for cycle, kind, r, count in descriptor_events(bench):
        if kind == 0:
            held[r] -= count
            continue
        held[r] += count
        most[r] = max(most[r], held[r])
        quotas = {s: timeline.span(s, cycle - GRANT_SLACK - 2, cycle) for s in bench.rings}
        where = f"cycle {cycle}: ring {r} burst of {count}, ports show {dict(held)}"
        if sum(held.values()) > JOB_ENTRIES:
            problems.append(f"{where}, more than {JOB_ENTRIES} entries")
        if 0 not in quotas[r] and held[r] > max(quotas[r]):
            problems.append(f"{where}, above its quota {max(quotas[r])}")
        if quotas[r] == {0}:
            committed = sum(max(held[s], min(quotas[s])) for s in bench.rings)
            if committed > JOB_ENTRIES:
                problems.append(f"{where}, a shared entry taken with {committed} committed")
    return most, problems


async def quota_step(bench, timeline, quotas, refused, r, value):
    accept = value + sum(q for s, q in enumerate(quotas) if s != r) <= JOB_ENTRIES
    await bench.rwrite(r, QUOTA, value)
    handshake = max(bench.monitor.axil["aw"][-1], bench.monitor.axil["w"][-1])

    # Check the register, the sum and the refusal flags as software sees them
    if accept:
        timeline.set(r, handshake + 3, value)
        quotas[r] = value
        bench.rings[r].setup.quota = value
    else:
        refused += 1
    readback = await bench.rread(r, QUOTA)
    total = await bench.read(QUOTA_SUM)
    status = await bench.rread(r, STATUS)
    counted = await bench.read(CNT_REFUSED)
    bench.log.info("cycle %d: QUOTA of ring %d to %d %s, quotas %s", bench.cycle, r, value,
                   "accepted" if accept else "refused", quotas)
    if readback != quotas[r]:
        raise BenchError(f"ring {r}: QUOTA reads {readback} after writing {value}, "
                         f"expected {quotas[r]}")
    if total != sum(quotas):
        raise BenchError(f"QUOTA_SUM reads {total}, expected {sum(quotas)}")
    if bool(status & STATUS_REFUSED) != (not accept):
        raise BenchError(f"ring {r}: STATUS.REFUSED is {int(bool(status & STATUS_REFUSED))} "
                         f"after a quota write that was {'accepted' if accept else 'refused'}")
    if counted != refused:
        raise BenchError(f"CNT_REFUSED reads {counted}, expected {refused}")
    if not accept:
        await bench.rwrite(r, STATUS, STATUS_REFUSED)
    return refused


@cocotb.test()
async def test_quota_under_traffic(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    plan_quota(bench)
    await bench.start_rings()
    timeline = QuotaTimeline(QUOTA_START)
    quotas = list(QUOTA_START)
    for r in bench.rings:
        await bench.push(r)
    bench.log.info("quotas %s, %d jobs on each ring", quotas, QUOTA_JOBS)

    # Change the quotas while every ring has work, one write at a time
    refused = 0
    for r, value in QUOTA_STEPS:
        await serve(bench, bench.cycle + QUOTA_STEP_CYCLES)
        busy = [bench.rings[s].published < bench.rings[s].submitted for s in bench.rings]
        if not all(busy):
            raise BenchError(f"a ring ran out of jobs before the quota step ({r}, {value})")
        refused = await quota_step(bench, timeline, quotas, refused, r, value)

    await bench.drain(cycles=2_000_000, interval=200)
    await bench.finish()
    bench.log.info("memory: %s", bench.mem.order_report())
    for r, state in bench.rings.items():
        if state.published != state.submitted:
            raise BenchError(f"ring {r}: {state.published} of {state.submitted} records")

    # Compare what the ports show each ring holding with its quota over time
    most, problems = check_holdings(bench, timeline)
    bench.log.info("largest holding seen at the ports: %s; %d quota writes refused",
                   dict(sorted(most.items())), refused)
    if problems:
        raise BenchError(f"{len(problems)} holdings break the quota rules, first: {problems[0]}")

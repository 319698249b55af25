"""Ring arbitration, ordering, backpressure and wrap tests"""

import collections

import cocotb
import numpy as np

from mdp import NUM_RINGS, SCALE, Bench, BenchError, RingSetup, gaussian, job

FORMATS = [(i, o) for i in (job.IN_B16, job.IN_B32, job.IN_FIXED)
           for o in (job.OUT_B16, job.OUT_B32)]


def mixed_jobs(bench, r, rng, count, orders=range(2, 9)):
    orders = list(orders)
    for _ in range(count):
        n = int(rng.choice(orders))
        in_fmt, out_fmt = FORMATS[int(rng.integers(len(FORMATS)))]
        bench.add_job(r, gaussian(rng, n), in_fmt, out_fmt)


def plan_weights(bench):
    # Keep QUOTA 0 on every ring, because shares are only kept under different quotas
    # while no ring waits for a job-table entry
    weights = (0, 1, 2, 3)
    for r, weight in enumerate(weights):
        bench.define_ring(r, sq_log2=10, cq_log2=10, weight=weight, quota=0)
        for _ in range(160 * max(weight, 1)):
            desc = job.Descriptor(in_addr=bench.alloc(r, 64), out_addr=bench.alloc(r, 128),
                                  tag=0x7000_0000 | r << 24 | bench.rings[r].submitted,
                                  mode=job.MODE_GMD, order=2, in_fmt=job.IN_B16,
                                  out_fmt=job.OUT_B16)
            bench.add_descriptor(r, desc)
    return weights


def backlog_end(bench):
    """AR handshake of the burst that took the last descriptor of the first ring to run dry."""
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


def descriptor_drift(bench, weights, start, end):
    """Descriptors per ring and the widest |D_r - D w_r / W| over intervals in [start, end]."""
    total_weight = sum(max(w, 1) for w in weights)
    share = {r: max(w, 1) / total_weight for r, w in enumerate(weights)}
    fetched = collections.Counter()
    total = 0
    low = {r: 0.0 for r in share}
    high = {r: 0.0 for r in share}

    # Follow the lead of each ring over its share, burst by burst
    for burst in sorted(bench.monitor.reads, key=lambda b: b.cycle):
        if burst.id < 16 or not start <= burst.cycle <= end:
            continue
        fetched[burst.id - 16] += burst.beats
        total += burst.beats
        for r in share:
            lead = fetched[r] - total * share[r]
            low[r] = min(low[r], lead)
            high[r] = max(high[r], lead)
    return fetched, total, share, {r: high[r] - low[r] for r in share}


def plan_mixed(bench):
    rng = np.random.default_rng(32)
    for r, (weight, quota) in enumerate(((1, 16), (3, 0), (2, 32), (5, 8))):
        bench.define_ring(r, sq_log2=6, cq_log2=5, weight=weight, quota=quota)
        mixed_jobs(bench, r, rng, 16 * SCALE)

    # Put long jobs ahead of short ones so that contexts retire out of ring order
    for r in range(NUM_RINGS):
        for n in (8, 2, 8, 3, 2, 8, 2, 2):
            bench.add_job(r, gaussian(rng, n), job.IN_B32, job.OUT_B32)


def plan_backpressure(bench):
    rng = np.random.default_rng(33)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=5, cq_log2=4, weight=r + 1, quota=4 * r)
        mixed_jobs(bench, r, rng, 10 * SCALE)


def plan_wrap(bench):
    rng = np.random.default_rng(34)

    # Ring 0 with 4 descriptors and 2 records
    bench.define_ring(0, sq_log2=2, cq_log2=1)
    mixed_jobs(bench, 0, rng, 40, orders=(2, 3, 4))

    # Ring 1 with both rings across a 4 KB boundary
    base = 0x0300_0000
    setup = RingSetup(sq_base=base + 0x1000 - 3 * 32, sq_log2=3, cq_base=base + 0x3000 - 6 * 16,
                      cq_log2=4, win_base=base + 0x10_0000, win_limit=base + 0x80_0000,
                      data_base=base + 0x10_0000)
    bench.define_ring(1, setup)
    mixed_jobs(bench, 1, rng, 70, orders=(2, 4, 5))


@cocotb.test()
async def test_weights(dut):
    bench = Bench(dut, read_latency=2, write_latency=2, watchdog=3_000_000)
    weights = plan_weights(bench)
    bench.check_quotas = True
    await bench.start_rings()

    # Ring every doorbell and start once the last SQ_PROD has reached the fetch logic
    for r in bench.rings:
        await bench.push(r)
    start = bench.last_axil_b() + 3
    bench.log.info("weights %s, %s jobs, every ring backlogged from cycle %d", weights,
                   [s.submitted for s in bench.rings.values()], start)
    await bench.drain(cycles=2_500_000)
    await bench.finish()
    end, dry = backlog_end(bench)
    bench.log.info("ring %d ran out of descriptors to fetch in cycle %d", dry, end)

    # Compare descriptors with the weights while every ring was backlogged
    fetched, total, share, drift = descriptor_drift(bench, weights, start, end)
    failures = []
    for r, weight in enumerate(weights):
        bound = 16 * max(weight, 1) + 112
        bench.log.info("ring %d weight %d: %d of %d descriptors (%.3f, share %.3f), drift %.1f "
                       "of %d allowed", r, weight, fetched[r], total,
                       fetched[r] / total if total else 0, share[r], drift[r], bound)
        if drift[r] > bound:
            failures.append(f"ring {r} weight {weight}: descriptors drift {drift[r]:.1f} from "
                            f"the share {share[r]:.3f} over the backlogged period, at most "
                            f"{bound} ({fetched[r]} of {total} fetched)")
    submitted = sum(s.submitted for s in bench.rings.values())
    if total < submitted // 2:
        failures.append(f"only {total} of {submitted} descriptors fetched while every ring "
                        f"was backlogged")
    if failures:
        raise BenchError("; ".join(failures))


@cocotb.test()
async def test_mixed_rings(dut):
    bench = Bench(dut, read_latency=60, write_latency=60, watchdog=3_000_000)
    plan_mixed(bench)
    bench.check_quotas = True
    await bench.start_rings()
    await bench.drain(cycles=2_500_000, interval=100)
    await bench.finish()
    if not bench.cover.points["output_out_of_ring_order"]:
        bench.log.warning("cover: no output written out of ring order")


@cocotb.test()
async def test_backpressure(dut):
    bench = Bench(dut, read_latency=30, write_latency=30, watchdog=3_000_000, seed=35)
    plan_backpressure(bench)
    await bench.start_rings()

    # Pause every channel of both ports at random
    bench.env.set_backpressure(0.3, seed=36)
    bench.log.info("backpressure 0.3 on every channel")
    await bench.drain(cycles=2_500_000, interval=100)
    bench.env.set_backpressure(0)
    await bench.finish()


@cocotb.test()
async def test_ring_wrap(dut):
    bench = Bench(dut, read_latency=20, write_latency=20, watchdog=2_000_000)
    plan_wrap(bench)
    await bench.start_rings()
    await bench.drain(cycles=1_500_000, interval=25)
    await bench.finish()
    for point in ("sq_slot_rewritten", "cq_wrapped", "record_burst_to_cq_wrap"):
        if not bench.cover.points[point]:
            raise BenchError(f"wrap test missed cover point {point}")

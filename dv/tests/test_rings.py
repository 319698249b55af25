"""Ring arbitration, ordering, backpressure and wrap tests"""

import cocotb
import numpy as np

from mdp import (CNT_INDEX_ERROR, CQ_CONS, INT_ABORT_DONE, INT_ENABLE, INT_STATUS, NUM_RINGS,
                 SCALE, STATUS, STATUS_ABORTING, STATUS_BUSY,
                 STATUS_ENABLED, WEIGHT, Bench, BenchError, RingSetup, gaussian, job)

FORMATS = [(i, o) for i in (job.IN_B16, job.IN_B32, job.IN_FIXED)
           for o in (job.OUT_B16, job.OUT_B32)]

# Weights before and after a change under traffic, and the descriptors of each ring. The
# first phase tells plain round robin apart, and the second, with weight 0 on a quarter of
# the share, an arbiter that gives weight 0 no credit.
WEIGHT_PHASES = ((0, 1, 5, 15), (1, 0, 1, 2))
WEIGHT_BACKLOG = (600, 600, 600, 1200)
FIRST_PHASE = 800
# Descriptors left out after the change, because the round in progress keeps its credit
SETTLE = 360
DESC_BURST = 8

# Abort of a ring after a stale CQ_CONS: the ring, its first pass, and the short jobs of the
# new pass behind its long head job
STALE_RING = 2
FIRST_PASS = 20
STALE_EXTRA = 31
STALE_BATCH = 48 * SCALE
# Bench allowance from the ring's last record B handshake to ABORT_DONE on irq_o, because the
# interface gives no latest time for the end of an abort
ABORT_END_SLACK = 64
ABORT_END_WAIT = 20_000


def mixed_jobs(bench, r, rng, count, orders=range(2, 9)):
    orders = list(orders)
    for _ in range(count):
        n = int(rng.choice(orders))
        in_fmt, out_fmt = FORMATS[int(rng.integers(len(FORMATS)))]
        bench.add_job(r, gaussian(rng, n), in_fmt, out_fmt)


def plan_weights(bench):
    # Keep QUOTA 0 on every ring, because shares are only kept under different quotas
    # while no ring waits for a job-table entry
    for r, (weight, backlog) in enumerate(zip(WEIGHT_PHASES[0], WEIGHT_BACKLOG)):
        bench.define_ring(r, sq_log2=10, cq_log2=10, weight=weight, quota=0)
        in_addr, out_addr = bench.alloc(r, 64), bench.alloc(r, 128)

        # Reject every job for its order, so that only descriptors and records move
        for k in range(backlog):
            desc = job.Descriptor(in_addr=in_addr, out_addr=out_addr,
                                  tag=0x7000_0000 | r << 24 | k, order=9, in_fmt=job.IN_B16,
                                  out_fmt=job.OUT_B16)
            bench.add_descriptor(r, desc)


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


def descriptor_bursts(bench):
    """(AR cycle, ring, beats) of every descriptor burst, in issue order."""
    return sorted((b.cycle, b.id - 16, b.beats) for b in bench.monitor.reads if b.id >= 16)


def drift(bursts, weights):
    """Descriptors per ring and the widest |D_r - D w_r / W| over the intervals of a run."""
    total_weight = sum(max(w, 1) for w in weights)
    share = [max(w, 1) / total_weight for w in weights]
    fetched = [0] * NUM_RINGS
    total = 0
    low = [0.0] * NUM_RINGS
    high = [0.0] * NUM_RINGS

    # Follow the lead of each ring over its share, burst by burst
    for r, beats in bursts:
        fetched[r] += beats
        total += beats
        for s in range(NUM_RINGS):
            lead = fetched[s] - total * share[s]
            low[s] = min(low[s], lead)
            high[s] = max(high[s], lead)
    return fetched, total, share, [high[s] - low[s] for s in range(NUM_RINGS)]


def round_robin(backlog):
    """Bursts of a plain round robin over the same backlogs, until the first ring runs dry."""
    left = list(backlog)
    bursts = []
    r = 0
    while all(left):
        beats = min(DESC_BURST, left[r])
        left[r] -= beats
        bursts.append((r, beats))
        r = (r + 1) % NUM_RINGS
    return bursts


def deficit_round_robin(weights, count, zero_credit=False):
    """Bursts of the interface's arbiter over full backlogs, for count descriptors.

    With zero_credit a ring of weight 0 gains no credit, instead of the credit of weight 1.
    """
    credit = [0] * NUM_RINGS
    bursts = []
    fetched = 0
    while fetched < count:
        for r, weight in enumerate(weights):
            gain = weight if zero_credit else max(weight, 1)
            credit[r] = min(credit[r] + 8 * gain, 8 * gain + 7)
        granted = True
        while granted and fetched < count:
            granted = False
            for r in range(NUM_RINGS):
                if credit[r] > 0 and fetched < count:
                    credit[r] -= DESC_BURST
                    fetched += DESC_BURST
                    bursts.append((r, DESC_BURST))
                    granted = True
    return bursts


def window(bursts, first, count):
    """The bursts that carry descriptors first to first + count - 1 of a run."""
    chosen = []
    position = 0
    for r, beats in bursts:
        if first <= position < first + count:
            chosen.append((r, beats))
        position += beats
    return chosen


def share_bound(weight):
    return 16 * max(weight, 1) + 112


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


def phase_report(bench, name, weights, measured, others):
    """Log a phase and return its failures and which other arbiters break the bound.

    others maps the name of another arbiter to its bursts over the same window.
    """
    fetched, total, share, spread = drift(measured, weights)
    failures = []
    breaks = set()
    bench.log.info("%s, weights %s: %d descriptors", name, weights, total)
    for r, weight in enumerate(weights):
        bound = share_bound(weight)
        bench.log.info("  ring %d weight %2d: %4d descriptors (%.3f, share %.3f), drift %5.1f "
                       "of %d allowed", r, weight, fetched[r], fetched[r] / total if total else 0,
                       share[r], spread[r], bound)
        if spread[r] > bound:
            failures.append(f"{name}: ring {r} weight {weight} drifts {spread[r]:.1f} from the "
                            f"share {share[r]:.3f}, at most {bound} ({fetched[r]} of {total})")
    for other, bursts in others.items():
        other_fetched, _, _, other_spread = drift(bursts, weights)
        over = [r for r, weight in enumerate(weights) if other_spread[r] > share_bound(weight)]
        if over:
            breaks.add(other)
        bench.log.info("  %s: descriptors %s, drifts %s%s", other, other_fetched,
                       [round(value, 1) for value in other_spread],
                       f", breaks the bound on rings {over}" if over else "")
    return failures, breaks


@cocotb.test()
async def test_weights(dut):
    bench = Bench(dut, read_latency=2, write_latency=2, watchdog=3_000_000)
    plan_weights(bench)
    bench.check_quotas = True
    await bench.start_rings()

    # Ring every doorbell and start once the last SQ_PROD has reached the fetch logic
    for r in bench.rings:
        await bench.push(r)
    start = bench.last_axil_b() + 3
    bench.log.info("weights %s, then %s, backlogs %s, every ring backlogged from cycle %d",
                   WEIGHT_PHASES[0], WEIGHT_PHASES[1], WEIGHT_BACKLOG, start)

    # Change every weight under traffic once the first phase has fetched enough
    def fetched():
        return sum(beats for cycle, _, beats in descriptor_bursts(bench) if cycle >= start)

    await bench.wait_until(lambda: fetched() >= FIRST_PHASE, 200_000, "first phase")
    commits = []
    for r, weight in enumerate(WEIGHT_PHASES[1]):
        await bench.rwrite(r, WEIGHT, weight)
        bench.rings[r].setup.weight = weight
        commits.append(max(bench.monitor.axil["aw"][-1], bench.monitor.axil["w"][-1]))
    bench.log.info("WEIGHT written in cycles %s, after %d descriptors", commits, fetched())

    await bench.drain(cycles=2_500_000)
    await bench.finish()
    end, dry = backlog_end(bench)
    bench.log.info("ring %d ran out of descriptors to fetch in cycle %d", dry, end)

    # Split the backlogged period at the weight change, leaving out the rounds it spans
    bursts = [(cycle, r, beats) for cycle, r, beats in descriptor_bursts(bench)
              if start <= cycle <= end]
    first = [(r, beats) for cycle, r, beats in bursts if cycle < commits[0]]
    second_start = sum(beats for cycle, _, beats in bursts if cycle <= commits[-1] + 2)
    settle_end = second_start + SETTLE
    second = []
    for cycle, r, beats in bursts:
        if cycle <= commits[-1] + 2:
            continue
        if second_start < settle_end and not second:
            second_start += beats
        else:
            second.append((r, beats))
    bench.log.info("%d descriptors from the first WEIGHT write to the settled rounds left out",
                   second_start - sum(beats for _, beats in first))
    if not second:
        raise BenchError(f"a ring ran out of descriptors in cycle {end}, before the rounds "
                         f"after the WEIGHT writes settled")

    # The share is promised only while no ring waits for completion-ring room
    for r in bench.rings:
        room = bench.least_room(r, start, end)
        bench.log.info("ring %d: at least %d completion slots free to fetch into", r, room)
        if room < DESC_BURST:
            raise BenchError(f"ring {r} came within {room} slots of its completion-ring room "
                             f"while backlogged, so the share bound does not apply")

    # Run plain round robin over the same backlogs and the same windows, and an arbiter that
    # gives weight 0 no credit
    plain = round_robin(WEIGHT_BACKLOG)
    first_count = sum(beats for _, beats in first)
    second_count = sum(beats for _, beats in second)
    failures, breaks = phase_report(
        bench, "before the change", WEIGHT_PHASES[0], first,
        {"plain round robin": window(plain, 0, first_count),
         "no credit for weight 0": deficit_round_robin(WEIGHT_PHASES[0], first_count, True)})
    more, more_breaks = phase_report(
        bench, "after the change", WEIGHT_PHASES[1], second,
        {"plain round robin": window(plain, second_start, second_count),
         "no credit for weight 0": deficit_round_robin(WEIGHT_PHASES[1], second_count, True)})
    failures += more
    for other in ("plain round robin", "no credit for weight 0"):
        if other not in breaks | more_breaks:
            failures.append(f"{other} stays within the bound in both phases, so the windows "
                            f"cannot tell it from the interface's arbiter")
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



def capped_evd():
    """Two equal tridiagonal Toeplitz blocks, whose repeated eigenvalues keep EVD to its cap."""
    block = 2 * np.eye(4) + np.eye(4, k=1) + np.eye(4, k=-1)
    return np.kron(np.eye(2), block).astype(complex)


def plan_stale_abort(bench, rng):
    """Jobs of the stale ring's new pass, with the statuses decided before the abort.

    The long EVD job at the head keeps every record of the pass back, so that the stale
    CQ_CONS is written before any record is published.
    """
    r = STALE_RING
    bench.add_job(r, capped_evd(), mode=job.MODE_EVD, iter_cap=64, shift_sel=0)
    bench.add_job(r, gaussian(rng, 2))
    index = bench.add_job(r, gaussian(rng, 4))
    desc = bench.rings[r].specs[index].desc
    bench.read_fault(desc.in_addr, desc.in_addr + 32)
    bench.add_raw(r, b"\x00\x7c" * 64, job.IN_B16, 5)
    bench.add_job(r, gaussian(rng, 3), order=1)
    for n in (2, 3, 2, 2):
        bench.add_job(r, gaussian(rng, n))
    for _ in range(STALE_EXTRA):
        bench.add_job(r, gaussian(rng, 2), job.IN_B16, job.OUT_B16)
    short = (1,) + tuple(range(5, bench.rings[r].submitted))
    return {2: job.ST_READ_ERROR, 3: job.ST_NONFINITE, 4: job.ST_BAD_ORDER}, short


def job_stored(bench, desc):
    bursts = [b for b in bench.monitor.writes if b.id < 16 and b.addr == desc.out_addr]
    return bool(bursts) and all(b.b_cycle is not None for b in bursts)


def input_read(bench, desc):
    return any(b.id < 16 and b.addr == desc.in_addr and b.done_cycle is not None
               for b in bench.monitor.reads)


@cocotb.test()
async def test_abort_stale_cq_cons(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=2_000_000)
    rng = np.random.default_rng(37)
    r = STALE_RING
    others = (0, 1, 3)
    bench.define_ring(r, sq_log2=6, cq_log2=6)
    for other in others:
        bench.define_ring(other, sq_log2=6, cq_log2=6, weight=other + 1)
    bench.check_quotas = True
    bench.check_room = True
    await bench.start_rings()
    await bench.rwrite(r, INT_ENABLE, INT_ABORT_DONE)
    state = bench.rings[r]

    # Run a first pass, then disable and enable the ring, which clears its indices
    for _ in range(FIRST_PASS):
        bench.add_job(r, gaussian(rng, 2), job.IN_B16, job.OUT_B16)
    await bench.drain([r], interval=50)
    stale = state.cq_cons
    await bench.disable(r)
    await bench.wait_status(r, STATUS_BUSY, 0, what="idle after the first pass")
    await bench.enable(r)
    errors_before = await bench.read(CNT_INDEX_ERROR)

    # Fetch the new pass while the other rings run
    decided, short = plan_stale_abort(bench, rng)
    specs = state.specs
    add_stale_batch(bench, rng, others)
    for other in others:
        await bench.push(other)
    await bench.push(r)
    await bench.wait_until(lambda: state.fetched == state.written, 20_000,
                           f"ring {r} new pass fetched")
    if state.published:
        raise BenchError(f"ring {r} published {state.published} records before the stale write")

    # Write back the CQ_CONS of the first pass, which the block must refuse
    if await bench.write_cq_cons(r, stale, cq_prod=0):
        raise BenchError("the bench took a stale CQ_CONS as valid")
    held = state.fetched
    readback = await bench.rread(r, CQ_CONS)
    errors = await bench.read(CNT_INDEX_ERROR) - errors_before
    bench.log.info("ring %d: CQ_CONS %d written in cycle %d with %d jobs fetched, reads back "
                   "%d, %d index errors", r, stale, bench.last_axil_b(), held, readback, errors)
    if readback != 0:
        raise BenchError(f"ring {r} CQ_CONS reads {readback} after a refused write, expected 0")
    if errors != 1:
        raise BenchError(f"the stale CQ_CONS counted {errors} times in CNT_INDEX_ERROR")

    # Let the short jobs store and the screened ones finish their reads, then abort
    def settled():
        return all(job_stored(bench, specs[k].desc) for k in short) and \
            all(input_read(bench, specs[k].desc) for k, status in decided.items()
                if status != job.ST_BAD_ORDER)

    await bench.wait_until(settled, 200_000, f"ring {r} short jobs stored")
    await bench.clocks(200)
    head = specs[0].desc
    if any(b.id < 16 and b.addr == head.out_addr for b in bench.monitor.writes):
        raise BenchError(f"ring {r}: the head job began storing before the abort")
    await bench.abort(r)
    abort_cycle = state.abort_cycle

    # The abort ends without any further CQ_CONS write, once the ring's last record is out
    await bench.wait_until(lambda: bench.env.irq(r), ABORT_END_WAIT, f"ABORT_DONE on ring {r}")
    done_cycle = bench.monitor.irq_rises[r][-1]
    status = await bench.rread(r, STATUS)
    if status & (STATUS_ABORTING | STATUS_BUSY | STATUS_ENABLED):
        raise BenchError(f"ring {r} STATUS 0x{status:x} after ABORT_DONE")
    if not await bench.rread(r, INT_STATUS) & INT_ABORT_DONE:
        raise BenchError(f"ring {r} INT_STATUS.ABORT_DONE not set with irq_o high")
    await bench.rwrite(r, INT_STATUS, INT_ABORT_DONE)
    if state.published != held or any(b.b_cycle is None for b in state.record_bursts):
        raise BenchError(f"ring {r}: ABORT_DONE with {state.published} of {held} records "
                         f"published")
    last_record = max(b.b_cycle for b in state.record_bursts)
    bench.log.info("ring %d: abort in cycle %d, last record B in cycle %d, ABORT_DONE on irq_o "
                   "in cycle %d", r, abort_cycle, last_record, done_cycle)
    if not last_record < done_cycle <= last_record + ABORT_END_SLACK:
        raise BenchError(f"ring {r}: ABORT_DONE on irq_o in cycle {done_cycle}, last record B "
                         f"in cycle {last_record}, allowance {ABORT_END_SLACK} cycles")
    if state.cq_cons_writes:
        raise BenchError(f"ring {r}: CQ_CONS was written during the abort")

    # Let the other rings finish, then check every held job's status in ring order
    await bench.drain(list(others), cycles=1_500_000, interval=50)
    await bench.drain([r], cycles=20_000, interval=20)
    await bench.finish()
    if state.published != held:
        raise BenchError(f"ring {r} published {state.published} of {held} records")
    for k, expected in decided.items():
        if state.outcomes[k].status != expected:
            raise BenchError(f"ring {r} job {k}: {job.STATUS_NAMES[state.outcomes[k].status]} "
                             f"after the abort, decided {job.STATUS_NAMES[expected]}")
    for k in short:
        if state.outcomes[k].status != job.ST_OK:
            raise BenchError(f"ring {r} job {k} had stored before the abort and ended "
                             f"{job.STATUS_NAMES[state.outcomes[k].status]}")
    if state.outcomes[0].status != job.ST_ABORTED:
        raise BenchError(f"ring {r}: the head job, computing at the abort, ended "
                         f"{job.STATUS_NAMES[state.outcomes[0].status]}")
    errors = await bench.read(CNT_INDEX_ERROR) - errors_before
    if errors != 1:
        raise BenchError(f"{errors} index errors counted after the refused write, expected 1")

    # Enable the ring again and run a short pass
    await bench.enable(r)
    for n in (2, 4, 8, 3):
        bench.add_job(r, gaussian(rng, n))
    await bench.drain([r])
    await bench.finish()
    bench.log.info("ring %d enabled again and completed %d jobs", r, state.published)


def add_stale_batch(bench, rng, rings):
    """Small jobs for the rings beside the held one."""
    for r in rings:
        for _ in range(STALE_BATCH):
            n = int(rng.integers(2, 5))
            mode = int(rng.choice((job.MODE_QRD, job.MODE_SQRD)))
            in_fmt, out_fmt = FORMATS[int(rng.integers(len(FORMATS)))]
            bench.add_job(r, gaussian(rng, n), in_fmt, out_fmt, mode=mode)

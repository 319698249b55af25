"""Ring abort tests"""

import collections
from dataclasses import dataclass

import cocotb
import numpy as np

from mdp import (CQ_CONS, CQ_PROD, CTRL_ABORT, CTRL_ENABLE, ERR_INDEX, INT_ABORT_DONE,
                 INT_ENABLE, INT_ERR, INT_STATUS, SQ_CONS, SQ_PROD, STATUS, STATUS_ABORTING,
                 STATUS_BUSY, STATUS_ENABLED, STATUS_ERROR, SCALE, Bench, BenchError, gaussian,
                 job)
from um_model import gmd


def plan_mid_traffic(bench):
    rng = np.random.default_rng(61)
    bench.define_ring(0, sq_log2=7, cq_log2=5)
    bench.define_ring(1, sq_log2=7, cq_log2=5, weight=2)
    for index in range(40 * SCALE):
        bench.add_job(0, gaussian(rng, int(rng.choice((2, 4, 8)))))
        if index % 2:
            bench.add_job(1, gaussian(rng, int(rng.integers(2, 9))))

        # Mix in jobs whose status is decided early
        if index % 9 == 4:
            desc = bench.rings[0].specs[-1].desc
            bench.read_fault(desc.in_addr, desc.in_addr + 32)
        if index % 11 == 6:
            bench.add_job(0, gaussian(rng, 3), order=9)
        if index % 13 == 2:
            bench.add_raw(0, b"\x00\x00\xc0\x7f" * 32, job.IN_B32, 4)


async def wait_abort_done(bench, r):
    await bench.wait_until(lambda: bench.env.irq(r), 400_000, f"ABORT_DONE on ring {r}")
    status = await bench.rread(r, STATUS)
    if status & (STATUS_ABORTING | STATUS_BUSY | STATUS_ENABLED):
        raise BenchError(f"ring {r} STATUS 0x{status:x} after ABORT_DONE")
    if not await bench.rread(r, INT_STATUS) & INT_ABORT_DONE:
        raise BenchError(f"ring {r} INT_STATUS.ABORT_DONE not set with irq_o high")
    await bench.rwrite(r, INT_STATUS, INT_ABORT_DONE)


@cocotb.test()
async def test_abort_mid_traffic(dut):
    bench = Bench(dut, read_latency=60, write_latency=60, watchdog=3_000_000)
    plan_mid_traffic(bench)
    await bench.start_rings()
    await bench.rwrite(0, INT_ENABLE, INT_ABORT_DONE)
    state = bench.rings[0]
    for r in (0, 1):
        await bench.push(r)

    # Abort ring 0 once a few records are out
    await bench.wait_until(lambda: state.published >= 8, 500_000, "8 records on ring 0")
    await bench.abort(0, CTRL_ABORT | CTRL_ENABLE)
    status = await bench.rread(0, STATUS)
    if status & STATUS_ENABLED:
        raise BenchError(f"ring 0 still enabled after the abort (STATUS 0x{status:x})")
    if status & STATUS_ABORTING:
        bench.cover.hit("aborting_seen")

    # Finish the abort while ring 1 keeps running
    await bench.drain(cycles=2_000_000)
    await wait_abort_done(bench, 0)
    await bench.finish()
    aborted = sum(o.status == job.ST_ABORTED for o in state.outcomes.values())
    bench.log.info("ring 0: %d records, %d aborted; ring 1: %d records, none aborted",
                   state.published, aborted, bench.rings[1].published)
    if any(o.status == job.ST_ABORTED for o in bench.rings[1].outcomes.values()):
        raise BenchError("a job of ring 1 was aborted")
    if not aborted:
        raise BenchError("no job of ring 0 ended aborted, so the abort was not exercised")

    # Enable ring 0 again and run a short pass
    await bench.enable(0)
    rng = np.random.default_rng(62)
    for _ in range(8):
        bench.add_job(0, gaussian(rng, 5))
    await bench.drain([0])
    await bench.finish()


def toeplitz_blocks():
    """Two equal 4 x 4 tridiagonal Toeplitz blocks, which keep the Rayleigh shift to its cap."""
    block = np.array([[2.0, 1, 0, 0], [1, 2, 1, 0], [0, 1, 2, 1], [0, 0, 1, 2]])
    return np.kron(np.eye(2), block).astype(complex)


def plan_reordering(bench):
    rng = np.random.default_rng(63)
    bench.define_ring(2, sq_log2=5, cq_log2=4)

    # Put a long EVD job at the head, so that the jobs behind it finish and wait in order
    bench.add_job(2, toeplitz_blocks(), mode=job.MODE_EVD, iter_cap=64, shift_sel=0)
    bench.add_job(2, gaussian(rng, 2))
    index = bench.add_job(2, gaussian(rng, 4))
    desc = bench.rings[2].specs[index].desc
    bench.read_fault(desc.in_addr, desc.in_addr + 32)
    bench.add_raw(2, b"\x00\x7c" * 64, job.IN_B16, 5)
    bench.add_job(2, gaussian(rng, 3), order=1)
    for n in (2, 3, 2, 2):
        bench.add_job(2, gaussian(rng, n))
    return {2: job.ST_READ_ERROR, 3: job.ST_NONFINITE, 4: job.ST_BAD_ORDER}, (1, 5, 6, 7, 8)


def stored(bench, desc):
    """Whether the output bursts of a job have had their B responses."""
    bursts = [b for b in bench.monitor.writes if b.id < 16 and b.addr == desc.out_addr]
    return bool(bursts) and all(b.b_cycle is not None for b in bursts)


def read_done(bench, desc):
    return any(b.id < 16 and b.addr == desc.in_addr and b.done_cycle is not None
               for b in bench.monitor.reads)


@cocotb.test()
async def test_abort_reordering(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=1_000_000)
    decided, short = plan_reordering(bench)
    await bench.start_rings()
    state = bench.rings[2]
    specs = state.specs
    await bench.rwrite(2, INT_ENABLE, INT_ABORT_DONE)
    await bench.push(2)

    # Wait until the jobs behind the head have stored or been decided
    def settled():
        return all(stored(bench, specs[k].desc) for k in short) and \
            all(read_done(bench, specs[k].desc) for k in decided if k != 4)

    await bench.wait_until(settled, 200_000, "jobs behind the head job finished")
    await bench.clocks(200)
    status = await bench.rread(2, STATUS)
    head = specs[0].desc
    if state.published or not status & STATUS_BUSY:
        raise BenchError(f"ring 2 published {state.published} records (STATUS 0x{status:x}) "
                         f"while its head job computes")
    if any(b.id < 16 and b.addr == head.out_addr for b in bench.monitor.writes):
        raise BenchError("the head job began storing before the abort, so nothing is reordered")

    # Hold the write address channel so that no record goes out, then abort
    write = bench.mem.write_if
    write.aw_channel.pause = True
    await bench.abort(2)
    await bench.clocks(1_000)
    status = await bench.rread(2, STATUS)
    if not status & STATUS_ABORTING:
        raise BenchError(f"ring 2 finished its abort with records held back (STATUS 0x{status:x})")
    bench.cover.hit("abort_during_reordering")
    write.aw_channel.pause = False

    # Release the records and keep every decided status
    await bench.drain([2], cycles=500_000, interval=20)
    await wait_abort_done(bench, 2)
    await bench.finish()
    for k, status in decided.items():
        seen = state.outcomes[k].status
        if seen != status:
            raise BenchError(f"ring 2 job {k}: {job.STATUS_NAMES[seen]} after the abort, "
                             f"decided {job.STATUS_NAMES[status]}")
    for k in short:
        if state.outcomes[k].status != job.ST_OK:
            raise BenchError(f"ring 2 job {k} had stored before the abort and ended "
                             f"{job.STATUS_NAMES[state.outcomes[k].status]}")
    if state.outcomes[0].status != job.ST_ABORTED:
        raise BenchError(f"the head job, computing at the abort, ended "
                         f"{job.STATUS_NAMES[state.outcomes[0].status]}")


@cocotb.test()
async def test_abort_error_state(dut):
    bench = Bench(dut, read_latency=100, write_latency=100, watchdog=2_000_000)
    rng = np.random.default_rng(64)
    bench.define_ring(3, sq_log2=6, cq_log2=6)
    bench.define_ring(0, sq_log2=6, cq_log2=6)
    for _ in range(24):
        bench.add_job(3, gaussian(rng, 8))
        bench.add_job(0, gaussian(rng, 3))
    cq3 = bench.rings[3].setup.cq_base
    bench.env.add_fault(cq3, cq3 + 16, "write", "SLVERR", sticky=False)
    await bench.start_rings()
    await bench.rwrite(3, INT_ENABLE, INT_ERR | INT_ABORT_DONE)
    state = bench.rings[3]
    for r in (3, 0):
        await bench.push(r)

    # Wait for ERR, which times the start of the error state
    await bench.wait_until(lambda: state.error_cycle is not None, 500_000, "ERR on ring 3")
    status = await bench.rread(3, STATUS)
    if not status & STATUS_ERROR or not status & STATUS_BUSY:
        raise BenchError(f"ring 3 STATUS 0x{status:x}, expected busy in its error state")
    if not await bench.rread(3, INT_STATUS) & INT_ERR:
        raise BenchError("ring 3 INT_STATUS.ERR not set with irq_o high")
    await bench.rwrite(3, INT_STATUS, INT_ERR)
    bench.log.info("ring 3: %d record bursts sent after the failed one by cycle %d",
                   len(bench.later_bursts(state)), bench.cycle)

    # Abort ring 3 in its error state and see it end without records
    await bench.abort(3)
    await wait_abort_done(bench, 3)
    await bench.check_error_state(3)
    bench.cover.hit("abort_in_error_state")

    # Check the other ring and enable ring 3 again
    await bench.drain([0])
    await bench.finish()
    error_index = state.model.error_index
    await bench.enable(3)
    for offset in (SQ_PROD, SQ_CONS, CQ_PROD, CQ_CONS, ERR_INDEX):
        value = await bench.rread(3, offset)
        if value:
            raise BenchError(f"ring 3 register 0x{offset:02x} reads {value} after the re-enable")
    if await bench.rread(3, STATUS) & STATUS_ERROR:
        raise BenchError("ring 3 still in its error state after the re-enable")
    bench.log.info("ring 3 enabled again after its error at record %d", error_index)
    for _ in range(6):
        bench.add_job(3, gaussian(rng, 2))
    await bench.drain([3])
    await bench.finish()


# GMD jobs aborted in their equalization rounds

# Issue-to-dependent-issue time of compute steps
STEP_T = 32
# Least cycles from the issue of a step whose write a decision waits for to the answer,
# from the issue of the marked step to its request (commit comes after select, four
# cycles before issue), and from the answer to the next issue (apply, pack and select)
DECISION_WAIT = 33
DECISION_MARK = -4
DECISION_NEXT = 12
# A context issues at most every fourth cycle, and a step holds up to four groups
STEP_GAP = 4
STEP_GROUPS = 4
STEP_PES = 16
# Cycles from the B handshake of a CTRL write until the abort has surely reached the
# sequencer. The interface gives only the fetch side (second cycle after the commit),
# so the margin is generous.
ABORT_REACH = 16
# Groups that read value elements without writing them
VALUE_READERS = ("EQA", "EQB")
EQ_RINGS = (0, 1)
EQ_MEMORY_LATENCY = 40
# Cycle offsets of the doorbells in every pass: ring, jobs given, offset
EQ_DOORBELLS = ((2, 6, 0), (3, 2, 0), (0, 1, 0), (1, 1, 150), (0, 1, 300), (1, 1, 450),
                (0, 2, 600))
# Cycles from the first handshake of the two CTRL writes to the B of the second, as the
# offsets are chosen (the checks take the cycles seen)
ABORT_SPAN = 8
EQ_CATEGORIES = ("first", "middle", "last")


@dataclass
class GmdTimeline:
    """Least times of one GMD job's sequence, from the model's trace.

    head is the least time from the last input beat to the issue of each item, and
    tail the least time from its issue to the final decision. round is 0 before GMW,
    then the round that the item belongs to.
    """
    rounds: list
    head: list
    tail: list
    last_group: int

    @property
    def final(self):
        return self.rounds[-1]


def touched(group, n):
    """Pending bits of a group: value elements, which P shares, and scalar entries.
    The left basis of a GMD group takes no bit."""
    value = {("v",) + element for element in group.value}
    for c in group.right:
        value |= {("v", r, c) for r in range(n)}
    return value | {("s", entry) for entry in group.reads + group.writes}


def issue_gap(before, group):
    """Least cycles from the issue of one item to that of the group after it."""
    if before is None:
        return None
    if isinstance(before, gmd.Decision):
        return DECISION_NEXT
    if (before.value_pes + group.value_pes > STEP_PES
            or before.basis_pes + group.basis_pes > STEP_PES):
        return STEP_GAP
    return 0


def gmd_timeline(trace, n):
    """Least issue times from pending bits, packing, decisions and in-order issue."""
    preds = []
    last_touch = {}
    last_writer = {}
    rounds = []
    current = 0
    for index, item in enumerate(trace):
        before = trace[index - 1] if index else None
        edges = []
        if isinstance(item, gmd.Decision):
            # Ask once the marked step commits, and answer once the awaited writes are in
            if before is not None:
                edges.append((index - 1, DECISION_MARK))
            if item.name == "START":
                current += 1
            if item.name != "RANK":
                keys = [("s", e) for e in item.entries] + [("v",) + e for e in item.value]
                edges += [(last_writer[key], DECISION_WAIT) for key in keys
                          if key in last_writer]
        else:
            if item.name == "GMW":
                current = 1

            # Issue in order, never in a step of an earlier group that shares a bit
            gap = issue_gap(before, item)
            if gap is not None:
                edges.append((index - 1, gap))
            if index >= STEP_GROUPS and all(isinstance(trace[i], gmd.Group)
                                            for i in range(index - STEP_GROUPS, index)):
                edges.append((index - STEP_GROUPS, STEP_GAP))
            bits = touched(item, n)
            edges += [(last_touch[key], STEP_T) for key in bits if key in last_touch]
            for key in bits:
                last_touch[key] = index
            for key in [("s", e) for e in item.writes] + \
                    ([] if item.name in VALUE_READERS else [("v",) + e for e in item.value]):
                last_writer[key] = index
        preds.append(edges)
        rounds.append(current)

    # Wait for the load steps, which mark the whole context pending until the last
    load_steps = 4 if n > 4 else 1
    count = len(trace)
    head = [0] * count
    for index in range(count):
        head[index] = max([head[p] + w for p, w in preds[index]],
                          default=STEP_GAP * (load_steps - 1) + STEP_T)
    tail = [0] * count
    for index in reversed(range(count)):
        for p, w in preds[index]:
            tail[p] = max(tail[p], tail[index] + w)
    last_group = max(i for i, item in enumerate(trace) if isinstance(item, gmd.Group))
    return GmdTimeline(rounds, head, tail, last_group)


@dataclass
class EqTarget:
    ring: int
    index: int
    order: int
    rounds: int
    timeline: GmdTimeline
    loaded: int = None
    stored: int = None


def eq_plan(bench):
    """Jobs of every pass: GMD on rings 0 and 1 to abort, other modes on rings 2 and 3."""
    rng = np.random.default_rng(65)
    for r in range(4):
        bench.define_ring(r, sq_log2=5, cq_log2=5)
    targets = []

    def add(r, matrix, mode=job.MODE_GMD):
        index = bench.rings[r].submitted
        bench.add_job(r, matrix, mode=mode, tag=0x6500_0000 | r << 16 | index)
        if r in EQ_RINGS and mode == job.MODE_GMD:
            spec = bench.rings[r].specs[index]
            loaded = job.load(spec.desc, spec.data)
            result = gmd.run(loaded.words, spec.desc.order)
            if loaded.flags or result.flags:
                raise BenchError(f"ring {r} job {index}: flags 0x{result.flags:x} in the model")
            targets.append(EqTarget(r, index, spec.desc.order, result.rounds,
                                    gmd_timeline(result.trace, spec.desc.order)))

    for n in (4, 4, 2, 6):
        add(2, gaussian(rng, n))
    add(2, gaussian(rng, 6), job.MODE_SQRD)
    add(2, gaussian(rng, 8), job.MODE_QRD)
    add(3, gaussian(rng, 6))
    add(3, gaussian(rng, 3), job.MODE_QRD)
    add(0, gaussian(rng, 8))
    add(1, gaussian(rng, 7))
    add(0, gaussian(rng, 8))
    add(1, gaussian(rng, 5))
    add(0, gaussian(rng, 8))
    add(0, gaussian(rng, 4), job.MODE_QRD)
    return targets


def port_events(bench, origin, before=None):
    """Handshakes at both ports relative to origin, for comparing two passes."""
    events = []
    for burst in bench.monitor.reads:
        events.append((burst.cycle - origin, "ar", burst.id, burst.addr))
        if burst.done_cycle is not None:
            events.append((burst.done_cycle - origin, "r", burst.id, burst.addr))
    for burst in bench.monitor.writes:
        events.append((burst.cycle - origin, "aw", burst.id, burst.addr))
        if burst.b_cycle is not None:
            events.append((burst.b_cycle - origin, "b", burst.id, burst.addr))
    for channel, cycles in bench.monitor.axil.items():
        events += [(cycle - origin, channel, 0, 0) for cycle in cycles if cycle >= origin]
    return sorted(e for e in events if before is None or e[0] < before)


def job_window(bench, target):
    """Cycle of the last input beat and of the first output AW of a job, or None."""
    desc = bench.rings[target.ring].specs[target.index].desc
    size = job.region_size(desc.mode, desc.order, desc.out_fmt)
    loads = [b.done_cycle for b in bench.monitor.reads
             if b.id < 16 and b.addr == desc.in_addr and b.done_cycle is not None]
    stores = [b.cycle for b in bench.monitor.writes
              if b.id < 16 and desc.out_addr <= b.addr < desc.out_addr + size]
    return (min(loads) if loads else None), (min(stores) if stores else None)


def eq_bounds(target, loaded, stored, first, last):
    """Rounds that a job had surely reached by cycle first and may have reached by last.

    A group whose tail is at least stored - first had issued by first, because
    otherwise the final decision, and so the first output AW, would come later.
    A group whose head is more than last - loaded had not issued by last.
    """
    timeline = target.timeline
    items = range(len(timeline.rounds))
    surely = max([timeline.rounds[i] for i in items if timeline.tail[i] >= stored - first],
                 default=0)
    maybe = max([timeline.rounds[i] for i in items if timeline.head[i] <= last - loaded],
                default=0)
    computing = timeline.head[timeline.last_group] > last - loaded + STEP_GAP
    return surely, maybe, computing


def eq_category(target, surely, maybe):
    """first, middle or last when both bounds place the job there, else None."""
    final = target.timeline.final
    if surely == 1 and maybe == 1:
        return "first"
    if surely >= final - 1:
        return "last"
    if surely >= 2 and maybe <= final - 2:
        return "middle"
    return None


async def eq_finish(bench):
    """Final checks of a pass. Cover points are then printed at the next finish only,
    because every pass would otherwise print each later hit on a line of its own."""
    await bench.finish()
    bench.cover.log = None


async def eq_start_pass(bench, initial):
    """Reset, set up the rings of the plan and ring the doorbells at their offsets."""
    if initial:
        await bench.start()
    else:
        await bench.env.reset()
        bench.after_reset()
    await bench.clocks(4)
    origin = bench.monitor.reset_cycles[-1][1]
    targets = eq_plan(bench)
    for r in sorted(bench.rings):
        await bench.setup_ring(r)
    for r in EQ_RINGS:
        await bench.rwrite(r, INT_ENABLE, INT_ABORT_DONE)
    for r, count, offset in EQ_DOORBELLS:
        await bench.wait_until(lambda: bench.cycle >= origin + offset, offset + 2_000,
                               f"doorbell of ring {r} at offset {offset}")
        await bench.push(r, limit=count)
    return origin, targets


def eq_choose(targets, start, end, taken):
    """Abort offset that meets the most categories, then the most job rounds, not met before.

    Returns the offset and the (category, ring, job, round) of every job that it should
    meet in equalization.
    """
    best = None
    before = {item[0] for item in taken}
    for offset in range(start, end, 8):
        found = set()
        for target in targets:
            surely, maybe, computing = eq_bounds(target, target.loaded, target.stored, offset,
                                                 offset + ABORT_SPAN + ABORT_REACH)
            if surely >= 1 and computing:
                found.add((eq_category(target, surely, maybe), target.ring, target.index,
                           surely))
        categories = {item[0] for item in found} - {None}
        score = (len(categories - before), len(found - taken), len(found))
        if best is None or score > best[0]:
            best = (score, offset, found)
    return best[1], best[2]


async def eq_calibrate(bench):
    """Run the plan without an abort and time every GMD job of rings 0 and 1."""
    origin, targets = await eq_start_pass(bench, initial=True)
    await bench.wait_until(lambda: all(job_window(bench, t)[1] is not None for t in targets),
                           60_000, "first output AW of every GMD job on rings 0 and 1")
    await bench.drain(cycles=100_000)
    await eq_finish(bench)
    for target in targets:
        loaded, stored = job_window(bench, target)
        target.loaded, target.stored = loaded - origin, stored - origin
        outcome = bench.rings[target.ring].outcomes[target.index]
        least = target.timeline.head[-1]
        bench.log.info("ring %d job %d: GMD N=%d, %d rounds, input in by offset %d, output "
                       "from offset %d, %d cycles against at least %d from the sequence",
                       target.ring, target.index, target.order, outcome.record.iterations,
                       target.loaded, target.stored, target.stored - target.loaded, least)
        if outcome.status != job.ST_OK or outcome.record.iterations != target.rounds:
            raise BenchError(f"ring {target.ring} job {target.index}: "
                             f"{job.STATUS_NAMES[outcome.status]} after "
                             f"{outcome.record.iterations} rounds without an abort")
        if target.stored - target.loaded <= least:
            raise BenchError(f"ring {target.ring} job {target.index}: output "
                             f"{target.stored - target.loaded} cycles after the input, below "
                             f"the {least} that its sequence needs, so its rounds cannot be "
                             f"timed")
    return targets, port_events(bench, origin)


def eq_judge(bench, targets, first, last, counts):
    """Check the status of every GMD job of rings 0 and 1 and count those met in equalization."""
    for target in targets:
        outcome = bench.rings[target.ring].outcomes[target.index]
        status = job.STATUS_NAMES[outcome.status]
        surely, maybe, computing = eq_bounds(target, target.loaded, target.stored, first, last)
        bench.log.info("ring %d job %d (GMD N=%d, %d rounds of %d): surely in round %d, at "
                       "most in round %d, %s at the abort, ended %s", target.ring,
                       target.index, target.order, target.rounds, target.timeline.final,
                       surely, maybe, "computing" if computing else "maybe done", status)
        if computing and outcome.status != job.ST_ABORTED:
            raise BenchError(f"ring {target.ring} job {target.index} was computing when the "
                             f"abort took effect and ended {status}")
        if outcome.status == job.ST_ABORTED and surely >= 1:
            category = eq_category(target, surely, maybe)
            counts[category or "unplaced"] += 1
            bench.cover.hit("gmd_aborted_in_equalization")
            if category:
                bench.cover.hit(f"gmd_aborted_in_{category}_round")


async def eq_abort_pass(bench, offset, reference, counts, later):
    """Repeat the plan, abort rings 0 and 1 at offset and check what the abort did.

    With later, the aborted rings are then enabled again and run more GMD jobs.
    """
    origin, targets = await eq_start_pass(bench, initial=False)
    for target, timed in zip(targets, reference[0]):
        target.loaded, target.stored = timed.loaded, timed.stored
    await bench.wait_until(lambda: bench.cycle >= origin + offset - 1, offset + 2_000,
                           f"abort offset {offset}")

    # Abort both rings back to back
    marks = {channel: len(bench.monitor.axil[channel]) for channel in ("aw", "w")}
    for r in EQ_RINGS:
        await bench.abort(r)
    first = min(bench.monitor.axil[channel][marks[channel]] for channel in marks) - origin
    last = bench.last_axil_b() + ABORT_REACH - origin
    bench.log.info("abort of rings 0 and 1 from offset %d, reaching the sequencer by offset %d",
                   first, last)

    # Compare the ports with the pass without an abort
    seen = port_events(bench, origin, first)
    expected = [e for e in reference[1] if e[0] < first]
    if seen != expected:
        split = next((i for i, (a, b) in enumerate(zip(seen, expected)) if a != b),
                     min(len(seen), len(expected)))
        raise BenchError(f"the pass differs from the one without an abort before the abort: "
                         f"{seen[split:split + 2]} against {expected[split:split + 2]}")

    # Finish the aborts while rings 2 and 3 keep running
    await bench.drain(EQ_RINGS, cycles=100_000)
    for r in EQ_RINGS:
        await wait_abort_done(bench, r)
    bench.check_outputs()
    eq_judge(bench, targets, first, last, counts)

    # Enable the aborted rings again and run jobs on large contexts
    if later:
        rng = np.random.default_rng(66)
        for r in EQ_RINGS:
            await bench.wait_status(r, STATUS_BUSY, 0, what="idle after the abort")
            await bench.enable(r)
        bench.add_job(0, gaussian(rng, 5), mode=job.MODE_GMD)
        bench.add_job(0, gaussian(rng, 8))
        bench.add_job(1, gaussian(rng, 5), mode=job.MODE_GMD)
    await bench.drain(cycles=100_000)
    await eq_finish(bench)
    for r in (2, 3):
        for k, outcome in bench.rings[r].outcomes.items():
            if outcome.status != job.ST_OK:
                raise BenchError(f"ring {r} job {k} ended {job.STATUS_NAMES[outcome.status]}")


@cocotb.test()
async def test_abort_gmd_equalization(dut):
    bench = Bench(dut, read_latency=EQ_MEMORY_LATENCY, write_latency=EQ_MEMORY_LATENCY,
                  watchdog=400_000)
    bench.mem.in_order = True
    targets, events = await eq_calibrate(bench)

    # Pick two abort offsets that between them meet every category
    start = max(offset for _, _, offset in EQ_DOORBELLS) + 100
    end = max(t.stored for t in targets)
    taken = set()
    offsets = []
    for _ in range(2):
        offset, found = eq_choose(targets, start, end, taken)
        bench.log.info("abort at offset %d should meet %s", offset, ", ".join(
            f"ring {r} job {k} in round {n} ({category or 'unplaced'})"
            for category, r, k, n in sorted(found, key=lambda item: item[1:])) or "no job")
        taken |= found
        offsets.append(offset)

    counts = collections.Counter()
    for number, offset in enumerate(offsets):
        await eq_abort_pass(bench, offset, (targets, events), counts,
                            later=number == len(offsets) - 1)
    bench.log.info("GMD jobs aborted in equalization: %s", dict(counts))
    missing = [category for category in EQ_CATEGORIES if not counts[category]]
    if missing:
        raise BenchError(f"no GMD job was aborted in its {', '.join(missing)} rounds")

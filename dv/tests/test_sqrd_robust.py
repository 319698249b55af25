"""Sorted QRD under abort, reset, AXI errors and backpressure"""

import collections
import sys
import types

import cocotb
import numpy as np

from mdp import (CTRL_ABORT, INT_ABORT_DONE, INT_ENABLE, LONG, NUM_RINGS, SCALE, Bench,
                 BenchError, gaussian, job, sqrd)
from test_abort import wait_abort_done
from test_errors import in_flight_at
from test_reset import access_after_reset, check_accesses, check_after_reset, watch_reset
from test_sqrd import FORMATS_IN, FORMATS_OUT, scaled

ABORT_ROUNDS = 4 if LONG else 2
# Records of ring 0 out before each abort: the first wave, then steady state
ABORT_RECORDS = (0, 10, 4, 16)
# Jobs that the ports must show between input read and output at the abort or reset
ABORT_COMPUTING = 6
# Cycles the write address channel is held before the last abort
ABORT_AW_HOLD = 400
RESET_COMPUTING = 6
READ_ERROR_IN_FLIGHT = 31


def add_mixed(bench, r, rng, count, orders=range(2, 9), sorted_share=0.5):
    """Sorted and plain QRD of random order and format; returns the sorted indices."""
    orders = list(orders)
    indices = []
    for _ in range(count):
        n = int(rng.choice(orders))
        in_fmt = FORMATS_IN[int(rng.integers(len(FORMATS_IN)))]
        out_fmt = FORMATS_OUT[int(rng.integers(len(FORMATS_OUT)))]
        mode = job.MODE_SQRD if rng.random() < sorted_share else job.MODE_QRD
        index = bench.add_job(r, scaled(rng, n, in_fmt), in_fmt, out_fmt, mode=mode)
        if mode == job.MODE_SQRD:
            indices.append(index)
    return indices


# Port view of the jobs

def port_times(bench, r):
    """Descriptor arrival, input read end and first output AW of each job of a ring's pass."""
    state = bench.rings[r]
    arrived = []
    for burst in state.bursts:
        arrived += [burst.done_cycle] * burst.beats
    read_end = {}
    for burst in bench.monitor.reads:
        if burst.id < 16 and burst.done_cycle is not None:
            read_end[burst.addr] = max(read_end.get(burst.addr, 0), burst.done_cycle)
    first_store = {}
    for burst in bench.monitor.writes:
        if burst.id < 16:
            first_store.setdefault(burst.addr, burst.cycle)
    times = {}
    for k, result in enumerate(state.model.jobs):
        desc = result.desc
        if desc is None:
            continue
        times[k] = (arrived[k], read_end.get(desc.in_addr), first_store.get(desc.out_addr))
    return times


def computing(bench, rings, mode=job.MODE_SQRD):
    """Jobs whose input read has ended and whose output has not started, as the ports show."""
    count = 0
    for r in rings:
        state = bench.rings[r]
        for k, (_, read_end, store) in port_times(bench, r).items():
            desc = state.model.jobs[k].desc
            if desc.mode == mode and read_end is not None and store is None and \
                    k not in state.outcomes:
                count += 1
    return count


# Status checks, shared with the model run

def check_sorted(bench):
    """Every sorted job that ended ST_OK returns a permutation; returns how many moved."""
    moved = 0
    for r, state in sorted(bench.rings.items()):
        for k, outcome in sorted(state.outcomes.items()):
            desc = outcome.desc
            if desc is None or desc.mode != job.MODE_SQRD or outcome.status != job.ST_OK:
                continue
            n = desc.order
            order = sqrd.decode_perm(outcome.record.perm, n)
            if sorted(order) != list(range(n)) or outcome.record.perm >> (3 * n):
                raise BenchError(f"ring {r} job {k}: perm 0x{outcome.record.perm:06x} is not a "
                                 f"permutation of {n} columns")
            moved += order != list(range(n))
            bench.cover.hit(f"sqrd_first_pivot_{order[0]}")
    return moved


def check_statuses(results, special, sorted_orders=None):
    """Every job ST_OK except the special ones, which end with their given status.

    results maps (ring, index) to an object with a status and a desc, from the
    bench or from the model.
    """
    failures = []
    orders = set()
    for key, result in sorted(results.items()):
        wanted = special.get(key, job.ST_OK)
        if result.status != wanted:
            failures.append(f"ring {key[0]} job {key[1]}: {job.STATUS_NAMES[result.status]}, "
                            f"expected {job.STATUS_NAMES[wanted]}")
        if result.desc is not None and result.desc.mode == job.MODE_SQRD:
            orders.add(result.desc.order)
    missing = [key for key in special if key not in results]
    if missing:
        failures.append(f"no result for {missing}")
    for key in special:
        if key in results and results[key].desc.mode != job.MODE_SQRD:
            failures.append(f"ring {key[0]} job {key[1]} is not a sorted QRD job")
    if sorted_orders is not None and not set(sorted_orders) <= orders:
        failures.append(f"sorted QRD orders {sorted(orders)}, expected {sorted(sorted_orders)}")
    if failures:
        raise BenchError(f"{len(failures)} jobs differ, first: {failures[0]}")


def published(bench):
    """Outcomes of every ring, after a check that each due record came exactly once."""
    results = {}
    for r, state in sorted(bench.rings.items()):
        due = state.due()
        if sorted(state.outcomes) != list(range(due)):
            raise BenchError(f"ring {r}: records {sorted(state.outcomes)}, expected 0 to {due - 1}")
        for k, outcome in state.outcomes.items():
            if outcome.record.index != k & 0xFFFF:
                raise BenchError(f"ring {r} record {k} carries index {outcome.record.index}")
            results[(r, k)] = outcome
    return results


# Abort of a ring with sorted QRD in flight

def plan_abort_round(bench, number):
    rng = np.random.default_rng(900 + number)
    for _ in range(40):
        n = int(rng.integers(5, 9))
        in_fmt = FORMATS_IN[int(rng.integers(3))]
        bench.add_job(0, scaled(rng, n, in_fmt), in_fmt, FORMATS_OUT[int(rng.integers(2))],
                      mode=job.MODE_SQRD)
    add_mixed(bench, 1, rng, 40, sorted_share=0.0)
    add_mixed(bench, 2, rng, 40, sorted_share=1.0)


def plan_abort_final(bench):
    rng = np.random.default_rng(999)
    add_mixed(bench, 0, rng, 24, sorted_share=1.0)


def define_abort_rings(bench):
    bench.define_ring(0, sq_log2=7, cq_log2=6, weight=3)
    bench.define_ring(1, sq_log2=8, cq_log2=7, weight=1)
    bench.define_ring(2, sq_log2=8, cq_log2=7, weight=2)


async def settle(bench, r, others, cycles):
    """Wait for every record that ring r owes, keeping the other rings fed and consumed."""
    state = bench.rings[r]
    limit = bench.cycle + cycles
    while state.published < state.due():
        if bench.cycle >= limit:
            raise BenchError(f"ring {r}: {state.published} of {state.due()} records within "
                             f"{cycles} cycles")
        for other in others:
            await bench.push(other)
            await bench.consume(other)
        await bench.consume(r)
        await bench.clocks(200)
    await bench.consume(r)


def check_abort_rules(bench, r):
    """Statuses of the aborted ring against the abort rules, from what the ports show."""
    state = bench.rings[r]
    abort = state.abort_cycle
    kinds = {"computing_aborted": 0, "computing_stored": 0, "late_load_aborted": 0,
             "unloaded_aborted": 0, "stored_ok": 0}
    for k, (arrived, read_end, store) in port_times(bench, r).items():
        status = state.outcomes[k].status
        where = f"ring {r} job {k}"
        if status not in (job.ST_OK, job.ST_ABORTED):
            raise BenchError(f"{where}: {job.STATUS_NAMES[status]} after the abort")
        if arrived > abort + 2 and status != job.ST_ABORTED:
            raise BenchError(f"{where}: descriptor arrived in cycle {arrived}, after the abort "
                             f"in cycle {abort}, and the job ended {job.STATUS_NAMES[status]}")
        if read_end is not None and read_end > abort + 2 and status != job.ST_ABORTED:
            raise BenchError(f"{where}: input read ended in cycle {read_end}, after the abort "
                             f"in cycle {abort}, and the job ended {job.STATUS_NAMES[status]}")
        if status == job.ST_ABORTED and store is not None:
            raise BenchError(f"{where}: ended ST_ABORTED after an output burst in cycle {store}")

        # Sort the jobs by the phase that the ports show at the abort
        loaded = read_end is not None and read_end <= abort
        if store is not None and store < abort:
            kinds["stored_ok"] += 1
        elif loaded and status == job.ST_ABORTED:
            kinds["computing_aborted"] += 1
        elif loaded:
            kinds["computing_stored"] += 1
        elif read_end is not None:
            kinds["late_load_aborted"] += 1
        else:
            kinds["unloaded_aborted"] += 1
    for name, count in kinds.items():
        bench.cover.hit(f"sqrd_abort_{name}", count)
    return kinds


@cocotb.test()
async def test_abort_sorted_in_flight(dut):
    bench = Bench(dut, read_latency=60, write_latency=60, watchdog=2_000_000 * ABORT_ROUNDS)
    define_abort_rings(bench)
    await bench.start_rings()
    await bench.rwrite(0, INT_ENABLE, INT_ABORT_DONE)
    rng = np.random.default_rng(901)
    state = bench.rings[0]

    for number in range(ABORT_ROUNDS):
        plan_abort_round(bench, number)
        for r in (0, 1, 2):
            await bench.push(r)
        bench.log.info("round %d: %d sorted QRD jobs of orders 5 to 8 on ring 0, QRD on ring 1, "
                       "sorted QRD on ring 2", number, state.submitted)

        # Abort once enough jobs of ring 0 sit between input read and output
        records = ABORT_RECORDS[number]
        await bench.wait_until(lambda: state.published >= records and
                               computing(bench, [0]) >= ABORT_COMPUTING, 300_000,
                               f"{records} records and {ABORT_COMPUTING} sorted QRD jobs of "
                               f"ring 0 computing")
        await bench.clocks(int(rng.integers(0, 64)))

        # Hold the write address channel in the last round, so that jobs that
        # begin storing wait at the port across the abort and keep their status
        hold = number == ABORT_ROUNDS - 1
        write = bench.mem.write_if
        if hold:
            write.aw_channel.pause = True
            await bench.clocks(ABORT_AW_HOLD)
        in_flight = computing(bench, [0])
        await bench.abort(0, CTRL_ABORT)
        if hold:
            await bench.clocks(100)
            write.aw_channel.pause = False
        bench.log.info("round %d: abort with %d jobs of ring 0 computing, %d records out",
                       number, in_flight, state.published)

        # Check ring 0 while the other rings keep running
        await settle(bench, 0, (1, 2), 1_000_000)
        await wait_abort_done(bench, 0)
        bench.check()
        bench.check_outputs()
        kinds = check_abort_rules(bench, 0)
        bench.log.info("round %d: ring 0 %s", number, kinds)
        if not kinds["computing_aborted"]:
            raise BenchError(f"round {number}: no job that was computing at the abort ended "
                             f"ST_ABORTED")
        check_sorted(bench)
        await bench.enable(0)

    # Run a fresh sorted batch on ring 0 and let every ring finish
    plan_abort_final(bench)
    await bench.drain(cycles=2_000_000)
    await bench.finish()
    check_statuses(published(bench), {})
    check_sorted(bench)
    bench.log.info("ring 0 ran %d sorted QRD jobs bit-exact after %d aborts, rings 1 and 2 "
                   "lost nothing", state.published, ABORT_ROUNDS)


# Reset with sorted QRD in flight

def plan_reset_traffic(bench):
    rng = np.random.default_rng(910)
    bench.define_ring(0, sq_log2=6, cq_log2=5, weight=2)
    bench.define_ring(1, sq_log2=6, cq_log2=5)
    bench.define_ring(2, sq_log2=6, cq_log2=5, weight=2)
    bench.define_ring(3, sq_log2=6, cq_log2=5)
    add_mixed(bench, 0, rng, 24, orders=range(5, 9), sorted_share=1.0)
    add_mixed(bench, 1, rng, 24, sorted_share=0.0)
    add_mixed(bench, 2, rng, 24, sorted_share=1.0)
    add_mixed(bench, 3, rng, 24, orders=range(2, 5), sorted_share=0.5)


def plan_after_reset(bench):
    rng = np.random.default_rng(911)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=6, cq_log2=5, weight=r + 1)
        add_mixed(bench, r, rng, 12 * SCALE)


@cocotb.test()
async def test_reset_sorted_in_flight(dut):
    bench = Bench(dut, read_latency=50, write_latency=50, watchdog=3_000_000)
    resets = []
    cocotb.start_soon(watch_reset(bench, resets))
    plan_reset_traffic(bench)
    await bench.start_rings()
    for r in range(NUM_RINGS):
        await bench.push(r)

    # Reset with sorted jobs computing, a write burst half sent and reads outstanding
    monitor = bench.monitor
    await bench.wait_until(lambda: computing(bench, range(NUM_RINGS)) >= RESET_COMPUTING and
                           monitor.w_beats and monitor.reads_out > 0, 300_000,
                           f"{RESET_COMPUTING} sorted QRD jobs computing, a write burst in "
                           f"progress and reads outstanding")
    bench.log.info("reset in cycle %d with %d sorted QRD jobs computing, %d reads and %d writes "
                   "outstanding", bench.cycle, computing(bench, range(NUM_RINGS)),
                   monitor.reads_out, monitor.writes_out)
    bench.cover.high("sqrd_computing_at_reset", computing(bench, range(NUM_RINGS)))
    await bench.env.reset_at(1.3)
    bench.after_reset()
    await bench.clocks(5)
    accesses = await access_after_reset(bench)
    await bench.env.release_reset()
    await check_accesses(bench, *accesses)
    await check_after_reset(bench)
    if not resets:
        raise BenchError("no cycle seen in reset")

    # Run a fresh mixed batch from a clean ring state
    plan_after_reset(bench)
    for r in range(NUM_RINGS):
        await bench.setup_ring(r)
    await bench.drain(cycles=2_000_000)
    await bench.finish()
    check_statuses(published(bench), {})
    moved = check_sorted(bench)
    bench.log.info("after reset: %d jobs bit-exact, %d sorted permutations not the identity",
                   len(published(bench)), moved)


# Input read error with every context busy

def plan_read_error(bench):
    rng = np.random.default_rng(920)
    sorted_jobs = {}
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=6, cq_log2=6)
        sorted_jobs[r] = add_mixed(bench, r, rng, 48, orders=(3, 4, 4))

    # Fail the last input beat of one sorted job in the middle of the batch
    target = (2, next(k for k in sorted_jobs[2] if k >= 22))
    desc = bench.rings[2].specs[target[1]].desc
    end = desc.in_addr + job.input_size(desc.order, desc.in_fmt)
    bench.read_fault(end - 32, end, "SLVERR")
    return {target: job.ST_READ_ERROR}


@cocotb.test()
async def test_read_error_sorted(dut):
    bench = Bench(dut, read_latency=100, write_latency=100, watchdog=2_000_000)
    special = plan_read_error(bench)
    await bench.start_rings()
    await bench.drain(cycles=1_500_000)

    # Count the other jobs in flight when the error came back
    failed = [b for b in bench.monitor.reads if b.id < 16 and b.error]
    if len(failed) != 1:
        raise BenchError(f"{len(failed)} input bursts with an error response, expected 1")
    count = in_flight_at(bench, failed[0].done_cycle)
    peak = max(in_flight_at(bench, cycle) for cycle in range(0, bench.cycle, 100))
    bench.cover.high("sqrd_in_flight_at_read_error", count)
    bench.log.info("read error at 0x%x in cycle %d with %d other jobs between input read and "
                   "output write, at most %d in any sampled cycle", failed[0].addr,
                   failed[0].done_cycle, count, peak)
    await bench.finish()
    check_statuses(published(bench), special)
    if count < READ_ERROR_IN_FLIGHT:
        raise BenchError(f"only {count} other jobs in flight at the read error, expected "
                         f"{READ_ERROR_IN_FLIGHT} or more")


# Output write error

def plan_write_error(bench):
    rng = np.random.default_rng(930)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=6, cq_log2=6)
        add_mixed(bench, r, rng, 24)

    # Fail a whole region, the Q half of one and the second burst of a split one
    whole = bench.add_job(0, gaussian(rng, 8), job.IN_B32, job.OUT_B32, mode=job.MODE_SQRD)
    desc = bench.rings[0].specs[whole].desc
    bench.write_fault(desc.out_addr, desc.out_addr + 32, "SLVERR")
    add_mixed(bench, 0, rng, 8)
    half = bench.add_job(1, gaussian(rng, 5), job.IN_B16, job.OUT_B16, mode=job.MODE_SQRD)
    desc = bench.rings[1].specs[half].desc
    size = job.matrix_bytes(desc.order, desc.out_fmt)
    bench.write_fault(desc.out_addr + size, desc.out_addr + 2 * size, "SLVERR")
    add_mixed(bench, 1, rng, 8)
    split = bench.add_job(3, gaussian(rng, 7), job.IN_FIXED, job.OUT_B32, page_cross=True,
                          mode=job.MODE_SQRD)
    desc = bench.rings[3].specs[split].desc
    page_end = (desc.out_addr // job.PAGE_BYTES + 1) * job.PAGE_BYTES
    bench.write_fault(page_end, page_end + 32, "SLVERR")
    add_mixed(bench, 3, rng, 8)
    return {(0, whole): job.ST_WRITE_ERROR, (1, half): job.ST_WRITE_ERROR,
            (3, split): job.ST_WRITE_ERROR}


@cocotb.test()
async def test_write_error_sorted(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=2_000_000)
    special = plan_write_error(bench)
    await bench.start_rings()
    await bench.drain(cycles=1_500_000)
    await bench.finish()
    results = published(bench)
    check_statuses(results, special)

    # Require an error response on an output burst of each failed job
    for (r, k) in special:
        desc = results[(r, k)].desc
        writes = [b for b in bench.monitor.writes if b.id < 16 and
                  desc.out_addr <= b.addr < desc.out_addr + job.region_size(
                      desc.mode, desc.order, desc.out_fmt)]
        if not writes or all(b.resp == 0 for b in writes):
            raise BenchError(f"ring {r} job {k}: no output burst with an error response")
    check_sorted(bench)
    bench.log.info("%d sorted QRD write errors, %d other jobs bit-exact", len(special),
                   len(results) - len(special))


# Backpressure

def plan_backpressure(bench):
    rng = np.random.default_rng(940)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=5, cq_log2=4, weight=r + 1, quota=4 * r)
        add_mixed(bench, r, rng, 56 if LONG else 28, sorted_share=0.75)


@cocotb.test()
async def test_backpressure_sorted(dut):
    bench = Bench(dut, read_latency=30, write_latency=30, watchdog=4_000_000, seed=941)
    plan_backpressure(bench)
    await bench.start_rings()

    # Pause every channel of both ports at random
    bench.env.set_backpressure(0.3, seed=942)
    bench.log.info("backpressure 0.3 on every channel, %d jobs",
                   sum(s.submitted for s in bench.rings.values()))
    await bench.drain(cycles=3_500_000, interval=100)
    bench.env.set_backpressure(0)
    await bench.finish()
    check_statuses(published(bench), {}, sorted_orders=range(2, 9))
    check_sorted(bench)


# The test plans through the model alone

class PlanModel(Bench):
    """Job set-up of the bench without a simulator, to run a test plan through the model."""

    def __init__(self, seed=1):
        self.rings = {}
        self.rng = np.random.default_rng(seed)
        self.mem = SparseMemory()
        self.env = types.SimpleNamespace(add_fault=lambda *args, **kwargs: None)
        self.in_areas = {}
        self.out_regions = {}
        self.read_faults = []
        self.write_faults = []
        self.descriptor_beats = None

    def results(self):
        """Model result of every job, as if each ring ran without abort or reset."""
        results = {}
        for r, state in sorted(self.rings.items()):
            config = state.config
            for k, spec in enumerate(state.specs):
                result = job.run_job(spec.desc, self._model_read, config.win_base,
                                     config.win_limit, k)
                if result.status == job.ST_OK and \
                        any(self._write_faulted(a, len(d)) for a, d in result.writes):
                    result = result.with_status(job.ST_WRITE_ERROR)
                results[(r, k)] = result
        return results


class SparseMemory:
    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def write(self, address, data):
        for offset, value in enumerate(bytes(data)):
            page = self.pages.setdefault((address + offset) // self.PAGE, bytearray(self.PAGE))
            page[(address + offset) % self.PAGE] = value

    def read(self, address, length):
        out = bytearray()
        for offset in range(length):
            page = self.pages.get((address + offset) // self.PAGE)
            out.append(page[(address + offset) % self.PAGE] if page else 0)
        return bytes(out)


def summary(name, results):
    sorted_jobs = [r for r in results.values() if r.desc.mode == job.MODE_SQRD]
    moved = sum(r.record.perm != sqrd.encode_perm(list(range(r.desc.order)))
                for r in sorted_jobs if r.status == job.ST_OK)
    statuses = collections.Counter(job.STATUS_NAMES[r.status] for r in results.values())
    print(f"{name}: {len(results)} jobs, {len(sorted_jobs)} sorted, {moved} moved, "
          f"{dict(statuses)}", flush=True)


def model_plans():
    """Run every plan through the model and check the statuses that its test expects."""

    # Abort rounds and the final batch, as if no abort took effect
    model = PlanModel()
    define_abort_rings(model)
    for number in range(ABORT_ROUNDS):
        plan_abort_round(model, number)
    plan_abort_final(model)
    results = model.results()
    check_statuses(results, {}, sorted_orders=range(2, 9))
    ring0 = [results[key] for key in results if key[0] == 0]
    if any(r.desc.mode != job.MODE_SQRD for r in ring0) or \
            any(r.desc.order < 5 for r in ring0[:40 * ABORT_ROUNDS]):
        raise BenchError("ring 0 of the abort plan holds other than sorted QRD of order 5 to 8")
    summary("abort", results)

    # Traffic before and after the reset
    model = PlanModel()
    plan_reset_traffic(model)
    results = model.results()
    check_statuses(results, {})
    summary("before reset", results)
    model = PlanModel()
    plan_after_reset(model)
    results = model.results()
    check_statuses(results, {})
    summary("after reset", results)

    # Errors and backpressure
    for name, plan in (("read error", plan_read_error), ("write error", plan_write_error)):
        model = PlanModel()
        special = plan(model)
        results = model.results()
        check_statuses(results, special)
        summary(name, results)
    model = PlanModel()
    plan_backpressure(model)
    results = model.results()
    check_statuses(results, {}, sorted_orders=range(2, 9))
    summary("backpressure", results)
    return True


if __name__ == "__main__":
    sys.exit(0 if model_plans() else 1)

"""Bench helpers of the decomposition and rate tests"""

import collections
import math
import os

from mdp import Bench, BenchError, job

FORMATS_IN = (job.IN_B16, job.IN_B32, job.IN_FIXED)
FORMATS_OUT = (job.OUT_B16, job.OUT_B32)
ORDERS = tuple(range(2, 9))
ZERO_LINE = 1 << job.FLAG_ZERO_LINE
STORE_FLAGS = 1 << job.FLAG_SATURATED | 1 << job.FLAG_UNDERFLOW


# Rings and jobs

def define_rings(bench, cases, sq_log2=7, cq_log2=7):
    """Define every ring of the cases that the bench does not have yet."""
    for r in sorted({case.ring for case in cases}):
        if r not in bench.rings:
            bench.define_ring(r, sq_log2=sq_log2, cq_log2=cq_log2)


async def start_rings(bench):
    await bench.start()
    for r in sorted(bench.rings):
        await bench.setup_ring(r)


def submit_cases(bench, cases, sq_log2, cq_log2, job_args=None):
    """Define the rings of the cases and queue every case, with job_args(case) as settings."""
    define_rings(bench, cases, sq_log2, cq_log2)
    for case in cases:
        settings = job_args(case) if job_args is not None else {}
        index = bench.add_job(case.ring, case.matrix, case.in_fmt, case.out_fmt, mode=case.mode,
                              **settings)
        bench.cases[(case.ring, index)] = case


async def run_cases(dut, cases, submit, latency, watchdog, drain, message=None, *args,
                    numeric=True, **ring_sizes):
    """Queue the cases on a new bench, start its rings, log the message, drain and finish."""
    bench = Bench(dut, read_latency=latency, write_latency=latency, watchdog=watchdog)
    submit(bench, cases, **ring_sizes)
    await start_rings(bench)
    if message is not None:
        bench.log.info(message, *args)
    await bench.drain(cycles=drain)
    await bench.finish(numeric=numeric)
    return bench


# Items to check

def bench_items(bench, describe, count=None, visit=None):
    """(where, case, outcome) of every published job; count is the number expected.

    visit(case, outcome) is called on each item as it is taken."""
    items = []
    for (r, k), case in sorted(bench.cases.items()):
        outcome = bench.rings[r].outcomes.get(k)
        if outcome is None:
            raise BenchError(f"ring {r} job {k} ({case.kind}) has no record")
        items.append((describe(r, k, case), case, outcome))
        if visit is not None:
            visit(case, outcome)
    if count is not None and len(items) != count:
        raise BenchError(f"{len(items)} records, expected {count}")
    return items


def model_items(cases, describe, model_job):
    """The same items from the model alone."""
    items = []
    index = collections.Counter()
    for case in cases:
        items.append((describe(case.ring, index[case.ring], case), case, model_job(case)))
        index[case.ring] += 1
    return items


def power_text(value):
    """A positive error as a power of two, with 2^-99 standing for zero."""
    return f"2^{math.log2(value or 2.0 ** -99):.2f}"


def status_miss(where, outcome, log, detail=""):
    """Print a job that did not end ST_OK without flags, and tell whether it missed."""
    if outcome.status == job.ST_OK and not outcome.flags:
        return False
    log(f"miss: {where} {job.STATUS_NAMES.get(outcome.status)} flags "
        f"0x{outcome.flags:02x}{detail}")
    return True


def check_items(items, log, check_status, mode, check_mode):
    """Status of every job and the rules of the mode for every job of it that ended ST_OK."""
    kinds = collections.Counter()
    for where, case, outcome in items:
        check_status(where, case, outcome)
        kinds[f"{case.kind} {job.STATUS_NAMES[outcome.status]}"] += 1
        if case.mode == mode and outcome.status == job.ST_OK:
            check_mode(where, case, outcome)
    log("checked: " + ", ".join(f"{count} {name}" for name, count in sorted(kinds.items())))
    return kinds


# Bus timing

def mode_overlaps(bench, mode):
    """Pairs of a job of the mode and another job that were between input read and output at
    once."""
    read_done, first_write = {}, {}
    for burst in bench.monitor.reads:
        if burst.id < 16 and burst.done_cycle is not None:
            read_done.setdefault(burst.addr, burst.done_cycle)
    for burst in bench.monitor.writes:
        if burst.id < 16:
            first_write.setdefault(burst.addr, burst.cycle)
    intervals = collections.defaultdict(list)
    for (r, k), case in bench.cases.items():
        desc = bench.rings[r].outcomes[k].desc
        start, end = read_done.get(desc.in_addr), first_write.get(desc.out_addr)
        if start is not None and end is not None:
            intervals[case.mode == mode].append((start, end))
    return sum(1 for start, end in intervals[True] for other_start, other_end in intervals[False]
               if other_start < end and start < other_end)


def record_cycle(state, k):
    """B handshake of the record burst that carries record k."""
    for burst in state.record_bursts:
        if burst.first <= k < burst.first + burst.count:
            if burst.resp != 0 or burst.b_cycle is None:
                raise BenchError(f"record {k} was carried by a burst without an OKAY B")
            return burst.b_cycle
    raise BenchError(f"no record burst carried record {k}")


def run_seed():
    """Seed of the run, which cocotb takes from the runner and then mixes per test."""
    text = os.environ.get("COCOTB_RANDOM_SEED")
    if text is None or not text.strip().isdigit():
        raise BenchError(f"run seed unknown (COCOTB_RANDOM_SEED {text!r}), so the release "
                         f"figures cannot be compared")
    return int(text)


def last_write_b(bench):
    """B handshake of the last register write, or None if the monitor has not seen it yet."""
    writes = bench.monitor.axil["aw"]
    if not writes:
        return None
    later = [cycle for cycle in bench.monitor.axil["b"] if cycle > writes[-1]]
    return later[0] if later else None


async def batch_cycles(bench, r, count, cycles, interval=500):
    """Cycles per job of a batch of count jobs given to ring r with one SQ_PROD write.

    The time runs from the B handshake of the SQ_PROD write to the B handshake of
    the record burst that completes the batch. Records are consumed every interval
    cycles while the ring drains.
    """
    state = bench.rings[r]
    given = await bench.push(r)
    if given != count or state.written != state.submitted:
        raise BenchError(f"ring {r}: SQ_PROD written with {given} of {state.submitted} jobs, "
                         f"expected all {count}")

    # Take the doorbell from the monitor, which may sample its B after the write returns
    doorbell = last_write_b(bench)
    if doorbell is None:
        await bench.clocks(1)
        doorbell = last_write_b(bench)
    if doorbell is None or doorbell != state.doorbell_cycle:
        raise BenchError(f"ring {r}: doorbell taken in cycle {state.doorbell_cycle}, B of the "
                         f"SQ_PROD write in cycle {doorbell}")
    bench.log.info("SQ_PROD written with %d jobs on ring %d, B in cycle %d", count, r, doorbell)
    await bench.drain(rings=[r], cycles=cycles, interval=interval)
    check_read_latency(bench)
    return (batch_end(state, count) - doorbell) / count


def check_read_latency(bench):
    """Check the memory latency that a batch measure assumes, exact when no burst is delayed
    further."""
    answers = [burst.done_cycle - burst.cycle - burst.beats + 1 for burst in bench.monitor.reads
               if burst.done_cycle is not None]
    latency = bench.mem.read_latency
    if min(answers) < latency or (bench.mem.spread == 0 and min(answers) != latency):
        raise BenchError(f"fastest read answered {min(answers)} cycles after its AR, memory "
                         f"latency {latency} with a further delay of up to {bench.mem.spread}")


def batch_end(state, count):
    """B handshake of the record burst that completes a batch of count jobs, which must be the
    last B of the ring."""
    end = record_cycle(state, count - 1)
    latest = max(burst.b_cycle for burst in state.record_bursts if burst.b_cycle is not None)
    if latest != end:
        raise BenchError(f"ring {state.r}: record {count - 1} has its B in cycle {end}, a record "
                         f"burst in cycle {latest}")
    return end


# Plans through the model alone

def run_plans(plans, names, items_of, check):
    """Build each named plan (all without names), take its items and check them."""
    failed = 0
    for name in names or list(plans):
        print(f"{name}: building the plan", flush=True)
        cases = plans[name]()
        print(f"{name}: {len(cases)} jobs through the model", flush=True)
        items = items_of(cases)
        try:
            check(name, items)
            print(f"{name}: pass", flush=True)
        except BenchError as error:
            failed += 1
            print(f"{name}: FAIL {error}", flush=True)
    return failed == 0

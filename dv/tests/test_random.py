"""Random top-level regression"""

import collections
import math
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest

from mdp import (INT_ENABLE, INT_ERR, INT_STATUS, LONG, NUM_RINGS, SCALE, STATUS,
                 STATUS_ABORTING, STATUS_BUSY, Bench, BenchError, gaussian, job)
from test_reset import access_after_reset, check_accesses

# Seeds of the runs in CI, and the further seeds that run with UM_LONG=1
SEEDS = (1101, 1102, 1103)
LONG_SEEDS = (2101, 2102, 2103, 2104)

# Jobs per ring before and after the reset
JOBS_BEFORE = 4 * SCALE
JOBS_AFTER = 4 * SCALE

# Cycles that the reset waits for a burst in flight
RESET_WAIT = 2_000

MODES = (job.MODE_QRD, job.MODE_SQRD, job.MODE_EVD, job.MODE_GMD)
IN_FORMATS = (job.IN_B16, job.IN_B32, job.IN_FIXED)
OUT_FORMATS = (job.OUT_B16, job.OUT_B32)
NAN_B32 = (0x7FC00000, 0x7F800000, 0xFF800000, 0x7F800001, 0xFFFFFFFF)
NAN_B16 = (0x7E00, 0x7C00, 0xFC00, 0x7C01, 0xFFFF)

# Kinds of job and their weights in the draw
KINDS = {
    "plain": 40, "zero_row": 3, "zero_column": 3, "zero_matrix": 2, "rank": 4,
    "nonfinite": 3, "asymmetric": 4, "bad_order": 2, "bad_mode": 2, "bad_format": 1,
    "bad_cap": 2, "misaligned": 2, "window": 2, "read_error": 3, "write_error": 3,
}

# Orders drawn with small ones more often, because large EVD and GMD jobs take thousands
# of cycles each
ORDER_WEIGHTS = (8, 7, 6, 4, 3, 2, 2)
LARGE_EVD_CAP = 6


@dataclass
class Events:
    """Timed events of one phase, in cycles from its start."""
    holds: dict = field(default_factory=dict)
    pressure: list = field(default_factory=list)
    abort: tuple = None
    record_error: tuple = None
    desc_error: tuple = None
    reset: int = None


def draw(rng, weights):
    keys = list(weights)
    p = np.array([weights[k] for k in keys], float)
    return keys[int(rng.choice(len(keys), p=p / p.sum()))]


def format_scale(rng, in_fmt):
    """A power of two that the input format carries without overflow."""
    if in_fmt == job.IN_B32:
        return 2.0 ** int(rng.integers(-40, 40))
    if in_fmt == job.IN_B16:
        return 2.0 ** int(rng.integers(-5, 6))
    return 2.0 ** int(rng.integers(-30, 30))


def hermitian(c):
    return (c + c.conj().T) / 2


def covariance(rng, n, rank=None):
    columns = n if rank is None else rank
    h = rng.standard_normal((n, columns)) + 1j * rng.standard_normal((n, columns))
    return hermitian(h @ h.conj().T) / (2 * columns)


def matrix_for(rng, kind, mode, n):
    """Input matrix of a job kind, before scaling."""
    evd = mode == job.MODE_EVD
    if kind == "rank":
        rank = int(rng.integers(1, n))
        if evd:
            return covariance(rng, n, rank)
        left = gaussian(rng, n)[:, :rank]
        return left @ gaussian(rng, n)[:rank, :] / math.sqrt(rank)
    matrix = covariance(rng, n) if evd else gaussian(rng, n)
    line = int(rng.integers(n))
    if kind == "zero_matrix":
        matrix = np.zeros((n, n), complex)
    elif kind == "zero_row" or (kind == "zero_column" and evd):
        matrix[line, :] = 0
        if evd:
            matrix[:, line] = 0
    elif kind == "zero_column":
        matrix[:, line] = 0
    elif kind == "asymmetric":
        # Skew one pair within the tolerance or well beyond it, relative to the largest part
        largest = max(np.max(np.abs(matrix.real)), np.max(np.abs(matrix.imag)))
        delta = largest * 2.0 ** -(int(rng.integers(8, 17)))
        row, column = sorted(rng.choice(n, 2, replace=False)) if n > 1 else (0, 0)
        if rng.random() < 0.5:
            matrix[row, column] += delta
        else:
            matrix[row, column] += 1j * delta
    return matrix


def chosen_kinds(seed):
    """Special kinds that a seed runs after its reset, shared out like the pairs."""
    kinds = sorted(kind for kind in KINDS if kind != "plain")
    if seed in SEEDS:
        return kinds[SEEDS.index(seed)::len(SEEDS)]
    return kinds


def chosen_pairs(seed):
    """(mode, order) pairs that a seed runs as plain jobs after its reset.

    The CI seeds share the 28 pairs between them, so that every mode of every order
    completes in CI, and each further seed runs all of them.
    """
    pairs = [(mode, n) for mode in MODES for n in range(2, 9)]
    np.random.default_rng(0).shuffle(pairs)
    if seed in SEEDS:
        return pairs[SEEDS.index(seed)::len(SEEDS)]
    return pairs


class RandomRun:
    """The random jobs, rings and events of one seed."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.kinds = collections.Counter()

    # Rings

    def define_rings(self):
        rng = self.rng
        bench = self.bench
        quotas = [0] * NUM_RINGS
        if rng.random() < 0.5:
            budget = 128
            for r in rng.permutation(NUM_RINGS):
                if rng.random() < 0.6:
                    quotas[r] = int(rng.integers(1, min(48, budget) + 1))
                    budget -= quotas[r]
        for r in range(NUM_RINGS):
            bench.define_ring(r, sq_log2=int(rng.integers(1, 8)), cq_log2=int(rng.integers(1, 8)),
                              weight=int(rng.integers(0, 16)), quota=quotas[r],
                              high=bool(rng.random() < 0.25))
        self.log_rings()

    def log_rings(self):
        for r, state in self.bench.rings.items():
            setup = state.setup
            self.bench.log.info("ring %d: %d descriptors, %d records, weight %d, quota %d, "
                                "base 0x%x", r, state.config.sq_size, state.config.cq_size,
                                setup.weight, setup.quota, setup.sq_base)

    # Jobs

    def add_jobs(self, count, chosen=(), kinds=(), events=None):
        """Plain jobs of the chosen (mode, order) pairs and one job of each chosen kind, then
        random ones.

        The chosen jobs go to the rings that no abort, record error or descriptor error
        strikes, so that they complete.
        """
        struck = set()
        if events is not None:
            struck = {event[0] for event in (events.abort, events.record_error, events.desc_error)
                      if event is not None}
        spared = [r for r in range(NUM_RINGS) if r not in struck]
        for index, (mode, n) in enumerate(chosen):
            self.add_job(spared[index % len(spared)], "plain", mode, n)
        for index, kind in enumerate(kinds):
            self.add_job(spared[(index + len(chosen)) % len(spared)], kind,
                         int(self.rng.choice(MODES)), int(self.rng.integers(2, 5)))
        for r in range(NUM_RINGS):
            for _ in range(count):
                self.add_job(r)

    def add_job(self, r, kind=None, mode=None, n=None):
        rng = self.rng
        bench = self.bench
        if kind is None:
            kind = draw(rng, KINDS)
            mode = int(rng.choice(MODES))
            n = int(rng.choice(range(2, 9), p=np.array(ORDER_WEIGHTS) / sum(ORDER_WEIGHTS)))
        if kind in ("asymmetric", "bad_cap"):
            mode = job.MODE_EVD
        in_fmt = int(rng.choice(IN_FORMATS))
        out_fmt = int(rng.choice(OUT_FORMATS))
        if kind == "nonfinite" and in_fmt == job.IN_FIXED:
            in_fmt = int(rng.choice((job.IN_B16, job.IN_B32)))
        cap = int(rng.integers(1, 65)) if rng.random() < 0.5 else int(rng.integers(1, 9))
        if mode == job.MODE_EVD and n >= 6 and not LONG:
            cap = min(cap, LARGE_EVD_CAP)
        self.kinds[kind] += 1
        bench.cover.hit(f"random_kind_{kind}")
        bench.cover.hit(f"random_mode_{mode}_order_{n}")

        # Build the input
        matrix = matrix_for(rng, kind, mode, n) * format_scale(rng, in_fmt)
        state = bench.rings[r]
        page_cross = bool(rng.random() < 0.1)
        in_addr = bench.alloc(r, job.input_size(n, in_fmt), page_cross)
        # Leave room for the largest region, which a reserved mode code is checked against
        out_addr = bench.alloc(r, job.region_size(job.MODE_GMD, n, out_fmt), page_cross)
        tag = int(rng.integers(1 << 32))
        desc, data = job.make_job(matrix, in_fmt, out_fmt, in_addr, out_addr, tag, mode,
                                  iter_cap=cap if mode == job.MODE_EVD else int(rng.integers(128)),
                                  shift_sel=int(rng.integers(2)))
        if kind == "nonfinite":
            data = self.poison(data, n, in_fmt)

        # Break the descriptor
        if kind == "bad_order":
            desc.order = int(rng.choice((0, 1, 9, 12, 15)))
        elif kind == "bad_mode":
            desc.mode = int(rng.integers(4, 16))
        elif kind == "bad_format":
            desc.in_fmt = 3
        elif kind == "bad_cap":
            desc.iter_cap = int(rng.choice((0, 65, 100, 127)))
        elif kind == "misaligned":
            if rng.random() < 0.5:
                desc.in_addr += 4 * int(rng.integers(1, 8))
            else:
                desc.out_addr += 16
        elif kind == "window":
            self.outside_window(desc, state)
        valid = kind not in ("bad_order", "bad_mode", "bad_format", "bad_cap", "misaligned",
                             "window")
        index = bench.add_descriptor(r, desc, data if valid else None, matrix,
                                     reserved_ones=bool(rng.random() < 0.1))

        # Fail the input read or the output write
        if kind == "read_error":
            beat = int(rng.integers(len(data) // 32))
            bench.read_fault(in_addr + 32 * beat, in_addr + 32 * beat + 32,
                             str(rng.choice(("SLVERR", "DECERR"))))
        elif kind == "write_error":
            size = job.region_size(mode, n, out_fmt)
            beat = int(rng.integers(size // 32))
            bench.write_fault(out_addr + 32 * beat, out_addr + 32 * beat + 32,
                              str(rng.choice(("SLVERR", "DECERR"))))
        return index

    def poison(self, data, n, in_fmt):
        rng = self.rng
        position = int(rng.integers(2 * n * n))
        if in_fmt == job.IN_B32:
            parts = np.frombuffer(data, "<u4").copy()
            parts[position] = int(rng.choice(NAN_B32))
        else:
            parts = np.frombuffer(data, "<u2").copy()
            parts[position] = int(rng.choice(NAN_B16))
        return parts.tobytes()

    def outside_window(self, desc, state):
        rng = self.rng
        choice = int(rng.integers(4))
        if choice == 0 and job.input_size(desc.order, desc.in_fmt) > 32:
            desc.in_addr = state.setup.win_limit - 32
        elif choice == 1:
            desc.out_addr = state.setup.win_limit - 32
        elif choice in (0, 2):
            desc.in_addr = state.setup.win_base - 0x4000
        else:
            desc.out_addr = (1 << job.ADDR_W) - 32

    # Events

    def draw_events(self, length, reset=False):
        rng = self.rng
        events = Events()
        for r in range(NUM_RINGS):
            if rng.random() < 0.5:
                start = int(rng.integers(0, length))
                events.holds[r] = (start, start + int(rng.integers(300, 1500)))
        events.pressure = sorted((int(rng.integers(0, length)),
                                  float(rng.choice((0.0, 0.1, 0.3, 0.5))),
                                  bool(rng.random() < 0.3)) for _ in range(3))
        if rng.random() < 0.7:
            events.abort = (int(rng.integers(NUM_RINGS)), int(rng.integers(length // 4, length)))
        if rng.random() < 0.6:
            ring = int(rng.integers(NUM_RINGS))
            if events.abort is None or events.abort[0] != ring:
                events.record_error = (ring, int(rng.integers(length // 4, length)))
        if rng.random() < 0.7:
            events.desc_error = (int(rng.integers(NUM_RINGS)), int(rng.integers(0, length)))
        if reset:
            events.reset = int(rng.integers(length // 4, length))
        return events


class Phase:
    """Software that serves the rings of one phase and runs its events."""

    def __init__(self, run, events, interval):
        self.run = run
        self.bench = run.bench
        self.events = events
        self.interval = interval
        self.start = self.bench.cycle
        self.aborting = set()
        self.failed = set()
        self.pressure = list(events.pressure)
        self.abort = events.abort
        self.record_error = events.record_error
        self.desc_error = events.desc_error

    def now(self):
        return self.bench.cycle - self.start

    def held(self, r):
        hold = self.events.holds.get(r)
        return hold is not None and hold[0] <= self.now() < hold[1]

    def done(self):
        return not self.aborting and not self.failed and all(
            s.published >= s.due() and s.written == s.submitted for s in self.bench.rings.values())

    async def serve(self, cycles, stop=None):
        bench = self.bench
        limit = bench.cycle + cycles
        report = bench.cycle + 2_000
        while True:
            bench.check()
            if stop is not None and stop():
                return True
            if self.done():
                return False
            if bench.cycle >= limit:
                raise BenchError(f"records not complete within {cycles} cycles: " + ", ".join(
                    f"ring {r} {s.published}/{s.due()}" for r, s in bench.rings.items()))
            if bench.cycle >= report:
                report = bench.cycle + 2_000
                bench.log.info("cycle %d: records %s", bench.cycle, ", ".join(
                    f"ring {r} {s.published}/{s.due()}" for r, s in bench.rings.items()))
            await self.step()
            await bench.clocks(self.interval)

    async def step(self):
        bench = self.bench
        now = self.now()

        # Change the backpressure
        while self.pressure and self.pressure[0][0] <= now:
            _, probability, registers = self.pressure.pop(0)
            bench.env.set_backpressure(probability, seed=int(self.run.rng.integers(1 << 30)),
                                       registers=registers)
            bench.log.info("cycle %d: backpressure %.1f%s", bench.cycle, probability,
                           " on both ports" if registers else " on memory")

        # Arm a one-shot descriptor error on the next slot to be fetched
        if self.desc_error is not None and self.desc_error[1] <= now:
            r = self.desc_error[0]
            self.desc_error = None
            state = bench.rings[r]
            slot = (state.model.sq_cons + 1) % state.config.sq_size
            address = state.config.sq_base + 32 * slot
            bench.env.add_fault(address, address + 32, "read",
                                str(self.run.rng.choice(("SLVERR", "DECERR"))), sticky=False)
            bench.log.info("cycle %d: descriptor error armed on ring %d slot %d", bench.cycle, r,
                           slot)

        # Fail a later record burst of a ring
        if self.record_error is not None and self.record_error[1] <= now:
            await self.arm_record_error(*self.record_error)
            self.record_error = None

        # Abort a ring
        if self.abort is not None and self.abort[1] <= now:
            r = self.abort[0]
            self.abort = None
            if r not in self.failed and bench.rings[r].model.error_index is None:
                await bench.abort(r)
                self.aborting.add(r)
                bench.cover.hit("random_abort")

        # Feed and consume the rings
        for r, state in bench.rings.items():
            if r in self.aborting or r in self.failed:
                pass
            elif state.model.error_index is not None:
                self.failed.add(r)
            elif state.written < state.submitted:
                await bench.push(r)
            if self.held(r):
                bench.cover.hit("random_cq_held")
            else:
                await bench.consume(r)
        await self.recover()

    async def arm_record_error(self, r, _):
        bench = self.bench
        state = bench.rings[r]
        if r in self.aborting or state.model.error_index is not None:
            return
        size = state.config.cq_size
        pending = sum(1 for b in state.issued if b.data is None)
        first = state.next_record + 8 * pending
        k = first + int(self.run.rng.integers(0, min(size, 8)))
        address = state.model.record_address(k)
        bench.env.add_fault(address, address + 16, "write",
                            str(self.run.rng.choice(("SLVERR", "DECERR"))), sticky=False)
        bench.log.info("cycle %d: record error armed on ring %d record %d", bench.cycle, r, k)

    async def recover(self):
        """Enable a ring again once its abort or error state has no job left."""
        bench = self.bench
        for r in sorted(self.aborting | self.failed):
            state = bench.rings[r]
            status = await bench.rread(r, STATUS)
            if status & (STATUS_ABORTING | STATUS_BUSY):
                continue
            if r in self.failed:
                await bench.check_error_state(r)
                await bench.rwrite(r, INT_STATUS, INT_ERR)
                bench.cover.hit("random_record_error")
            else:
                bench.log.info("ring %d: abort done, %d records", r, state.published)
            if state.published < state.due():
                raise BenchError(f"ring {r}: idle with {state.published} of {state.due()} "
                                 f"records")
            self.aborting.discard(r)
            self.failed.discard(r)
            await bench.enable(r)


def random_bench(dut, seed):
    rng = np.random.default_rng([seed, 1])
    latency = int(rng.choice((2, 20, 60, 100)))
    bench = Bench(dut, read_latency=latency, write_latency=int(rng.choice((2, 20, 60, 100))),
                  watchdog=4_000_000, seed=seed)
    bench.mem.in_order = bool(rng.random() < 0.2)
    bench.mem.spread = int(rng.choice((0, 8, 32, 64)))
    bench.check_quotas = True
    bench.check_room = True
    bench.log.info("seed %d: read latency %d, write latency %d, %s, spread %d", seed,
                   bench.mem.read_latency, bench.mem.write_latency,
                   "in order" if bench.mem.in_order else "out of order", bench.mem.spread)
    return bench


async def setup_rings(bench):
    for r in sorted(bench.rings):
        await bench.setup_ring(r)
        await bench.rwrite(r, INT_ENABLE, INT_ERR)


async def reset_in_traffic(bench, run):
    """Reset for one to three edges from a random point of a cycle, then access the registers."""
    rng = run.rng
    bench.check_outputs()

    # Wait a while for reads and writes in flight, and take either alone after half of it
    monitor = bench.monitor
    for wait in range(RESET_WAIT):
        if monitor.reads_out and monitor.writes_out:
            break
        if wait >= RESET_WAIT // 2 and (monitor.reads_out or monitor.writes_out):
            break
        await bench.clocks(1)
    edges = int(rng.integers(1, 4))
    offset = round(float(rng.uniform(0.05, 0.95)) * bench.env.period_ns, 3)
    bench.log.info("cycle %d: reset for %d edges, %d reads and %d writes outstanding", bench.cycle,
                   edges, bench.monitor.reads_out, bench.monitor.writes_out)
    bench.cover.high("random_reads_at_reset", bench.monitor.reads_out)
    bench.cover.high("random_writes_at_reset", bench.monitor.writes_out)
    await bench.env.reset_at(offset)
    bench.after_reset()
    accesses = await access_after_reset(bench)
    if edges > 1:
        await bench.env.clocks(edges - 1)
    await bench.env.release_reset()
    await check_accesses(bench, *accesses)


async def run_seed(dut, seed):
    bench = random_bench(dut, seed)
    run = RandomRun(bench, seed)

    # Run traffic and reset in the middle of it
    run.define_rings()
    run.add_jobs(JOBS_BEFORE)
    await bench.start()
    await setup_rings(bench)
    events = run.draw_events(2_500 * SCALE, reset=True)
    phase = Phase(run, events, interval=int(run.rng.integers(20, 120)))
    reset_at = bench.cycle + events.reset
    share = float(run.rng.uniform(0.2, 0.8))

    def reset_due():
        published = sum(s.published for s in bench.rings.values())
        total = sum(s.submitted for s in bench.rings.values())
        return (published >= max(1, share * total) or phase.done() or
                (bench.cycle >= reset_at and published >= 4))

    await phase.serve(1_000_000, stop=reset_due)
    published = sum(s.published for s in bench.rings.values())
    if phase.done():
        bench.log.warning("every job had ended at the planned reset, so the reset meets no job")
    else:
        bench.cover.hit("random_reset_in_traffic")
    bench.log.info("%d records before the reset", published)
    await reset_in_traffic(bench, run)

    # Run new rings after the reset to the end
    run.define_rings()
    events = run.draw_events(3_000 * SCALE)
    run.add_jobs(JOBS_AFTER, chosen_pairs(seed), chosen_kinds(seed), events)
    await setup_rings(bench)
    phase = Phase(run, events, interval=int(run.rng.integers(20, 120)))
    await phase.serve(2_000_000)
    bench.env.set_backpressure(0)
    await bench.finish()
    completed = sorted({(o.desc.mode, o.desc.order) for s in bench.rings.values()
                        for o in s.outcomes.values() if o.status == job.ST_OK})
    bench.log.info("seed %d: kinds %s, statuses %s, (mode, order) pairs completed %s, %s", seed,
                   dict(run.kinds),
                   {job.STATUS_NAMES[k]: v for k, v in sorted(bench.statuses.items())},
                   completed, bench.mem.order_report())


async def run_long(dut, seed):
    # Skip from inside, because a test that the runner names alone would run despite a skip mark
    if not LONG:
        pytest.skip("the further random seeds run only with UM_LONG=1")
    await run_seed(dut, seed)


@cocotb.test()
async def test_seed_1101(dut):
    await run_seed(dut, SEEDS[0])


@cocotb.test()
async def test_seed_1102(dut):
    await run_seed(dut, SEEDS[1])


@cocotb.test()
async def test_seed_1103(dut):
    await run_seed(dut, SEEDS[2])


@cocotb.test()
async def test_long_seed_2101(dut):
    await run_long(dut, 2101)


@cocotb.test()
async def test_long_seed_2102(dut):
    await run_long(dut, 2102)


@cocotb.test()
async def test_long_seed_2103(dut):
    await run_long(dut, 2103)


@cocotb.test()
async def test_long_seed_2104(dut):
    await run_long(dut, 2104)

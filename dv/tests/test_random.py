"""Random top-level regression"""

import collections
import math
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest

from mdp import (COAL_COUNT, COAL_TIMER, CTRL_ABORT, INT_CPL, INT_ENABLE, INT_ERR, INT_STATUS,
                 JOB_ENTRIES, LONG, NUM_RINGS, QUOTA, SCALE, STATUS, STATUS_ABORTING, STATUS_BUSY,
                 TOL, WEIGHT, Bench, BenchError, gaussian, job)
from test_host import QuotaTimeline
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

# Tolerances, coalescing, register writes in traffic and re-read faults come from a second
# stream of the seed, so that the rings, jobs and events of each seed stay as they were
DEFL_SHIFTS = (16, 17, 18)
RANK_SHIFTS = range(12, 17)
COAL_KINDS = ("count", "timer", "both", "off")
COAL_COUNT_MAX = 12
COAL_TIMER_MAX = 200
SETTING_KINDS = ("quota", "weight", "quota", "weight")
REREAD_SHARE = 0.5
RESPONSES = ("SLVERR", "DECERR")

# Cycles allowed past the interface's earliest CPL for the publication of a record
COAL_SLACK = 48

# Cycles from a descriptor grant to its AR handshake that the quota check allows for. The
# memory's backpressure can hold a granted burst on the AR channel for a long time.
GRANT_WINDOW = 256


@dataclass
class Events:
    """Timed events of one phase, in cycles from its start."""
    holds: dict = field(default_factory=dict)
    pressure: list = field(default_factory=list)
    abort: tuple = None
    record_error: tuple = None
    desc_error: tuple = None
    reset: int = None
    settings: list = field(default_factory=list)


@dataclass
class Coalescing:
    count: int
    timer: int
    cpl: bool


@dataclass
class Reread:
    """A one-shot read fault armed on a GMD job's input once its first read has returned."""
    bursts: list
    beat: int
    resp: str
    model_reads: int = 0
    done: set = field(default_factory=set)
    fault: object = None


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


def spared_rings(events):
    """Rings that no abort, record error or descriptor error strikes."""
    struck = set()
    if events is not None:
        struck = {event[0] for event in (events.abort, events.record_error, events.desc_error)
                  if event is not None}
    return [r for r in range(NUM_RINGS) if r not in struck]


class RandomRun:
    """The random jobs, rings and events of one seed."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.extra = np.random.default_rng([seed, 2])
        self.kinds = collections.Counter()
        self.tol = (job.HERM_SHIFT_RESET, job.DEFL_SHIFT_RESET, job.RANK_SHIFT_RESET)
        self.planted = []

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
        spared = spared_rings(events)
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

        # Fail the re-read of some GMD jobs that may fall back
        fallback = kind in ("rank", "zero_row", "zero_column", "zero_matrix")
        if mode == job.MODE_GMD and fallback and self.extra.random() < REREAD_SHARE:
            self.fail_reread(desc)
        return index

    def fail_reread(self, desc):
        extra = self.extra
        bursts = job.split_bursts(desc.in_addr, job.input_size(desc.order, desc.in_fmt))
        beat = int(extra.integers(bursts[0][1] // 32))
        return self.bench.fail_reread(desc.in_addr, bursts, beat, str(extra.choice(RESPONSES)))

    # Settings of the second stream

    def draw_tolerances(self):
        """TOL for a phase, given to the ring models."""
        extra = self.extra
        if extra.random() < 0.8:
            herm = int(extra.integers(8, 18))
        else:
            herm = int(extra.integers(0, 64))
        self.tol = (herm, int(extra.choice(DEFL_SHIFTS)), int(extra.choice(RANK_SHIFTS)))
        for state in self.bench.rings.values():
            state.model.herm_shift, state.model.defl_shift, state.model.rank_shift = self.tol
        self.bench.log.info("TOL: Hermitian shift %d, deflation shift %d, rank shift %d",
                            *self.tol)

    def draw_coalescing(self, events):
        """COAL_COUNT and COAL_TIMER of each ring, one ring of each kind.

        CPL drives irq_o on every ring but the one whose record burst fails, which keeps ERR
        alone so that the start of its error state is timed.
        """
        extra = self.extra
        settings = {}
        failing = events.record_error[0] if events.record_error is not None else None
        for r, kind in zip(range(NUM_RINGS), extra.permutation(COAL_KINDS)):
            count = int(extra.integers(1, COAL_COUNT_MAX + 1)) if kind in ("count", "both") else 0
            timer = int(extra.integers(1, COAL_TIMER_MAX + 1)) if kind in ("timer", "both") else 0
            settings[r] = Coalescing(count, timer, r != failing)
            self.bench.log.info("ring %d: COAL_COUNT %d, COAL_TIMER %d, irq_o carries %s", r,
                                count, timer, "CPL" if r != failing else "ERR")
        return settings

    def draw_settings(self, length):
        """QUOTA and WEIGHT writes at random times of a phase."""
        extra = self.extra
        settings = []
        for kind in SETTING_KINDS:
            when = int(extra.integers(length // 20, length // 2))
            settings.append((when, kind, int(extra.integers(NUM_RINGS)), float(extra.random()),
                             int(extra.integers(0, 16))))
        return sorted(settings)

    async def write_setting(self, kind, r, fraction, weight):
        bench = self.bench
        state = bench.rings[r]
        busy = state.published < state.due() or state.written < state.submitted
        if kind == "weight":
            await bench.rwrite(r, WEIGHT, weight)
            state.setup.weight = weight
            value = weight
        else:
            # Keep the sum of the quotas legal, and move a ring to the shared entries at times
            budget = JOB_ENTRIES - sum(s.setup.quota for other, s in bench.rings.items()
                                       if other != r)
            value = 0 if fraction < 0.25 or budget < 1 else 1 + int(fraction * min(48, budget))
            await bench.rwrite(r, QUOTA, value)
            handshake = max(bench.monitor.axil["aw"][-1], bench.monitor.axil["w"][-1])
            bench.timeline.set(r, handshake + 3, value)
            state.setup.quota = value
            readback = await bench.rread(r, QUOTA)
            if readback != value:
                raise BenchError(f"ring {r}: QUOTA reads {readback} after writing {value}")
        bench.log.info("cycle %d: %s of ring %d set to %d%s", bench.cycle, kind.upper(), r, value,
                       " with jobs in flight" if busy else "")
        if busy:
            bench.cover.hit(f"random_{kind}_in_traffic")

    # Jobs of known outcome

    def add_planted(self, events):
        """A job each side of the Hermitian tolerance, a failed re-read and a zero-line GMD job
        that must not re-read, on the rings that no event strikes."""
        spared = spared_rings(events)
        plan = (("tolerance_inside", job.ST_OK), ("tolerance_beyond", job.ST_NOT_HERMITIAN),
                ("reread_error", job.ST_READ_ERROR), ("reread_zero_line", job.ST_OK))
        for index, (name, status) in enumerate(plan):
            r = spared[(index + 1) % len(spared)]
            if name.startswith("tolerance"):
                k = self.tolerance_job(r, name == "tolerance_beyond")
            else:
                k = self.reread_job(r, name == "reread_zero_line")
            self.planted.append((r, k, name, status))
            self.bench.cover.hit(f"random_kind_{name}")

    def tolerance_job(self, r, beyond):
        """EVD job whose only asymmetry is exactly 2^-h, or just above it, after normalization."""
        extra = self.extra
        bench = self.bench
        herm = self.tol[0]
        n = int(extra.integers(2, 4))

        # Put the largest part at 1.75 on a coarse grid, so that normalization keeps every value
        matrix = np.round(covariance(extra, n) * 64) / 64
        largest = max(np.max(np.abs(matrix.real)), np.max(np.abs(matrix.imag)))
        matrix = matrix * 2.0 ** -math.ceil(math.log2(largest / 1.5))
        row, column = sorted(int(i) for i in extra.choice(n, 2, replace=False))
        matrix[row, column] = matrix[column, row] = 0
        matrix[0, 0] = 1.75

        # Skew one pair or a diagonal element by the tolerance
        delta = 2.0 ** -herm * ((1 + 2.0 ** -10) if beyond else 1.0)
        where = int(extra.integers(3))
        if where == 0:
            matrix[row, column] += delta
        elif where == 1:
            matrix[row, column] += 1j * delta
        else:
            line = int(extra.integers(n))
            matrix[line, line] += 1j * delta
        scale = format_scale(extra, job.IN_B32)
        in_addr = bench.alloc(r, job.input_size(n, job.IN_B32))
        out_fmt = int(extra.choice(OUT_FORMATS))
        out_addr = bench.alloc(r, job.region_size(job.MODE_GMD, n, out_fmt))
        desc, data = job.make_job(matrix * scale, job.IN_B32, out_fmt, in_addr, out_addr,
                                  int(extra.integers(1 << 32)), job.MODE_EVD,
                                  iter_cap=int(extra.integers(1, 5)),
                                  shift_sel=int(extra.integers(2)))
        expected = job.ST_NOT_HERMITIAN if beyond else job.ST_OK
        if job.load(desc, data, herm).status != expected:
            raise BenchError(f"tolerance job of N={n} with h={herm} does not load as "
                             f"{job.STATUS_NAMES[expected]}")
        return bench.add_descriptor(r, desc, data, matrix * scale)

    def reread_job(self, r, zero_line):
        """GMD job that falls back on rank deficiency, or on a zero line, with its re-read
        failed."""
        extra = self.extra
        bench = self.bench
        for _ in range(8):
            n = int(extra.integers(2, 5))
            if zero_line:
                matrix = gaussian(extra, n)
                if extra.random() < 0.5:
                    matrix[int(extra.integers(n)), :] = 0
                else:
                    matrix[:, int(extra.integers(n))] = 0
                in_fmt = int(extra.choice(IN_FORMATS))
            else:
                rank = int(extra.integers(1, n))
                matrix = gaussian(extra, n)[:, :rank] @ gaussian(extra, n)[:rank, :]
                in_fmt = job.IN_B32
            matrix = matrix * format_scale(extra, in_fmt)
            out_fmt = int(extra.choice(OUT_FORMATS))
            desc, data = job.make_job(matrix, in_fmt, out_fmt, 0, 0, int(extra.integers(1 << 32)),
                                      job.MODE_GMD)

            # Keep a draw that the model reads twice, or once for a zero line
            reads = []

            def read(address, length):
                reads.append(address)
                return data[address:address + length]

            herm, defl, rank_shift = self.tol
            result = job.run_job(desc, read, 0, 1 << job.ADDR_W, 0, herm, rank_shift, defl)
            if result.status == job.ST_OK and len(reads) == (1 if zero_line else 2):
                break
        else:
            raise BenchError(f"no GMD job drawn that {'reads once' if zero_line else 're-reads'}")
        desc.in_addr = bench.alloc(r, job.input_size(n, in_fmt))
        desc.out_addr = bench.alloc(r, job.region_size(job.MODE_GMD, n, out_fmt))
        k = bench.add_descriptor(r, desc, data, matrix)
        self.fail_reread(desc)
        return k

    def check_planted(self):
        bench = self.bench
        for r, k, name, status in self.planted:
            outcome = bench.rings[r].outcomes.get(k)
            seen = job.STATUS_NAMES.get(outcome.status) if outcome else "without a record"
            if outcome is None or outcome.status != status:
                raise BenchError(f"ring {r} job {k} ({name}) ended {seen}, expected "
                                 f"{job.STATUS_NAMES[status]}")
            if name.startswith("reread"):
                reread = bench.rereads[outcome.desc.in_addr]
                hits = reread.fault.hits if reread.fault else None
                wanted = 1 if name == "reread_error" else 0
                if hits != wanted:
                    raise BenchError(f"ring {r} job {k} ({name}): the fault armed after its "
                                     f"first read met {hits} bursts, expected {wanted}")
            bench.log.info("ring %d job %d (%s) ended %s", r, k, name, seen)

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
        self.settings = list(events.settings)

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

        # Write QUOTA or WEIGHT under traffic
        while self.settings and self.settings[0][0] <= now:
            await self.run.write_setting(*self.settings.pop(0)[1:])

        # Clear CPL as software would, so that the next event shows on irq_o
        for r, setting in bench.coal.items():
            if setting.cpl and bench.monitor.irq_level >> r & 1:
                await bench.rwrite(r, INT_STATUS, INT_CPL)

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


class RandomBench(Bench):
    """The bench with re-read faults, quota changes and CPL coalescing followed at the ports."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.rereads = {}
        self.reread_bursts = {}
        self.coal = {}
        self.timeline = None
        self.publications = collections.defaultdict(list)
        self.cpl_rises = collections.defaultdict(list)
        self.irq_falls = collections.defaultdict(list)
        self.enables = collections.defaultdict(list)

        # Record the falls of irq_o too, to tell its level at any cycle
        sample = self.monitor._sample_irq

        def sample_irq():
            before = self.monitor.irq_level
            sample()
            fallen = before & ~self.monitor.irq_level
            for r in range(NUM_RINGS):
                if fallen >> r & 1:
                    self.irq_falls[r].append(self.monitor.cycle)

        self.monitor._sample_irq = sample_irq

    def after_reset(self):
        super().after_reset()
        self.rereads = {}
        self.reread_bursts = {}
        self.coal = {}
        self.timeline = None
        for history in (self.publications, self.cpl_rises, self.irq_falls, self.enables):
            history.clear()

    async def enable(self, r, expect_accepted=True):
        accepted = await super().enable(r, expect_accepted)
        if accepted:
            self.enables[r].append(self.last_axil_b())
        return accepted

    # Re-read faults

    def fail_reread(self, in_addr, bursts, beat, resp):
        reread = Reread(bursts, beat, resp)
        self.rereads[in_addr] = reread
        for address, _ in bursts:
            self.reread_bursts[address] = reread
        return reread

    def _model_read(self, address, length):
        # The model reads a job's input once per burst, so a second read at its address is
        # the re-read
        reread = self.rereads.get(address)
        if reread is not None:
            reread.model_reads += 1
            if reread.model_reads == 2:
                raise job.AxiError()
        return super()._model_read(address, length)

    def on_read_done(self, burst):
        super().on_read_done(burst)
        reread = self.reread_bursts.get(burst.addr) if burst.id < 16 else None
        if reread is None or reread.fault is not None:
            return
        reread.done.add(burst.addr)
        if len(reread.done) == len(reread.bursts):
            start = reread.bursts[0][0] + 32 * reread.beat
            reread.fault = self.env.add_fault(start, start + 32, "read", reread.resp,
                                              sticky=False)
            self.log.info("cycle %d: %s armed on beat %d of the re-read at 0x%x", self.cycle,
                          reread.resp, reread.beat, reread.bursts[0][0])

    async def abort(self, r, value=CTRL_ABORT):
        """Let a job whose re-read fails end aborted unless the re-read was over well before."""
        await super().abort(r, value)
        state = self.rings[r]
        margin = 200
        for k, result in enumerate(state.model.jobs):
            desc = result.desc
            if desc is None or result.status != job.ST_READ_ERROR:
                continue
            if desc.in_addr not in self.rereads:
                continue
            reread = self.rereads[desc.in_addr]
            returned = min(sum(1 for b in self.monitor.reads if b.id < 16 and b.addr == address and
                               b.done_cycle is not None and
                               b.done_cycle < state.abort_cycle - margin)
                           for address, _ in reread.bursts)
            if returned < 2:
                state.model.abortable.add(k)

    # Quotas that change in traffic

    def _quota_rule(self):
        held = self.held()
        self.cover.high("entries_held", sum(held.values()))
        if sum(held.values()) > JOB_ENTRIES:
            raise BenchError(f"entries held {held}, more than {JOB_ENTRIES}")

    def on_read_issue(self, burst):
        super().on_read_issue(burst)
        r = self.ring_of_id(burst.id)
        if r is None or self.timeline is None:
            return

        # Descriptors issued less records published, against the quotas of the grant
        held = {s: state.fetched - state.published for s, state in self.rings.items()
                if state.failed is None and state.model.error_index is None}
        if r not in held:
            return
        quotas = {s: self.timeline.span(s, burst.cycle - GRANT_WINDOW, burst.cycle)
                  for s in self.rings}
        where = (f"ring {r}: descriptor burst of {burst.beats} in cycle {burst.cycle}, ports "
                 f"show {held}")
        if 0 not in quotas[r] and held[r] > max(quotas[r]):
            raise BenchError(f"{where}, above its quota {max(quotas[r])}")
        if quotas[r] == {0}:
            committed = sum(max(held.get(s, 0), min(quotas[s])) for s in self.rings)
            if committed > JOB_ENTRIES:
                raise BenchError(f"{where}, a shared entry taken with {committed} committed")

    # Coalescing

    def on_write_done(self, burst):
        state = self.rings.get(burst.ring) if burst.ring is not None else None
        before = state.published if state is not None else 0
        super().on_write_done(burst)
        if state is not None and state.published > before:
            self.publications[burst.ring].append((burst, state.published - before))

    def on_irq(self, r, cycle):
        super().on_irq(r, cycle)
        setting = self.coal.get(r)
        if setting is None or not setting.cpl:
            return
        self.cpl_rises[r].append(cycle)
        index = len(self.cpl_rises[r])

        # Each CPL event takes at least one publication since the last, and COAL_COUNT records
        # when the timer is off. irq_o rises at least five cycles after the B of the burst.
        bursts = [count for burst, count in self.publications[r] if burst.b_cycle <= cycle - 3]
        timed = [count for burst, count in self.publications[r]
                 if burst.b_cycle <= cycle - 3 - setting.timer]
        where = f"ring {r}: CPL rise {index} in cycle {cycle}"
        if not setting.count and not setting.timer:
            raise BenchError(f"{where} with COAL_COUNT and COAL_TIMER 0")
        if len(bursts) < index:
            raise BenchError(f"{where} after {len(bursts)} record bursts")
        if not setting.timer and sum(bursts) < index * setting.count:
            raise BenchError(f"{where} after {sum(bursts)} records with COAL_COUNT "
                             f"{setting.count}")
        if not setting.count and len(timed) < index:
            raise BenchError(f"{where} with {len(timed)} record bursts {setting.timer} cycles "
                             f"before it")

    def irq_high(self, r, first, last):
        """Whether irq_o[r] was high in some cycle of [first, last]."""
        rises = self.cpl_rises[r]
        if any(first <= cycle <= last for cycle in rises):
            return True
        before = [cycle for cycle in rises if cycle <= first]
        return bool(before) and not any(before[-1] < cycle <= first for cycle in self.irq_falls[r])

    def check_cpl_signalled(self):
        """Every record of a ring with the timer on, or COAL_COUNT 1, shows on irq_o in time."""
        frontier = {}
        latest = 0
        for burst in self.monitor.writes:
            if burst.id >= 16 and burst.b_cycle is not None:
                latest = max(latest, burst.b_cycle)
                frontier[id(burst)] = latest
        checked = 0
        for r, setting in self.coal.items():
            if not setting.cpl or not (setting.timer or setting.count == 1):
                continue
            wait = setting.timer if setting.timer else 0
            for burst, count in self.publications[r]:
                # B responses of record bursts are handled in the order the bursts were sent
                last = frontier[id(burst)] + wait + 5 + COAL_SLACK
                if any(burst.b_cycle <= cycle <= last for cycle in self.enables[r]):
                    continue
                if not self.irq_high(r, burst.b_cycle + 3, last):
                    raise BenchError(f"ring {r}: records {burst.first} to "
                                     f"{burst.first + count - 1}, B in cycle {burst.b_cycle}, "
                                     f"not signalled by cycle {last} with COAL_COUNT "
                                     f"{setting.count} and COAL_TIMER {setting.timer}")
                checked += 1
        self.log.info("CPL: %d record bursts signalled in time, rises %s", checked,
                      {r: len(rises) for r, rises in self.cpl_rises.items()})
        self.cover.hit("random_cpl_signalled", checked)


def random_bench(dut, seed):
    rng = np.random.default_rng([seed, 1])
    latency = int(rng.choice((2, 20, 60, 100)))
    bench = RandomBench(dut, read_latency=latency,
                        write_latency=int(rng.choice((2, 20, 60, 100))), watchdog=4_000_000,
                        seed=seed)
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


async def program_phase(bench, run, events, length):
    """Write TOL and the coalescing registers before the first doorbell of a phase."""
    herm, defl, rank = run.tol
    await bench.write(TOL, herm | defl << 8 | rank << 16)
    value = await bench.read(TOL)
    if value != herm | defl << 8 | rank << 16:
        raise BenchError(f"TOL reads 0x{value:x} after writing h={herm}, d={defl}, p={rank}")
    bench.coal = run.draw_coalescing(events)
    for r, setting in bench.coal.items():
        await bench.rwrite(r, COAL_COUNT, setting.count)
        await bench.rwrite(r, COAL_TIMER, setting.timer)
        await bench.rwrite(r, INT_ENABLE, INT_CPL if setting.cpl else INT_ERR)
    bench.timeline = QuotaTimeline([bench.rings[r].setup.quota for r in range(NUM_RINGS)])
    events.settings = run.draw_settings(length)


async def check_coalescing(bench):
    """Wait for the last CPL events, check them, then check that none follows a clear."""
    bursts = [burst for history in bench.publications.values() for burst, _ in history]
    longest = max(setting.timer for setting in bench.coal.values())
    last = max((burst.b_cycle for burst in bursts), default=bench.cycle)
    await bench.clocks(max(1, last + longest + 5 + COAL_SLACK - bench.cycle))
    bench.check_cpl_signalled()
    cleared = {}
    for r, setting in bench.coal.items():
        if setting.cpl:
            await bench.rwrite(r, INT_STATUS, INT_CPL)
            cleared[r] = bench.last_axil_b()
    await bench.clocks(longest + 5 + COAL_SLACK)
    for r, cycle in cleared.items():
        late = [rise for rise in bench.cpl_rises[r] if rise > cycle + 1]
        if late:
            raise BenchError(f"ring {r}: CPL raised in cycle {late[0]} with no record pending "
                             f"after its clear in cycle {cycle}")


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
    # Leave the register port free, because the accesses after reset must start at once
    bench.env.set_backpressure(0, memory=False)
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
    run.draw_tolerances()
    run.add_jobs(JOBS_BEFORE)
    await bench.start()
    await setup_rings(bench)
    events = run.draw_events(2_500 * SCALE, reset=True)
    await program_phase(bench, run, events, 2_500 * SCALE)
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
    run.draw_tolerances()
    events = run.draw_events(3_000 * SCALE)
    run.add_jobs(JOBS_AFTER, chosen_pairs(seed), chosen_kinds(seed), events)
    run.add_planted(events)
    await setup_rings(bench)
    await program_phase(bench, run, events, 3_000 * SCALE)
    phase = Phase(run, events, interval=int(run.rng.integers(20, 120)))
    await phase.serve(2_000_000)
    bench.env.set_backpressure(0)
    await check_coalescing(bench)
    await bench.finish()
    run.check_planted()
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

"""Load unit tests: load data of every order, the EVD Hermitian part and input re-reads."""

import logging
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_steps
from cocotbext.axi import AxiReadBus
from cocotbext.axi.axi_channels import AxiARBus, AxiRBus
from cocotbext.axi.sparse_memory import SparseMemory

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from um_model import fp, job  # noqa: E402
from tb.env import SLVERR, Fault, FaultList, _channel, _LatencyRead  # noqa: E402

PERIOD_NS = 2
LOAD_DATA_OFFSET = 32
NUM_BANKS = 16
NUM_CTX = 32
MEMORY_BYTES = 1 << 22
WATCHDOG_CYCLES = 200_000

MODE_QRD, MODE_SQRD, MODE_EVD, MODE_GMD = 0, 1, 2, 3
FORMATS = (job.IN_B16, job.IN_B32, job.IN_FIXED)
FORMAT_NAMES = {job.IN_B16: "binary16", job.IN_B32: "binary32", job.IN_FIXED: "fixed"}

# Packed structures of um_pkg, most significant field first
JOB_FIELDS = (("job", 7), ("ring", 2), ("mode", 4), ("order", 4), ("in_fmt", 2),
              ("out_fmt", 1), ("shift_sel", 1), ("iter_cap", 7), ("block_exp", 8),
              ("in_addr", 40), ("out_addr", 40))
START_FIELDS = (("ctx", 5), ("quarter", 6), ("slot", 4), ("job", 7), ("ring", 2), ("mode", 4),
                ("order", 4), ("out_fmt", 1), ("shift_sel", 1), ("iter_cap", 7), ("scale", 10),
                ("flags", 8), ("out_addr", 40))
FIN_FIELDS = (("job", 7), ("status", 8), ("flags", 8), ("perm", 24), ("iterations", 8))
LOAD_REQ_FIELDS = (("slot", 4), ("step", 2), ("last", 1))
GLOB_FIELDS = (("herm_shift", 6), ("defl_shift", 6), ("rank_shift", 6))


def pack(fields, values):
    value = 0
    for name, width in fields:
        value = (value << width) | (values.get(name, 0) & ((1 << width) - 1))
    return value


def unpack(fields, value):
    out = {}
    for name, width in reversed(fields):
        out[name] = value & ((1 << width) - 1)
        value >>= width
    return out


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def hermitian_part(words):
    """Upper triangle kept, its conjugate mirrored below, imaginary diagonal cleared."""
    order = len(words)
    out = [[(0, 0)] * order for _ in range(order)]
    for r in range(order):
        for c in range(order):
            if r < c:
                out[r][c] = words[r][c]
            elif r == c:
                out[r][c] = (words[r][r][0], 0)
            else:
                re, im = words[c][r]
                out[r][c] = (re, 0 if fp.is_zero(im) else im ^ (1 << fp.SIGN_BIT))
    return out


def step_words(words, order, step):
    """The 16 bank words of one load step, zero outside the matrix."""
    banks = []
    for bank in range(NUM_BANKS):
        if order <= 4:
            row, col = bank // 4, bank % 4
        else:
            row = 2 * step + bank // 8
            col = (bank % 8 - row) % 8
        if row < order and col < order:
            re, im = words[row][col]
            banks.append((im << 27) | re)
        else:
            banks.append(0)
    return banks


def load_steps(order):
    return 1 if order <= 4 else 4


@dataclass
class Job:
    number: int
    job_id: int
    ring: int
    mode: int
    order: int
    in_fmt: int
    block_exp: int
    in_addr: int
    status: int = job.ST_OK
    words: list = None
    scale: int = 0
    flags: int = 0
    keep: bool = False
    started: int = 0
    finished: int = 0
    ctx: int = None


@dataclass
class Context:
    job: Job
    slot: int
    order: int
    words: list
    steps: list = field(default_factory=list)
    loaded: bool = False
    free_at: int = None
    reread: dict = None


def expected_load(data, mode, order, in_fmt, block_exp, herm_shift):
    """(status, load words, scale, flags) of the load unit for input bytes."""
    converted, nonfinite, offset = job.convert_input(data, order, in_fmt, block_exp)
    if nonfinite:
        return job.ST_NONFINITE, None, 0, 0
    words, scale = fp.normalize_matrix(converted)
    if mode == MODE_EVD and not job.is_hermitian(words, herm_shift):
        return job.ST_NOT_HERMITIAN, None, 0, 0
    if mode == MODE_EVD:
        words = hermitian_part(words)
    flags = (1 << job.FLAG_ZERO_LINE) if job.has_zero_line(words) else 0
    return job.ST_OK, words, scale + offset, flags


class Bench:
    """The load unit with a read memory and a stand-in for the sequencer."""

    def __init__(self, dut, seed, herm_shift=12):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.herm_shift = herm_shift
        self.log = dut._log
        self.cycle = 0
        self.jobs = {}
        self.job_queue = []
        self.numbers = 0
        self.next_addr = 0x1000
        self.contexts = {}
        self.ready_steps = []
        self.expected = {}
        self.load_checks = 0
        self.intakes = 0
        self.start_prob = 1.0
        self.step_prob = 0.7
        self.compute_cycles = (5, 60)
        self.aborting = 0
        self.drive_job = None
        self.drive_reread = None
        self.reread_queue = []
        self.reread_pending = None
        self.reread_results = []
        self.reread_id = None
        self.reread_r_last = None
        self.reread_r_open = 0
        self.errors = []

        bus = AxiReadBus(_channel(AxiARBus, dut, "m_axi", "_o", "_i"),
                         _channel(AxiRBus, dut, "m_axi", "_i", "_o"))
        self.faults = FaultList()
        logging.getLogger(f"cocotb.{dut._name}.m_axi").setLevel(logging.WARNING)
        self.memory = _LatencyRead(bus, dut.clk_i, dut.rst_ni, False,
                                   SparseMemory(MEMORY_BYTES), get_sim_steps(PERIOD_NS, "ns"),
                                   self.faults, random.Random(seed + 1))
        self.memory.latency = 40
        self.memory.spread = 16

    # Set-up

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False))
        dut.rst_ni.value = 0
        dut.glob_cfg_i.value = pack(GLOB_FIELDS, {"herm_shift": self.herm_shift,
                                                  "defl_shift": 20, "rank_shift": 20})
        dut.ring_aborting_i.value = 0
        dut.desc_req_valid_i.value = 0
        dut.desc_req_i.value = 0
        dut.job_valid_i.value = 0
        dut.job_i.value = 0
        dut.start_ready_i.value = 0
        dut.load_req_valid_i.value = 0
        dut.load_req_i.value = 0
        dut.ctx_free_valid_i.value = 0
        dut.ctx_free_i.value = 0
        self._drive_reread(None)
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._run())

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    def _alloc(self, size):
        # Place inputs one after another, some of them across a 4 KB boundary
        if self.rng.random() < 0.2:
            page_end = (self.next_addr // 4096 + 1) * 4096
            self.next_addr = max(self.next_addr, page_end - 32 * self.rng.randint(1, 4))
        addr = self.next_addr
        self.next_addr += job.round_up(size) + 32 * self.rng.randint(0, 3)
        assert self.next_addr < MEMORY_BYTES, "test inputs overflow the memory model"
        return addr

    # Jobs

    def matrix(self, order, kind="gauss"):
        values = self.np_rng.standard_normal((order, order)) \
            + 1j * self.np_rng.standard_normal((order, order))
        values *= 2.0 ** self.rng.randint(-6, 6)
        if kind == "hermitian":
            values = (values + values.conj().T) / 2
        return values

    def perturb(self, values, size, diagonal=True):
        """Add an asymmetry of about size times the largest part below the diagonal."""
        order = values.shape[0]
        largest = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)))
        noise = self.np_rng.uniform(-1, 1, (order, order)) \
            + 1j * self.np_rng.uniform(-1, 1, (order, order))
        values = values + np.tril(noise, 0 if diagonal else -1) * size * largest
        return values

    def submit(self, values, mode, in_fmt, ring=0, keep=False, data=None):
        """Queue a job; returns its Job record."""
        order = values.shape[0]
        block_exp = job.block_exp_for(values) if in_fmt == job.IN_FIXED else 0
        if data is None:
            data = job.encode_input(values, in_fmt, block_exp)
        addr = self._alloc(len(data))
        self.memory.write(addr, data)
        number = self.numbers
        self.numbers += 1
        item = Job(number=number, job_id=number % 128, ring=ring, mode=mode, order=order,
                   in_fmt=in_fmt, block_exp=block_exp & 0xFF, in_addr=addr, keep=keep)
        item.status, item.words, item.scale, item.flags = expected_load(
            data, mode, order, in_fmt, block_exp, self.herm_shift)
        assert item.job_id not in self.jobs, "job ID reused while in flight"
        self.jobs[item.job_id] = item
        self.job_queue.append(item)
        return item

    def reread(self, item, values=None, data=None, in_fmt=None):
        """Ask for the input of a kept context again, after writing new input bytes."""
        in_fmt = item.in_fmt if in_fmt is None else in_fmt
        if data is None and values is not None:
            block_exp = job.block_exp_for(values) if in_fmt == job.IN_FIXED else 0
            data = job.encode_input(values, in_fmt, block_exp)
            item.block_exp = block_exp & 0xFF
        if data is not None:
            self.memory.write(item.in_addr, data)
        else:
            data = self.memory.read(item.in_addr, job.input_size(item.order, in_fmt))
        item.in_fmt = in_fmt
        status, words, scale, flags = expected_load(
            bytes(data), MODE_SQRD, item.order, in_fmt, signed(item.block_exp, 8),
            self.herm_shift)
        request = {"item": item, "status": status, "words": words, "scale": scale,
                   "flags": flags, "answer": None}
        self.reread_queue.append(request)
        return request

    # Stand-in for the sequencer

    def _drive_reread(self, request):
        dut = self.dut
        self.drive_reread = request
        if request is None:
            dut.reread_valid_i.value = 0
            return
        item = request["item"]
        dut.reread_valid_i.value = 1
        dut.reread_ctx_i.value = item.ctx
        dut.reread_job_i.value = item.job_id
        dut.reread_ring_i.value = item.ring
        dut.reread_order_i.value = item.order
        dut.reread_fmt_i.value = item.in_fmt
        dut.reread_block_exp_i.value = item.block_exp
        dut.reread_addr_i.value = item.in_addr

    def _schedule_steps(self, ctx):
        context = self.contexts[ctx]
        steps = load_steps(context.order)
        context.steps = list(range(steps))
        self.ready_steps.append(ctx)

    async def _run(self):
        dut = self.dut
        load_req = None
        free = None
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError(f"watchdog: no end after {WATCHDOG_CYCLES} cycles")

            # Sample the handshakes of the cycle that just ended
            job_ready = int(dut.job_ready_o.value)
            start_valid = int(dut.start_valid_o.value)
            start_ready = int(dut.start_ready_i.value)
            fin_valid = int(dut.fin_valid_o.value)
            reread_ready = int(dut.reread_ready_o.value)
            done_valid = int(dut.reread_done_valid_o.value)
            load_data = int(dut.load_data_o.value)
            r_take = int(dut.m_axi_rvalid_i.value) and int(dut.m_axi_rready_o.value)
            ar_take = int(dut.m_axi_arvalid_o.value) and int(dut.m_axi_arready_i.value)

            # Follow the bursts of the re-read, known by the kept job's input address
            if ar_take:
                self._take_ar(int(dut.m_axi_arid_o.value), int(dut.m_axi_araddr_o.value))
            if r_take and int(dut.m_axi_rid_i.value) == self.reread_id \
                    and int(dut.m_axi_rlast_i.value):
                self.reread_r_open -= 1
                self.reread_r_last = self.cycle

            if self.drive_job is not None and job_ready:
                self.drive_job.started = self.cycle
                self.drive_job = None
                self.intakes += 1

            if start_valid and start_ready:
                self._take_start(unpack(START_FIELDS, int(dut.start_o.value)))

            if fin_valid:
                self._take_fin(unpack(FIN_FIELDS, int(dut.fin_o.value)))

            if self.drive_reread is not None and reread_ready:
                request = self.drive_reread
                request["asked"] = self.cycle
                self.reread_pending = request
                self.drive_reread = None
                self.log.info("cycle %d: re-read of context %d (job %d) taken", self.cycle,
                              request["item"].ctx, request["item"].job_id)

            if done_valid:
                self._take_reread_done(dut)

            if self.cycle in self.expected:
                self._check_load(self.expected.pop(self.cycle), load_data)

            if load_req is not None:
                self.expected[self.cycle + LOAD_DATA_OFFSET] = load_req
            if free is not None:
                self.jobs.pop(self.contexts.pop(free).job.job_id, None)

            # Drive the next cycle
            if self.drive_job is None and self.job_queue:
                item = self.job_queue.pop(0)
                self.drive_job = item
                dut.job_i.value = pack(JOB_FIELDS, {
                    "job": item.job_id, "ring": item.ring, "mode": item.mode,
                    "order": item.order, "in_fmt": item.in_fmt, "out_fmt": 1,
                    "iter_cap": 8, "block_exp": item.block_exp, "in_addr": item.in_addr,
                    "out_addr": 0x80000})
            dut.job_valid_i.value = int(self.drive_job is not None)

            dut.start_ready_i.value = int(self.rng.random() < self.start_prob)

            if (self.drive_reread is None and self.reread_pending is None
                    and self.reread_queue):
                self._drive_reread(self.reread_queue.pop(0))
            elif self.drive_reread is None:
                self._drive_reread(None)

            load_req = self._next_step()
            if load_req is None:
                dut.load_req_valid_i.value = 0
            else:
                dut.load_req_valid_i.value = 1
                dut.load_req_i.value = pack(LOAD_REQ_FIELDS, load_req)

            free = None
            for ctx, context in self.contexts.items():
                if context.free_at is not None and context.free_at <= self.cycle:
                    free = ctx
                    break
            dut.ctx_free_valid_i.value = int(free is not None)
            if free is not None:
                dut.ctx_free_i.value = free
                if (self.reread_pending is not None
                        and self.reread_pending["item"].ctx == free):
                    self.error(f"context {free} freed with its re-read pending")

            dut.ring_aborting_i.value = self.aborting

    def _take_ar(self, read_id, addr):
        pending = self.reread_pending
        if pending is None:
            return
        item = pending["item"]
        inside = item.in_addr <= addr < item.in_addr + job.input_size(item.order, item.in_fmt)
        if inside:
            if self.reread_id is not None and self.reread_id != read_id:
                self.error(f"re-read bursts on read IDs {self.reread_id} and {read_id}")
            self.reread_id = read_id
            self.reread_r_open += 1
        elif read_id == self.reread_id:
            self.error(f"cycle {self.cycle}: read ID {read_id} of the re-read used by a new job")

    def _take_start(self, start):
        item = self.jobs.get(start["job"])
        ctx = start["ctx"]
        if item is None or item.ctx is not None:
            self.error(f"start of unknown or started job {start['job']}")
            return
        if ctx in self.contexts:
            self.error(f"context {ctx} started while held")
        if self.reread_pending is not None and self.reread_pending["item"].ctx == ctx:
            self.error(f"context {ctx} claimed with its re-read pending")
        if item.status != job.ST_OK:
            self.error(f"job {item.job_id} started, expected status {item.status}")
        for name, want in (("scale", item.scale), ("flags", item.flags), ("order", item.order),
                           ("mode", item.mode), ("ring", item.ring)):
            got = signed(start[name], 10) if name == "scale" else start[name]
            if got != want:
                self.error(f"job {item.job_id}: start {name} {got}, expected {want}")
        item.ctx = ctx
        self.contexts[ctx] = Context(item, start["slot"], item.order, item.words)
        self._schedule_steps(ctx)

    def _take_fin(self, fin):
        item = self.jobs.get(fin["job"])
        if item is None:
            self.error(f"fin of unknown job {fin['job']}")
            return
        if item.ctx is not None or item.finished:
            self.error(f"fin of job {item.job_id} that has a context or a fin")
        if fin["status"] != item.status:
            self.error(f"job {item.job_id}: fin status {fin['status']}, expected {item.status}")
        item.finished = self.cycle
        del self.jobs[item.job_id]

    def _take_reread_done(self, dut):
        request = self.reread_pending
        ctx = int(dut.reread_done_ctx_o.value)
        status = int(dut.reread_done_status_o.value)
        if request is None:
            self.error(f"re-read answer for context {ctx} with none pending")
            return
        item = request["item"]
        if ctx != item.ctx:
            self.error(f"re-read answer for context {ctx}, expected {item.ctx}")
        slot = int(dut.reread_done_slot_o.value)
        if self.reread_r_open != 0 or self.reread_r_last is None \
                or self.reread_r_last < request["asked"] or slot != self.reread_id:
            self.error(f"re-read of context {ctx} answered before its last R beat, or with slot "
                       f"{slot} for read ID {self.reread_id}")
        self.reread_id = None
        want = job.ST_ABORTED if request.get("abort") else request["status"]
        if status != want:
            self.error(f"re-read of context {ctx}: status {status}, expected {want}")
        request["answer"] = status
        request["answered"] = self.cycle
        self.reread_pending = None
        self.reread_results.append(request)
        self.log.info("cycle %d: re-read of context %d answered with status %d (last R beat "
                      "in cycle %d)", self.cycle, ctx, status, self.reread_r_last)
        context = self.contexts[ctx]
        if status == job.ST_OK:
            scale = signed(int(dut.reread_done_scale_o.value), 10)
            flags = int(dut.reread_done_flags_o.value)
            if scale != request["scale"] or flags != request["flags"]:
                self.error(f"re-read of context {ctx}: scale {scale} flags {flags}, expected "
                           f"{request['scale']} {request['flags']}")
            context.slot = slot
            context.words = request["words"]
            context.loaded = False
            context.free_at = None
            request["reloaded"] = False
            context.reread = request
            self._schedule_steps(ctx)
        else:
            context.free_at = self.cycle + 1

    def _next_step(self):
        # Issue the next load step of a waiting context, one context at a time
        if not self.ready_steps or self.rng.random() > self.step_prob:
            return None
        ctx = self.ready_steps[0]
        context = self.contexts[ctx]
        step = context.steps.pop(0)
        last = not context.steps
        if last:
            self.ready_steps.pop(0)
        return {"slot": context.slot, "step": step, "last": int(last), "ctx": ctx,
                "words": step_words(context.words, context.order, step)}

    def _check_load(self, request, load_data):
        ctx = request["ctx"]
        got = [(load_data >> (54 * b)) & ((1 << 54) - 1) for b in range(NUM_BANKS)]
        want = request["words"]
        context = self.contexts.get(ctx)
        self.load_checks += 1
        for bank in range(NUM_BANKS):
            if got[bank] != want[bank]:
                self.error(f"context {ctx} step {request['step']} bank {bank}: load data "
                           f"0x{got[bank]:014x}, expected 0x{want[bank]:014x}")
                break
        if request["last"] and context is not None:
            context.loaded = True
            if context.reread is not None:
                context.reread["reloaded"] = True
            if not context.job.keep or context.reread is not None:
                context.free_at = self.cycle + self.rng.randint(*self.compute_cycles)

    # Waiting

    async def wait_for(self, condition, what, limit=50_000):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"timed out waiting for {what}")

    def idle(self):
        return (not self.job_queue and self.drive_job is None and not self.expected
                and not self.ready_steps and all(j.ctx is not None or j.finished
                                                 for j in self.jobs.values())
                and self.reread_pending is None and not self.reread_queue
                and self.drive_reread is None
                and all(c.loaded for c in self.contexts.values()))

    async def drain(self, what="all jobs"):
        await self.wait_for(self.idle, what)
        await self.wait_for(lambda: all(c.job.keep and c.free_at is None
                                        for c in self.contexts.values()),
                            "contexts to be freed")

    def finish(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


async def make_bench(dut, herm_shift=12):
    bench = Bench(dut, cocotb.RANDOM_SEED, herm_shift)
    await bench.start()
    return bench


@cocotb.test()
async def test_evd_hermitian_part(dut):
    """EVD loads of every order and format deliver the Hermitian part."""
    # A wide tolerance lets the lower triangle differ from the upper one
    bench = await make_bench(dut, herm_shift=5)
    counts = {}
    zero_lines = 0
    for order in range(2, 9):
        for in_fmt in FORMATS:
            for kind in ("exact", "skewed", "skewed", "zero line", "rejected"):
                values = bench.matrix(order, "hermitian")
                if kind == "zero line":
                    # Only the lower triangle touches the line, so the Hermitian part has it
                    line = bench.rng.randrange(order)
                    values[line, :] = 0
                    values[:, line] = 0
                    values = bench.perturb(values, 2.0 ** -8, diagonal=False)
                elif kind == "skewed":
                    values = bench.perturb(values, 2.0 ** -8)
                    values[np.diag_indices(order)] += 1j * 2.0 ** -8 * np.max(np.abs(values))
                elif kind == "rejected":
                    values = bench.perturb(values, 2.0 ** -2)
                item = bench.submit(values, MODE_EVD, in_fmt, ring=bench.rng.randrange(4))
                counts[item.status] = counts.get(item.status, 0) + 1
                zero_lines += item.flags != 0
        dut._log.info("order %d: EVD jobs of the three formats queued", order)
    await bench.drain()
    dut._log.info("EVD: %d load steps checked, outcomes by status %s", bench.load_checks,
                  dict(sorted(counts.items())))
    assert counts.get(job.ST_OK, 0) >= 80 and counts.get(job.ST_NOT_HERMITIAN, 0) >= 15, \
        f"too few accepted or rejected EVD jobs: {counts}"
    assert zero_lines >= 15, f"only {zero_lines} EVD jobs with a zero line in the Hermitian part"
    bench.finish()


@cocotb.test()
async def test_qrd_loads(dut):
    """QRD and sorted-QRD loads of every order deliver the input as converted."""
    bench = await make_bench(dut)
    bench.start_prob = 0.5
    for order in range(2, 9):
        for in_fmt in FORMATS:
            for mode in (MODE_QRD, MODE_SQRD, MODE_QRD):
                values = bench.matrix(order)
                if bench.rng.random() < 0.2:
                    values[bench.rng.randrange(order), :] = 0
                bench.submit(values, mode, in_fmt, ring=bench.rng.randrange(4))
        dut._log.info("order %d: QRD jobs queued", order)
    await bench.drain()
    dut._log.info("QRD: %d load steps checked", bench.load_checks)
    bench.finish()


async def kept_job(bench, order, in_fmt=job.IN_B32, ring=1):
    """Run a GMD job to the end of its load and keep its context."""
    item = bench.submit(bench.matrix(order), MODE_GMD, in_fmt, ring=ring, keep=True)
    await bench.wait_for(lambda: item.ctx is not None and bench.contexts[item.ctx].loaded,
                         f"load of job {item.job_id}")
    return item


async def answered(bench, request):
    await bench.wait_for(lambda: request["answer"] is not None, "re-read answer")
    if request["answer"] == job.ST_OK:
        await bench.wait_for(lambda: request["reloaded"], "re-read load steps")


@cocotb.test()
async def test_reread(dut):
    """Re-reads of kept contexts with new input, mixed with other jobs."""
    bench = await make_bench(dut)
    for order in range(2, 9):
        for in_fmt in FORMATS:
            item = await kept_job(bench, order, in_fmt)
            for _ in range(4):
                bench.submit(bench.matrix(bench.rng.randint(2, 8)), MODE_QRD,
                             bench.rng.choice(FORMATS))
            request = bench.reread(item, values=bench.matrix(order))
            await answered(bench, request)
            item.keep = False
        dut._log.info("order %d: re-reads done", order)
    await bench.drain()
    assert len(bench.reread_results) == 21
    assert all(r["answer"] == job.ST_OK for r in bench.reread_results)
    bench.finish()


@cocotb.test()
async def test_reread_errors(dut):
    """A re-read with SLVERR, one with a NaN and one whose ring aborts end with that status."""
    bench = await make_bench(dut)
    bench.memory.latency = 120

    # SLVERR on the second beat of an order-8 binary32 re-read
    item = await kept_job(bench, 8)
    bench.faults.add(Fault(item.in_addr + 32, item.in_addr + 64, "read", SLVERR, sticky=False))
    request = bench.reread(item)
    request["status"] = job.ST_READ_ERROR
    for _ in range(6):
        bench.submit(bench.matrix(4), MODE_QRD, job.IN_B32)
    await answered(bench, request)
    await bench.wait_for(lambda: item.ctx not in bench.contexts, "release after the error")
    dut._log.info("SLVERR re-read answered in cycle %d, context freed after it",
                  request["answered"])

    # A NaN in the new input
    item = await kept_job(bench, 5, job.IN_B16)
    data = bytearray(job.encode_input(bench.matrix(5), job.IN_B16))
    data[6:8] = (0x7E00).to_bytes(2, "little")
    request = bench.reread(item, data=bytes(data))
    await answered(bench, request)
    assert request["answer"] == job.ST_NONFINITE

    # An abort of the job's ring while the re-read is in flight
    item = await kept_job(bench, 7, job.IN_FIXED, ring=2)
    request = bench.reread(item)
    request["abort"] = True
    await bench.wait_for(lambda: bench.reread_pending is request, "re-read taken")
    await bench.wait_for(lambda: bench.reread_r_open > 0, "re-read burst issued")
    bench.aborting = 1 << 2
    other = bench.submit(bench.matrix(3), MODE_QRD, job.IN_B32, ring=2)
    other.status = job.ST_ABORTED
    await answered(bench, request)
    await bench.wait_for(lambda: other.finished, "abort of the other job")
    bench.aborting = 0
    await bench.drain()
    dut._log.info("abort: re-read answered in cycle %d after its last R beat in cycle %d",
                  request["answered"], bench.reread_r_last)
    bench.finish()


@cocotb.test()
async def test_reread_with_staging_full(dut):
    """A re-read goes ahead while every context is held and jobs wait for one."""
    bench = await make_bench(dut)
    kept = [bench.submit(bench.matrix(bench.rng.randint(2, 4)), MODE_GMD, job.IN_B32,
                         keep=True) for _ in range(NUM_CTX)]
    await bench.wait_for(lambda: all(k.ctx is not None and bench.contexts[k.ctx].loaded
                                     for k in kept), "every context to be held")
    dut._log.info("cycle %d: all %d contexts held", bench.cycle, NUM_CTX)
    for _ in range(20):
        bench.submit(bench.matrix(8), MODE_QRD, job.IN_B16)
    await bench.wait_for(lambda: len(bench.job_queue) >= 4 and bench.drive_job is not None
                         and not int(dut.job_ready_o.value), "staging to fill")
    await bench.wait_for(lambda: not bench.memory._pending, "staged reads")
    staged = sum(1 for j in bench.jobs.values() if j.started and j.ctx is None and not j.finished)
    dut._log.info("cycle %d: %d jobs wait for a context, re-read asked", bench.cycle, staged)
    assert staged == 15, f"{staged} jobs staged, expected all slots but one"
    item = bench.rng.choice(kept)
    request = bench.reread(item, values=bench.matrix(item.order))
    await answered(bench, request)
    dut._log.info("cycle %d: re-read answered and loaded with every context held",
                  bench.cycle)
    for other in kept:
        other.keep = False
        bench.contexts[other.ctx].free_at = bench.cycle + bench.rng.randint(1, 200)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_reread_behind_loading_job(dut):
    """With every slot taken, a re-read gets the slot of the next job to load, not a new job."""
    bench = await make_bench(dut)
    item = await kept_job(bench, 6, job.IN_FIXED)
    bench.start_prob = 0.0
    for _ in range(24):
        bench.submit(bench.matrix(bench.rng.randint(2, 8)), MODE_QRD, job.IN_B32)
    await bench.wait_for(lambda: bench.drive_job is not None and not int(dut.job_ready_o.value)
                         and not bench.memory._pending and int(dut.start_valid_o.value),
                         "every slot to be taken")
    accepted = bench.intakes
    request = bench.reread(item, values=bench.matrix(6))
    await bench.wait_for(lambda: bench.drive_reread is request, "re-read request")
    for _ in range(100):
        await RisingEdge(dut.clk_i)
    assert bench.reread_pending is None, "re-read taken with every slot held"
    dut._log.info("cycle %d: %d jobs hold the slots, the sequencer takes starts again",
                  bench.cycle, accepted - 1)
    assert accepted - 1 == 16, f"{accepted - 1} jobs staged, expected 16"
    bench.start_prob = 1.0
    await bench.wait_for(lambda: bench.reread_pending is request, "re-read taken")
    assert bench.intakes == accepted, \
        f"{bench.intakes - accepted} new jobs staged ahead of the re-read"
    await answered(bench, request)
    item.keep = False
    await bench.drain()
    bench.finish()

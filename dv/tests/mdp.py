"""Top-level bench for um_mdp"""

import collections
import math
import os
import sys
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import Event, RisingEdge, Timer
from cocotbext.axi.axil_master import AxiLiteWriteRespCmd
from cocotbext.axi.constants import AxiProt

DV_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(DV_DIR, "model"))

from tb.env import MdpEnv, OKAY, SLVERR, DECERR  # noqa: E402,F401
from um_model import fp, job, ring, sqrd  # noqa: E402,F401

LONG = os.environ.get("UM_LONG", "0") not in ("", "0")
SCALE = 4 if LONG else 1

# Global registers
ID = 0x000
GSTATUS = 0x004
TOL = 0x008
QUOTA_SUM = 0x00C
CNT_CLEAR = 0x040
CNT_REC_ERROR = 0x0B4
CNT_REFUSED = 0x0B8
CNT_INDEX_ERROR = 0x0BC


def CNT_STATUS(k):
    return 0x080 + 4 * k


# Ring registers
SQ_BASE_LO = 0x00
SQ_BASE_HI = 0x04
SQ_SIZE = 0x08
SQ_PROD = 0x0C
SQ_CONS = 0x10
CQ_BASE_LO = 0x14
CQ_BASE_HI = 0x18
CQ_SIZE = 0x1C
CQ_PROD = 0x20
CQ_CONS = 0x24
WIN_BASE_LO = 0x28
WIN_BASE_HI = 0x2C
WIN_LIMIT_LO = 0x30
WIN_LIMIT_HI = 0x34
WEIGHT = 0x38
QUOTA = 0x3C
CTRL = 0x40
STATUS = 0x44
ERR_INDEX = 0x48
INT_STATUS = 0x4C
INT_ENABLE = 0x50
COAL_COUNT = 0x54
COAL_TIMER = 0x58

CTRL_ENABLE = 1 << 0
CTRL_ABORT = 1 << 1
STATUS_ENABLED = 1 << 0
STATUS_BUSY = 1 << 1
STATUS_ABORTING = 1 << 2
STATUS_ERROR = 1 << 3
STATUS_REFUSED = 1 << 4
INT_CPL = 1 << 0
INT_ERR = 1 << 1
INT_ABORT_DONE = 1 << 2

NUM_RINGS = 4
JOB_ENTRIES = 128
RECORD_BURSTS_IN_FLIGHT = 4
INDEX_MASK = 0xFFFF
POISON = 0xA5
TARGET_QRD4_CYCLES = 12
ACCURACY_BOUND = 2.0 ** -12
# Sanity bound for binary16 factors, whose own rounding is 2^-11 per part
HALF_BOUND = 2.0 ** -7
ACCURACY_SEED = 4242


def ring_reg(r, offset):
    return 0x100 + 0x80 * r + offset


def gaussian(rng, n, scale=1.0):
    return scale * (rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))) / math.sqrt(2)


def conditioned(rng, n, cond):
    """Complex matrix with singular values spread log-evenly from 1 to 1/cond."""
    u, _ = np.linalg.qr(gaussian(rng, n))
    v, _ = np.linalg.qr(gaussian(rng, n))
    s = np.logspace(0, -math.log10(cond), n)
    return (u * s) @ v.conj().T


def scaled(rng, n, in_fmt):
    """Gaussian matrix at a random scale that the input format can carry."""
    if in_fmt == job.IN_B32:
        exponent = int(rng.integers(-40, 40))
    elif in_fmt == job.IN_B16:
        exponent = int(rng.integers(-5, 6))
    else:
        exponent = int(rng.integers(-30, 30))
    return gaussian(rng, n, 2.0 ** exponent)


def add_every_format(bench, rng, per_case, mode=job.MODE_QRD):
    """Define four rings and queue per_case jobs of every order and format pair over them."""
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=7, cq_log2=7)

    # Spread every order and format pair over the rings
    slot = 0
    for n in range(2, 9):
        for in_fmt in (job.IN_B16, job.IN_B32, job.IN_FIXED):
            for out_fmt in (job.OUT_B16, job.OUT_B32):
                for _ in range(per_case):
                    bench.add_job(slot % NUM_RINGS, scaled(rng, n, in_fmt), in_fmt, out_fmt,
                                  page_cross=slot % 7 == 3, mode=mode)
                    slot += 1
    return slot


def rank_deficient(rng, n, rank):
    left = rng.standard_normal((n, rank)) + 1j * rng.standard_normal((n, rank))
    right = rng.standard_normal((rank, n)) + 1j * rng.standard_normal((rank, n))
    return left @ right / math.sqrt(2 * rank)


def accuracy_matrices(count):
    """The accuracy set of the QRD test: seeded 8x8 matrices with condition numbers up to 1,000."""
    rng = np.random.default_rng(ACCURACY_SEED)
    for _ in range(count):
        cond = 10.0 ** rng.uniform(0, 3)
        yield conditioned(rng, 8, cond)


def status_name(status):
    return job.STATUS_NAMES.get(status, str(status))


class BenchError(AssertionError):
    pass


# Bus transactions seen at the manager port

@dataclass
class ReadBurst:
    id: int
    addr: int
    beats: int
    cycle: int
    resp: list = field(default_factory=list)
    done_cycle: int = None
    data: list = field(default_factory=list)

    @property
    def error(self):
        return any(resp != OKAY for resp in self.resp)

    @property
    def nbytes(self):
        return 32 * self.beats


@dataclass
class WriteBurst:
    id: int
    addr: int
    beats: int
    cycle: int
    data: list = None
    strobes: list = None
    resp: int = None
    b_cycle: int = None
    ring: int = None
    first: int = None
    count: int = 0

    @property
    def nbytes(self):
        return 32 * self.beats

    def payload(self):
        return b"".join(word.to_bytes(32, "little") for word in self.data)


class Coverage:
    def __init__(self):
        self.points = collections.Counter()
        self.maxima = {}
        self.log = None

    # Print a point that a test records after the report at once, so that the log holds it
    def hit(self, name, count=1):
        self.points[name] += count
        if self.log:
            self.log.info("cover %-32s %d", name, count)

    def high(self, name, value):
        self.maxima[name] = max(self.maxima.get(name, value), value)
        if self.log:
            self.log.info("cover %-32s max %d", name, value)

    def report(self, log):
        for name in sorted(self.points):
            log.info("cover %-32s %d", name, self.points[name])
        for name in sorted(self.maxima):
            log.info("cover %-32s max %d", name, self.maxima[name])
        self.log = log


class Monitor:
    """Samples every handshake of both ports and the rises of irq_o on each rising edge."""

    MANAGER = ("awvalid_o", "awready_i", "wvalid_o", "wready_i", "bvalid_i", "bready_o",
               "arvalid_o", "arready_i", "rvalid_i", "rready_o")

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.cycle = 0
        self.reads = []
        self.writes = []
        self.axil = collections.defaultdict(list)
        self.reset_cycles = []
        self.irq_rises = collections.defaultdict(list)
        self._sig = {name: getattr(dut, "m_axi_" + name) for name in self.MANAGER}
        self._axil = [(channel, getattr(dut, f"s_axil_{channel}valid_{end}"),
                       getattr(dut, f"s_axil_{channel}ready_{other}"))
                      for channel, end, other in (("aw", "i", "o"), ("w", "i", "o"),
                                                  ("ar", "i", "o"), ("b", "o", "i"),
                                                  ("r", "o", "i"))]
        self._clear()

    def _clear(self):
        self.open_reads = collections.defaultdict(collections.deque)
        self.open_aw = collections.deque()
        self.wait_b = collections.defaultdict(collections.deque)
        self.w_beats = []
        self.w_strobes = []
        self.w_done = collections.deque()
        self.irq_level = 0
        self.reads_out = 0
        self.writes_out = 0

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if not dut.rst_ni.value.is_resolvable or int(dut.rst_ni.value) == 0:
                if not self.reset_cycles or self.reset_cycles[-1][1] is not None:
                    self.reset_cycles.append([self.cycle, None])
                self._clear()
                continue
            if self.reset_cycles and self.reset_cycles[-1][1] is None:
                self.reset_cycles[-1][1] = self.cycle
            self._sample()

    def _fire(self, valid, ready):
        return int(self._sig[valid].value) and int(self._sig[ready].value)

    def _sample(self):
        # Run every channel even when one of them fails a check. An error raised in a
        # hook would otherwise drop the W beat of its cycle and report a false error later.
        for step in (self._sample_registers, self._sample_reads, self._sample_aw,
                     self._sample_w, self._sample_b, self._sample_irq):
            try:
                step()
            except BenchError as error:
                self.bench.fail(str(error))

    def _sample_registers(self):
        # Register port handshakes
        for channel, valid, ready in self._axil:
            if int(valid.value) and int(ready.value):
                self.axil[channel].append(self.cycle)

    def _issue(self, channel, burst, limit, kind, owner, waiting, issued):
        """Check a burst at its address handshake and add it to the bursts of its ID."""
        bench = self.bench
        self._check_request(channel, burst, limit)
        if burst.id < 16 and any(not bench.same_owner(owner, other.addr, burst.addr)
                                 for other in waiting):
            bench.fail(f"{kind} ID {burst.id} reused at 0x{burst.addr:x} by another job "
                       f"while outstanding")
        waiting.append(burst)
        issued.append(burst)

    def _count_outstanding(self, kind, count):
        self.bench.cover.high(f"{kind}s_outstanding", count)
        if count > 16:
            self.bench.fail(f"{count} {kind} transactions outstanding")

    def _sample_reads(self):
        dut = self.dut
        cycle = self.cycle
        bench = self.bench

        # Read address
        if self._fire("arvalid_o", "arready_i"):
            burst = ReadBurst(int(dut.m_axi_arid_o.value), int(dut.m_axi_araddr_o.value),
                              int(dut.m_axi_arlen_o.value) + 1, cycle)
            self._issue("ar", burst, 16, "read", "input", self.open_reads[burst.id], self.reads)
            self.reads_out += 1
            self._count_outstanding("read", self.reads_out)
            bench.on_read_issue(burst)

        # Read data
        if self._fire("rvalid_i", "rready_o"):
            rid = int(dut.m_axi_rid_i.value)
            if not self.open_reads[rid]:
                raise BenchError(f"R beat with ID {rid} and no read outstanding")
            burst = self.open_reads[rid][0]
            burst.resp.append(int(dut.m_axi_rresp_i.value))
            if rid >= 16:
                burst.data.append(int(dut.m_axi_rdata_i.value))
            if int(dut.m_axi_rlast_i.value):
                self.open_reads[rid].popleft()
                self.reads_out -= 1
                burst.done_cycle = cycle
                bench.on_read_done(burst)

    def _sample_aw(self):
        dut = self.dut
        cycle = self.cycle
        bench = self.bench

        # Write address
        if self._fire("awvalid_o", "awready_i"):
            burst = WriteBurst(int(dut.m_axi_awid_o.value), int(dut.m_axi_awaddr_o.value),
                               int(dut.m_axi_awlen_o.value) + 1, cycle)
            self._issue("aw", burst, 48, "write", "output", self.wait_b[burst.id], self.writes)
            self.open_aw.append(burst)
            self.writes_out += 1
            self._count_outstanding("write", self.writes_out)
            bench.on_write_issue(burst)

    def _sample_w(self):
        dut = self.dut
        bench = self.bench

        # Write data, paired with the addresses in order
        if self._fire("wvalid_o", "wready_i"):
            self.w_beats.append(int(dut.m_axi_wdata_o.value))
            self.w_strobes.append(int(dut.m_axi_wstrb_o.value))
            if int(dut.m_axi_wlast_o.value):
                self.w_done.append((self.w_beats, self.w_strobes))
                self.w_beats, self.w_strobes = [], []
        while self.open_aw and self.w_done:
            burst = self.open_aw.popleft()
            burst.data, burst.strobes = self.w_done.popleft()
            if len(burst.data) != burst.beats:
                raise BenchError(f"write burst at 0x{burst.addr:x}: {len(burst.data)} beats "
                                 f"for awlen {burst.beats - 1}")
            bench.on_write_data(burst)

    def _sample_b(self):
        dut = self.dut
        cycle = self.cycle
        bench = self.bench

        # Write response
        if self._fire("bvalid_i", "bready_o"):
            bid = int(dut.m_axi_bid_i.value)
            if not self.wait_b[bid]:
                raise BenchError(f"B with ID {bid} and no write outstanding")
            burst = self.wait_b[bid].popleft()
            burst.resp = int(dut.m_axi_bresp_i.value)
            burst.b_cycle = cycle
            self.writes_out -= 1
            bench.on_write_done(burst)

    def _sample_irq(self):
        level = int(self.dut.irq_o.value) if self.dut.irq_o.value.is_resolvable else 0
        rising = level & ~self.irq_level
        self.irq_level = level
        for r in range(NUM_RINGS):
            if rising >> r & 1:
                self.irq_rises[r].append(self.cycle)
                self.bench.on_irq(r, self.cycle)

    def _check_request(self, kind, burst, max_beats):
        dut = self.dut
        size = int(getattr(dut, f"m_axi_{kind}size_o").value)
        kind_burst = int(getattr(dut, f"m_axi_{kind}burst_o").value)
        cache = int(getattr(dut, f"m_axi_{kind}cache_o").value)
        prot = int(getattr(dut, f"m_axi_{kind}prot_o").value)
        where = f"{kind.upper()} ID {burst.id} at 0x{burst.addr:x}"
        if (size, kind_burst, cache, prot) != (5, 1, 3, 0):
            self.bench.fail(f"{where}: size {size} burst {kind_burst} cache {cache} prot {prot}")
        if burst.addr % 32:
            self.bench.fail(f"{where}: address not 32-byte aligned")
        if burst.beats > max_beats:
            self.bench.fail(f"{where}: {burst.beats} beats, at most {max_beats}")
        if burst.id > 16 + NUM_RINGS - 1:
            self.bench.fail(f"{where}: ID out of use")


# Software and model state of one ring

@dataclass
class RingSetup:
    sq_base: int
    sq_log2: int
    cq_base: int
    cq_log2: int
    win_base: int
    win_limit: int
    data_base: int
    weight: int = 1
    quota: int = 0


class RingState:
    def __init__(self, r, setup, read):
        self.r = r
        self.setup = setup
        self.config = ring.RingConfig(setup.sq_base, setup.sq_log2, setup.cq_base, setup.cq_log2,
                                      setup.win_base, setup.win_limit)
        self.model = ring.RingModel(r, self.config, read)
        self.next_data = setup.data_base
        self.new_pass()

    def new_pass(self):
        """Start counting from index 0, keeping the jobs not yet given to the block."""
        self.model.enable()
        self.specs = self.specs[self.written:] if hasattr(self, "specs") else []

        # Count descriptors and records in full, because the 16-bit registers wrap
        self.written = 0
        self.sq_prod = 0
        self.cq_cons = 0
        self.published = 0
        self.next_record = 0
        self.outcomes = {}
        self.bursts = []
        self.abort_cycle = None
        self.stopped = False
        self.fetched = 0
        self.cq_cons_writes = []
        self.issued = []
        self.record_bursts = []
        self.written_records = set()

        # Track the failed record burst, the bursts sent ahead of it and ERR
        self.failed = None
        self.report_wait = []
        self.report_cycle = None
        self.error_cycle = None
        self.error_checked = False

    @property
    def submitted(self):
        return len(self.specs)

    def due(self):
        """Records the block owes for the descriptors given to it."""
        if self.model.error_index is not None:
            return self.model.error_index
        if self.model.aborted or self.stopped:
            return len(self.model.jobs)
        return self.sq_prod


@dataclass
class JobSpec:
    desc: job.Descriptor
    data: bytes
    matrix: object = None
    reserved_ones: bool = False


class Bench:
    """Environment, monitor, ring models and software of a top-level test."""

    def __init__(self, dut, read_latency=20, write_latency=20, watchdog=400_000, seed=1,
                 verbose=False):
        self.dut = dut
        self.env = MdpEnv(dut, read_latency=read_latency, write_latency=write_latency,
                          watchdog_cycles=watchdog, seed=seed, verbose=verbose)
        self.log = dut._log
        self.mem = self.env.memory
        self.cover = Coverage()
        self.rings = {}
        self.errors = []
        self.read_faults = []
        self.write_faults = []
        self.forbidden = []
        self.out_regions = {}
        self.in_areas = {}
        self.input_reads = collections.Counter()
        self.monitor = Monitor(dut, self)
        self.rng = np.random.default_rng(seed)
        self.statuses = collections.Counter()
        self.rec_errors = 0
        self.index_errors = 0
        self.past_low = collections.Counter()
        self.past_high = collections.Counter()
        self.check_quotas = False
        self.check_room = False
        self.latest_output = {}
        self.past_reads = set()
        self.past_writes = set()
        self.descriptor_beats = None
        self.int_enable = {}
        self._monitor_task = None

    async def start(self):
        # Hold off the first clock edge until rst_ni is low. Under a random start the
        # port may begin high, and an edge at time 0 would run the design from that state.
        await Timer(self.env.period_ns / 2, unit="ns")
        self._monitor_task = cocotb.start_soon(self.monitor.run())
        await self.env.start()

    async def start_rings(self):
        await self.start()
        for r in sorted(self.rings):
            await self.setup_ring(r)

    @property
    def cycle(self):
        return self.monitor.cycle

    def fail(self, message):
        self.errors.append(message)
        self.log.error(message)

    def check(self):
        if self.errors:
            raise BenchError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    async def clocks(self, count):
        await self.env.clocks(count)
        self.check()

    async def wait_until(self, condition, cycles, what):
        limit = self.cycle + cycles
        while not condition():
            self.check()
            if self.cycle >= limit:
                raise BenchError(f"{what}: not reached within {cycles} cycles")
            await RisingEdge(self.dut.clk_i)
        self.check()

    # Registers

    async def write(self, address, value, expect=OKAY):
        await self.env.write_reg(address, value, expect_resp=expect)

    async def read(self, address, expect=OKAY):
        return await self.env.read_reg(address, expect_resp=expect)

    async def write_strobed(self, address, value, strobe):
        """Register write at an aligned address with a chosen byte strobe."""
        port = self.env.regs.write_if
        await port.wait()
        done = Event()
        port.in_flight_operations += 1
        port._idle.clear()
        await port.int_write_resp_command_queue.put(
            AxiLiteWriteRespCmd(address, 4, 1, AxiProt.NONSECURE, done))
        aw = port.aw_channel._transaction_obj()
        aw.awaddr = address
        aw.awprot = AxiProt.NONSECURE
        w = port.w_channel._transaction_obj()
        w.wdata = value
        w.wstrb = strobe
        await port.aw_channel.send(aw)
        await port.w_channel.send(w)
        await done.wait()
        return int(done.data.resp)

    async def rwrite(self, r, offset, value, expect=OKAY):
        await self.write(ring_reg(r, offset), value, expect)
        if offset == INT_ENABLE and expect == OKAY:
            self.int_enable[r] = value

    async def rread(self, r, offset):
        return await self.read(ring_reg(r, offset))

    # Ring set-up

    def default_setup(self, r, sq_log2=6, cq_log2=6, weight=1, quota=0, high=False):
        base = (0x4_0000_0000 if high else 0) + 0x0100_0000 * (r + 1)
        return RingSetup(sq_base=base, sq_log2=sq_log2, cq_base=base + 0x10_0000,
                         cq_log2=cq_log2, win_base=base + 0x20_0000,
                         win_limit=base + 0xE0_0000, data_base=base + 0x20_0000,
                         weight=weight, quota=quota)

    def define_ring(self, r, setup=None, **kwargs):
        setup = setup or self.default_setup(r, **kwargs)
        self.rings[r] = RingState(r, setup, self._model_read)
        return self.rings[r]

    async def setup_ring(self, r, setup=None, enable=True, **kwargs):
        if setup is not None or r not in self.rings or kwargs:
            self.define_ring(r, setup, **kwargs)
        setup = self.rings[r].setup
        await self.rwrite(r, SQ_BASE_LO, setup.sq_base & 0xFFFFFFFF)
        await self.rwrite(r, SQ_BASE_HI, setup.sq_base >> 32)
        await self.rwrite(r, SQ_SIZE, setup.sq_log2)
        await self.rwrite(r, CQ_BASE_LO, setup.cq_base & 0xFFFFFFFF)
        await self.rwrite(r, CQ_BASE_HI, setup.cq_base >> 32)
        await self.rwrite(r, CQ_SIZE, setup.cq_log2)
        await self.rwrite(r, WIN_BASE_LO, setup.win_base & 0xFFFFFFFF)
        await self.rwrite(r, WIN_BASE_HI, setup.win_base >> 32)
        await self.rwrite(r, WIN_LIMIT_LO, setup.win_limit & 0xFFFFFFFF)
        await self.rwrite(r, WIN_LIMIT_HI, setup.win_limit >> 32)
        await self.rwrite(r, WEIGHT, setup.weight)
        await self.rwrite(r, QUOTA, setup.quota)
        if enable:
            await self.enable(r)
        return self.rings[r]

    async def enable(self, r, expect_accepted=True):
        await self.rwrite(r, CTRL, CTRL_ENABLE)
        status = await self.rread(r, STATUS)
        accepted = bool(status & STATUS_ENABLED)
        if expect_accepted is not None and accepted != expect_accepted:
            raise BenchError(f"ring {r}: enable {'refused' if expect_accepted else 'accepted'}, "
                             f"STATUS 0x{status:x}")
        if accepted:
            state = self.rings[r]
            left = len(self.monitor.wait_b[16 + r]) + len(self.monitor.open_reads[16 + r])
            if left:
                raise BenchError(f"ring {r}: enable accepted with {left} of its bursts "
                                 f"outstanding")
            pass_low, pass_high = self.pass_counts(state)
            self.past_low.update(pass_low)
            self.past_high.update(pass_high)
            pass_reads, pass_writes = self.pass_bursts(state)
            self.past_reads |= pass_reads
            self.past_writes |= pass_writes
            state.new_pass()
            self.log.info("ring %d enabled", r)
        return accepted

    async def abort(self, r, value=CTRL_ABORT):
        state = self.rings[r]
        await self.rwrite(r, CTRL, value)
        state.abort_cycle = self.last_axil_b()
        state.model.abort()

        # Keep the statuses that the ports show were decided well before the abort
        margin = 200
        for k in sorted(state.model.abortable):
            result = state.model.jobs[k]
            if result.desc is None:
                continue
            size = len(result.region) if result.region else 0
            stored = [b for b in self.monitor.writes if b.id < 16 and
                      result.desc.out_addr <= b.addr < result.desc.out_addr + size and
                      b.cycle < state.abort_cycle - 2]
            loaded = [b for b in self.monitor.reads if b.id < 16 and b.done_cycle is not None and
                      b.addr == result.desc.in_addr and b.done_cycle < state.abort_cycle - margin]
            if stored or (loaded and result.status in (job.ST_READ_ERROR, job.ST_NONFINITE)):
                state.model.abortable.discard(k)
        self.log.info("ring %d: abort written in cycle %d, %d jobs may end aborted", r,
                      state.abort_cycle, len(state.model.abortable))

    def after_reset(self):
        """Forget every ring, job and transaction from before a reset."""
        self.rings = {}
        self.forbidden = []
        self.out_regions = {}
        self.in_areas = {}
        self.input_reads.clear()
        self.read_faults = []
        self.write_faults = []
        self.env.clear_faults()
        self.monitor.reads = []
        self.monitor.writes = []
        self.statuses.clear()
        self.rec_errors = 0
        self.index_errors = 0
        self.past_low.clear()
        self.past_high.clear()
        self.past_reads = set()
        self.past_writes = set()
        self.latest_output = {}
        self.int_enable = {}

    async def disable(self, r):
        state = self.rings[r]
        await self.rwrite(r, CTRL, 0)
        state.stopped = True
        state.abort_cycle = self.last_axil_b()

    async def wait_status(self, r, mask, value, cycles=50_000, what=None):
        limit = self.cycle + cycles
        while True:
            status = await self.rread(r, STATUS)
            if status & mask == value:
                return status
            if self.cycle >= limit:
                raise BenchError(f"ring {r}: {what or 'STATUS'} not reached within {cycles} "
                                 f"cycles (STATUS 0x{status:x})")
            await self.clocks(20)

    # Memory layout

    def alloc(self, r, nbytes, page_cross=False):
        state = self.rings[r]
        address = job.round_up(state.next_data)
        if page_cross:
            page_end = (address // job.PAGE_BYTES + 1) * job.PAGE_BYTES
            if page_end - job.round_up(nbytes // 2) < address:
                page_end += job.PAGE_BYTES
            address = page_end - job.round_up(nbytes // 2)
        state.next_data = address + job.round_up(nbytes)
        if state.next_data > state.setup.win_limit:
            raise BenchError(f"ring {r}: data area exhausted")
        return address

    # Job submission

    def add_job(self, r, matrix, in_fmt=job.IN_B32, out_fmt=job.OUT_B32, page_cross=False,
                tag=None, block_exp=None, mode=job.MODE_QRD, **fields):
        """Queue a job built from a NumPy matrix with fresh input and output areas."""
        state = self.rings[r]
        matrix = np.asarray(matrix)
        order = matrix.shape[0]
        in_addr = self.alloc(r, job.input_size(order, in_fmt), page_cross)
        out_addr = self.alloc(r, job.region_size(mode, order, out_fmt), page_cross)
        if tag is None:
            tag = (r << 28) | (state.submitted + 1) | (int(self.rng.integers(1 << 12)) << 16)
        desc, data = job.make_job(matrix, in_fmt, out_fmt, in_addr, out_addr, tag, mode, block_exp)
        for name, value in fields.items():
            setattr(desc, name, value)
        return self.add_descriptor(r, desc, data, matrix)

    def add_raw(self, r, data_bytes, in_fmt, order, out_fmt=job.OUT_B32, block_exp=0, tag=None):
        """Queue a job whose input bytes are given as they are."""
        state = self.rings[r]
        in_addr = self.alloc(r, job.input_size(order, in_fmt))
        out_addr = self.alloc(r, job.region_size(job.MODE_QRD, order, out_fmt))
        tag = tag if tag is not None else (r << 28) | 0x0800_0000 | state.submitted
        desc = job.Descriptor(in_addr=in_addr, out_addr=out_addr, tag=tag, order=order,
                              in_fmt=in_fmt, out_fmt=out_fmt, block_exp=block_exp & 0xFF)
        padded = bytes(data_bytes) + bytes(job.input_size(order, in_fmt) - len(data_bytes))
        return self.add_descriptor(r, desc, padded)

    def add_descriptor(self, r, desc, data=None, matrix=None, reserved_ones=False):
        state = self.rings[r]
        if data is not None:
            self.mem.write(desc.in_addr, data)
            self.in_areas[desc.in_addr] = len(data)
        size = job.region_size(min(desc.mode, 3), max(2, min(desc.order, 8)), desc.out_fmt)
        if desc.out_addr % 32 == 0 and desc.order in range(2, 9) and \
                desc.out_addr + size <= 1 << job.ADDR_W:
            self.mem.write(desc.out_addr, bytes([POISON]) * size)
            self.out_regions[desc.out_addr] = (r, state.submitted, size)
        state.specs.append(JobSpec(desc, data, matrix, reserved_ones))
        return state.submitted - 1

    async def push(self, r, limit=None):
        """Write the descriptors that fit in the submission ring and ring the doorbell."""
        state = self.rings[r]
        size = state.config.sq_size
        sq_cons = await self.rread(r, SQ_CONS)
        arrived = state.model.sq_cons + sum(len(b.resp) for b in self.monitor.open_reads[16 + r])
        if (arrived - sq_cons) & INDEX_MASK > state.config.sq_size:
            raise BenchError(f"ring {r}: SQ_CONS {sq_cons} ahead of the "
                             f"{arrived & INDEX_MASK} descriptor beats arrived")
        space = size - ((state.sq_prod - sq_cons) & INDEX_MASK)
        count = min(space, state.submitted - state.written)
        if limit is not None:
            count = min(count, limit)
        if count <= 0:
            return 0
        for _ in range(count):
            index = state.written
            spec = state.specs[index]
            address = state.config.sq_base + (index % size) * job.DESC_BYTES
            self.mem.write(address, spec.desc.to_bytes(reserved_ones=spec.reserved_ones))
            if index >= size:
                self.cover.hit("sq_slot_rewritten")
            state.written += 1
        state.sq_prod = state.written
        state.model.doorbell(state.sq_prod)
        await self.rwrite(r, SQ_PROD, state.sq_prod & INDEX_MASK)
        state.doorbell_cycle = self.last_axil_b()
        return count

    def last_axil_b(self):
        return self.monitor.axil["b"][-1] if self.monitor.axil["b"] else self.cycle

    async def feed(self, r, interval=64):
        """Push descriptors until every queued one has been given to the block."""
        state = self.rings[r]
        while state.written < state.submitted:
            await self.push(r)
            if state.written < state.submitted:
                await self.clocks(interval)

    async def read_cq_prod(self, r):
        return await self.rread(r, CQ_PROD)

    async def consume(self, r, upto=None):
        """Read CQ_PROD like software, check the records in memory and free the slots.

        With upto, no record from number upto on is freed.
        """
        state = self.rings[r]
        prod = await self.read_cq_prod(r)
        if (state.published - prod) & INDEX_MASK > 64:
            raise BenchError(f"ring {r}: CQ_PROD {prod} beyond the {state.published} records "
                             f"written with OKAY")
        count = (prod - state.cq_cons) & INDEX_MASK
        if count > state.config.cq_size:
            raise BenchError(f"ring {r}: CQ_PROD {prod} more than the ring size past "
                             f"CQ_CONS {state.cq_cons & INDEX_MASK}")
        if upto is not None:
            count = max(0, min(count, upto - state.cq_cons))
        for k in range(state.cq_cons, state.cq_cons + count):
            self.check_record_memory(r, k)
        if count:
            state.cq_cons += count
            await self.rwrite(r, CQ_CONS, state.cq_cons & INDEX_MASK)
            state.cq_cons_writes.append((self.last_axil_b(), state.cq_cons))
        return count

    async def write_cq_cons(self, r, value, cq_prod=None):
        """Write CQ_CONS as software may, and follow the block's acceptance rule.

        The block checks the write against CQ_PROD, which lies between the value software
        read last (cq_prod, read here when None) and the records written with OKAY. The test
        must choose a value that both ends of that range accept, or both refuse. Returns
        True when the write is accepted.
        """
        state = self.rings[r]
        if cq_prod is None:
            cq_prod = await self.read_cq_prod(r)
        low = state.model.cq_cons_write(state.cq_cons, value, cq_prod)
        high = state.model.cq_cons_write(state.cq_cons, value, state.published)
        if low != high:
            raise BenchError(f"ring {r}: CQ_CONS {value & INDEX_MASK} is accepted or refused "
                             f"depending on when CQ_PROD moves from {cq_prod & INDEX_MASK}")
        await self.rwrite(r, CQ_CONS, value & INDEX_MASK)
        kept, refused = low
        if refused:
            self.index_errors += 1
            self.cover.hit("cq_cons_refused")
            self.log.info("ring %d: CQ_CONS %d refused, %d kept", r, value & INDEX_MASK, kept)
            return False
        state.cq_cons += (kept - state.cq_cons) & INDEX_MASK
        state.cq_cons_writes.append((self.last_axil_b(), state.cq_cons))
        return True

    def check_record_memory(self, r, k):
        state = self.rings[r]
        address = state.model.record_address(k)
        data = self.mem.read(address, job.RECORD_BYTES)
        outcome = state.outcomes.get(k)
        if outcome is None:
            raise BenchError(f"ring {r}: record {k} below CQ_PROD was never written with OKAY")
        if bytes(data) != outcome.record.to_bytes():
            raise BenchError(f"ring {r}: record {k} in memory {bytes(data).hex()} is not "
                             f"{outcome.record}")

    async def drain(self, rings=None, cycles=200_000, consume=True, interval=200):
        """Wait until every ring has published every record due, consuming as it goes."""
        rings = list(self.rings) if rings is None else rings
        limit = self.cycle + cycles
        report = self.cycle + 5_000
        while True:
            self.check()
            if self.cycle >= report:
                report = self.cycle + 5_000
                self.log.info("cycle %d: records %s", self.cycle, ", ".join(
                    f"ring {r} {self.rings[r].published}/{self.rings[r].due()}" for r in rings))
            if all(self.rings[r].published >= self.rings[r].due() and
                   self.rings[r].written == self.rings[r].submitted for r in rings):
                break
            if self.cycle >= limit:
                state = ", ".join(f"ring {r} {self.rings[r].published}/{self.rings[r].due()}"
                                  for r in rings)
                raise BenchError(f"records not complete within {cycles} cycles: {state}")
            for r in rings:
                state = self.rings[r]
                if state.written < state.submitted:
                    await self.push(r)
                if consume:
                    await self.consume(r)
            await self.clocks(interval)
        if consume:
            for r in rings:
                await self.consume(r)

    async def wait_idle(self, cycles=20_000):
        limit = self.cycle + cycles
        while True:
            value = await self.read(GSTATUS)
            if value & 1:
                return value
            if self.cycle >= limit:
                raise BenchError(f"GSTATUS.IDLE not set within {cycles} cycles (0x{value:x})")
            await self.clocks(50)

    # Address owners

    def owner(self, kind, address):
        """Start of the input or output area that holds an address, or None."""
        areas = self.in_areas if kind == "input" else self.out_regions
        for start in areas:
            size = areas[start] if kind == "input" else areas[start][2]
            if start <= address < start + size:
                return start
        return None

    def same_owner(self, kind, first, second):
        owner = self.owner(kind, first)
        return owner is not None and owner == self.owner(kind, second)

    # Fault injection

    def read_fault(self, start, end, resp="SLVERR"):
        self.read_faults.append((start, end))
        return self.env.add_fault(start, end, "read", resp, sticky=True)

    def write_fault(self, start, end, resp="SLVERR"):
        self.write_faults.append((start, end))
        return self.env.add_fault(start, end, "write", resp, sticky=True)

    def _model_read(self, address, length):
        if self.descriptor_beats is not None and self.descriptor_beats[0] == address:
            return self.descriptor_beats[1][:length]
        for start, end in self.read_faults:
            if address < end and address + length > start:
                raise job.AxiError()
        return bytes(self.mem.read(address, length))

    # Monitor hooks

    def ring_of_id(self, bus_id):
        return bus_id - 16 if bus_id >= 16 else None

    def on_read_issue(self, burst):
        r = self.ring_of_id(burst.id)
        if r is None:
            self.input_reads[(burst.addr, burst.nbytes)] += 1
            return
        state = self.rings.get(r)
        if state is None:
            raise BenchError(f"descriptor fetch on ring {r}, which the test did not set up")
        if state.abort_cycle is not None and burst.cycle > state.abort_cycle + 2:
            raise BenchError(f"ring {r}: descriptor fetch in cycle {burst.cycle} after the abort")
        if state.error_cycle is not None and burst.cycle > state.error_cycle + 2:
            raise BenchError(f"ring {r}: descriptor fetch after the ring entered its error state")
        state.fetched += burst.beats
        if self.check_room:
            self._room_rule(state, burst)

    def _room_rule(self, state, burst):
        """Descriptors of the pass never pass the completion ring's room as software freed it.

        The latest CQ_CONS that the bench wrote is at least the value the block used for the
        grant, so the check can only be looser than the rule.
        """
        ahead = (state.fetched - state.cq_cons) & INDEX_MASK
        self.cover.high("descriptors_ahead_of_cq_cons", ahead)
        if not state.model.room_allows(state.fetched, state.cq_cons):
            raise BenchError(f"ring {state.r}: descriptor burst of {burst.beats} in cycle "
                             f"{burst.cycle} brings {state.fetched} descriptors with CQ_CONS "
                             f"{state.cq_cons} and {state.config.cq_size} records")

    def on_read_done(self, burst):
        r = self.ring_of_id(burst.id)
        if r is None:
            return
        state = self.rings[r]
        model = state.model
        if model.aborted or model.error_index is not None:
            saved = model.aborted, model.error_index
            model.aborted, model.error_index = False, None
        else:
            saved = None
        first = len(model.jobs)

        # Evaluate the descriptors as they arrived, because software may already have
        # rewritten the slots that SQ_CONS passed during the burst
        self.descriptor_beats = (burst.addr, b"".join(word.to_bytes(32, "little")
                                                      for word in burst.data))
        try:
            results = model.fetch(burst.beats, burst.addr, burst.error)
        except ring.RingError as error:
            raise BenchError(str(error)) from None
        finally:
            self.descriptor_beats = None
            if saved is not None:
                model.aborted, model.error_index = saved
        if model.aborted:
            # A burst in flight at the abort may still bring jobs, and any of them may abort
            model.abortable.update(range(first, len(model.jobs)))
        state.bursts.append(burst)
        if self.check_quotas:
            self._quota_rule()
        self.cover.hit(f"desc_burst_{burst.beats}")
        if burst.error:
            self.cover.hit("desc_burst_error")
        if (burst.addr % job.PAGE_BYTES) + burst.nbytes == job.PAGE_BYTES:
            self.cover.hit("desc_burst_to_page_end")
        size = state.config.sq_size
        if (model.sq_cons - burst.beats) % size + burst.beats == size:
            self.cover.hit("desc_burst_to_sq_wrap")
        for offset, result in enumerate(results):
            k = first + offset
            self._forbid(result)
            faulted = any(self._write_faulted(a, len(d)) for a, d in result.writes)
            if result.status == job.ST_OK and faulted:
                model.write_error(k)

    def _write_faulted(self, address, length):
        return any(address < end and address + length > start for start, end in self.write_faults)

    def _forbid(self, result):
        desc = result.desc
        if desc is None:
            return
        if result.status in ring.FETCH_DECIDED:
            size = job.input_size(desc.order, desc.in_fmt) if 2 <= desc.order <= 8 else 32
            self.forbidden.append((desc.in_addr, desc.in_addr + size, "input", result))
        if result.status != job.ST_OK and result.status != job.ST_WRITE_ERROR:
            order = desc.order if 2 <= desc.order <= 8 else 2
            size = job.region_size(min(desc.mode, 3), order, desc.out_fmt)
            self.forbidden.append((desc.out_addr, desc.out_addr + size, "output", result))

    def held(self):
        """Job-table entries that the ports show for each ring, never more than it holds."""
        return {r: 0 if state.model.error_index is not None else
                max(0, len(state.model.jobs) - state.published)
                for r, state in self.rings.items()}

    def least_room(self, r, first, last, delay=40):
        """Fewest completion slots left to fetch into, for ring r over cycles [first, last].

        The room is taken at every descriptor AR and at every CQ_CONS write, because a ring
        that waits for room stays waiting until software frees a slot. Each uses the CQ_CONS
        written at least delay cycles before, the oldest value the block may have used for a
        grant. Only a ring with descriptors left to fetch can wait, so others count as the
        ring's size.
        """
        state = self.rings[r]
        size = state.config.cq_size
        writes = [(0, 0)] + state.cq_cons_writes
        ars = [(b.cycle, b.beats) for b in state.bursts]
        events = sorted([cycle for cycle, _ in ars] + [cycle for cycle, _ in writes[1:]])
        least = size
        for cycle in events:
            if not first <= cycle <= last:
                continue
            fetched = sum(beats for when, beats in ars if when <= cycle)
            if fetched >= state.written:
                continue
            seen = max(value for when, value in writes if when <= cycle - delay or when == 0)
            least = min(least, seen + size - fetched)
        return least

    def _quota_rule(self):
        held = self.held()
        total = sum(max(held[r], state.setup.quota) for r, state in self.rings.items())
        self.cover.high("entries_held", sum(held.values()))
        if total > 128:
            raise BenchError(f"entries held {held} with quotas "
                             f"{[s.setup.quota for s in self.rings.values()]} exceed the table")

    def on_write_issue(self, burst):
        r = self.ring_of_id(burst.id)
        if r is None:
            owner = self.out_regions.get(burst.addr)
            if owner is not None:
                ring_index, k = owner[0], owner[1]
                latest = self.latest_output.get(ring_index, -1)
                if k < latest:
                    self.cover.hit("output_out_of_ring_order")
                self.latest_output[ring_index] = max(latest, k)
            return
        state = self.rings.get(r)
        if state is None:
            raise BenchError(f"record burst on ring {r}, which the test did not set up")
        burst.ring = r
        state.issued.append(burst)

        # Count record bursts between AW and B over all rings
        in_flight = sum(len(self.monitor.wait_b[16 + s]) for s in range(NUM_RINGS))
        self.cover.high("record_bursts_in_flight", in_flight)
        if in_flight > RECORD_BURSTS_IN_FLIGHT:
            raise BenchError(f"{in_flight} record bursts in flight in cycle {burst.cycle}, "
                             f"at most {RECORD_BURSTS_IN_FLIGHT}")

        # Bound the bursts of a ring after its failed one
        if state.failed is not None:
            later = self.later_bursts(state)
            self.cover.high("record_bursts_after_failure", len(later))
            if len(later) > RECORD_BURSTS_IN_FLIGHT:
                raise BenchError(f"ring {r}: record burst at 0x{burst.addr:x} in cycle "
                                 f"{burst.cycle} is the {len(later)}th after the failed one")

    def later_bursts(self, state):
        """Record bursts of a ring sent after its failed one."""
        return [b for b in state.issued if b.cycle > state.failed.cycle]

    def on_write_data(self, burst):
        if burst.ring is None:
            self._check_output_burst(burst)
            return
        state = self.rings[burst.ring]
        strobes = burst.strobes
        count = sum(bin(mask).count("1") for mask in strobes) // job.RECORD_BYTES
        burst.count = count
        burst.first = state.next_record
        model = state.model
        self._check_record_slots(state, burst)
        try:
            model.check_record_burst(burst.first, count, burst.addr, state.cq_cons, strobes)
        except ring.RingError as error:
            raise BenchError(str(error)) from None
        state.next_record = burst.first + count
        state.written_records.update(range(burst.first, burst.first + count))
        state.record_bursts.append(burst)
        self.cover.hit(f"record_burst_{count}")
        first_slot = burst.first % state.config.cq_size
        if first_slot + count == state.config.cq_size:
            self.cover.hit("record_burst_to_cq_wrap")
        if burst.first >= state.config.cq_size:
            self.cover.hit("cq_wrapped")

    def _check_record_slots(self, state, burst):
        """Find a burst that writes a slot of its ring a second time in one pass."""
        size = state.config.cq_size
        if not burst.strobes or not burst.strobes[0]:
            return
        lowest = (burst.strobes[0] & -burst.strobes[0]).bit_length() - 1
        slot = (burst.addr + lowest - state.config.cq_base) // job.RECORD_BYTES
        if not 0 <= slot < size or slot == burst.first % size:
            return
        for k in range(max(0, burst.first - size), burst.first):
            if k % size == slot and k in state.written_records:
                raise BenchError(f"ring {state.r}: record burst at 0x{burst.addr:x} in cycle "
                                 f"{burst.cycle} writes slot {slot} again (record {k}), "
                                 f"expected record {burst.first} in slot {burst.first % size}")

    def on_write_done(self, burst):
        if burst.ring is None:
            if burst.resp != OKAY:
                self.cover.hit("output_write_error")
            return
        state = self.rings[burst.ring]
        self._report_progress(burst)
        if burst.data is None:
            raise BenchError(f"B for record burst at 0x{burst.addr:x} before its data")
        if burst.resp != OKAY:
            self.rec_errors += 1
            self.cover.hit("record_burst_error")

        # Publish nothing after the failed burst, even with OKAY
        if state.failed is not None:
            self.cover.hit("record_burst_after_failure_" + ("okay" if burst.resp == OKAY
                                                             else "error"))
            self.log.info("ring %d: record burst %d+%d after the failed one, B in cycle %d",
                          burst.ring, burst.first, burst.count, burst.b_cycle)
            return
        if burst.resp != OKAY:
            self._record_failed(state, burst)
            return
        payload = burst.payload()
        offset = state.model.record_address(burst.first) % job.BEAT_BYTES
        for i in range(burst.count):
            k = burst.first + i
            data = payload[offset + 16 * i:offset + 16 * i + 16]
            try:
                outcome = state.model.match_record(k, data)
            except (ring.RingError, ValueError) as error:
                raise BenchError(str(error)) from None
            state.outcomes[k] = outcome
            self.statuses[outcome.status] += 1
            self.cover.hit(f"status_{status_name(outcome.status)}")
        state.published = burst.first + burst.count

    def _record_failed(self, state, burst):
        r = burst.ring
        state.failed = burst
        if burst.first != state.published:
            raise BenchError(f"ring {r}: record burst {burst.first}+{burst.count} failed with "
                             f"{state.published} records published")
        state.model.record_error(burst.first)

        # The failure is reported once the record bursts sent ahead of it have their B
        state.report_wait = [b for b in self.monitor.writes
                             if b.id >= 16 and b.cycle < burst.cycle and b.b_cycle is None]
        if not state.report_wait:
            state.report_cycle = burst.b_cycle
        else:
            self.cover.hit("record_error_report_waits")
        self.log.info("ring %d: record burst %d+%d failed in cycle %d, %d record bursts sent "
                      "ahead of it still wait for B", r, burst.first, burst.count,
                      burst.b_cycle, len(state.report_wait))
        if self.monitor.irq_level >> r & 1:
            self.log.info("ring %d: irq_o already high, so the start of the error state is "
                          "not timed", r)

    def _report_progress(self, burst):
        for state in self.rings.values():
            if state.failed is None or state.report_cycle is not None:
                continue
            state.report_wait = [b for b in state.report_wait if b is not burst]
            if not state.report_wait:
                state.report_cycle = burst.b_cycle

    def on_irq(self, r, cycle):
        """Time the start of a ring's error state from the rise of irq_o with ERR alone."""
        state = self.rings.get(r)
        if state is None or state.failed is None or state.error_cycle is not None:
            return
        enabled = self.int_enable.get(r, 0)
        if not enabled & INT_ERR or enabled & INT_CPL or \
                (enabled & INT_ABORT_DONE and state.abort_cycle is not None):
            return

        # irq_o follows INT_STATUS one cycle later
        state.error_cycle = cycle - 1
        self.log.info("ring %d: ERR raised in cycle %d", r, state.error_cycle)
        if state.report_cycle is None:
            raise BenchError(f"ring {r}: ERR raised in cycle {state.error_cycle} before the B of "
                             f"the record burst at 0x{state.report_wait[0].addr:x}, sent ahead "
                             f"of the failed one")
        if state.error_cycle <= state.report_cycle:
            raise BenchError(f"ring {r}: ERR raised in cycle {state.error_cycle}, not after the "
                             f"failure could be reported in cycle {state.report_cycle}")
        self.cover.high("error_report_delay", state.error_cycle - state.report_cycle)

    async def check_error_state(self, r, cycles=400_000):
        """Rules of a ring's error state, once the ring has no job and no burst left."""
        state = self.rings[r]
        failed = state.failed
        if failed is None or state.error_checked:
            return
        state.error_checked = True
        await self.wait_status(r, STATUS_BUSY, 0, cycles=cycles, what="idle in its error state")
        if self.monitor.wait_b[16 + r]:
            raise BenchError(f"ring {r}: not busy with a record burst waiting for B")

        # Check the count and slots of the later bursts
        later = self.later_bursts(state)
        if len(later) > RECORD_BURSTS_IN_FLIGHT:
            raise BenchError(f"ring {r}: {len(later)} record bursts after the failed one")
        end = failed.first + failed.count
        for burst in later:
            if burst.first != end:
                raise BenchError(f"ring {r}: record burst {burst.first}+{burst.count} after the "
                                 f"failed one, expected record {end} first")
            end += burst.count
        if state.published != failed.first:
            raise BenchError(f"ring {r}: {state.published} records published, failed burst "
                             f"starts at {failed.first}")

        # Check the registers, frozen at the first unreported index
        prod = await self.rread(r, CQ_PROD)
        index = await self.rread(r, ERR_INDEX)
        status = await self.rread(r, STATUS)
        if prod != failed.first & INDEX_MASK or index != failed.first & INDEX_MASK:
            raise BenchError(f"ring {r}: CQ_PROD {prod} and ERR_INDEX {index}, expected "
                             f"{failed.first}")
        if not status & STATUS_ERROR or status & STATUS_ENABLED:
            raise BenchError(f"ring {r}: STATUS 0x{status:x} in the error state")
        for k in range(max(state.cq_cons, failed.first - state.config.cq_size), failed.first):
            self.check_record_memory(r, k)

        # Count the bursts in flight when the error state began. The ring's own are those
        # whose B came after it, and other rings' count if sent before the report.
        if state.error_cycle is None:
            self.log.warning("ring %d: ERR not seen on irq_o, so the bursts in flight at the "
                             "start of the error state were not counted", r)
        else:
            begin = state.error_cycle
            own = [b for b in later if b.b_cycle > begin]
            others = [b for b in self.monitor.writes if 16 <= b.id and b.id != 16 + r and
                      b.cycle <= state.report_cycle and
                      (b.b_cycle is None or b.b_cycle > begin)]
            if len(own) + len(others) > RECORD_BURSTS_IN_FLIGHT:
                raise BenchError(
                    f"ring {r}: error state from cycle {begin} with {len(own)} of its record "
                    f"bursts (AW {[b.cycle for b in own]}) and {len(others)} of other rings "
                    f"still waiting for B, at most {RECORD_BURSTS_IN_FLIGHT} in flight")
        self.log.info("ring %d: error at record %d, B in cycle %d, reported by cycle %s, ERR "
                      "in cycle %s, %d later bursts (AW %s, B %s)", r, failed.first,
                      failed.b_cycle, state.report_cycle, state.error_cycle, len(later),
                      [b.cycle for b in later], [b.b_cycle for b in later])

    def _check_output_burst(self, burst):
        if burst.strobes and any(mask != (1 << 32) - 1 for mask in burst.strobes):
            raise BenchError(f"output burst at 0x{burst.addr:x} without full strobes")

    # Final checks

    def check_outputs(self, numeric=True):
        """Output regions, forbidden accesses and factor accuracy of every published job."""
        checked = collections.Counter()
        for r, state in self.rings.items():
            for k, outcome in sorted(state.outcomes.items()):
                desc = outcome.desc
                if desc is None:
                    continue
                size = job.region_size(min(desc.mode, 3), desc.order, desc.out_fmt) \
                    if 2 <= desc.order <= 8 and desc.out_addr % 32 == 0 else 0
                if not size or desc.out_addr not in self.out_regions:
                    continue
                region = bytes(self.mem.read(desc.out_addr, size))
                if outcome.status == job.ST_OK:
                    if region != outcome.region:
                        diff = next(i for i in range(size) if region[i] != outcome.region[i])
                        raise BenchError(f"ring {r} job {k} (N={desc.order} in {desc.in_fmt} "
                                         f"out {desc.out_fmt}): output differs from the model "
                                         f"first at byte {diff}")
                    self._check_writes(r, k, outcome)
                    if numeric:
                        self.check_factors(r, k, outcome)
                    checked["ok"] += 1
                elif outcome.status != job.ST_WRITE_ERROR:
                    if region != bytes([POISON]) * size:
                        raise BenchError(f"ring {r} job {k} ended {status_name(outcome.status)} "
                                         f"and its output region was written")
                    checked["untouched"] += 1
        reads, writes = self.expected_bursts()
        for burst in self.monitor.reads + self.monitor.writes:
            if burst.id >= 16:
                continue
            kind = "read" if isinstance(burst, ReadBurst) else "write"
            if (burst.addr, burst.nbytes) in (reads if kind == "read" else writes):
                continue
            for start, end, what, result in self.forbidden:
                if burst.addr < end and burst.addr + burst.nbytes > start:
                    raise BenchError(f"{kind} at 0x{burst.addr:x} touches the {what} of job "
                                     f"{result.index} rejected with {status_name(result.status)}")
            raise BenchError(f"{kind} of {burst.beats} beats at 0x{burst.addr:x} belongs to no job")
        self.log.info("outputs: %d regions equal to the model, %d left untouched",
                      checked["ok"], checked["untouched"])
        return checked

    def pass_bursts(self, state):
        """Input and output bursts that the jobs of a ring's pass may issue."""
        reads, writes = set(), set()
        for result in state.model.jobs:
            reads.update(result.reads)
            writes.update((address, len(data)) for address, data in result.writes)
        return reads, writes

    def expected_bursts(self):
        reads, writes = set(self.past_reads), set(self.past_writes)
        for state in self.rings.values():
            pass_reads, pass_writes = self.pass_bursts(state)
            reads |= pass_reads
            writes |= pass_writes
        return reads, writes

    def _check_writes(self, r, k, outcome):
        seen = [b for b in self.monitor.writes if b.id < 16 and b.data is not None and
                outcome.desc.out_addr <= b.addr < outcome.desc.out_addr + len(outcome.region)]
        expected = [(a, len(d)) for a, d in outcome.writes]
        got = [(b.addr, b.nbytes) for b in seen]
        if got != expected:
            raise BenchError(f"ring {r} job {k}: output bursts {got}, expected {expected}")
        reads = [(a, n) for a, n in outcome.reads]
        for key in reads:
            if self.input_reads[key] < 1:
                raise BenchError(f"ring {r} job {k}: input burst {key} never read")

    def check_factors(self, r, k, outcome):
        desc = outcome.desc
        if outcome.flags & ((1 << job.FLAG_SATURATED) | (1 << job.FLAG_UNDERFLOW)):
            self.cover.hit("numeric_skipped_flagged")
            return
        if desc.mode == job.MODE_GMD:
            self.check_gmd_factors(r, k, outcome)
            return
        if desc.mode == job.MODE_EVD:
            self.check_evd_factors(r, k, outcome)
            return
        value, left = job.decode_region(outcome.region, desc.mode, desc.order, desc.out_fmt)
        reference = job.words_to_numpy(outcome.words, outcome.scale)
        n = desc.order
        if desc.mode == job.MODE_SQRD:
            reference = reference[:, sqrd.decode_perm(outcome.record.perm, n)]
        bound = ACCURACY_BOUND if desc.out_fmt == job.OUT_B32 else HALF_BOUND
        unitarity = np.max(np.abs(left.conj().T @ left - np.eye(n)))
        norm = np.linalg.norm(reference)
        recon = np.linalg.norm(left @ value - reference) / norm if norm else np.linalg.norm(value)
        if np.any(np.tril(value, -1) != 0) or np.any(np.diag(value).imag != 0) or \
                np.any(np.diag(value).real < 0):
            raise BenchError(f"ring {r} job {k}: R is not upper triangular with a real "
                             f"non-negative diagonal")
        self.cover.high("worst_recon_log2", int(math.floor(math.log2(recon))) if recon else -99)
        self.cover.high("worst_unitarity_log2",
                        int(math.floor(math.log2(unitarity))) if unitarity else -99)
        if recon > bound or unitarity > bound:
            raise BenchError(f"ring {r} job {k} N={desc.order}: reconstruction {recon:.3g}, "
                             f"unitarity {unitarity:.3g}, bound {bound:.3g}")

    def check_gmd_factors(self, r, k, outcome):
        desc = outcome.desc
        errors = gmd_errors(outcome)
        bound = ACCURACY_BOUND if desc.out_fmt == job.OUT_B32 else HALF_BOUND
        if not errors.triangular:
            raise BenchError(f"ring {r} job {k} GMD N={desc.order}: R is not upper triangular "
                             f"with a real non-negative diagonal")
        self.cover.hit("gmd_fallback" if errors.fallback else "gmd_equalized")
        worst = max(errors.recon, errors.left, errors.right)
        if worst > bound:
            raise BenchError(f"ring {r} job {k} GMD N={desc.order}: reconstruction "
                             f"{errors.recon:.3g}, unitarity of Q {errors.left:.3g} and of P "
                             f"{errors.right:.3g}, bound {bound:.3g}")

    def check_evd_factors(self, r, k, outcome):
        desc = outcome.desc
        errors = evd_errors(outcome)
        bound = ACCURACY_BOUND if desc.out_fmt == job.OUT_B32 else HALF_BOUND
        if not errors.tridiagonal:
            raise BenchError(f"ring {r} job {k} EVD N={desc.order}: V is not real, symmetric "
                             f"and tridiagonal")
        capped = bool(outcome.flags & (1 << job.FLAG_ITER_CAP))
        if not errors.diagonal and not capped:
            raise BenchError(f"ring {r} job {k} EVD N={desc.order}: off-diagonal elements left "
                             f"in V without FLAG_ITER_CAP")
        self.cover.hit("evd_capped" if capped else "evd_deflated")
        if max(errors.recon, errors.unitarity) > bound:
            raise BenchError(f"ring {r} job {k} EVD N={desc.order}: reconstruction "
                             f"{errors.recon:.3g}, unitarity of U {errors.unitarity:.3g}, bound "
                             f"{bound:.3g}")

    def pass_counts(self, state):
        """Lowest and highest status counts of a ring's current pass."""
        low, high = collections.Counter(), collections.Counter()
        for k, result in enumerate(state.model.jobs):
            outcome = state.outcomes.get(k)
            if outcome is not None:
                low[outcome.status] += 1
                high[outcome.status] += 1
            elif state.model.error_index is not None and k >= state.model.error_index:
                # Ended without a record, counted by its own status or as aborted
                if k in state.model.abortable:
                    high[result.status] += 1
                    high[job.ST_ABORTED] += 1
                else:
                    low[result.status] += 1
                    high[result.status] += 1
        return low, high

    async def check_counters(self):
        await self.wait_idle()
        low, high = collections.Counter(self.past_low), collections.Counter(self.past_high)
        for state in self.rings.values():
            pass_low, pass_high = self.pass_counts(state)
            low.update(pass_low)
            high.update(pass_high)
        for k in range(1, 13):
            value = await self.read(CNT_STATUS(k))
            if not low[k] <= value <= high[k]:
                raise BenchError(f"CNT_STATUS[{k}] ({status_name(k)}) reads {value}, "
                                 f"expected {low[k]} to {high[k]}")
        expected = low
        value = await self.read(CNT_REC_ERROR)
        if value != self.rec_errors:
            raise BenchError(f"CNT_REC_ERROR reads {value}, expected {self.rec_errors}")
        value = await self.read(CNT_INDEX_ERROR)
        if value != self.index_errors:
            raise BenchError(f"CNT_INDEX_ERROR reads {value}, expected {self.index_errors}")
        self.log.info("counters match: %s", {status_name(k): v for k, v in expected.items() if v})

    async def finish(self, numeric=True, counters=True):
        self.check()
        self.check_outputs(numeric)
        if counters:
            await self.check_counters()
        for r in sorted(self.rings):
            await self.check_error_state(r)
        self.cover.report(self.log)
        self.check()


@dataclass
class GmdErrors:
    recon: float
    left: float
    right: float
    diagonal: np.ndarray
    triangular: bool
    fallback: bool


def gmd_errors(outcome, reference=None):
    """Errors of H = Q R P^H and of the bases of a GMD outcome, from its output region."""
    desc = outcome.desc
    n = desc.order
    value, left, right = job.decode_region(outcome.region, job.MODE_GMD, n, desc.out_fmt)
    if reference is None:
        reference = job.words_to_numpy(outcome.words, outcome.scale)
    eye = np.eye(n)
    norm = np.linalg.norm(reference)
    product = left @ value @ right.conj().T
    recon = np.linalg.norm(product - reference) / norm if norm else np.linalg.norm(product)
    fallback = bool(outcome.flags & (1 << job.FLAG_RANK_FALLBACK))
    diagonal = np.diag(value)
    triangular = not np.any(np.tril(value, -1) != 0) and not np.any(diagonal.imag != 0) and \
        not np.any(diagonal.real < 0)
    if not fallback:
        triangular = triangular and not np.any(value.imag != 0)
    return GmdErrors(recon, np.max(np.abs(left.conj().T @ left - eye)),
                     np.max(np.abs(right.conj().T @ right - eye)), diagonal.real, triangular,
                     fallback)


@dataclass
class EvdErrors:
    recon: float
    unitarity: float
    eigenvalues: np.ndarray
    tridiagonal: bool
    diagonal: bool


def evd_errors(outcome):
    """Errors of C = U V U^H and of U for an EVD outcome, from its output region.

    C is the Hermitian part that the load unit wrote, scaled back. V is taken whole, so
    the undeflated elements of a capped job count.
    """
    n = outcome.desc.order
    value, left = job.decode_region(outcome.region, job.MODE_EVD, n, outcome.desc.out_fmt)
    reference = job.words_to_numpy(outcome.words, outcome.scale)
    product = left @ value @ left.conj().T
    norm = np.linalg.norm(reference)
    recon = np.linalg.norm(product - reference) / norm if norm else np.linalg.norm(product)
    band = np.abs(np.subtract.outer(np.arange(n), np.arange(n)))
    tridiagonal = not np.any(value.imag) and np.array_equal(value, value.T) and \
        not np.any(value[band > 1])
    diagonal = not np.any(value[band == 1])
    return EvdErrors(recon, np.max(np.abs(left.conj().T @ left - np.eye(n))),
                     np.diag(value).real, tridiagonal, diagonal)


def sweep_matrices(rng, n, count):
    return [gaussian(rng, n) for _ in range(count)]

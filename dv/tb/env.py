"""Top-level test environment"""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, First, ReadWrite, RisingEdge, Timer
from cocotb.utils import get_sim_steps
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam
from cocotbext.axi.axi_channels import AxiARBus, AxiAWBus, AxiBBus, AxiRBus, AxiWBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.axil_channels import (AxiLiteARBus, AxiLiteAWBus, AxiLiteBBus,
                                         AxiLiteRBus, AxiLiteWBus)
from cocotbext.axi.constants import AxiBurstType, AxiResp

DATA_WIDTH = 256
ADDR_WIDTH = 40
ID_WIDTH = 5
REG_ADDR_WIDTH = 12
REG_DATA_WIDTH = 32

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3

# Cycles that the channel models add between a handshake and the answer; a
# latency below this gives this.
PIPELINE_CYCLES = 2

# Answers queued ahead on the R and B channels. The models queue them after
# the channel has taken its beat at the edge, so one keeps the channel busy on
# every cycle and leaves the choice of the next answer to the last cycle.
QUEUED_ANSWERS = 1

# Largest further delay of a burst when answers may pass each other
DEFAULT_SPREAD = 32

RESPONSES = {"OKAY": OKAY, "EXOKAY": EXOKAY, "SLVERR": SLVERR, "DECERR": DECERR}

# Measure the bench's share of the wall time on request
if os.environ.get("UM_BENCH_TIMING", "0") not in ("", "0"):
    from tb import timing
    timing.install()


class WatchdogTimeout(AssertionError):
    pass


def _channel(bus_class, entity, prefix, forward, backward):
    # Give each signal the port suffix of its direction
    def rename(names):
        return {name: name + (backward if name.endswith("ready") else forward) for name in names}

    named = type(bus_class.__name__, (bus_class,), {
        "_signals": rename(bus_class._signals),
        "_optional_signals": rename(bus_class._optional_signals),
    })
    return named(entity, prefix)


def manager_bus(dut, prefix="m_axi"):
    return AxiBus.from_channels(
        _channel(AxiAWBus, dut, prefix, "_o", "_i"),
        _channel(AxiWBus, dut, prefix, "_o", "_i"),
        _channel(AxiBBus, dut, prefix, "_i", "_o"),
        _channel(AxiARBus, dut, prefix, "_o", "_i"),
        _channel(AxiRBus, dut, prefix, "_i", "_o"))


def register_bus(dut, prefix="s_axil"):
    return AxiLiteBus.from_channels(
        _channel(AxiLiteAWBus, dut, prefix, "_i", "_o"),
        _channel(AxiLiteWBus, dut, prefix, "_i", "_o"),
        _channel(AxiLiteBBus, dut, prefix, "_o", "_i"),
        _channel(AxiLiteARBus, dut, prefix, "_i", "_o"),
        _channel(AxiLiteRBus, dut, prefix, "_o", "_i"))


class Fault:
    """An error response for bursts that touch [start, end)."""

    def __init__(self, start, end, kind, resp, sticky):
        if kind not in ("read", "write"):
            raise ValueError(f"fault kind {kind!r} is not read or write")
        if isinstance(resp, str):
            resp = RESPONSES[resp.upper()]
        if resp not in (SLVERR, DECERR):
            raise ValueError("a fault answers SLVERR or DECERR")
        self.start = start
        self.end = end
        self.kind = kind
        self.resp = resp
        self.sticky = sticky
        self.armed = True
        self.hits = 0

    def touches(self, kind, address, length):
        return (self.armed and kind == self.kind
                and address < self.end and address + length > self.start)

    def __repr__(self):
        mode = "sticky" if self.sticky else "one-shot"
        return (f"Fault({self.kind} 0x{self.start:x}-0x{self.end:x} resp {self.resp} "
                f"{mode}, {self.hits} hits)")


class FaultList:
    def __init__(self):
        self.faults = []

    def add(self, fault):
        self.faults.append(fault)
        return fault

    def clear(self):
        self.faults.clear()

    def match(self, kind, address, length):
        for fault in self.faults:
            if fault.touches(kind, address, length):
                return fault
        return None

    def spend(self, fault):
        fault.hits += 1
        if not fault.sticky:
            fault.armed = False


def _beat_addresses(address, length, size, burst, lanes):
    # Yield the aligned word address and byte address of each beat
    count = length + 1
    nbytes = 2 ** size
    aligned = (address // nbytes) * nbytes
    total = nbytes * count
    low = (address // total) * total
    current = aligned
    for _ in range(count):
        yield (current // lanes) * lanes, current
        if burst != AxiBurstType.FIXED:
            current += nbytes
            if burst == AxiBurstType.WRAP and current == low + total:
                current = low


class _ReadBurst:
    """A read burst between its AR handshake and its last R beat."""

    def __init__(self, ar, due):
        self.ar = ar
        self.id = int(ar.arid)
        self.due = due
        self.beats = None
        self.fault = None
        self.nbytes = 0
        self.index = 0

    @property
    def done(self):
        return self.beats is not None and self.index == len(self.beats)


class _LatencySide:
    """Delays, answer order and faults that the read and write sides share.

    A side keeps its answers in _pending, each with its due time, and sends
    them on its answer channel from a task that runs while out of reset.
    """

    def __init__(self, bus, clock, reset, reset_active_level, mem, period, faults, rng):
        self.latency = 0
        self.spread = 0
        self.in_order = False
        self.overtakes = 0
        self._rng = rng
        self._period = period
        self._faults = faults
        self._pending = []
        self._wake = Event()
        self._emit_task = None
        super().__init__(bus, clock, reset, reset_active_level, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._emit_task is not None:
                self._emit_task.cancel()
                self._emit_task = None
            self._drop_pending()
        elif self._emit_task is None:
            self._emit_task = cocotb.start_soon(self._emit())

    def _drop_pending(self):
        self._pending.clear()

    def _due(self):
        # Due time of an answer taken now
        return _now() + (self.latency - PIPELINE_CYCLES + _extra(self)) * self._period

    async def _emit(self):
        channel = self._answers()
        while True:
            if not self._pending:
                self._wake.clear()
                await self._wake.wait()
            await ReadWrite()
            while channel.count() < QUEUED_ANSWERS:
                entry = _choose(self, self._pending)
                if entry is None:
                    break
                self._send(entry)
            await _next_turn(self, channel)

    def _burst_fault(self, prefix, kind, address, length, size, burst_type):
        """Check the size and 4 KiB boundary of a burst and take the fault it meets, if any."""
        nbytes = 2 ** size
        assert nbytes <= self.byte_lanes, f"{prefix}size {size} wider than the bus"
        if burst_type == AxiBurstType.INCR:
            start = (address // nbytes) * nbytes
            assert start // 4096 == (start + nbytes * (length + 1) - 1) // 4096, \
                f"{kind} burst at 0x{address:x} crosses a 4 KiB boundary"
        fault = self._faults.match(kind, address, nbytes * (length + 1))
        if fault is not None:
            self._faults.spend(fault)
        return fault


class _LatencyRead(_LatencySide, AxiRamRead):
    """Read side with a delay from AR to the first R beat.

    Bursts are accepted while earlier ones wait. Out of order, the oldest burst
    of every ID that is due competes for each R beat, so bursts of different
    IDs interleave and each ID keeps its own order.
    """

    def __init__(self, bus, clock, reset, reset_active_level, mem, period, faults, rng):
        self.interleaves = 0
        self._last = None
        super().__init__(bus, clock, reset, reset_active_level, mem, period, faults, rng)

    def _drop_pending(self):
        self._pending.clear()
        self._last = None

    def _answers(self):
        return self.r_channel

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            due = self._due()
            self._pending.append(_ReadBurst(ar, due))
            self._wake.set()

    def _send(self, burst):
        # Count bursts that pass an older one and beats that cut into a burst
        if burst.index == 0 and burst is not self._pending[0]:
            self.overtakes += 1
        if self._last is not None and self._last is not burst and not self._last.done:
            self.interleaves += 1
        self._last = burst
        self.r_channel.send_nowait(self._next_beat(burst))
        if burst.done:
            self._pending.remove(burst)

    def _open(self, burst):
        ar = burst.ar
        address = int(ar.araddr)
        length = int(ar.arlen)
        size = int(ar.arsize)
        kind = AxiBurstType(int(ar.arburst))
        nbytes = 2 ** size
        burst.fault = self._burst_fault("ar", "read", address, length, size, kind)
        burst.beats = list(_beat_addresses(address, length, size, kind, self.byte_lanes))
        burst.nbytes = nbytes

    def _next_beat(self, burst):
        if burst.beats is None:
            self._open(burst)

        # Answer a beat inside the fault with the error and all-ones data
        word, byte = burst.beats[burst.index]
        fault = burst.fault
        beat = self.r_channel._transaction_obj()
        beat.rid = burst.id
        beat.rlast = burst.index == len(burst.beats) - 1
        if fault is not None and byte < fault.end and byte + burst.nbytes > fault.start:
            beat.rresp = fault.resp
            beat.rdata = (1 << self.width) - 1
        else:
            beat.rresp = AxiResp.OKAY
            beat.rdata = int.from_bytes(self.read(word % self.size, self.byte_lanes), "little")
        burst.index += 1
        return beat


class _WriteAnswer:
    def __init__(self, b, due):
        self.b = b
        self.id = int(b.bid)
        self.due = due


class _LatencyWrite(_LatencySide, AxiRamWrite):
    """Write side with a delay from the last W beat to B.

    W bursts are taken in AW order, as AXI4 has no write interleaving. Out of
    order, the oldest due B of every ID competes for the B channel.
    """

    def _answers(self):
        return self.b_channel

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            awid = int(aw.awid)
            address = int(aw.awaddr)
            length = int(aw.awlen)
            size = int(aw.awsize)
            burst = AxiBurstType(int(aw.awburst))
            nbytes = 2 ** size
            fault = self._burst_fault("aw", "write", address, length, size, burst)

            # Take the data beats and write the bytes that are enabled
            beats = list(_beat_addresses(address, length, size, burst, self.byte_lanes))
            for index, (word, byte) in enumerate(beats):
                w = await self.w_channel.recv()
                last = int(w.wlast)
                assert last == (index == length), \
                    f"wlast {last} on beat {index} of a burst of {length + 1}"
                if fault is not None and byte < fault.end and byte + nbytes > fault.start:
                    continue
                data = int(w.wdata).to_bytes(self.byte_lanes, "little")
                strobe = int(w.wstrb)
                if strobe == self.strb_mask:
                    self.write(word % self.size, data)
                    continue
                for lane in range(self.byte_lanes):
                    if strobe >> lane & 1:
                        self.write((word + lane) % self.size, data[lane:lane + 1])

            b = self.b_channel._transaction_obj()
            b.bid = awid
            b.bresp = fault.resp if fault is not None else AxiResp.OKAY
            due = self._due()
            self._pending.append(_WriteAnswer(b, due))
            self._wake.set()

    def _send(self, answer):
        if answer is not self._pending[0]:
            self.overtakes += 1
        self.b_channel.send_nowait(answer.b)
        self._pending.remove(answer)


def _extra(side):
    # Draw the further delay of one burst when answers may pass each other
    if side.in_order or side.spread <= 0:
        return 0
    return side._rng.randint(0, side.spread)


async def _next_turn(side, channel):
    """Wait for the next rising edge at which an answer may be sent.

    With the channel free and no answer due before the edge at or after the
    earliest due time, the edges between are slept through. A new burst ends
    the sleep at the edge that brought it, as the wake event does when nothing
    waits.
    """
    period = side._period
    if side._pending and channel.count() < QUEUED_ANSWERS:
        ahead = min(entry.due for entry in side._pending) - _now()
        edges = -(-ahead // period)
        if edges >= 2:
            side._wake.clear()
            timer = Timer(edges * period - period // 2, unit="step")
            if await First(timer, side._wake.wait()) is not timer:
                return
    await RisingEdge(side.clock)


def _now():
    # Compare simulation times, because a cycle count kept by another task may
    # or may not have counted the current edge yet
    return get_sim_time("step")


def _choose(side, pending):
    """The next answer to send: the oldest one in order, else a random due ID head."""
    now = _now()
    if not pending:
        return None
    if side.in_order:
        return pending[0] if pending[0].due <= now else None
    heads = {}
    for entry in pending:
        heads.setdefault(entry.id, entry)
    due = [entry for entry in heads.values() if entry.due <= now]
    if len(due) > 1:
        return side._rng.choice(due)
    return due[0] if due else None


class MemoryModel(AxiRam):
    """AxiRam with latency, answers out of order across IDs and injected errors."""

    def __init__(self, bus, clock, reset, period, size=2 ** ADDR_WIDTH, seed=1):
        self.faults = FaultList()
        self.write_if = None
        self.read_if = None
        super(AxiRam, self).__init__(size)
        rng = random.Random(seed)
        self.write_if = _LatencyWrite(bus.write, clock, reset, False, self.mem, period,
                                      self.faults, random.Random(rng.random()))
        self.read_if = _LatencyRead(bus.read, clock, reset, False, self.mem, period, self.faults,
                                    random.Random(rng.random()))

    @property
    def read_latency(self):
        return self.read_if.latency

    @read_latency.setter
    def read_latency(self, cycles):
        self.read_if.latency = cycles

    @property
    def write_latency(self):
        return self.write_if.latency

    @write_latency.setter
    def write_latency(self, cycles):
        self.write_if.latency = cycles

    @property
    def in_order(self):
        return self.read_if.in_order

    @in_order.setter
    def in_order(self, value):
        self.read_if.in_order = self.write_if.in_order = bool(value)

    @property
    def spread(self):
        return self.read_if.spread

    @spread.setter
    def spread(self, cycles):
        self.read_if.spread = self.write_if.spread = int(cycles)

    def order_report(self):
        """Answers that passed older ones, and R beats that cut into another burst."""
        return (f"{self.read_if.overtakes} read bursts and {self.write_if.overtakes} write "
                f"responses passed older ones, {self.read_if.interleaves} R beats interleaved")

    @property
    def reads_waiting(self):
        return len(self.read_if._pending)

    @property
    def writes_waiting(self):
        return len(self.write_if._pending)

    def channels(self):
        return [self.write_if.aw_channel, self.write_if.w_channel, self.write_if.b_channel,
                self.read_if.ar_channel, self.read_if.r_channel]


def _pauses(rng, probability):
    while True:
        yield rng.random() < probability


class MdpEnv:
    """Clock, reset, memory, register port and watchdog around um_mdp."""

    def __init__(self, dut, period_ns=2, read_latency=0, write_latency=0,
                 watchdog_cycles=None, seed=1, verbose=False, in_order=False,
                 spread=DEFAULT_SPREAD):
        self.dut = dut
        self.log = dut._log
        self.period_ns = period_ns
        self.seed = seed
        self.cycle = 0
        self.watchdog_limit = None
        self._started = False
        self._period = get_sim_steps(period_ns, "ns")
        self._first_edge = None

        # Keep the bus models to warnings unless asked
        level = logging.INFO if verbose else logging.WARNING
        for prefix in ("m_axi", "s_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{prefix}").setLevel(level)

        dut.rst_ni.value = 0
        # Draw the order of memory answers from the test's own seed
        test_seed = getattr(cocotb, "RANDOM_SEED", 0)
        self.memory = MemoryModel(manager_bus(dut), dut.clk_i, dut.rst_ni,
                                  get_sim_steps(period_ns, "ns"), seed=f"memory {test_seed} {seed}")
        self.memory.read_latency = read_latency
        self.memory.write_latency = write_latency
        self.memory.in_order = in_order
        self.memory.spread = spread
        self.regs = AxiLiteMaster(register_bus(dut), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        if watchdog_cycles is not None:
            self.set_watchdog(watchdog_cycles)

    # Clock and cycle count
    async def start(self, reset_cycles=8):
        if not self._started:
            self._started = True

            # Give the asynchronous reset a falling edge before the first clock edge,
            # because a compiled run may draw 0 as the start value of rst_ni, and then
            # the registers would keep their drawn values until the first rising edge
            self.dut.rst_ni.value = 1
            await Timer(1, unit="ps")
            self.dut.rst_ni.value = 0
            cocotb.start_soon(Clock(self.dut.clk_i, self.period_ns, unit="ns").start(start_high=False))
            cocotb.start_soon(self._count())
        if reset_cycles:
            await self.reset(reset_cycles)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            if self._first_edge is None:
                self._first_edge = get_sim_time("step")
            self.cycle += 1
            if self.watchdog_limit is not None and self.cycle >= self.watchdog_limit:
                raise WatchdogTimeout(f"watchdog: no end after cycle {self.watchdog_limit}")

    async def clocks(self, count=1):
        # Sleep to the middle of the cycle before the last edge, then wake on that edge
        if count >= 2 and self._first_edge is not None:
            now = get_sim_time("step")
            passed = (now - self._first_edge) // self._period
            upcoming = self._first_edge + passed * self._period
            if upcoming < now or (upcoming == now and self.dut.clk_i.value == 1):
                upcoming += self._period
            last = upcoming + (count - 1) * self._period
            await Timer(last - self._period // 2 - now, unit="step")
            await RisingEdge(self.dut.clk_i)
            return
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def wait_until(self, condition, cycles=None, what="condition"):
        limit = None if cycles is None else self.cycle + cycles
        while not condition():
            if limit is not None and self.cycle >= limit:
                raise WatchdogTimeout(f"{what} not met within {cycles} cycles")
            await RisingEdge(self.dut.clk_i)

    # Watchdog
    def set_watchdog(self, cycles):
        """Fail the test once `cycles` more cycles have passed; None stops it."""
        self.watchdog_limit = None if cycles is None else self.cycle + cycles

    # Reset
    async def reset(self, cycles=8):
        """Assert rst_ni between edges, hold it, and release it after a rising edge.

        Both AXI models watch rst_ni, so they drop their bursts in flight with it.
        """
        await RisingEdge(self.dut.clk_i)
        await Timer(self.period_ns / 4, unit="ns")
        self.dut.rst_ni.value = 0
        self._hold_models(True)
        await self.clocks(cycles)
        self.dut.rst_ni.value = 1
        self._hold_models(False)

    def _hold_models(self, state):
        # Reset the models directly too, because a random start value of
        # rst_ni may already be 0 and then no edge reaches them
        for model in (self.memory.write_if, self.memory.read_if,
                      self.regs.write_if, self.regs.read_if):
            model.assert_reset(state)

    async def reset_at(self, cycle_offset_ns):
        """Assert rst_ni at an arbitrary point of the current cycle, for mid-traffic tests."""
        await Timer(cycle_offset_ns, unit="ns")
        self.dut.rst_ni.value = 0
        self._hold_models(True)

    async def release_reset(self):
        await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self._hold_models(False)

    # Backpressure
    def set_backpressure(self, probability, seed=None, memory=True, registers=True):
        """Pause every channel with the given probability each cycle; 0 stops it."""
        rng = random.Random(self.seed if seed is None else seed)
        channels = []
        if memory:
            channels += self.memory.channels()
        if registers:
            channels += [self.regs.write_if.aw_channel, self.regs.write_if.w_channel,
                         self.regs.write_if.b_channel, self.regs.read_if.ar_channel,
                         self.regs.read_if.r_channel]
        for channel in channels:
            if probability:
                channel.set_pause_generator(_pauses(random.Random(rng.random()), probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    # Fault injection
    def add_fault(self, start, end, kind="read", resp="SLVERR", sticky=False):
        """Answer bursts of `kind` that touch [start, end) with an error response."""
        return self.memory.faults.add(Fault(start, end, kind, resp, sticky))

    def clear_faults(self):
        self.memory.faults.clear()

    # Register access
    async def write_reg(self, address, value, expect_resp=OKAY):
        response = await self.regs.write(address, int(value).to_bytes(4, "little"))
        if response is None:
            raise AssertionError(f"register write 0x{address:03x} flushed by reset")
        assert int(response.resp) == expect_resp, \
            f"register write 0x{address:03x}: resp {int(response.resp)}, expected {expect_resp}"

    async def read_reg(self, address, expect_resp=OKAY):
        response = await self.regs.read(address, 4)
        if response is None:
            raise AssertionError(f"register read 0x{address:03x} flushed by reset")
        assert int(response.resp) == expect_resp, \
            f"register read 0x{address:03x}: resp {int(response.resp)}, expected {expect_resp}"
        return int.from_bytes(response.data, "little")

    # Interrupts
    def irq(self, ring):
        return int(self.dut.irq_o.value) >> ring & 1

    async def wait_irq(self, ring, cycles=None):
        await self.wait_until(lambda: self.irq(ring), cycles, f"irq_o[{ring}]")

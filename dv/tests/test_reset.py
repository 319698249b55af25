"""Reset tests"""

import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from mdp import (COAL_TIMER, CQ_PROD, GSTATUS, ID, INT_CPL, INT_ENABLE, NUM_RINGS, SCALE,
                 SQ_CONS, STATUS, Bench, BenchError, gaussian, ring_reg)

# rst_ni low with the clock stopped at power-up
POWER_UP_RESET_NS = 3.0
# Reset pulse inside one low phase of the running clock, in parts of a period
PULSE_START = 0.1
PULSE_LENGTH = 0.3

QUIET = ("s_axil_awready_o", "s_axil_wready_o", "s_axil_arready_o", "s_axil_bvalid_o",
         "s_axil_rvalid_o", "m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_arvalid_o", "irq_o")
CONTROL = QUIET + ("m_axi_bready_o", "m_axi_rready_o", "m_axi_wlast_o")


async def watch_reset(bench, log, skip=0):
    """Check the quiet outputs on every edge while rst_ni is low, after the first skip edges."""
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk_i)
        if not dut.rst_ni.value.is_resolvable or int(dut.rst_ni.value):
            continue
        if skip:
            skip -= 1
            continue
        for name in QUIET:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value):
                bench.fail(f"{name} is {value} in reset, cycle {bench.cycle}")
        log.append(bench.cycle)


async def first_accesses(bench):
    """Sample the register port after reset and check that the first valid is taken at once."""
    dut = bench.dut
    pending = {"ar": None, "aw": None, "w": None}
    release = None
    for _ in range(400):
        await RisingEdge(dut.clk_i)
        if int(dut.rst_ni.value) == 0:
            continue
        if release is None:
            release = bench.cycle
        for channel in pending:
            if pending[channel] is None and int(getattr(dut, f"s_axil_{channel}valid_i").value):
                ready = int(getattr(dut, f"s_axil_{channel}ready_o").value)
                pending[channel] = (bench.cycle - release, ready)
        if all(pending.values()):
            break
    for channel, seen in pending.items():
        if seen is None:
            raise BenchError(f"no {channel.upper()} valid after reset")
        offset, ready = seen
        bench.log.info("%s valid first sampled %d cycles after release, ready %d",
                       channel.upper(), offset, ready)
        if not ready:
            raise BenchError(f"{channel.upper()} valid in cycle {offset} after reset not accepted")
        if offset > 1:
            raise BenchError(f"the bench drove {channel.upper()} only {offset} cycles after reset")


async def access_after_reset(bench):
    """Queue a read and a write during reset so that they start in the first cycle after it."""
    checker = cocotb.start_soon(first_accesses(bench))
    read = cocotb.start_soon(bench.env.regs.read(ID, 4))
    write = cocotb.start_soon(bench.env.regs.write(ring_reg(2, COAL_TIMER),
                                                   (0x1234).to_bytes(4, "little")))
    return checker, read, write


async def check_accesses(bench, checker, read, write):
    await checker
    response = await read
    if int(response.resp) or int.from_bytes(response.data, "little") != 0x554D0100:
        raise BenchError(f"first read after reset: resp {int(response.resp)} "
                         f"data {response.data.hex()}")
    response = await write
    if int(response.resp):
        raise BenchError(f"first write after reset: resp {int(response.resp)}")
    value = await bench.read(ring_reg(2, COAL_TIMER))
    if value != 0x1234:
        raise BenchError(f"first write after reset left COAL_TIMER at 0x{value:x}")


async def check_after_reset(bench):
    if await bench.read(GSTATUS) != 1:
        raise BenchError("GSTATUS not idle after reset")
    for r in range(NUM_RINGS):
        for offset in (SQ_CONS, CQ_PROD, STATUS):
            value = await bench.rread(r, offset)
            if value:
                raise BenchError(f"ring {r} register 0x{offset:02x} reads {value} after reset")
    await bench.clocks(300)
    if bench.monitor.reads or bench.monitor.writes:
        raise BenchError("memory traffic after reset with every ring disabled")


@cocotb.test()
async def test_initial_reset(dut):
    bench = Bench(dut, watchdog=100_000)
    resets = []

    # Skip the first edge, because a random start may leave rst_ni low from time 0 with no
    # falling edge, and the flops then take their reset only at that first clock edge
    cocotb.start_soon(watch_reset(bench, resets, skip=1))
    start = cocotb.start_soon(bench.start())
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    accesses = await access_after_reset(bench)
    await start
    await check_accesses(bench, *accesses)
    bench.log.info("outputs quiet for %d cycles of the first reset", len(resets))

    # Require known control outputs once out of reset
    for _ in range(20):
        await RisingEdge(dut.clk_i)
        for name in CONTROL:
            if not getattr(dut, name).value.is_resolvable:
                raise BenchError(f"{name} unknown after reset")
    await check_after_reset(bench)
    bench.check()


def add_traffic(bench, seed, count):
    rng = np.random.default_rng(seed)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=6, cq_log2=5, weight=r + 1)
        for _ in range(count):
            bench.add_job(r, gaussian(rng, int(rng.integers(2, 9))))


async def traffic_in_flight(bench, seed, resets):
    """Start traffic on every ring and wait until a write burst is half sent and reads wait."""
    cocotb.start_soon(watch_reset(bench, resets))
    add_traffic(bench, seed, 24)
    await bench.start_rings()
    for r in range(NUM_RINGS):
        await bench.push(r)
    monitor = bench.monitor
    await bench.wait_until(lambda: monitor.w_beats and monitor.reads_out > 0, 100_000,
                           "write burst in progress with reads outstanding")
    return monitor


async def traffic_after_reset(bench, seed):
    """Run traffic again from a clean ring state."""
    add_traffic(bench, seed, 10 * SCALE)
    for r in range(NUM_RINGS):
        await bench.setup_ring(r)
    await bench.drain(cycles=2_000_000)
    await bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = Bench(dut, read_latency=50, write_latency=50, watchdog=3_000_000)
    resets = []

    # Reset once a write burst is half sent and reads are waiting
    monitor = await traffic_in_flight(bench, 81, resets)
    bench.log.info("reset in cycle %d with %d reads and %d writes outstanding", bench.cycle,
                   monitor.reads_out, monitor.writes_out)
    await bench.env.reset_at(0.7)
    bench.after_reset()
    await bench.clocks(5)
    accesses = await access_after_reset(bench)
    await bench.env.release_reset()
    await check_accesses(bench, *accesses)
    await check_after_reset(bench)
    if not resets:
        raise BenchError("no cycle seen in reset")
    await traffic_after_reset(bench, 82)


@cocotb.test()
async def test_one_cycle_reset(dut):
    bench = Bench(dut, read_latency=50, write_latency=50, watchdog=3_000_000)
    resets = []

    # Pulse rst_ni low over exactly one rising edge while bursts are in flight
    monitor = await traffic_in_flight(bench, 83, resets)
    bench.log.info("one-cycle reset in cycle %d with %d reads and %d writes outstanding",
                   bench.cycle, monitor.reads_out, monitor.writes_out)
    before = len(resets)
    await bench.env.reset_at(0.1)
    bench.after_reset()
    accesses = await access_after_reset(bench)
    await bench.env.release_reset()
    await check_accesses(bench, *accesses)
    if len(resets) - before != 1:
        raise BenchError(f"{len(resets) - before} rising edges seen in reset, expected one")
    await check_after_reset(bench)
    await traffic_after_reset(bench, 84)


# Resets without a clock edge

def assert_reset_now(bench):
    """Drive rst_ni low at once, and clear the bench, which samples rst_ni only at edges."""
    bench.dut.rst_ni.value = 0
    bench.env._hold_models(True)
    bench.monitor._clear()
    bench.after_reset()


def release_reset_now(bench):
    bench.dut.rst_ni.value = 1
    bench.env._hold_models(False)


async def power_up(bench):
    """Reset with the clock stopped low, released in the low phase, then start the clock.

    The design's registers keep their random two-state start values until rst_ni falls."""
    dut = bench.dut
    env = bench.env

    # Hold the clock low and rst_ni high, replacing the low that the environment drives
    dut.clk_i.value = 0
    dut.rst_ni.value = 1
    await Timer(env.period_ns, unit="ns")

    # Assert and release rst_ni with no clock edge, queueing accesses for the first cycle
    assert_reset_now(bench)
    accesses = await access_after_reset(bench)
    await Timer(POWER_UP_RESET_NS, unit="ns")
    release_reset_now(bench)
    bench.log.info("rst_ni low for %.1f ns at power-up with the clock stopped low",
                   POWER_UP_RESET_NS)

    # Start the clock low, so that its first rising edge comes half a period later
    env._started = True
    bench._monitor_task = cocotb.start_soon(bench.monitor.run())
    clock = Clock(dut.clk_i, env.period_ns, unit="ns")
    clock.start(start_high=False)
    cocotb.start_soon(env._count())
    return accesses, clock


async def reset_clock_stopped(bench, clock):
    """Stop the clock low, reset with no edge, and restart it on the same grid of edges."""
    dut = bench.dut
    period = bench.env.period_ns
    await FallingEdge(dut.clk_i)
    clock.stop()
    await Timer(period / 4, unit="ns")
    assert_reset_now(bench)
    accesses = await access_after_reset(bench)
    await Timer(POWER_UP_RESET_NS, unit="ns")
    release_reset_now(bench)

    # Restart a whole number of periods after the stop, so that bench.clocks keeps its grid
    stopped = period / 4 + POWER_UP_RESET_NS
    await Timer((math.floor(stopped / period) + 1) * period - stopped, unit="ns")
    clock = Clock(dut.clk_i, period, unit="ns")
    clock.start(start_high=False)
    return accesses, clock


async def traffic_after_power_up(bench, seed, count):
    add_traffic(bench, seed, count)
    for r in range(NUM_RINGS):
        await bench.setup_ring(r)
    await bench.drain(cycles=1_000_000)
    await bench.finish()


# The simulator of the compiled build tests disable iff only at clock edges,
# where the standard ends an attempt as soon as the condition holds. An
# attempt begun before a reset without an edge is kept there unless the
# disable condition still holds at the first edge after the reset, so
# test_reset_without_edge_mid_traffic passes on that build only if it does.
# The event-driven simulator ends such attempts at the reset itself.

@cocotb.test()
async def test_power_up_stopped_clock(dut):
    bench = Bench(dut, read_latency=50, write_latency=50, watchdog=1_500_000)
    accesses, _ = await power_up(bench)
    bench.log.info("clock started; a read and a write wait for the first cycle")
    await check_accesses(bench, *accesses)
    await check_after_reset(bench)
    await traffic_after_power_up(bench, 85, 3)
    bench.cover.hit("reset_without_clock_edge")


@cocotb.test()
async def test_reset_clock_stopped_irq(dut):
    bench = Bench(dut, read_latency=50, write_latency=50, watchdog=1_500_000)
    accesses, clock = await power_up(bench)
    await check_accesses(bench, *accesses)

    # Leave CPL pending and enabled on two rings, so that irq_o is high before the reset
    add_traffic(bench, 88, 2)
    for r in range(NUM_RINGS):
        await bench.setup_ring(r)
        if r < 2:
            await bench.rwrite(r, INT_ENABLE, INT_CPL)
    await bench.drain(cycles=500_000)
    for r in (0, 1):
        if not bench.env.irq(r):
            raise BenchError(f"irq_o[{r}] low after its jobs with CPL enabled")
    bench.log.info("irq_o of rings 0 and 1 high in cycle %d; stopping the clock for the reset",
                   bench.cycle)

    accesses, clock = await reset_clock_stopped(bench, clock)
    await check_accesses(bench, *accesses)
    for r in range(NUM_RINGS):
        if bench.env.irq(r):
            raise BenchError(f"irq_o[{r}] high after the reset")
    await check_after_reset(bench)
    bench.cover.hit("reset_without_clock_edge")
    await traffic_after_power_up(bench, 89, 3)


@cocotb.test()
async def test_reset_without_edge_mid_traffic(dut):
    bench = Bench(dut, read_latency=50, write_latency=50, watchdog=3_000_000)
    resets = []
    monitor = await traffic_in_flight(bench, 86, resets)
    bench.log.info("reset without a clock edge in cycle %d with %d reads and %d writes "
                   "outstanding", bench.cycle, monitor.reads_out, monitor.writes_out)

    # Pulse rst_ni inside one low phase of the clock
    await FallingEdge(dut.clk_i)
    period = bench.env.period_ns
    await Timer(PULSE_START * period, unit="ns")
    before = len(resets)
    assert_reset_now(bench)
    accesses = await access_after_reset(bench)
    await Timer(PULSE_LENGTH * period, unit="ns")
    if int(dut.clk_i.value):
        raise BenchError("the clock rose while rst_ni was low")
    release_reset_now(bench)
    await check_accesses(bench, *accesses)
    if len(resets) != before:
        raise BenchError(f"{len(resets) - before} rising edges seen in reset, expected none")
    await check_after_reset(bench)
    bench.cover.hit("reset_without_clock_edge")
    await traffic_after_reset(bench, 87)

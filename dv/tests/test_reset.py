"""Reset tests"""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from mdp import (COAL_TIMER, CQ_PROD, GSTATUS, ID, NUM_RINGS, SCALE, SQ_CONS, STATUS, Bench,
                 BenchError, gaussian, ring_reg)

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

"""Clears that meet their own events"""

import cocotb

from mdp import (Bench, BenchError, CNT_CLEAR, CNT_STATUS, INT_CPL, INT_STATUS, gaussian, job,
                 ring_reg)

RING = 0
LATEST = 2_000


def commit_cycle(bench):
    """Commit cycle of the last register write, the cycle after its later handshake."""
    return max(bench.monitor.axil["aw"][-1], bench.monitor.axil["w"][-1]) + 1


async def open_bench(dut):
    bench = Bench(dut, read_latency=20, write_latency=20, watchdog=400_000)

    # Answer every burst at its latency, so that a job takes the same cycles each time
    bench.mem.in_order = True
    bench.mem.spread = 0
    await bench.start()
    await bench.setup_ring(RING)
    return bench


async def trial(bench, delay, clear, outcome):
    """Run one rejected job with a clear committed about delay cycles after its doorbell."""
    await clear()
    if await outcome():
        raise BenchError("the clear left its bit or counter set on an idle block")

    # Queue a job of order 9, which validation rejects before any data access
    bench.add_job(RING, gaussian(bench.rng, 2), order=9)
    await bench.push(RING)
    doorbell = commit_cycle(bench)
    await bench.clocks(delay)
    await clear()
    offset = commit_cycle(bench) - doorbell

    await bench.drain([RING])
    await bench.wait_idle()
    value = await outcome()
    bench.log.info("clear %d cycles after the doorbell: %d", offset, value)
    if value not in (0, 1):
        raise BenchError(f"read {value} after one event and one clear, expected 0 or 1")
    return offset, value


async def find_meeting(bench, what, clear, outcome):
    """Move the clear over the event by bisection and check each side.

    The event cycle is not visible at the ports, so the clear is moved until it lands one
    cycle apart on either side of it. A clear up to and including the event cycle leaves
    1, because the event wins, and a later one leaves 0.
    """
    results = {}
    low, high = 0, LATEST
    for delay in (low, high):
        offset, value = await trial(bench, delay, clear, outcome)
        results[delay] = (offset, value)
    if results[low][1] != 1 or results[high][1] != 0:
        raise BenchError(f"{what}: clears {results[low][0]} and {results[high][0]} cycles after "
                         f"the doorbell read {results[low][1]} and {results[high][1]}, "
                         f"expected 1 and 0")

    # Bisect on the delay, keeping 1 below and 0 above
    while high - low > 1:
        middle = (low + high) // 2
        results[middle] = await trial(bench, middle, clear, outcome)
        if results[middle][1]:
            low = middle
        else:
            high = middle

    # Check that the outcome falls once as the clear moves later
    values = [value for _, value in sorted(results.values())]
    if values != sorted(values, reverse=True):
        raise BenchError(f"{what}: outcome not monotonic in the clear cycle: "
                         f"{sorted(results.values())}")
    last_set, first_clear = results[low][0], results[high][0]
    if first_clear != last_set + 1:
        raise BenchError(f"{what}: clears {last_set} and {first_clear} cycles after the doorbell "
                         f"leave a gap, so no clear met the event")
    bench.log.info("%s: event %d cycles after the doorbell, kept by a clear in that cycle",
                   what, last_set)
    return last_set


@cocotb.test()
async def test_clear_meets_count(dut):
    bench = await open_bench(dut)
    status = job.ST_BAD_ORDER

    async def clear():
        await bench.write(CNT_CLEAR, 1 << status)

    async def outcome():
        return await bench.read(CNT_STATUS(status))

    await find_meeting(bench, "CNT_CLEAR", clear, outcome)
    await bench.finish(counters=False)


@cocotb.test()
async def test_clear_meets_cause(dut):
    bench = await open_bench(dut)

    async def clear():
        await bench.write(ring_reg(RING, INT_STATUS), INT_CPL)

    async def outcome():
        return await bench.read(ring_reg(RING, INT_STATUS)) & INT_CPL

    await find_meeting(bench, "INT_STATUS.CPL", clear, outcome)
    await bench.finish(counters=False)

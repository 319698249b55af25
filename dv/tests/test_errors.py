"""AXI error response tests"""

import cocotb
import numpy as np

from mdp import (CNT_REC_ERROR, CQ_CONS, CQ_PROD, ERR_INDEX, INT_ENABLE, INT_ERR, INT_STATUS,
                 NUM_RINGS,
                 SQ_CONS, SQ_PROD, STATUS, STATUS_BUSY, STATUS_ENABLED, STATUS_ERROR,
                 STATUS_REFUSED, SCALE, Bench, BenchError, gaussian, job)


def plan_read_error(bench):
    rng = np.random.default_rng(51)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=6, cq_log2=6)
        for _ in range(32):
            bench.add_job(r, gaussian(rng, 4))

    # Fail the input reads of three jobs in the middle of the batch
    targets = []
    for r, k, resp in ((1, 24, "SLVERR"), (2, 30, "DECERR"), (3, 5, "SLVERR")):
        desc = bench.rings[r].specs[k].desc
        bench.read_fault(desc.in_addr, desc.in_addr + 32, resp)
        targets.append((r, k))
    return targets


def in_flight_at(bench, cycle):
    """Jobs loaded into a context and not yet storing at a cycle, as the ports show."""
    loads = {}
    for burst in bench.monitor.reads:
        if burst.id < 16 and burst.done_cycle is not None and not burst.error:
            loads[burst.addr] = burst.done_cycle
    count = 0
    for state in bench.rings.values():
        for outcome in state.outcomes.values():
            if outcome.status != job.ST_OK:
                continue
            loaded = loads.get(outcome.desc.in_addr)
            stores = [b.cycle for b in bench.monitor.writes
                      if b.id < 16 and b.addr == outcome.desc.out_addr]
            if loaded is not None and stores and loaded <= cycle <= stores[0]:
                count += 1
    return count


@cocotb.test()
async def test_read_error_in_flight(dut):
    bench = Bench(dut, read_latency=100, write_latency=100, watchdog=2_000_000)
    targets = plan_read_error(bench)
    await bench.start_rings()
    await bench.drain(cycles=1_500_000)
    await bench.finish()

    # Fail only the jobs whose input read failed
    for r, k in targets:
        status = bench.rings[r].outcomes[k].status
        if status != job.ST_READ_ERROR:
            raise BenchError(f"ring {r} job {k}: {job.STATUS_NAMES[status]}, "
                             f"expected ST_READ_ERROR")
    failed = [b for b in bench.monitor.reads if b.id < 16 and b.error]
    for burst in failed:
        count = in_flight_at(bench, burst.done_cycle)
        bench.cover.high("contexts_in_flight_at_read_error", count)
        bench.log.info("read error at 0x%x in cycle %d with %d other jobs between input read "
                       "and output write", burst.addr, burst.done_cycle, count)
    if bench.cover.maxima.get("contexts_in_flight_at_read_error", 0) < 31:
        bench.log.warning("cover: fewer than 31 other jobs in flight at a read error")


def plan_desc_error(bench):
    rng = np.random.default_rng(52)
    for r in range(3):
        bench.define_ring(r, sq_log2=6, cq_log2=6)
        for _ in range(24):
            bench.add_job(r, gaussian(rng, int(rng.integers(2, 6))))

    # Fail descriptor slots 8 to 15 of ring 1 and slot 3 of ring 2
    sq1 = bench.rings[1].setup.sq_base
    bench.env.add_fault(sq1 + 8 * 32, sq1 + 16 * 32, "read", "DECERR", sticky=True)
    sq2 = bench.rings[2].setup.sq_base
    bench.env.add_fault(sq2 + 3 * 32, sq2 + 4 * 32, "read", "SLVERR", sticky=False)


@cocotb.test()
async def test_desc_error(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=1_000_000)
    plan_desc_error(bench)
    await bench.start_rings()
    await bench.drain(cycles=800_000)
    await bench.finish()

    # Complete every descriptor of a failed burst with ST_DESC_ERROR and tag 0
    failed = 0
    for r, state in bench.rings.items():
        start = 0
        for burst in state.bursts:
            for k in range(start, start + burst.beats):
                outcome = state.outcomes[k]
                if burst.error and (outcome.status != job.ST_DESC_ERROR or outcome.record.tag):
                    raise BenchError(f"ring {r} job {k} of a failed descriptor burst: "
                                     f"{outcome.record}")
                if not burst.error and outcome.status == job.ST_DESC_ERROR:
                    raise BenchError(f"ring {r} job {k}: ST_DESC_ERROR from a good burst")
            failed += burst.error
            start += burst.beats
    for k in range(8, 16):
        if bench.rings[1].outcomes[k].status != job.ST_DESC_ERROR:
            raise BenchError(f"ring 1 job {k} read with DECERR did not end ST_DESC_ERROR")
    if bench.rings[2].outcomes[3].status != job.ST_DESC_ERROR:
        raise BenchError("ring 2 job 3 read with SLVERR did not end ST_DESC_ERROR")
    bench.log.info("%d descriptor bursts failed", failed)


def plan_write_error(bench):
    rng = np.random.default_rng(53)
    bench.define_ring(0, sq_log2=6, cq_log2=6)
    bench.define_ring(3, sq_log2=6, cq_log2=6)
    for index in range(30):
        bench.add_job(0, gaussian(rng, int(rng.integers(2, 9))), page_cross=index == 12)
        bench.add_job(3, gaussian(rng, 4), job.IN_B16, job.OUT_B16)

    # Fail a whole region, the Q half of one and the second burst of a split one
    specs = bench.rings[0].specs
    whole = specs[5].desc
    bench.write_fault(whole.out_addr, whole.out_addr + 32, "SLVERR")
    half = specs[9].desc
    size = job.matrix_bytes(half.order, half.out_fmt)
    bench.write_fault(half.out_addr + size, half.out_addr + 2 * size, "DECERR")
    split = specs[12].desc
    page_end = (split.out_addr // 4096 + 1) * 4096
    bench.write_fault(page_end, page_end + 32, "SLVERR")
    return (5, 9, 12)


@cocotb.test()
async def test_write_error(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=1_000_000)
    targets = plan_write_error(bench)
    await bench.start_rings()
    await bench.drain(cycles=800_000)
    await bench.finish()
    for k in targets:
        status = bench.rings[0].outcomes[k].status
        if status != job.ST_WRITE_ERROR:
            raise BenchError(f"ring 0 job {k}: {job.STATUS_NAMES[status]}, expected ST_WRITE_ERROR")
    others = sum(o.status == job.ST_OK for s in bench.rings.values() for o in s.outcomes.values())
    bench.log.info("3 write errors, %d other jobs correct", others)


def plan_record_error(bench):
    rng = np.random.default_rng(54)
    for r in range(NUM_RINGS):
        bench.define_ring(r, sq_log2=7, cq_log2=6)
        count, orders = (24 * SCALE, (8,)) if r == 1 else (10 * SCALE, (2, 3, 4, 5, 6))
        for _ in range(count):
            bench.add_job(r, gaussian(rng, int(rng.choice(orders))))

    # Fail the record burst that carries record 10 of ring 1
    cq1 = bench.rings[1].setup.cq_base
    bench.env.add_fault(cq1 + 10 * 16, cq1 + 11 * 16, "write", "DECERR", sticky=False)


@cocotb.test()
async def test_record_error(dut):
    bench = Bench(dut, read_latency=100, write_latency=100, watchdog=3_000_000)
    plan_record_error(bench)
    await bench.start_rings()
    await bench.rwrite(1, INT_ENABLE, INT_ERR)
    state = bench.rings[1]
    for r in range(NUM_RINGS):
        await bench.push(r)
    await bench.wait_until(lambda: state.error_cycle is not None, 500_000, "record error on ring 1")
    bench.log.info("ring 1 in its error state from cycle %d, error index %d",
                   state.error_cycle, state.model.error_index)

    # Check the error state
    await bench.clocks(4)
    status = await bench.rread(1, STATUS)
    if status & (STATUS_ERROR | STATUS_ENABLED) != STATUS_ERROR:
        raise BenchError(f"ring 1 STATUS 0x{status:x} after the record error")
    if not status & STATUS_BUSY:
        raise BenchError("ring 1 has no job left at its record error, so the re-enable case "
                         "cannot run")
    error_index = await bench.rread(1, ERR_INDEX)
    if error_index != state.model.error_index:
        raise BenchError(f"ERR_INDEX {error_index}, expected {state.model.error_index}")
    if await bench.rread(1, INT_STATUS) & INT_ERR == 0 or not bench.env.irq(1):
        raise BenchError("ERR cause or irq_o[1] not raised")

    # Refuse the re-enable while jobs remain
    await bench.enable(1, expect_accepted=False)
    status = await bench.rread(1, STATUS)
    if status & (STATUS_REFUSED | STATUS_ERROR) != STATUS_REFUSED | STATUS_ERROR:
        raise BenchError(f"ring 1 STATUS 0x{status:x} after a refused re-enable")
    bench.log.info("re-enable refused while busy")

    # Let the other rings finish every job and ring 1 run out
    await bench.drain(cycles=2_000_000)
    await bench.wait_status(1, STATUS_BUSY, 0, cycles=200_000, what="ring 1 idle")
    prod = await bench.rread(1, CQ_PROD)
    if prod != error_index:
        raise BenchError(f"ring 1 CQ_PROD {prod} moved past the error index {error_index}")
    if await bench.read(CNT_REC_ERROR) != 1:
        raise BenchError("CNT_REC_ERROR is not 1")
    await bench.finish()

    # Enable again and see cleared indices with old records still in memory
    await bench.enable(1)
    for offset in (SQ_PROD, SQ_CONS, CQ_PROD, CQ_CONS, ERR_INDEX):
        value = await bench.rread(1, offset)
        if value:
            raise BenchError(f"ring 1 register 0x{offset:02x} reads {value} after the re-enable")
    status = await bench.rread(1, STATUS)
    if status & STATUS_ERROR:
        raise BenchError("ring 1 still in its error state after the re-enable")
    await bench.clocks(200)
    if await bench.rread(1, CQ_PROD) != 0:
        raise BenchError("a record counts as valid before any job of the new pass")

    # Run a new pass on ring 1
    rng = np.random.default_rng(55)
    for _ in range(12):
        bench.add_job(1, gaussian(rng, 3), tag=None)
    await bench.drain([1])
    await bench.finish()
    bench.log.info("ring 1 ran a new pass after the re-enable")


def plan_error_passes(bench, passes):
    rng = np.random.default_rng(56)
    bench.define_ring(2, sq_log2=5, cq_log2=6, quota=16)
    for r in (0, 1, 3):
        bench.define_ring(r, sq_log2=9, cq_log2=9)
        for _ in range(60 * passes):
            bench.add_job(r, gaussian(rng, int(rng.integers(2, 5))))
    return rng


@cocotb.test()
async def test_record_error_passes(dut):
    passes = 6 * SCALE
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=3_000_000)
    rng = plan_error_passes(bench, passes)
    await bench.start_rings()
    await bench.rwrite(2, INT_ENABLE, INT_ERR)
    for r in (0, 1, 3):
        await bench.push(r)
    await bench.clocks(400)

    # Fail one record burst of ring 2 in every pass while the other rings keep writing
    state = bench.rings[2]
    cq2 = state.setup.cq_base
    for number in range(passes):
        for _ in range(12):
            bench.add_job(2, gaussian(rng, 2))
        k = 3 + number % 5
        bench.env.add_fault(cq2 + 16 * k, cq2 + 16 * k + 16, "write", "SLVERR", sticky=False)
        await bench.push(2)
        await bench.wait_until(lambda: state.error_cycle is not None, 200_000,
                               f"ERR on ring 2 in pass {number}")
        await bench.rwrite(2, INT_STATUS, INT_ERR)
        bench.log.info("pass %d: record burst %d+%d failed with B in cycle %d, reported from "
                       "cycle %d", number, state.failed.first, state.failed.count,
                       state.failed.b_cycle, state.report_cycle)
        await bench.check_error_state(2)
        await bench.enable(2)

    # Finish every ring and check the counters over all passes
    await bench.drain(cycles=2_000_000)
    await bench.finish()
    if await bench.read(CNT_REC_ERROR) != passes:
        raise BenchError(f"CNT_REC_ERROR is not {passes}")
    waited = bench.cover.points["record_error_report_waits"]
    bench.log.info("%d of %d failures waited for the B of an earlier record burst", waited,
                   passes)
    if not waited:
        bench.log.warning("cover: no failure waited for the B of an earlier record burst")

"""Ring abort tests"""

import cocotb
import numpy as np

from mdp import (CQ_CONS, CQ_PROD, CTRL_ABORT, CTRL_ENABLE, ERR_INDEX, INT_ABORT_DONE,
                 INT_ENABLE, INT_ERR, INT_STATUS, SQ_CONS, SQ_PROD, STATUS, STATUS_ABORTING,
                 STATUS_BUSY, STATUS_ENABLED, STATUS_ERROR, SCALE, Bench, BenchError, gaussian,
                 job)


def plan_mid_traffic(bench):
    rng = np.random.default_rng(61)
    bench.define_ring(0, sq_log2=7, cq_log2=5)
    bench.define_ring(1, sq_log2=7, cq_log2=5, weight=2)
    for index in range(40 * SCALE):
        bench.add_job(0, gaussian(rng, int(rng.choice((2, 4, 8)))))
        if index % 2:
            bench.add_job(1, gaussian(rng, int(rng.integers(2, 9))))

        # Mix in jobs whose status is decided early
        if index % 9 == 4:
            desc = bench.rings[0].specs[-1].desc
            bench.read_fault(desc.in_addr, desc.in_addr + 32)
        if index % 11 == 6:
            bench.add_job(0, gaussian(rng, 3), order=9)
        if index % 13 == 2:
            bench.add_raw(0, b"\x00\x00\xc0\x7f" * 32, job.IN_B32, 4)


async def wait_abort_done(bench, r):
    await bench.wait_until(lambda: bench.env.irq(r), 400_000, f"ABORT_DONE on ring {r}")
    status = await bench.rread(r, STATUS)
    if status & (STATUS_ABORTING | STATUS_BUSY | STATUS_ENABLED):
        raise BenchError(f"ring {r} STATUS 0x{status:x} after ABORT_DONE")
    if not await bench.rread(r, INT_STATUS) & INT_ABORT_DONE:
        raise BenchError(f"ring {r} INT_STATUS.ABORT_DONE not set with irq_o high")
    await bench.rwrite(r, INT_STATUS, INT_ABORT_DONE)


@cocotb.test()
async def test_abort_mid_traffic(dut):
    bench = Bench(dut, read_latency=60, write_latency=60, watchdog=3_000_000)
    plan_mid_traffic(bench)
    await bench.start_rings()
    await bench.rwrite(0, INT_ENABLE, INT_ABORT_DONE)
    state = bench.rings[0]
    for r in (0, 1):
        await bench.push(r)

    # Abort ring 0 once a few records are out
    await bench.wait_until(lambda: state.published >= 8, 500_000, "8 records on ring 0")
    await bench.abort(0, CTRL_ABORT | CTRL_ENABLE)
    status = await bench.rread(0, STATUS)
    if status & STATUS_ENABLED:
        raise BenchError(f"ring 0 still enabled after the abort (STATUS 0x{status:x})")
    if status & STATUS_ABORTING:
        bench.cover.hit("aborting_seen")

    # Finish the abort while ring 1 keeps running
    await bench.drain(cycles=2_000_000)
    await wait_abort_done(bench, 0)
    await bench.finish()
    aborted = sum(o.status == job.ST_ABORTED for o in state.outcomes.values())
    bench.log.info("ring 0: %d records, %d aborted; ring 1: %d records, none aborted",
                   state.published, aborted, bench.rings[1].published)
    if any(o.status == job.ST_ABORTED for o in bench.rings[1].outcomes.values()):
        raise BenchError("a job of ring 1 was aborted")
    if not aborted:
        raise BenchError("no job of ring 0 ended aborted, so the abort was not exercised")

    # Enable ring 0 again and run a short pass
    await bench.enable(0)
    rng = np.random.default_rng(62)
    for _ in range(8):
        bench.add_job(0, gaussian(rng, 5))
    await bench.drain([0])
    await bench.finish()


def toeplitz_blocks():
    """Two equal 4 x 4 tridiagonal Toeplitz blocks, which keep the Rayleigh shift to its cap."""
    block = np.array([[2.0, 1, 0, 0], [1, 2, 1, 0], [0, 1, 2, 1], [0, 0, 1, 2]])
    return np.kron(np.eye(2), block).astype(complex)


def plan_reordering(bench):
    rng = np.random.default_rng(63)
    bench.define_ring(2, sq_log2=5, cq_log2=4)

    # Put a long EVD job at the head, so that the jobs behind it finish and wait in order
    bench.add_job(2, toeplitz_blocks(), mode=job.MODE_EVD, iter_cap=64, shift_sel=0)
    bench.add_job(2, gaussian(rng, 2))
    index = bench.add_job(2, gaussian(rng, 4))
    desc = bench.rings[2].specs[index].desc
    bench.read_fault(desc.in_addr, desc.in_addr + 32)
    bench.add_raw(2, b"\x00\x7c" * 64, job.IN_B16, 5)
    bench.add_job(2, gaussian(rng, 3), order=1)
    for n in (2, 3, 2, 2):
        bench.add_job(2, gaussian(rng, n))
    return {2: job.ST_READ_ERROR, 3: job.ST_NONFINITE, 4: job.ST_BAD_ORDER}, (1, 5, 6, 7, 8)


def stored(bench, desc):
    """Whether the output bursts of a job have had their B responses."""
    bursts = [b for b in bench.monitor.writes if b.id < 16 and b.addr == desc.out_addr]
    return bool(bursts) and all(b.b_cycle is not None for b in bursts)


def read_done(bench, desc):
    return any(b.id < 16 and b.addr == desc.in_addr and b.done_cycle is not None
               for b in bench.monitor.reads)


@cocotb.test()
async def test_abort_reordering(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=1_000_000)
    decided, short = plan_reordering(bench)
    await bench.start_rings()
    state = bench.rings[2]
    specs = state.specs
    await bench.rwrite(2, INT_ENABLE, INT_ABORT_DONE)
    await bench.push(2)

    # Wait until the jobs behind the head have stored or been decided
    def settled():
        return all(stored(bench, specs[k].desc) for k in short) and \
            all(read_done(bench, specs[k].desc) for k in decided if k != 4)

    await bench.wait_until(settled, 200_000, "jobs behind the head job finished")
    await bench.clocks(200)
    status = await bench.rread(2, STATUS)
    head = specs[0].desc
    if state.published or not status & STATUS_BUSY:
        raise BenchError(f"ring 2 published {state.published} records (STATUS 0x{status:x}) "
                         f"while its head job computes")
    if any(b.id < 16 and b.addr == head.out_addr for b in bench.monitor.writes):
        raise BenchError("the head job began storing before the abort, so nothing is reordered")

    # Hold the write address channel so that no record goes out, then abort
    write = bench.mem.write_if
    write.aw_channel.pause = True
    await bench.abort(2)
    await bench.clocks(1_000)
    status = await bench.rread(2, STATUS)
    if not status & STATUS_ABORTING:
        raise BenchError(f"ring 2 finished its abort with records held back (STATUS 0x{status:x})")
    bench.cover.hit("abort_during_reordering")
    write.aw_channel.pause = False

    # Release the records and keep every decided status
    await bench.drain([2], cycles=500_000, interval=20)
    await wait_abort_done(bench, 2)
    await bench.finish()
    for k, status in decided.items():
        seen = state.outcomes[k].status
        if seen != status:
            raise BenchError(f"ring 2 job {k}: {job.STATUS_NAMES[seen]} after the abort, "
                             f"decided {job.STATUS_NAMES[status]}")
    for k in short:
        if state.outcomes[k].status != job.ST_OK:
            raise BenchError(f"ring 2 job {k} had stored before the abort and ended "
                             f"{job.STATUS_NAMES[state.outcomes[k].status]}")
    if state.outcomes[0].status != job.ST_ABORTED:
        raise BenchError(f"the head job, computing at the abort, ended "
                         f"{job.STATUS_NAMES[state.outcomes[0].status]}")


@cocotb.test()
async def test_abort_error_state(dut):
    bench = Bench(dut, read_latency=100, write_latency=100, watchdog=2_000_000)
    rng = np.random.default_rng(64)
    bench.define_ring(3, sq_log2=6, cq_log2=6)
    bench.define_ring(0, sq_log2=6, cq_log2=6)
    for _ in range(24):
        bench.add_job(3, gaussian(rng, 8))
        bench.add_job(0, gaussian(rng, 3))
    cq3 = bench.rings[3].setup.cq_base
    bench.env.add_fault(cq3, cq3 + 16, "write", "SLVERR", sticky=False)
    await bench.start_rings()
    await bench.rwrite(3, INT_ENABLE, INT_ERR | INT_ABORT_DONE)
    state = bench.rings[3]
    for r in (3, 0):
        await bench.push(r)

    # Wait for ERR, which times the start of the error state
    await bench.wait_until(lambda: state.error_cycle is not None, 500_000, "ERR on ring 3")
    status = await bench.rread(3, STATUS)
    if not status & STATUS_ERROR or not status & STATUS_BUSY:
        raise BenchError(f"ring 3 STATUS 0x{status:x}, expected busy in its error state")
    if not await bench.rread(3, INT_STATUS) & INT_ERR:
        raise BenchError("ring 3 INT_STATUS.ERR not set with irq_o high")
    await bench.rwrite(3, INT_STATUS, INT_ERR)
    bench.log.info("ring 3: %d record bursts sent after the failed one by cycle %d",
                   len(bench.later_bursts(state)), bench.cycle)

    # Abort ring 3 in its error state and see it end without records
    await bench.abort(3)
    await wait_abort_done(bench, 3)
    await bench.check_error_state(3)
    bench.cover.hit("abort_in_error_state")

    # Check the other ring and enable ring 3 again
    await bench.drain([0])
    await bench.finish()
    error_index = state.model.error_index
    await bench.enable(3)
    for offset in (SQ_PROD, SQ_CONS, CQ_PROD, CQ_CONS, ERR_INDEX):
        value = await bench.rread(3, offset)
        if value:
            raise BenchError(f"ring 3 register 0x{offset:02x} reads {value} after the re-enable")
    if await bench.rread(3, STATUS) & STATUS_ERROR:
        raise BenchError("ring 3 still in its error state after the re-enable")
    bench.log.info("ring 3 enabled again after its error at record %d", error_index)
    for _ in range(6):
        bench.add_job(3, gaussian(rng, 2))
    await bench.drain([3])
    await bench.finish()

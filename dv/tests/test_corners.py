"""Corner cases of the job queue and the load unit"""

import cocotb
import numpy as np

from mdp import INT_ABORT_DONE, INT_ENABLE, INT_STATUS, Bench, BenchError, gaussian, job

# Write latency long enough that a ring has several record bursts waiting for B
RECORD_LATENCY = 600
RECORD_JOBS = 40
FAULT_FIRST = 12


# Record bursts that fail while a ring is collecting or already in its error state
# Whether a collection of ring 2 meets the first failure depends on the timing of
# the run, so the test requires only the failures behind the first one.

def plan_failures(bench):
    rng = np.random.default_rng(71)
    for r in (0, 2):
        bench.define_ring(r, sq_log2=6, cq_log2=6)
        for _ in range(RECORD_JOBS):
            bench.add_job(r, gaussian(rng, 2))

    # Fail every record burst of ring 2 from record FAULT_FIRST on
    cq2 = bench.rings[2].setup.cq_base
    bench.env.add_fault(cq2 + FAULT_FIRST * 16, cq2 + RECORD_JOBS * 16, "write", "SLVERR",
                        sticky=True)


@cocotb.test()
async def test_failures_in_flight(dut):
    bench = Bench(dut, read_latency=20, write_latency=RECORD_LATENCY, watchdog=600_000)
    plan_failures(bench)
    await bench.start_rings()
    await bench.drain(cycles=400_000)
    await bench.finish()

    # Require a failed burst behind the first failure
    after = bench.cover.points["record_burst_after_failure_error"]
    bench.log.info("%d record bursts of ring 2 failed after the first failure", after)
    if bench.rings[2].failed is None:
        raise BenchError("ring 2 did not enter its error state")
    if not after:
        raise BenchError("no record burst of ring 2 failed after its first failure")


# Abort while EVD inputs wait for the Hermitian check

def hermitian(rng, n):
    c = gaussian(rng, n)
    return (c + c.conj().T) / 2


def plan_abort_in_check(bench):
    rng = np.random.default_rng(72)
    bench.define_ring(0, sq_log2=5, cq_log2=5)
    for _ in range(12):
        bench.add_job(0, hermitian(rng, 8), mode=job.MODE_EVD, iter_cap=8, shift_sel=0)


def inputs_loaded(bench):
    return len({b.addr for b in bench.monitor.reads if b.id < 16 and b.done_cycle is not None})


@cocotb.test()
async def test_abort_in_check(dut):
    bench = Bench(dut, read_latency=20, write_latency=20, watchdog=400_000)
    plan_abort_in_check(bench)
    await bench.start_rings()
    await bench.rwrite(0, INT_ENABLE, INT_ABORT_DONE)
    await bench.push(0)

    # Abort once three inputs are in, while later ones still wait for the check
    await bench.wait_until(lambda: inputs_loaded(bench) >= 3, 50_000, "three EVD inputs loaded")
    await bench.abort(0)
    await bench.wait_until(lambda: bench.env.irq(0), 200_000, "ABORT_DONE on ring 0")
    await bench.rwrite(0, INT_STATUS, INT_ABORT_DONE)
    await bench.drain(cycles=200_000)
    await bench.finish()
    aborted = sum(o.status == job.ST_ABORTED for o in bench.rings[0].outcomes.values())
    bench.log.info("%d of %d EVD jobs ended aborted", aborted, len(bench.rings[0].outcomes))
    if not aborted:
        raise BenchError("no EVD job ended aborted")

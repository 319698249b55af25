"""Rate tests at the specified memory latency"""

import cocotb
import numpy as np

from mdp import TARGET_QRD4_CYCLES, Bench, BenchError, gaussian, job

MEMORY_LATENCY = 100
BATCH = 256


def plan_qrd4(bench):
    rng = np.random.default_rng(91)
    bench.define_ring(0, sq_log2=8, cq_log2=8)
    for _ in range(BATCH):
        bench.add_job(0, gaussian(rng, 4), job.IN_B32, job.OUT_B32)


@cocotb.test()
async def test_qrd4_rate(dut):
    bench = Bench(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY,
                  watchdog=2_000_000)
    plan_qrd4(bench)
    await bench.start_rings()
    state = bench.rings[0]

    # Ring the doorbell once for the whole batch
    await bench.push(0)
    bench.log.info("doorbell for %d 4x4 QRD jobs in cycle %d", BATCH, state.doorbell_cycle)
    await bench.drain(cycles=1_500_000, interval=500)
    await bench.finish()

    # Measure from the B handshakes of the doorbell and of the record bursts
    bursts = [b for b in state.record_bursts if b.resp == 0]
    first, last = bursts[0].b_cycle, bursts[-1].b_cycle
    from_doorbell = (last - state.doorbell_cycle) / BATCH
    between_records = (last - first) / (BATCH - 1)
    bench.log.info("4x4 QRD, binary32 Q and R, latency %d: %.2f cycles per matrix from the "
                   "doorbell, %.2f from the first to the last record, target %d",
                   MEMORY_LATENCY, from_doorbell, between_records, TARGET_QRD4_CYCLES)
    if between_records > TARGET_QRD4_CYCLES:
        raise BenchError(f"4x4 QRD rate {between_records:.2f} cycles per matrix, target "
                         f"{TARGET_QRD4_CYCLES}")

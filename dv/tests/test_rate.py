"""Rate tests at the specified memory latency"""

import cocotb
import numpy as np

from decomp_bench import batch_cycles, record_cycle, run_seed
from mdp import TARGET_QRD4_CYCLES, Bench, BenchError, gaussian, job

MEMORY_LATENCY = 100
BATCH = 256

# Records that bound the sustained window, four turns of the 32 contexts apart
WINDOW_FIRST = 64
WINDOW_LAST = 192

# Sustained figures that release 1.0 stated for test_qrd4_rate at run seeds 1 to 4
RELEASE_QRD4_CYCLES = {1: 11.59, 2: 11.53, 3: 11.36, 4: 11.43}

RECORD_BATCH = 512
RECORD_FIRST = 64
RECORD_LAST = 448


def plan_qrd4(bench):
    rng = np.random.default_rng(91)
    bench.define_ring(0, sq_log2=8, cq_log2=8)
    for _ in range(BATCH):
        bench.add_job(0, gaussian(rng, 4), job.IN_B32, job.OUT_B32)


def plan_records(bench):
    """Jobs rejected for their order, so that only descriptors and records move."""
    bench.define_ring(0, sq_log2=10, cq_log2=10)
    state = bench.rings[0]
    for k in range(RECORD_BATCH):
        desc = job.Descriptor(in_addr=bench.alloc(0, 64), out_addr=bench.alloc(0, 128),
                              tag=0x6000_0000 | k, order=9, in_fmt=job.IN_B32,
                              out_fmt=job.OUT_B32)
        bench.add_descriptor(0, desc)
    return state


def rate_bench(dut):
    # Answer every burst exactly at the latency, in any order across IDs
    bench = Bench(dut, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY,
                  watchdog=2_000_000)
    bench.mem.spread = 0
    return bench


def window_slope(state, first, last):
    """Least-squares cycles per record over the B handshakes of records first to last.

    A record burst carries up to eight records, so the B of either end record
    can move by a whole burst. The fit over every record of the window moves
    far less and is logged beside the specified figure, which it does not
    replace.
    """
    records = range(first, last + 1)
    cycles = [record_cycle(state, k) for k in records]
    mean_k = sum(records) / len(records)
    mean_c = sum(cycles) / len(cycles)
    spread = sum((k - mean_k) ** 2 for k in records)
    return sum((k - mean_k) * (c - mean_c) for k, c in zip(records, cycles)) / spread


def descriptor_cycle(state, k):
    """Last beat of the descriptor burst that brought descriptor k."""
    first = 0
    for burst in state.bursts:
        if first <= k < first + burst.beats:
            return burst.done_cycle
        first += burst.beats
    raise BenchError(f"no descriptor burst brought descriptor {k}")


def most_in_flight(bursts):
    """Largest number of bursts between AW handshake and B at once."""
    events = sorted([(b.cycle, 1) for b in bursts] + [(b.b_cycle, -1) for b in bursts
                                                      if b.b_cycle is not None])
    most = count = 0
    for _, step in events:
        count += step
        most = max(most, count)
    return most


@cocotb.test()
async def test_qrd4_rate(dut):
    bench = rate_bench(dut)
    plan_qrd4(bench)
    await bench.start_rings()
    state = bench.rings[0]

    # Ring the doorbell once for the whole batch
    from_doorbell = await batch_cycles(bench, 0, BATCH, 1_500_000)
    await bench.finish()
    bench.log.info("memory: %s", bench.mem.order_report())

    # Measure between the B handshakes of the record bursts
    sustained = (record_cycle(state, WINDOW_LAST) - record_cycle(state, WINDOW_FIRST)) / \
        (WINDOW_LAST - WINDOW_FIRST)
    fitted = window_slope(state, WINDOW_FIRST, WINDOW_LAST)
    seed = run_seed()
    release = RELEASE_QRD4_CYCLES.get(seed)
    bench.log.info("4x4 QRD, binary32 Q and R, latency %d: %.2f cycles per matrix from record "
                   "%d to record %d (%.2f fitted over every record between), %.2f from the "
                   "doorbell to the last record, target %d, %s", MEMORY_LATENCY, sustained,
                   WINDOW_FIRST, WINDOW_LAST, fitted, from_doorbell, TARGET_QRD4_CYCLES,
                   f"release 1.0 stated {release:.2f} at run seed {seed}" if release is not None
                   else f"no release figure at run seed {seed}")
    if sustained > TARGET_QRD4_CYCLES:
        raise BenchError(f"4x4 QRD rate {sustained:.2f} cycles per matrix, target "
                         f"{TARGET_QRD4_CYCLES}")
    # Compare at the two decimals that the release gave
    if release is not None and round(sustained, 2) > release:
        raise BenchError(f"4x4 QRD rate {sustained:.2f} cycles per matrix, release 1.0 stated "
                         f"{release:.2f} at run seed {seed}")


@cocotb.test()
async def test_record_rate(dut):
    bench = rate_bench(dut)
    state = plan_records(bench)
    await bench.start_rings()

    # Keep the ring full with one doorbell for the batch
    await bench.push(0)
    bench.log.info("doorbell for %d rejected jobs in cycle %d", RECORD_BATCH,
                   state.doorbell_cycle)
    await bench.drain(cycles=1_000_000, interval=500)
    await bench.finish(numeric=False)
    bench.log.info("memory: %s", bench.mem.order_report())
    bad = [k for k, outcome in state.outcomes.items() if outcome.status != job.ST_BAD_ORDER]
    if bad:
        raise BenchError(f"records {bad[:8]} are not ST_BAD_ORDER")

    # Compare the record stream with the descriptor stream over the same jobs
    span = RECORD_LAST - RECORD_FIRST
    per_record = (record_cycle(state, RECORD_LAST) - record_cycle(state, RECORD_FIRST)) / span
    per_descriptor = (descriptor_cycle(state, RECORD_LAST) -
                      descriptor_cycle(state, RECORD_FIRST)) / span
    bench.log.info("records from one ring, write latency %d: %.2f cycles per record from record "
                   "%d to record %d, target %d", MEMORY_LATENCY, per_record, RECORD_FIRST,
                   RECORD_LAST, TARGET_QRD4_CYCLES)
    bench.log.info("descriptors arrived every %.2f cycles over the same jobs, %d record bursts "
                   "in flight at most, %d records in the largest", per_descriptor,
                   most_in_flight(state.record_bursts),
                   max(b.count for b in state.record_bursts))
    if per_record > TARGET_QRD4_CYCLES:
        raise BenchError(f"record throughput {per_record:.2f} cycles per record, target "
                         f"{TARGET_QRD4_CYCLES}")

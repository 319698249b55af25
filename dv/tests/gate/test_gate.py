"""Top-level tests of a synthesized netlist"""

import os
import re
import sys
import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from mdp import Bench, BenchError, gaussian, job  # noqa: E402
from um_model import evd  # noqa: E402

# Control outputs that must be known once reset is released
CONTROL = ("s_axil_awready_o", "s_axil_wready_o", "s_axil_arready_o", "s_axil_bvalid_o",
           "s_axil_rvalid_o", "s_axil_bresp_o", "s_axil_rresp_o", "m_axi_awvalid_o",
           "m_axi_wvalid_o", "m_axi_arvalid_o", "m_axi_bready_o", "m_axi_rready_o", "irq_o")
CYCLES_AFTER_RESET = 20

RTL_DIR = Path(__file__).resolve().parents[3] / "rtl"

# Cycles between progress lines, since a large netlist runs a few cycles a second
PROGRESS_CYCLES = int(os.environ.get("UM_GATE_PROGRESS", "1000"))


def covariance(rng, n):
    h = gaussian(rng, n)
    c = h @ h.conj().T / n
    return (c + c.conj().T) / 2


async def report_progress(bench):
    """Log the cycle reached and the simulated cycles per second of wall time."""
    start_time = time.monotonic()
    start_cycle = bench.cycle
    while True:
        await ClockCycles(bench.dut.clk_i, PROGRESS_CYCLES)
        elapsed = time.monotonic() - start_time
        rate = (bench.cycle - start_cycle) / elapsed if elapsed > 0 else 0.0
        bench.log.info("progress: cycle %d after %.0f s, %.1f cycles/s", bench.cycle, elapsed,
                       rate)


def unit_handshakes():
    """Valid and ready outputs of each unit that um_mdp instantiates, read from the RTL."""
    instances = re.findall(r"^\s*(um_\w+)\s+(u_\w+)\s*\(", (RTL_DIR / "um_mdp.sv").read_text(),
                           re.MULTILINE)
    ports = []
    for module, instance in instances:
        text = (RTL_DIR / f"{module}.sv").read_text()
        for name in re.findall(r"^\s*output\s+logic\s+(?:\[[^\]]*\]\s*)?(\w*(?:valid|ready)_o)\b",
                               text, re.MULTILINE):
            ports.append((instance, name))
    return ports


def unknown(handle, names):
    # List the named signals under a handle that are not 0 or 1
    found = []
    for path in names:
        signal = handle
        for part in path:
            signal = getattr(signal, part)
        if not signal.value.is_resolvable:
            found.append(f"{'.'.join(path)} = {signal.value}")
    return found


async def check_known(bench):
    """Every control output, and every unit's valid and ready outputs, must be 0 or 1 on each
    of the first cycles after reset."""
    dut = bench.dut
    top = [(name,) for name in CONTROL]
    units = unit_handshakes()
    bench.log.info("checking %d top outputs and %d unit valid and ready outputs", len(top),
                   len(units))
    while not (dut.rst_ni.value.is_resolvable and int(dut.rst_ni.value)):
        await RisingEdge(dut.clk_i)
    failures = []
    for cycle in range(CYCLES_AFTER_RESET):
        await RisingEdge(dut.clk_i)
        failures += [f"cycle {cycle}: {text}" for text in unknown(dut, top + units)]
    for text in failures[:20]:
        bench.log.error("unknown after reset, %s", text)
    if failures:
        raise BenchError(f"{len(failures)} unknown values after reset, first: {failures[0]}")
    bench.log.info("control outputs and unit valid and ready outputs known for %d cycles "
                   "after reset", CYCLES_AFTER_RESET)


@cocotb.test()
async def test_reset_from_unknown(dut):
    bench = Bench(dut, watchdog=20_000)
    checker = cocotb.start_soon(check_known(bench))
    await bench.start()
    await checker
    bench.check()


@cocotb.test()
async def test_short_job_list(dut):
    bench = Bench(dut, read_latency=40, write_latency=40, watchdog=200_000)
    rng = np.random.default_rng(7)
    bench.define_ring(0, sq_log2=4, cq_log2=4)
    bench.add_job(0, gaussian(rng, 4), mode=job.MODE_QRD)
    bench.add_job(0, gaussian(rng, 8), mode=job.MODE_GMD)
    bench.add_job(0, covariance(rng, 8), mode=job.MODE_EVD, iter_cap=evd.ITER_CAP_MAX,
                  shift_sel=evd.RAYLEIGH)
    bench.log.info("4x4 QRD, 8x8 GMD and 8x8 EVD on ring 0")
    cocotb.start_soon(report_progress(bench))
    await bench.start_rings()
    await bench.drain(cycles=150_000)
    await bench.finish()
    outcomes = bench.rings[0].outcomes
    if len(outcomes) != 3 or any(o.status != job.ST_OK for o in outcomes.values()):
        raise BenchError(f"statuses {[job.STATUS_NAMES[o.status] for o in outcomes.values()]}")
    bench.log.info("3 jobs ended OK with outputs equal to the model")

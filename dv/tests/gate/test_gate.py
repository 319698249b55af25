"""Top-level tests of a synthesized netlist"""

import json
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

# Unit whose netlist stands in its RTL, empty for the whole design's netlist, and the
# valid and ready bits inside its struct output ports (written by port_valids.py)
GATE_UNIT = os.environ.get("UM_GATE_UNIT", "")
PORT_VALIDS = os.environ.get("UM_GATE_PORT_VALIDS", "")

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


def unit_struct_flags():
    """Valid and ready bits inside the struct output ports of the unit under test."""
    if not PORT_VALIDS:
        raise BenchError(f"no list of struct valid bits for {GATE_UNIT} (UM_GATE_PORT_VALIDS)")
    ports = json.loads(Path(PORT_VALIDS).read_text())
    instances = dict(re.findall(r"^\s*(um_\w+)\s+(u_\w+)\s*\(",
                                (RTL_DIR / "um_mdp.sv").read_text(), re.MULTILINE))
    if GATE_UNIT not in instances:
        raise BenchError(f"{GATE_UNIT} is not instantiated in um_mdp")
    return [((instances[GATE_UNIT], name), port["width"], port["bits"])
            for name, port in ports.items()]


def lookup(handle, path):
    signal = handle
    for part in path:
        signal = getattr(signal, part)
    return signal


def unknown(handle, names):
    # List the named signals under a handle that are not 0 or 1
    found = []
    for path in names:
        signal = lookup(handle, path)
        if not signal.value.is_resolvable:
            found.append(f"{'.'.join(path)} = {signal.value}")
    return found


def unknown_bits(handle, ports):
    # List the named bits of wide ports that are not 0 or 1
    found = []
    for path, width, bits in ports:
        text = str(lookup(handle, path).value)
        if len(text) != width:
            raise BenchError(f"{'.'.join(path)} has {len(text)} bits, the RTL has {width}")
        for field, bit in bits:
            if text[width - 1 - bit] not in "01":
                found.append(f"{'.'.join(path)}{'' if field.startswith('[') else '.'}{field} "
                             f"(bit {bit}) = {text[width - 1 - bit]}")
    return found


async def check_known(bench):
    """Every control output, and every unit's valid and ready outputs, must be 0 or 1 on each
    of the first cycles after reset."""
    dut = bench.dut
    top = [(name,) for name in CONTROL]

    # Read unit ports only where um_mdp is RTL, since the whole netlist is flat
    if GATE_UNIT:
        units = unit_handshakes()
        struct_ports = unit_struct_flags()
    else:
        units = []
        struct_ports = []
        bench.log.info("whole-design netlist: unit ports are not visible, top outputs only")
    struct_bits = sum(len(bits) for _, _, bits in struct_ports)
    bench.log.info("checking %d top outputs, %d unit valid and ready outputs and %d valid "
                   "and ready bits in %d struct ports of %s", len(top), len(units),
                   struct_bits, len(struct_ports), GATE_UNIT or "um_mdp")
    while not (dut.rst_ni.value.is_resolvable and int(dut.rst_ni.value)):
        await RisingEdge(dut.clk_i)
    failures = []
    for cycle in range(CYCLES_AFTER_RESET):
        await RisingEdge(dut.clk_i)
        found = unknown(dut, top + units) + unknown_bits(dut, struct_ports)
        failures += [f"cycle {cycle}: {text}" for text in found]
    for text in failures[:20]:
        bench.log.error("unknown after reset, %s", text)
    if failures:
        raise BenchError(f"{len(failures)} unknown values after reset, first: {failures[0]}")
    bench.log.info("all %d checked outputs and bits known for %d cycles after reset",
                   len(top) + len(units) + struct_bits, CYCLES_AFTER_RESET)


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

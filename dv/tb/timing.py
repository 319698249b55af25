"""Bench time of a simulation"""

import logging
import time

import cocotb._gpi_triggers as gpi_triggers
import cocotb._shutdown as shutdown
from cocotb.simtime import get_sim_time

_spent = {"bench": 0.0, "callbacks": 0, "start": None}


def install(period_ns=2):
    """Add up the processor time spent in Python callbacks and print it at the end.

    The rest of the processor time after the first callback is the simulator's own.
    Processor time is taken rather than wall time, so that the load of the machine
    does not count.
    """
    react = gpi_triggers.GPITrigger._react

    def timed(self):
        begin = time.process_time()
        if _spent["start"] is None:
            _spent["start"] = begin
        try:
            react(self)
        finally:
            _spent["bench"] += time.process_time() - begin
            _spent["callbacks"] += 1

    gpi_triggers.GPITrigger._react = timed

    def report():
        if _spent["start"] is None:
            return
        total = time.process_time() - _spent["start"]
        bench = _spent["bench"]
        simulator = total - bench
        cycles = get_sim_time("ns") / period_ns
        print(f"timing: {cycles:.0f} cycles, {total:.2f} s of processor time, {bench:.2f} s "
              f"of it in the bench ({_spent['callbacks']} callbacks), {simulator:.2f} s in the "
              f"simulator; {cycles / total:.0f} cycles/s with the bench, "
              f"{cycles / simulator if simulator > 0 else 0:.0f} cycles/s of the simulator alone",
              flush=True)

    shutdown.register(report)
    logging.getLogger("cocotb").info("timing: the bench's processor time is measured")

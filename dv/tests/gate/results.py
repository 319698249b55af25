#!/usr/bin/env python3
"""Verdict of a cocotb results file"""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

# Clock period of the top-level testbench
PERIOD_NS = 2.0


def cycles(case):
    # Read the simulated time of one test from its properties
    for prop in case.iter("property"):
        if prop.get("name") == "sim_time_duration":
            return float(prop.get("value")) / PERIOD_NS
    return None


def report(path):
    """Print a line for each test of one results file and return the failures."""
    if not path.is_file():
        print(f"gate-test: FAIL no results file {path}")
        return 1
    mode = path.name.removesuffix(".results.xml")
    failed = 0
    count = 0
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        count += 1
        bad = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        verdict = "FAIL" if bad or skipped else "pass"
        failed += verdict == "FAIL"
        count_text = "" if cycles(case) is None else f"{cycles(case):.0f} cycles, "
        print(f"gate-test: {verdict} {case.get('name')} "
              f"({mode}, {count_text}{float(case.get('time', 0)):.0f} s)")
    if not count:
        print(f"gate-test: FAIL no test ran in {path}")
        return 1
    return failed


def main():
    if len(sys.argv) < 2:
        print("usage: results.py RESULTS_XML...")
        return 2
    failed = sum(report(Path(name)) for name in sys.argv[1:])
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

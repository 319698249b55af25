#!/usr/bin/env python3
# Synthesis slack summary

import argparse
import re
import sys
from pathlib import Path

ESTIMATE = re.compile(
    r"\[FLOW-040\] (?P<cells>\d+) cells, (?P<registers>\d+) of them registers, "
    r"area (?P<area>[\d.]+); the clock of (?P<clock>\d+) ps is "
    r"(?:met with (?P<spare>\d+(?:\.\d+)?) ps to spare|missed by (?P<miss>\d+(?:\.\d+)?) ps)")
RELAXED = re.compile(r"\[FLOW-042\]")
WORST = re.compile(r"^worst slack (?P<slack>-?\d+(?:\.\d+)?)\s*$")


def fail(message):
    print(f"synth: {message}", file=sys.stderr)
    sys.exit(1)


def read_estimate(log):
    if not log.is_file():
        fail(f"no synthesis log {log}")
    text = log.read_text(errors="replace")
    found = [match for match in map(ESTIMATE.search, text.splitlines()) if match]
    if len(found) != 1:
        fail(f"{log} holds {len(found)} result lines, expected exactly one")
    match = found[0]
    slack = float(match["spare"]) if match["spare"] is not None else -float(match["miss"])
    return {
        "cells": int(match["cells"]),
        "registers": int(match["registers"]),
        "area_um2": float(match["area"]),
        "clock_ps": int(match["clock"]),
        "estimate_slack_ps": slack,
        "clock_relaxed": "yes" if RELAXED.search(text) else "no",
    }


def read_netlist_slack(paths):
    if not paths.is_file():
        fail(f"no netlist timing report {paths}")
    found = [match for match in map(WORST.match, paths.read_text().splitlines()) if match]
    if len(found) != 1:
        fail(f"{paths} holds {len(found)} worst-slack lines, expected exactly one")
    return float(found[0]["slack"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--paths", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    # Drop the last summary so that a failed run leaves none
    args.out.unlink(missing_ok=True)

    # Collect both figures
    figures = {"top": args.top}
    figures.update(read_estimate(args.log))
    figures["netlist_slack_ps"] = round(read_netlist_slack(args.paths), 1)

    # Write the summary and print the two slacks
    lines = [f"{name} {value}" for name, value in figures.items()]
    args.out.write_text("\n".join(lines) + "\n")
    print(f"synth: estimate_slack_ps {figures['estimate_slack_ps']:g}")
    print(f"synth: netlist_slack_ps {figures['netlist_slack_ps']:g}")
    print(f"synth: clock_relaxed {figures['clock_relaxed']}")
    print(f"synth: slack summary in {args.out}")


if __name__ == "__main__":
    main()

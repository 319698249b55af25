#!/usr/bin/env python3
"""Top level in Poppy's compiled mode"""

import argparse
import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

# Options of every build: assertions on, start values and X assignments left to
# the run, so that each seed starts the design from its own random two-state values
BUILD_ARGS = ["--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal"]


class PoppyCompiled(cocotb_tools.runner.Verilator):
    """cocotb's Verilator flow, built by Poppy's verilate command"""

    def _build_command(self):
        verilate, make = super()._build_command()

        # Make only the top ports public, since the tests reach nothing below them
        verilate.remove("--public-flat-rw")
        verilate[0:1] = ["poppy", "verilate"]
        return [verilate, make + ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]]


def read_filelist(root, path):
    # Expand a file list with nested -f lines, paths relative to the root
    files = []
    for line in (root / path).read_text().splitlines():
        text = line.split("//")[0].strip()
        if not text:
            continue
        if text.startswith("-f "):
            files += read_filelist(root, text[3:].strip())
        else:
            files.append(str(root / text))
    return files


def build(args):
    root = Path(args.root).resolve()
    build_dir = Path(args.dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = max(1, args.jobs)

    ports = build_dir / "ports.vlt"
    ports.write_text("`verilator_config\n" + "".join(
        f'public_flat_rw -module "{args.top}" -var "{pattern}"\n' for pattern in args.public))
    sources = [str(ports)] + read_filelist(root, args.filelist)
    print(f"sim-top: building {args.top} from {len(sources) - 1} files in {build_dir}",
          flush=True)
    PoppyCompiled().build(sources=sources, includes=[str(root / "rtl")],
                          hdl_toplevel=args.top, build_args=BUILD_ARGS,
                          build_dir=str(build_dir), timescale=("1ns", "1ps"), always=True)
    print("sim-top: built", flush=True)
    return 0


def test(args):
    build_dir = Path(args.dir).resolve()
    results = Path(args.results).resolve()
    run_dir = results.parent / (results.name.removesuffix(".results.xml") + ".run")
    run_dir.mkdir(parents=True, exist_ok=True)

    # The runner hands sys.path to the simulator as PYTHONPATH
    sys.path[:0] = [path for path in args.pythonpath.split(os.pathsep) if path]
    plusargs = []
    if args.random_start:
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
    try:
        get_runner("verilator").test(
            hdl_toplevel=args.top, hdl_toplevel_lang="verilog", test_module=args.module,
            test_filter=args.filter or None, test_dir=str(run_dir), build_dir=str(build_dir),
            seed=int(args.seed), plusargs=plusargs, results_xml=str(results))
    except (Exception, SystemExit) as error:
        print(f"sim-top: the simulation ended abnormally: {error}", flush=True)
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description="Build or run the top level compiled.")
    parser.add_argument("action", choices=["build", "test"])
    parser.add_argument("--root", default=".")
    parser.add_argument("--dir", required=True, help="build folder")
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--public", nargs="+", default=["*"],
                        help="names in the top module to make public, with wildcards")
    parser.add_argument("--module", default="")
    parser.add_argument("--filter", default="")
    parser.add_argument("--pythonpath", default="")
    parser.add_argument("--results", default="")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--random-start", type=int, default=1)
    args = parser.parse_args()
    return build(args) if args.action == "build" else test(args)


if __name__ == "__main__":
    sys.exit(main())

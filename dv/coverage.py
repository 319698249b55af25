#!/usr/bin/env python3
"""Line and branch coverage of the top-level tests"""

import argparse
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

TOP_MODULE = "um_mdp"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--assert"]


def read_filelist(root, filelist):
    sources = []
    for line in (root / filelist).read_text().splitlines():
        text = line.split("//")[0].split("#")[0].strip()
        if text:
            sources.append(str((root / text).resolve()) if not Path(text).is_absolute() else text)
    return sources


def read_info(path):
    # Count lines and branches of the design from an lcov file
    lines = {}
    branches = {}
    source = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
        elif line.startswith("DA:"):
            number, hits = line[3:].split(",")[:2]
            key = (source, int(number))
            lines[key] = max(lines.get(key, 0), int(hits))
        elif line.startswith("BRDA:"):
            number, block, branch, hits = line[5:].split(",")
            key = (source, int(number), block, branch)
            taken = 0 if hits == "-" else int(hits)
            branches[key] = max(branches.get(key, 0), taken)
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests for coverage.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--filelist", default=f"rtl/{TOP_MODULE}.f")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--goal", type=float, default=90.0)
    args = parser.parse_args()

    from cocotb_tools.runner import get_runner

    root = Path(args.root).resolve()
    out = root / "build" / "coverage"
    modules = sorted((root / "dv" / "tests").glob("test_*.py"))
    if not modules:
        print("coverage: no top-level tests in dv/tests")
        return 1

    # Build once with coverage counters
    sources = read_filelist(root, args.filelist)
    print(f"coverage: building {TOP_MODULE} from {len(sources)} files", flush=True)
    runner = get_runner("verilator")
    runner.build(sources=sources, includes=[str(root / "rtl")], hdl_toplevel=TOP_MODULE,
                 build_args=COVERAGE_ARGS, build_dir=str(out / "sim"),
                 timescale=("1ns", "1ps"), always=True)

    # Run each test module and keep its counters
    # The runner passes sys.path on to the simulator
    sys.path[:0] = [str(root / "dv"), str(root / "dv" / "tests")]
    known = set()
    known_path = root / "dv" / "known_issues.txt"
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    failed = []
    data_files = []
    for module in modules:
        test_dir = out / module.stem
        test_dir.mkdir(parents=True, exist_ok=True)
        for stale in test_dir.glob("*.dat"):
            stale.unlink()
        print(f"coverage: running {module.stem}", flush=True)
        results = runner.test(hdl_toplevel=TOP_MODULE, test_module=module.stem,
                              test_dir=str(test_dir), build_dir=str(out / "sim"),
                              seed=int(args.seed), results_xml=str(test_dir / "results.xml"))
        cases = []
        if Path(results).exists():
            cases = list(ElementTree.parse(results).iter("testcase"))
        bad = [case.get("name") for case in cases
               if (case.find("failure") is not None or case.find("error") is not None)
               and f"tests/{module.stem}.{case.get('name')}" not in known]
        listed = [case.get("name") for case in cases
                  if f"tests/{module.stem}.{case.get('name')}" in known]
        if listed:
            print(f"coverage: known issues in {module.stem}: {', '.join(listed)}")
        if not cases or bad:
            failed.append(f"{module.stem}: {', '.join(bad) or 'no results'}")
        data_files += sorted(test_dir.glob("*.dat"))

    if not data_files:
        print("coverage: the runs wrote no coverage data")
        return 1

    # Merge and report
    info = out / "merged.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)]
                   + [str(path) for path in data_files], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated")]
                   + [str(path) for path in data_files], check=True,
                   stdout=subprocess.DEVNULL)
    lines, branches = read_info(info)
    rtl = str((root / "rtl").resolve())
    lines = {key: hits for key, hits in lines.items() if key[0].startswith(rtl)}
    branches = {key: hits for key, hits in branches.items() if key[0].startswith(rtl)}
    line_hit = sum(1 for hits in lines.values() if hits)
    branch_hit = sum(1 for hits in branches.values() if hits)
    line_percent = percent(line_hit, len(lines))
    branch_percent = percent(branch_hit, len(branches))
    print(f"coverage: lines {line_hit}/{len(lines)} ({line_percent:.1f}%), "
          f"branches {branch_hit}/{len(branches)} ({branch_percent:.1f}%), goal {args.goal:.0f}%")
    print(f"coverage: annotated sources in {out / 'annotated'}")

    problems = list(failed)
    if not lines:
        problems.append("no line coverage points in rtl/")
    if not branches:
        problems.append("no branch coverage points in rtl/")
    if line_percent < args.goal:
        problems.append(f"line coverage {line_percent:.1f}% below {args.goal:.0f}%")
    if branch_percent < args.goal:
        problems.append(f"branch coverage {branch_percent:.1f}% below {args.goal:.0f}%")
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Test runner"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

TOP_MODULE = "um_mdp"
TOP_FILELIST = "dv/tb/um_mdp.f"
# Runs that take several times longer than the rest, started first so that
# none of them is left running alone at the end of a step
LONG_RUNS = ("test_wrap.test_index_wrap", "test_host.test_quota_under_traffic",
             "test_sqrd.test_cycles", "test_gmd.test_gmd8_rate")


def long_rank(name):
    return LONG_RUNS.index(name) if name in LONG_RUNS else len(LONG_RUNS)


TEST_PATTERN = re.compile(r"^@cocotb\.test\([^)]*\)\s*\nasync def (test_\w+)", re.MULTILINE)


@dataclass
class Run:
    name: str
    kind: str
    filelist: str
    top: str
    dut: str = ""
    module: str = ""
    module_dir: str = ""
    test_filter: str = ""
    group: str = ""
    test: str = ""


@dataclass
class Result:
    name: str
    status: str
    seconds: float = 0.0
    log: str = ""
    detail: str = ""


@dataclass
class Outcome:
    run: Run
    results: list = field(default_factory=list)


# Folders and files whose content decides a test's outcome (the unit
# testbenches bind property files of formal/)
SOURCES = ["rtl", "dv", "formal", "tools", "Makefile"]


def fingerprint(root, top_sim):
    """Digest of the sources and of the simulator choice of a run."""
    digest = hashlib.sha256()
    digest.update(f"{top_sim} {os.environ.get('RANDOM_START', '1')}\n".encode())
    for name in SOURCES:
        base = root / name
        paths = [base] if base.is_file() else sorted(base.rglob("*"))
        for path in paths:
            if not path.is_file() or "__pycache__" in path.parts:
                continue
            digest.update(str(path.relative_to(root)).encode() + b"\0")
            digest.update(path.read_bytes())
    return digest.hexdigest()


def read_passes(root, seed, top_sim, report_path):
    """Runs that passed in a report of the same sources, seed and simulator choice.

    Returns the set of (run name, test filter) and, when the report does not
    count at all, the reason. A report that cannot be read counts as no pass.
    """
    try:
        report = json.loads(report_path.read_text())
        if report["seed"] != str(seed):
            return set(), f"has seed {report['seed']!r}, not {seed!r}"
        if not report["sources"]:
            return set(), "records sources that changed during its run"
        if report["sources"] != fingerprint(root, top_sim):
            return set(), "is of other sources or another simulator choice"
        passes = {(entry["name"], entry["filter"]) for entry in report["runs"]
                  if entry["statuses"] and all(status == "pass" for status in entry["statuses"])}
    except FileNotFoundError:
        return set(), "does not exist"
    except (OSError, ValueError, LookupError, TypeError, AttributeError) as error:
        return set(), f"cannot be read ({type(error).__name__}: {error})"
    return passes, ""


def passed_before(runs, passes):
    """Whether every one of the runs passed in a report read by read_passes."""
    return bool(runs) and all(run.kind not in ("missing", "empty")
                              and (run.name, run.test_filter) in passes for run in runs)


def discover(root):
    runs = []

    # Find unit testbenches
    unit_root = root / "dv" / "unit"
    for unit in sorted(p for p in unit_root.glob("*") if p.is_dir()):
        name = unit.name
        tb_list = unit / "tb.f"
        modules = sorted(unit.glob("test_*.py"))
        if tb_list.exists():
            runs.append(Run(name=f"unit/{name}", kind="unit",
                            filelist=str(tb_list.relative_to(root)),
                            top=f"{name}_tb", dut=name))
        for module in modules:
            dut_list = unit / "dut.f"
            runs.append(Run(name=f"unit/{name}/{module.stem}", kind="cocotb",
                            filelist=str(dut_list.relative_to(root)),
                            top=name, module=module.stem,
                            module_dir=str(unit.relative_to(root))))
        if not tb_list.exists() and not modules:
            runs.append(Run(name=f"unit/{name}", kind="empty", filelist="", top=""))

    # Find top-level cocotb tests, one simulator run each so that they spread
    # over the workers, and start them ahead of the shorter unit runs
    test_root = root / "dv" / "tests"
    top_runs = []
    for module in sorted(test_root.glob("test_*.py")):
        group = f"tests/{module.stem}"
        base = Run(name=group, kind="cocotb", filelist=TOP_FILELIST, top=TOP_MODULE,
                   module=module.stem, module_dir=str(test_root.relative_to(root)), group=group)
        tests = TEST_PATTERN.findall(module.read_text())
        if not tests:
            top_runs.append(base)
        for test in tests:
            pattern = rf"^{re.escape(module.stem)}\.{re.escape(test)}\b"
            top_runs.append(Run(**{**base.__dict__, "name": f"{group}.{test}",
                                    "test_filter": pattern, "test": test}))
    top_runs.sort(key=lambda run: long_rank(run.name.removeprefix("tests/")))
    return top_runs + runs


def select(runs, names):
    if not names:
        return runs
    chosen = []
    for wanted in names:
        matched = False
        for run in runs:
            if run.group and wanted in (run.group, run.name):
                chosen.append(run)
                matched = True
            elif wanted == run.name:
                chosen.append(run)
                matched = True
            elif run.kind == "cocotb" and not run.group and wanted.startswith(run.name + "."):
                test = wanted[len(run.name) + 1:]
                pattern = rf"^{re.escape(run.module)}\.{re.escape(test)}\b"
                chosen.append(Run(**{**run.__dict__, "test_filter": pattern}))
                matched = True
        if not matched:
            chosen.append(Run(name=wanted, kind="missing", filelist="", top=""))
    return chosen


def read_known_issues(path):
    issues = {}
    problems = []
    if not path.exists():
        return issues, problems
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            problems.append(f"{path}:{number}: {parts[0]} has no reason")
            continue
        issues[parts[0]] = parts[1]
    return issues, problems


def make_command(root, target, variables):
    command = ["make", "-s", "--no-print-directory", "-C", str(root), target]
    command += [f"{key}={value}" for key, value in variables.items()]
    return command


def execute(command, log_path, timeout):
    log_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        # Start a process group so that a time-out ends the simulator too
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def parse_results(path, prefix):
    results = []
    tree = ElementTree.parse(path)
    for case in tree.iter("testcase"):
        name = f"{prefix}.{case.get('name')}"
        seconds = float(case.get("time", 0) or 0)
        if case.find("failure") is not None or case.find("error") is not None:
            node = case.find("failure")
            if node is None:
                node = case.find("error")
            results.append(Result(name, "fail", seconds, detail=node.get("message", "")))
        elif case.find("skipped") is not None:
            results.append(Result(name, "skip", seconds))
        else:
            results.append(Result(name, "pass", seconds))
    return results


def build_top(root, out_dir, jobs, timeout):
    # Compile the top level once for every top-level run of this call
    build_dir = out_dir / "top"
    log_path = out_dir / "top-build.log"
    print(f"test: building {TOP_MODULE} once for the top-level tests, log "
          f"{os.path.relpath(log_path, root)}", flush=True)
    command = make_command(root, "sim-top-build", {
        "TOP_BUILD": str(build_dir), "FILELIST": TOP_FILELIST, "TOPLEVEL": TOP_MODULE,
        "TOP_BUILD_JOBS": jobs})
    code, seconds = execute(command, log_path, timeout)
    print(f"test: top-level build {'done' if code == 0 else 'FAILED'} in {seconds:.0f} s",
          flush=True)
    return build_dir if code == 0 else None


def run_one(run, root, out_dir, seed, timeout, top_build=None):
    log_path = out_dir / f"{run.name}.log"
    relative_log = os.path.relpath(log_path, root)
    outcome = Outcome(run)

    if run.kind == "missing":
        outcome.results.append(Result(run.name, "error", detail="no such test"))
        return outcome
    if run.kind == "empty":
        outcome.results.append(Result(run.name, "error", detail="no tb.f and no test_*.py"))
        return outcome
    if not (root / run.filelist).exists():
        outcome.results.append(Result(run.name, "error", detail=f"missing {run.filelist}"))
        return outcome

    # Run a unit testbench
    if run.kind == "unit":
        command = make_command(root, "sim-unit", {
            "FILELIST": run.filelist, "TOP": run.top, "DUT": run.dut, "SEED": seed})
        code, seconds = execute(command, log_path, timeout)
        if code is None:
            status, detail = "timeout", f"no end within {timeout} s"
        else:
            first_error = log_has_errors(log_path)
            if code == 0 and not first_error:
                status, detail = "pass", ""
            else:
                status, detail = "fail", first_error or f"make exit {code}"
        outcome.results.append(Result(run.name, status, seconds, relative_log, detail))
        return outcome

    # Run a cocotb module and read its results file
    results_path = out_dir / f"{run.name}.results.xml"
    if results_path.exists():
        results_path.unlink()
    pythonpath = os.pathsep.join([str(root / "dv"), str(root / run.module_dir)])
    variables = {
        "FILELIST": run.filelist, "TOPLEVEL": run.top, "MODULE": run.module,
        "TEST_PYTHONPATH": pythonpath, "RESULTS": str(results_path), "SEED": seed}
    if run.test_filter:
        variables["TEST_FILTER"] = run.test_filter
    target = "sim-cocotb"
    if run.group and top_build is not None:
        if not top_build:
            outcome.results.append(Result(run.name, "error", 0.0,
                                          os.path.relpath(out_dir / "top-build.log", root),
                                          "the top-level build failed"))
            return outcome
        target = "sim-top-test"
        variables["TOP_BUILD"] = str(top_build)
    code, seconds = execute(make_command(root, target, variables), log_path, timeout)
    if code is None:
        outcome.results.append(Result(run.name, "timeout", seconds, relative_log,
                                      f"no end within {timeout} s"))
        return outcome
    cases = []
    if results_path.exists():
        try:
            cases = parse_results(results_path, run.group or run.name)
        except ElementTree.ParseError as error:
            outcome.results.append(Result(run.name, "error", seconds, relative_log,
                                          f"unreadable results: {error}"))
            return outcome
    for case in cases:
        case.log = relative_log
    outcome.results.extend(cases)
    if not cases:
        outcome.results.append(Result(run.name, "error", seconds, relative_log,
                                      f"no test results (exit {code})"))
    elif code != 0:
        detail = log_has_errors(log_path) or f"make exit {code}"
        outcome.results.append(Result(run.name, "fail", seconds, relative_log,
                                      f"after the tests: {detail}"))
    return outcome


def log_has_errors(path):
    # Return the first error line of the simulator, if any
    pattern = re.compile(r"^\s*(ERROR|FATAL|%Error)\b")
    with open(path, errors="replace") as log:
        for line in log:
            if pattern.match(line):
                return line.strip()
    return ""


def main():
    parser = argparse.ArgumentParser(description="Run unit and top-level tests.")
    parser.add_argument("names", nargs="*", help="tests or runs to run (default all)")
    parser.add_argument("--root", default=".", help="work tree to test")
    parser.add_argument("--out", default=None, help="folder for logs and results")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", 3600)),
                        help="seconds allowed for one simulator run")
    parser.add_argument("--known-issues", default="dv/known_issues.txt")
    parser.add_argument("--report", default=None, help="JSON report (default OUT/report.json)")
    parser.add_argument("--list", action="store_true", help="list the runs and stop")
    parser.add_argument("--top-sim", choices=["compiled", "event"],
                        default=os.environ.get("TOP_SIM", "compiled"),
                        help="run the top-level tests on one compiled build (default), or "
                             "compile each in the event-driven simulator")
    args = parser.parse_args()

    # Let the simulator runs find the tools of this Python environment
    os.environ["PATH"] = os.pathsep.join([str(Path(sys.executable).parent),
                                          os.environ.get("PATH", "")])

    root = Path(args.root).resolve()
    out_dir = Path(args.out).resolve() if args.out else root / "build" / "test"
    report_path = Path(args.report).resolve() if args.report else out_dir / "report.json"

    runs = select(discover(root), args.names)
    if args.list:
        for run in runs:
            print(f"{run.kind:7} {run.name}")
        return 0

    issues, problems = read_known_issues(root / args.known_issues)
    for problem in problems:
        print(f"test: known-issues list: {problem}")

    # Run everything
    units = sum(1 for run in runs if run.kind == "unit")
    print(f"test: {len(runs)} runs ({units} unit testbenches, "
          f"{len(runs) - units} cocotb modules or others), seed {args.seed}", flush=True)
    # Take the digest of the sources ahead of the top-level build, which reads them
    sources = fingerprint(root, args.top_sim)

    # Build the top level once, unless it starts from X, which needs the event-driven run
    top_build = None
    from_x = os.environ.get("RANDOM_START", "1") == "0"
    if any(run.group for run in runs) and args.top_sim == "compiled" and not from_x:
        top_build = build_top(root, out_dir, args.jobs, args.timeout) or ""

    results = []
    finished = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, run, root, out_dir, args.seed, args.timeout,
                               top_build): run
                   for run in runs}
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            finished.append({"name": outcome.run.name, "filter": outcome.run.test_filter,
                             "statuses": [result.status for result in outcome.results]})
            for result in outcome.results:
                tag = {"pass": "PASS", "fail": "FAIL", "error": "ERROR",
                       "timeout": "TIMEOUT", "skip": "SKIP"}[result.status]
                if result.status != "pass" and result.name in issues:
                    tag = "KNOWN"
                line = f"{tag:7} {result.name} ({result.seconds:.1f} s)"
                if result.detail:
                    line += " " + result.detail.strip().splitlines()[0]
                if result.status != "pass" and result.log:
                    line += f" log {result.log}"
                print(line, flush=True)
                results.append(result)

    # Apply the known-issues list
    passed = [r for r in results if r.status == "pass"]
    skipped = [r for r in results if r.status == "skip"]
    bad = [r for r in results if r.status not in ("pass", "skip")]
    known = [r for r in bad if r.name in issues]
    unexpected = [r for r in bad if r.name not in issues]
    fixed = [r for r in passed if r.name in issues]
    seen = {r.name for r in results}
    absent = [name for name in issues if name not in seen]

    # Record the sources only when they did not change during the run, so that
    # the mutant runs can take a pass from this report
    if fingerprint(root, args.top_sim) != sources:
        sources = None
    report = {"seed": args.seed, "results": [r.__dict__ for r in results],
              "known_issues": issues, "sources": sources, "runs": finished}
    report_path.parent.mkdir(parents=True, exist_ok=True)
    report_path.write_text(json.dumps(report, indent=1))

    for result in unexpected:
        print(f"test: failed: {result.name} ({result.status})")
    if known:
        print(f"test: {len(known)} known issues failed as listed: "
              + ", ".join(r.name for r in known))
    if fixed:
        print(f"test: {len(fixed)} listed as known issues but passed: "
              + ", ".join(r.name for r in fixed))
    if absent and not args.names:
        print(f"test: {len(absent)} listed as known issues but not run: " + ", ".join(absent))
    if skipped:
        print(f"test: {len(skipped)} skipped by the tests themselves: "
              + ", ".join(r.name for r in skipped))
    if not results:
        print("test: no tests found")
    if problems:
        print("test: the known-issues list has lines without a reason")

    summary = f"test: {len(passed)} passed, {len(unexpected)} failed"
    if skipped:
        summary += f", {len(skipped)} skipped"
    print(summary, flush=True)
    return 1 if unexpected or not results or problems else 0


if __name__ == "__main__":
    sys.exit(main())

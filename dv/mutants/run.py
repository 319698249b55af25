#!/usr/bin/env python3
"""Mutant runs"""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import draw  # noqa: E402
import run_tests  # noqa: E402

LINKED = ["Makefile", "tools", "dv", "syn", "formal"]


def read_list(path):
    if not path.exists():
        return None
    names = []
    for line in path.read_text().splitlines():
        text = line.split("#")[0].strip()
        if text:
            names.append(text.split()[0])
    return names


def read_waivers(path):
    waivers = {}
    if path.exists():
        for line in path.read_text().splitlines():
            text = line.strip()
            if text and not text.startswith("#"):
                parts = text.split(None, 1)
                waivers[parts[0]] = parts[1] if len(parts) > 1 else ""
    return waivers


def read_times(path):
    # Seconds of each row in a results file, to start the longest first
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) > 4 and fields[4].isdigit():
                times[fields[0]] = int(fields[4])
    return times


def make_tree(root, work):
    # Copy rtl/ and link the rest, so that file lists resolve into the copy
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(root / "rtl", work / "rtl")
    for name in LINKED:
        if (root / name).exists():
            (work / name).symlink_to(root / name)


def squeeze(text):
    # Compare code without comments or white space, so reformatting keeps rows
    return "".join(text.split("//")[0].split())


def locate(lines, row):
    # Find the drawn statement, where it was or nearest to it. A statement
    # that the formatter split over several lines is matched as a whole.
    number = int(row["line"])
    old = squeeze(row["old"])
    matches = []
    for index in range(len(lines)):
        joined = ""
        for span in range(1, 7):
            if index + span > len(lines):
                break
            joined += squeeze(lines[index + span - 1])
            if joined == old:
                matches.append((index + 1, span))
                break
            if not old.startswith(joined):
                break
    if not matches:
        return None
    return min(matches, key=lambda found: abs(found[0] - number))


def apply(work, row):
    path = work / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    found = locate(lines, row)
    if found is None:
        return None
    number, span = found
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    comment = ""
    if "//" in line:
        comment = " //" + line.split("//", 1)[1].rstrip("\n")
    lines[number - 1:number - 1 + span] = [f"{indent}{row['new']}{comment}\n"]
    path.write_text("".join(lines))
    return number


def find_run(root, test):
    runs = run_tests.select(run_tests.discover(root), [test])
    return runs[0] if runs else None


def build(root, run, log):
    command = run_tests.make_command(root, "sim-build",
                                     {"FILELIST": run.filelist, "TOP": run.top})
    code, _ = run_tests.execute(command, log, 600)
    return code == 0


def run_test(root, test, out, timeout, seed, stop_early=False):
    run = find_run(root, test)
    if stop_early and run is not None and run.kind == "unit":
        return run_unit(root, run, out, timeout, seed)
    report = out / "report.json"
    command = [sys.executable, str(HERE.parent / "run_tests.py"), "--root", str(root),
               "--out", str(out), "--known-issues", "/dev/null", "--jobs", "1",
               "--seed", str(seed), "--timeout", str(timeout), test]
    with open(out.parent / f"{out.name}.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL)
    if not report.exists():
        return "error", "the test runner wrote no report"
    results = json.loads(report.read_text())["results"]
    statuses = {result["status"] for result in results}
    if "fail" in statuses:
        failed = [r["name"] for r in results if r["status"] == "fail"]
        return "fail", ", ".join(failed)
    if "timeout" in statuses:
        return "timeout", ""
    if "error" in statuses or not results:
        return "error", "; ".join(r["detail"] for r in results if r["status"] == "error")
    return "pass", ""


# An error line of the simulator, which fails a unit testbench (as in run_tests.py)
ERROR_LINE = re.compile(r"^\s*(ERROR|FATAL|%Error)\b")


def stop(process):
    # End the simulator too, which runs in the make's process group
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    process.wait()


def run_unit(root, run, out, timeout, seed):
    # Run a unit testbench as the test runner does, but stop it at its first
    # error line. The runner fails a testbench on any such line, so the rest of
    # the run cannot change the outcome, and a killed row ends minutes sooner.
    out.mkdir(parents=True, exist_ok=True)
    log_path = out / f"{run.name.replace('/', '_')}.log"
    command = run_tests.make_command(root, "sim-unit", {
        "FILELIST": run.filelist, "TOP": run.top, "DUT": run.dut, "SEED": seed})
    start = time.monotonic()
    with open(log_path, "w") as log, open(log_path, errors="replace") as reader:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        pending = ""
        while True:
            code = process.poll()
            pending += reader.read()
            *lines, pending = pending.split("\n")
            for line in lines:
                if ERROR_LINE.match(line):
                    stop(process)
                    return "fail", f"{run.name}: {line.strip()} (stopped at this first error)"
            if code is not None:
                break
            if time.monotonic() - start > timeout:
                stop(process)
                return "timeout", f"no end within {timeout} s"
            time.sleep(0.5)
    first_error = run_tests.log_has_errors(log_path)
    if code == 0 and not first_error:
        return "pass", ""
    return "fail", f"{run.name}: {first_error or f'make exit {code}'}"


def mutate_one(root, row, work_root, timeout, seed, proof_timeout):
    start = time.monotonic()
    ident, status, detail = mutate(root, row, work_root, timeout, seed, proof_timeout)
    return ident, status, detail, time.monotonic() - start


def mutate(root, row, work_root, timeout, seed, proof_timeout):
    ident = row["id"]
    work = work_root / ident
    test = row["test"]
    if test in ("", "-"):
        return ident, "no test", "the row names no test"
    make_tree(root, work)
    number = apply(work, row)
    if number is None:
        return ident, "line gone", f"{row['file']} no longer holds the drawn line"
    run = find_run(work, test)
    if run is None or run.kind in ("missing", "empty"):
        return ident, "no test", f"{test} not found"
    if not build(work, run, work / "build.log"):
        return ident, "does not build", f"see {work / 'build.log'}"
    status, detail = run_test(work, test, work / "test", timeout, seed, stop_early=True)
    if status == "fail":
        return ident, "killed", detail
    if status == "pass":
        # Run the equivalence proof of a survivor that has one
        import equiv
        if equiv.job_for(ident) is None:
            return ident, "survived", ""
        proof, detail = equiv.prove(root, row, work_root / "equiv" / ident, proof_timeout)
        if proof == "equivalent":
            return ident, "equivalent", f"proved by {detail}"
        return ident, "survived", f"equivalence {proof}: {detail}"
    if status == "timeout":
        return ident, "timed out", "a wall-clock time-out is no kill"
    return ident, "could not run", detail


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("ids", nargs="*", help="rows to run (default: enabled units)")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--proof-timeout", type=int, default=1800,
                        help="wall-clock limit of an equivalence proof")
    parser.add_argument("--work", default="build/mutants", help="folder for the copies")
    parser.add_argument("--results", default=None, help="write the outcome of each row here")
    parser.add_argument("--test", default=None,
                        help="run the chosen rows against this test instead of their own")
    args = parser.parse_args()
    started = time.monotonic()

    root = Path(args.root).resolve()
    rows = draw.read_table(root / args.table)
    if not rows:
        print(f"mutants: no table at {args.table}")
        return 1
    enabled = read_list(root / args.enabled)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
        if args.test:
            rows = [{**row, "test": args.test} for row in rows]
    elif not args.all:
        if enabled is None:
            print(f"mutants: no {args.enabled}")
            return 1
        rows = [row for row in rows if row["unit"] in enabled]
    if not rows:
        print("mutants: no rows to run")
        return 1
    waivers = read_waivers(root / args.waivers)
    work_root = root / args.work

    # Order the work longest first, by the times of the last recorded results
    estimate = read_times(root / "dv" / "mutants" / "results.tsv")
    tests = sorted({row["test"] for row in rows if row["test"] not in ("", "-")},
                   key=lambda test: -sum(estimate.get(row["id"], 60) for row in rows
                                         if row["test"] == test))
    print(f"mutants: {len(rows)} rows on {len(tests)} tests, {args.jobs} at a time", flush=True)
    outcomes = {}
    seconds = {}
    for row in rows:
        if row["test"] in ("", "-"):
            outcomes[row["id"]] = ("no test", "the row names no test")

    # Take a baseline from the last make test where it ran these very sources
    # with the same seed and passed, since a rerun would only repeat it
    top_sim = os.environ.get("TOP_SIM", "compiled")
    test_report = root / "build" / "test" / "report.json"
    shown_report = os.path.relpath(test_report, root)
    passes, unusable = run_tests.read_passes(root, args.seed, top_sim, test_report)
    if unusable:
        print(f"mutants: every baseline runs here, because {shown_report} {unusable}",
              flush=True)

    def baseline(test):
        runs = run_tests.select(run_tests.discover(root), [test])
        if run_tests.passed_before(runs, passes):
            return "pass", (f"(taken from {shown_report}, where make test passed it on the "
                            "same sources)")
        if not unusable:
            print(f"mutants: baseline {test} runs here, because {shown_report} has no pass of it",
                  flush=True)
        out = work_root / "baseline" / test.replace("/", "_")
        if out.exists():
            shutil.rmtree(out)
        out.mkdir(parents=True)
        status, detail = run_test(root, test, out, args.timeout, args.seed)
        return status, detail or "(run here)"

    # Check that each named test passes on the unchanged design, then start
    # its rows as soon as it has passed
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {pool.submit(baseline, test): ("baseline", test) for test in tests}
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, name = pending.pop(future)
                if kind == "baseline":
                    status, detail = future.result()
                    print(f"mutants: baseline {name}: {status} {detail}".rstrip(), flush=True)
                    mine = sorted((row for row in rows if row["test"] == name),
                                  key=lambda row: -estimate.get(row["id"], 60))
                    for row in mine:
                        if status != "pass":
                            outcomes[row["id"]] = ("could not run",
                                                   f"{name} fails without the mutant")
                            print(f"mutants: {row['id']} could not run: {name} fails "
                                  f"without it", flush=True)
                        else:
                            pending[pool.submit(mutate_one, root, row, work_root, args.timeout,
                                                args.seed, args.proof_timeout)] = ("row", row["id"])
                    continue
                ident, status, detail, spent = future.result()
                outcomes[ident] = (status, detail)
                seconds[ident] = spent
                print(f"mutants: {ident} {status} ({spent:.0f} s) {detail}".rstrip(),
                      flush=True)

    # Record each row's outcome
    if args.results:
        results_path = root / args.results
        results_path.parent.mkdir(parents=True, exist_ok=True)
        with open(results_path, "w") as results:
            results.write("# Written by dv/mutants/run.py --results. The rows are the deliberate\n"
                          "# test bugs of dv/mutants/mutants.tsv, each applied to a copy of rtl/.\n")
            results.write("id\tunit\ttest\tresult\tseconds\tdetail\n")
            for row in rows:
                status, detail = outcomes[row["id"]]
                if status == "survived" and row["id"] in waivers:
                    status = "survived, waived"
                spent = f"{seconds[row['id']]:.0f}" if row["id"] in seconds else "-"
                results.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{status}\t"
                              f"{spent}\t{detail or '-'}\n")

    # Summarize
    counts = {}
    for row in rows:
        status = outcomes[row["id"]][0]
        if status == "survived" and row["id"] in waivers:
            status = "survived, waived"
        counts[status] = counts.get(status, 0) + 1
    for row in rows:
        status, _ = outcomes[row["id"]]
        if status == "survived":
            reason = waivers.get(row["id"])
            note = f" (waived: {reason})" if reason else ""
            print(f"mutants: survivor {row['id']} {row['file']}:{row['line']} "
                  f"{row['old']!r} -> {row['new']!r}{note}")
    if len([ident for ident in waivers]) > 2:
        print("mutants: more than two survivors are waived")
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"mutants: {summary}")
    print(f"mutants: {time.monotonic() - started:.0f} s with {args.jobs} jobs")
    clean = all(outcomes[row["id"]][0] in ("killed", "equivalent") or
                (outcomes[row["id"]][0] == "survived" and row["id"] in waivers)
                for row in rows)
    return 0 if clean and len(waivers) <= 2 else 1


if __name__ == "__main__":
    os.environ.setdefault("PYTHONDONTWRITEBYTECODE", "1")
    sys.exit(main())

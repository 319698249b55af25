#!/usr/bin/env python3
"""Mutant runs"""

import argparse
import concurrent.futures
import json
import os
import shutil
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


def run_test(root, test, out, timeout, seed):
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


def mutate_one(root, row, work_root, timeout, seed):
    start = time.monotonic()
    ident, status, detail = mutate(root, row, work_root, timeout, seed)
    return ident, status, detail, time.monotonic() - start


def mutate(root, row, work_root, timeout, seed):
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
    status, detail = run_test(work, test, work / "test", timeout, seed)
    if status == "fail":
        return ident, "killed", detail
    if status == "pass":
        # Run the equivalence proof of a survivor that has one
        import equiv
        if equiv.job_for(ident) is None:
            return ident, "survived", ""
        proof, detail = equiv.prove(root, row, work_root / "equiv" / ident, timeout)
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

    # Check that each named test passes on the unchanged design
    tests = sorted({row["test"] for row in rows if row["test"] not in ("", "-")})
    baseline_bad = set()

    def baseline(test):
        out = work_root / "baseline" / test.replace("/", "_")
        if out.exists():
            shutil.rmtree(out)
        out.mkdir(parents=True)
        return test, run_test(root, test, out, args.timeout, args.seed)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, (status, detail) in pool.map(baseline, tests):
            print(f"mutants: baseline {test}: {status} {detail}".rstrip(), flush=True)
            if status != "pass":
                baseline_bad.add(test)

    # Run the rows
    print(f"mutants: {len(rows)} rows", flush=True)
    outcomes = {}
    seconds = {}
    runnable = [row for row in rows if row["test"] not in baseline_bad]
    for row in rows:
        if row["test"] in baseline_bad:
            outcomes[row["id"]] = ("could not run", f"{row['test']} fails without the mutant")
            print(f"mutants: {row['id']} could not run: {row['test']} fails without it",
                  flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(mutate_one, root, row, work_root, args.timeout, args.seed)
                   for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            ident, status, detail, spent = future.result()
            outcomes[ident] = (status, detail)
            seconds[ident] = spent
            print(f"mutants: {ident} {status} ({spent:.0f} s) {detail}".rstrip(), flush=True)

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

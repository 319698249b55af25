#!/usr/bin/env python3
"""Planted-bug runs of the job queue proof"""

import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Task and assertion prefix of each group, the split proof unless named here
SPLIT_FILE = "formal/um_jobq_order.sby"
OTHER_TASKS = {"desc": ("formal/um_jobq_desc.sby", "prove", "desc_"),
               "reread": ("formal/um_seq_reread.sby", "prove", "reread_")}
COPIED = ["rtl", "formal"]


def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            sys.exit(f"formal-mutants: bad row in {path}: {line}")
        rows.append(dict(zip(["id", "group", "file", "line", "old", "new"], fields)))
    return rows


def apply(work, row):
    # Apply the edit on its own line only, and refuse a row that no longer matches
    path = work / row["file"]
    lines = path.read_text().split("\n")
    number = int(row["line"])
    text = lines[number - 1]
    if text.count(row["old"]) != 1:
        return f"line {number} of {row['file']} does not hold the old text once"
    lines[number - 1] = text.replace(row["old"], row["new"])
    path.write_text("\n".join(lines))
    return None


def task_of(group):
    return OTHER_TASKS.get(group, (SPLIT_FILE, group, f"holds_{group}"))


def make_bounded(path, depth):
    # Turn the task's proof into a bounded run from reset
    text = path.read_text()
    text = re.sub(r"^((?:\w+: )?)mode prove$", r"\1mode bmc", text, flags=re.M)
    text = re.sub(r"^((?:\w+: )?)depth 1$", rf"\g<1>depth {depth}", text, flags=re.M)
    path.write_text(text)


def classify(log_text, group, bounded):
    # Name the result from the summary lines that sby writes at its end
    done = re.findall(r"DONE \(([A-Z]+), rc=", log_text)
    status = done[-1] if done else "NONE"
    failed = re.findall(r"failed assertion (\S+)", log_text)
    prefix = task_of(group)[2]
    own = [name for name in failed if name.split(".")[-1].startswith(prefix)]
    if status == "PASS":
        return ("not reached" if bounded else "survived"), status
    if status == "FAIL" and own and "trace:" in log_text:
        steps = re.findall(r"failed assertion \S+ at \S+ step (\d+)", log_text)
        result = f"killed from reset in cycle {steps[-1]}" if steps else "killed from reset"
        return result, status
    if status == "UNKNOWN" and own and "trace [induction]" in log_text:
        return "killed in the induction step", status
    return "no result", status


def process_time(log_text):
    found = re.findall(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log_text)
    return int(found[-1]) if found else -1


def run_one(row, out, limit, bounded):
    print(f"formal-mutants: {row['id']} ({row['group']}) started", flush=True)
    work = out / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(name, work / name)
    log_path = out / f"{row['id']}.log"
    problem = apply(work, row)
    start = time.time()
    if problem:
        log_path.write_text(f"formal-mutants: {problem}\n")
        return row, "no result", "EDIT", 0, -1
    sby_file, task, _ = task_of(row["group"])
    if bounded:
        make_bounded(work / sby_file, bounded)
    command = ["timeout", "-k", "30", str(limit), "sby", "-f", "-d", "work", sby_file, task]
    with open(log_path, "w") as log:
        code = subprocess.call(command, cwd=work, stdout=log, stderr=subprocess.STDOUT)
    seconds = int(time.time() - start)
    text = log_path.read_text(errors="replace")
    result, status = classify(text, row["group"], bounded)
    if code in (124, 137):
        result, status = "no result", "TIMEOUT"
    return row, result, status, seconds, process_time(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table")
    parser.add_argument("out")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=1500, help="seconds for one task")
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--bounded", type=int, default=0,
                        help="run a bounded check of this many cycles from reset instead")
    args = parser.parse_args()

    for tool in ["sby", "yosys", "yosys-smtbmc", "timeout"]:
        if shutil.which(tool) is None:
            sys.exit(f"formal-mutants: {tool} not found")

    rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        sys.exit("formal-mutants: no mutant to run")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Run the tasks, and report each as it ends
    started = time.time()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for row in rows:
            futures.append(pool.submit(run_one, row, out, args.limit, args.bounded))
        for future in concurrent.futures.as_completed(futures):
            row, result, status, seconds, cpu = future.result()
            results.append((row, result, status, seconds, cpu))
            print(f"formal-mutants: {row['id']} ({row['group']}) {result}, sby {status}, "
                  f"{seconds} s wall, {cpu} s processor", flush=True)

    # Write the results in table order, keeping the rows of mutants not run here
    lines = {}
    results_path = out / "results.tsv"
    if args.only and results_path.exists():
        for line in results_path.read_text().splitlines()[1:]:
            lines[line.split("\t")[0]] = line
    results.sort(key=lambda item: item[0]["id"])
    for row, result, status, seconds, cpu in results:
        lines[row["id"]] = f"{row['id']}\t{row['group']}\t{result}\t{status}\t{seconds}\t{cpu}"
    with open(results_path, "w") as table:
        table.write("id\tgroup\tresult\tstatus\twall_s\tprocess_s\n")
        for key in sorted(lines):
            table.write(lines[key] + "\n")
    killed = sum(1 for item in results if item[1].startswith("killed"))
    print(f"formal-mutants: {killed} of {len(results)} killed in {int(time.time() - started)} s, "
          f"results in {out / 'results.tsv'}")
    for row, result, status, _, _ in results:
        if not result.startswith("killed"):
            print(f"formal-mutants:   {row['id']} ({row['group']}) {result} ({status})")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())

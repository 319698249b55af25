#!/usr/bin/env python3
"""Mutant equivalence proofs"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import draw  # noqa: E402
import run  # noqa: E402

JOBS = HERE / "equiv"


def job_for(ident):
    for suffix in (".eqy", ".sby"):
        path = JOBS / f"{ident}{suffix}"
        if path.exists():
            return path
    return None


def prepare(root, row, work):
    # Lay out gold/ (rtl/ as it is), gate/ (the mutated copy) and equiv/
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    tree = work / "tree"
    tree.mkdir()
    shutil.copytree(root / "rtl", tree / "rtl")
    if run.apply(tree, row) is None:
        return False
    (work / "gate").symlink_to(tree / "rtl")
    (work / "gold").symlink_to(root / "rtl")
    (work / "equiv").symlink_to(JOBS)
    return True


def rename_module(path):
    # A miter holds both versions, so the mutated module takes another name
    text = path.read_text()
    text = re.sub(r"^(\s*module\s+)(\w+)", r"\1\2_mutant", text, count=1, flags=re.M)
    path.write_text(text)


def prove(root, row, work, timeout):
    job = job_for(row["id"])
    if job is None:
        return "no proof", f"no job in {JOBS.relative_to(root)}"
    if not prepare(root, row, work):
        return "line gone", f"{row['file']} no longer holds the drawn line"
    log = work / "proof.log"
    if job.suffix == ".eqy":
        command = ["eqy", "-f", "-d", "eqy", str(job)]
    else:
        rename_module(work / "tree" / row["file"])
        # A job of several tasks runs each in a folder of its own
        command = ["sby", "-f", "--prefix", "sby", str(job)]
    try:
        with open(log, "w") as output:
            code = subprocess.run(command, cwd=work, stdout=output, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "not proved", f"time-out after {timeout} s, see {log}"
    text = log.read_text()
    if job.suffix == ".eqy":
        proved = code == 0 and "Successfully proved designs equivalent" in text
    else:
        verdicts = re.findall(r"DONE \((\w+)", text)
        proved = code == 0 and bool(verdicts) and all(verdict == "PASS" for verdict in verdicts)
    if proved:
        return "equivalent", f"{job.suffix[1:]} {job.name}"
    return "not proved", f"see {log}"


def main():
    parser = argparse.ArgumentParser(description="Prove surviving mutants equivalent.")
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants/equiv")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    root = Path(args.root).resolve()
    rows = {row["id"]: row for row in draw.read_table(root / args.table)}
    failed = 0
    for ident in args.ids:
        if ident not in rows:
            print(f"equiv: {ident} is not in {args.table}")
            failed += 1
            continue
        print(f"equiv: {ident} running", flush=True)
        status, detail = prove(root, rows[ident], root / args.work / ident, args.timeout)
        print(f"equiv: {ident} {status} ({detail})", flush=True)
        failed += status != "equivalent"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

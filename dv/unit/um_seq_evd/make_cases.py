#!/usr/bin/env python3
"""Write the EVD sequence testbench cases from the reference model."""

import argparse
import collections
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "um_evd"))

from evd_groups import ROOT, Recorder  # noqa: E402
from um_model import evd, job  # noqa: E402

SEED = 20261230
ORDERS = range(2, 9)

# Case file: the job count, then per job a header word (order in bits 3:0,
# shift_sel in 4, deflation shift d in 13:8, cap in 22:16, label in 31:24 and
# the number of item words in 63:32), the N x N loaded words ({im, re}) and
# the items. The kind of an item is in bits 63:60:
#   1 group: kind code in 5:0, k in 8:6, s in 11:9, t in 14:12, value PEs in
#     19:15 and basis PEs in 24:20, then four words: V elements read, V
#     elements written (bit 8r + c), scalar writes in 31:0 with direction
#     reads in 47:32 and direction writes in 63:48, and scalar reads in 31:0
#     with left-basis columns in 39:32
#   2 write: memory in 59:58 (0 V, 1 L, 2 scalar), part in 57 (1 for im),
#     row in 56:54, column or scalar entry in 53:49, the written word in 26:0
#   3 decision: payload in 15:0, done in 16, flags in 31:24, iterations in
#     39:32
#   4 snapshot: 1 after the reduction, 2 at the end, then N x N words of V
#     and N x N words of L
#   5 end: iterations in 7:0, flags in 15:8, the load unit's flags in 23:16
ITEM_GROUP = 1
ITEM_WRITE = 2
ITEM_DECISION = 3
ITEM_SNAPSHOT = 4
ITEM_END = 5

MEM_V = 0
MEM_L = 1
MEM_S = 2

KIND = {"TC2R": 26, "TR2Z": 27, "SHIFT": 28, "CHAIN": 29, "REPLAY": 30, "UNSHIFT": 31,
        "CC2R": 32, "CR2Z": 33, "MU": 34, "WMID": 35, "WRAD": 36, "WPICK": 37, "DEFL": 38}
REDUCTION = {"TC2R", "TR2Z", "CC2R", "CR2Z"}
LABELS = {"covariance": 0, "hermitian": 1, "diagonal": 2, "zero": 3, "capped": 4,
          "toeplitz": 5, "repeated": 6, "lowrank": 7}


def group_state(context):
    """The last group of a model run and the state of the context after it."""
    return (context.trace[-1], [[list(w) for w in row] for row in context.value],
            [[list(w) for w in row] for row in context.left], list(context.scalars))


def group_args(group, window_hi):
    """(k, s, t) of a group as the generator names it."""
    name, args = group.name, group.args
    if name in ("TC2R", "CC2R"):
        return args[1], args[0], args[0]
    if name in ("TR2Z", "CR2Z"):
        return args[2], args[0], args[1]
    if name in ("MU", "WMID", "WRAD"):
        return args[0], 0, 0
    if name == "WPICK":
        return args[0], args[1], 0
    if name in ("SHIFT", "UNSHIFT"):
        return 0, args[0], args[1]
    if name == "CHAIN":
        return args[0], 0, window_hi
    return args[0], 0, 0


def spec_pes(group, n, window_hi):
    """Value and basis PEs of a group by the group tables of the EVD chapter."""
    name, args = group.name, group.args
    if name == "TC2R":
        return n - args[1], n
    if name == "TR2Z":
        return 2 * (n - args[2]) - 1, 2 * n
    if name == "CC2R":
        r, k = args
        return n - k - 1 + (1 if r == k + 1 else 0), 0
    if name == "CR2Z":
        return 2 * (n - args[2] - 1), 0
    if name in ("SHIFT", "UNSHIFT"):
        return args[1] - args[0] + 1, 0
    if name == "CHAIN":
        return (3 if args[0] + 2 <= window_hi else 2), 2 * n
    if name == "REPLAY":
        return 2, 0
    if name == "DEFL":
        return 0, 0
    return 1, 0


def mask_of(elements):
    mask = 0
    for r, c in elements:
        mask |= 1 << (8 * r + c)
    return mask


def bits(entries):
    mask = 0
    for entry in entries:
        mask |= 1 << entry
    return mask


def written_parts(group):
    """(row, column, part) of every value part that a group writes."""
    parts = []
    for r, c in sorted(group.writes):
        if group.name in REDUCTION or group.name == "DEFL":
            pivot = group.name == "TR2Z" and (r, c) == (group.args[0], group.args[2])
            parts += [(r, c, 0)] if pivot else [(r, c, 0), (r, c, 1)]
        else:
            parts.append((r, c, 0))
    return parts


def write_item(memory, part, row, col, word):
    return ((ITEM_WRITE << 60) | (memory << 58) | (part << 57) | (row << 54) | (col << 49)
            | word)


def snapshot(which, value, left, n):
    lines = [(ITEM_SNAPSHOT << 60) | which]
    lines += [value[r][c][1] << 27 | value[r][c][0] for r in range(n) for c in range(n)]
    lines += [left[r][c][1] << 27 | left[r][c][0] for r in range(n) for c in range(n)]
    return lines


def model_job(label, matrix, shift, cap, defl_shift, recorder, summary):
    """Header, input and items of one model run."""
    n = matrix.shape[0]
    desc, data = job.make_job(matrix, mode=job.MODE_EVD, iter_cap=cap, shift_sel=shift)
    loaded = job.load(desc, data)
    assert loaded.status == job.ST_OK, (label, loaded.status)
    recorder.groups.clear()
    result = evd.run(loaded.words, n, shift, cap, defl_shift)

    items = []
    groups = iter(recorder.groups)
    window_hi = 0
    reduced = False
    for entry in result.trace:
        if isinstance(entry, evd.Decision):
            if not reduced:
                items += snapshot(1, value, left, n)
                reduced = True
            items.append((ITEM_DECISION << 60) | entry.payload | int(entry.done) << 16
                         | entry.flags << 24 | entry.iterations << 32)
            window_hi = entry.hi
            summary["decisions"] += 1
            if entry.mask:
                summary["decisions with deflations"] += 1
                if entry.done:
                    summary["deflations in the last answer"] += 1
            continue
        group, value, left, scalars = next(groups)
        k, s, t = group_args(group, window_hi)
        vpes, bpes = spec_pes(group, n, window_hi)
        items.append((ITEM_GROUP << 60) | KIND[group.name] | k << 6 | s << 9 | t << 12
                     | vpes << 15 | bpes << 20)
        items.append(mask_of(group.reads))
        items.append(mask_of(group.writes))
        items.append(bits(group.scalar_writes) | bits(group.dir_reads) << 32
                     | bits(group.dir_writes) << 48)
        items.append(bits(group.scalar_reads) | bits(group.left) << 32)
        for r, c, part in written_parts(group):
            items.append(write_item(MEM_V, part, r, c, value[r][c][part]))
        for c in sorted(group.left):
            for r in range(n):
                for part in (0, 1):
                    items.append(write_item(MEM_L, part, r, c, left[r][c][part]))
        for entry_index in group.scalar_writes:
            items.append(write_item(MEM_S, 0, 0, entry_index, scalars[entry_index]))
        summary[f"{group.name} groups"] += 1
    assert next(groups, None) is None
    items += snapshot(2, result.value, result.left, n)
    items.append((ITEM_END << 60) | result.iterations | result.flags << 8 | loaded.flags << 16)

    summary[f"order {n} jobs"] += 1
    summary["iterations"] += result.iterations
    if result.flags & 1 << job.FLAG_ITER_CAP:
        summary["capped jobs"] += 1
    header = (n | shift << 4 | defl_shift << 8 | cap << 16 | LABELS[label] << 24
              | len(items) << 32)
    words = [w[1] << 27 | w[0] for row in loaded.words for w in row]
    return [header] + words + items


def covariance(n, rng, rank=None):
    columns = n if rank is None else rank
    h = rng.standard_normal((n, columns)) + 1j * rng.standard_normal((n, columns))
    return h @ h.conj().T / (2 * columns)


def hermitian(n, rng):
    a = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))
    return (a + a.conj().T) / 2


def repeated(n, rng):
    q, _ = np.linalg.qr(rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n)))
    values = np.repeat([1.5, -0.25, 0.75, 2.0], 2)[:n]
    return q @ np.diag(values) @ q.conj().T


TOEPLITZ = np.kron(np.eye(2), np.array([[2.0, 1, 0, 0], [1, 2, 1, 0], [0, 1, 2, 1],
                                        [0, 0, 1, 2]])).astype(complex)


def job_mix(rng):
    """(label, matrix, shift, cap) of every job."""
    mix = []
    for n in ORDERS:
        mix.append(("covariance", covariance(n, rng), evd.RAYLEIGH, evd.ITER_CAP_MAX))
        mix.append(("hermitian", hermitian(n, rng), evd.WILKINSON, evd.ITER_CAP_MAX))
    mix += [("diagonal", np.diag([-1.0, -2.0]).astype(complex), evd.RAYLEIGH, 1),
            ("diagonal", np.diag([3.0, -1.0, 0.5, 2.0, -4.0]).astype(complex), evd.WILKINSON,
             evd.ITER_CAP_MAX),
            ("zero", np.zeros((3, 3), dtype=complex), evd.RAYLEIGH, evd.ITER_CAP_MAX),
            ("capped", covariance(6, rng), evd.RAYLEIGH, 2),
            ("capped", hermitian(4, rng), evd.WILKINSON, 1),
            ("repeated", repeated(8, rng), evd.WILKINSON, evd.ITER_CAP_MAX),
            ("lowrank", covariance(7, rng, rank=3), evd.RAYLEIGH, evd.ITER_CAP_MAX),
            ("toeplitz", TOEPLITZ, evd.WILKINSON, evd.ITER_CAP_MAX),
            ("toeplitz", TOEPLITZ, evd.RAYLEIGH, evd.ITER_CAP_MAX)]
    return mix


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "dv" / "tests" / "cases" / "evd_seq_jobs.hex"))
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)
    recorder = Recorder(group_state)
    recorder.install()
    summary = collections.Counter()

    lines = []
    mix = job_mix(rng)
    for label, matrix, shift, cap in mix:
        lines += model_job(label, matrix, shift, cap, evd.DEFL_SHIFT_RESET, recorder, summary)
        print(f"make_cases: {label} N={matrix.shape[0]} shift {shift} cap {cap} done",
              flush=True)
    lines = [len(mix)] + lines

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with open(out, "w") as handle:
        handle.write("// Generated by dv/unit/um_seq_evd/make_cases.py from the reference model\n")
        for value in lines:
            handle.write(f"{value:016x}\n")
    for key in sorted(summary):
        print(f"make_cases: {key}: {summary[key]}")
    print(f"make_cases: wrote {len(lines)} words for {len(mix)} jobs to {out}")


if __name__ == "__main__":
    main()

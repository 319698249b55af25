#!/usr/bin/env python3
"""Write the EVD decision testbench cases from the reference model."""

import argparse
import collections
import random
from pathlib import Path

import numpy as np

from evd_groups import ROOT, Recorder
from um_model import evd, fp, job, qrd

SEED = 20261221
ORDERS = range(2, 9)
ITEM_WRITE = 1
ITEM_REQUEST = 2
LABELS = {"hermitian": 0, "covariance": 1, "diagonal": 2, "zero": 3, "hollow": 4,
          "toeplitz": 5, "repeated": 6, "lowrank": 7, "boundary": 8, "random": 9}

# Case file: the job count, then per job a header (order in bits 3:0, shift_sel
# in 4, deflation shift d in 13:8, kind in 23:16, cap in 30:24 and item count in
# 47:32) and its items of one word each. A write item has kind 1 in bits 63:60,
# the load mark in 59, the group end in 58, the row in 38:36, the column in
# 35:33 and the real part in 26:0. A request item has kind 2 and the expected
# answer: payload in 15:0, done in 16, flags in 31:24 and iterations in 39:32.


def group_writes(context):
    """Real parts that the last group of a model run wrote."""
    return [(r, c, context.value[r][c][0]) for r, c in sorted(context.trace[-1].writes)]


def layout_elements(n):
    """(row, column) of every bank and word of a context, in load order."""
    if n <= 4:
        return [[(b >> 2, b & 3) for b in range(16)]]
    words = []
    for pair in range(4):
        row_of = [2 * pair + (b >> 3) for b in range(16)]
        words.append([(r, ((b & 7) - r) % 8) for b, r in enumerate(row_of)])
    return words


def write_item(row, col, word, load=False, end=False):
    return ((ITEM_WRITE << 60) | (int(load) << 59) | (int(end) << 58) | (row << 36)
            | (col << 33) | word)


def request_item(decision):
    return ((ITEM_REQUEST << 60) | decision.payload | (int(decision.done) << 16)
            | (decision.flags << 24) | (decision.iterations << 32))


def load_items(value, n):
    """Load steps: every word of the context space, zero outside N x N."""
    items = []
    for elements in layout_elements(n):
        for index, (r, c) in enumerate(elements):
            word = value[r][c][0] if r < n and c < n else 0
            items.append(write_item(r, c, word, load=True, end=index == len(elements) - 1))
    return items


def header(n, shift, defl_shift, label, cap, count):
    return (n | (shift << 4) | (defl_shift << 8) | (LABELS[label] << 16) | (cap << 24)
            | (count << 32))


def model_job(label, matrix, shift, cap, defl_shift, recorder):
    """Items of a whole model run: the load, every group and every decision."""
    n = matrix.shape[0]
    desc, data = job.make_job(matrix, mode=job.MODE_EVD, iter_cap=cap, shift_sel=shift)
    loaded = job.load(desc, data)
    assert loaded.status == job.ST_OK, (label, loaded.status)
    recorder.groups.clear()
    result = evd.run(loaded.words, n, shift, cap, defl_shift)
    items = load_items(qrd.as_matrix(loaded.words, n), n)
    groups = iter(recorder.groups)
    decisions = []
    for entry in result.trace:
        if isinstance(entry, evd.Decision):
            items.append(request_item(entry))
            decisions.append(entry)
            continue
        writes = next(groups)
        for index, (r, c, word) in enumerate(writes):
            items.append(write_item(r, c, word, end=index == len(writes) - 1))
    assert next(groups, None) is None
    return [header(n, shift, defl_shift, label, cap, len(items))] + items, result, decisions


def crafted_job(label, n, diagonal, off, defl_shift, rng):
    """One decision on a given tridiagonal, with other elements random."""
    words = [[[0, 0] for _ in range(n)] for _ in range(n)]
    for r in range(n):
        for c in range(n):
            if r == c:
                words[r][c] = [diagonal[r], rng.getrandbits(27)]
            elif r == c + 1:
                words[r][c] = [off[c], rng.getrandbits(27)]
            else:
                words[r][c] = [random_word(rng), random_word(rng)]
    # The cap never ends a job at its first decision, so the answer is the window's
    context = evd._Context(words, n)
    mask, window, upper = context.window(defl_shift)
    decision = evd.Decision("WINDOW", mask=mask, upper=upper, iterations=0)
    if window is None:
        decision.done = True
    else:
        decision.lo, decision.hi = window
    items = load_items(words, n) + [request_item(decision)]
    cap = rng.randint(1, evd.ITER_CAP_MAX)
    return [header(n, 0, defl_shift, label, cap, len(items))] + items, decision


def random_word(rng, low=100, high=150):
    if rng.random() < 0.15:
        return 0
    return fp.pack(rng.getrandbits(1), rng.randint(low, high), rng.getrandbits(fp.FRAC_W))


def word_of(significand, exponent, sign=0):
    return fp.pack(sign, exponent, significand - fp.HIDDEN)


def aligned_sum(a, b):
    """S of the deflation test, to place e on the boundary."""
    exp_a, exp_b = fp.unpack(a)[1], fp.unpack(b)[1]
    top = max(exp_a, exp_b)
    total = 0
    for word, exponent in ((a, exp_a), (b, exp_b)):
        if exponent:
            total += fp.significand(word) >> (top - exponent)
    return total, top


def boundary_cases(defl_shift, rng):
    """Tridiagonals with e_k on, just inside and just outside the deflation boundary."""
    cases = []
    for n in ORDERS:
        for _ in range(6):
            diagonal = [random_word(rng, 120, 134) for _ in range(n)]
            off = []
            for k in range(n - 1):
                a, b = diagonal[k], diagonal[k + 1]
                if rng.random() < 0.3:
                    b = diagonal[k + 1] = word_of(rng.randint(fp.HIDDEN, 2 * fp.HIDDEN - 1),
                                                 max(1, fp.unpack(a)[1] - rng.randint(0, 22)),
                                                 rng.getrandbits(1))
                total, top = aligned_sum(a, b)
                if top == 0:
                    off.append(random_word(rng))
                    continue
                excess = rng.choice([0, 0, 1, 1, -1, 2])
                exponent = top - defl_shift + excess
                if exponent < 1 or exponent > 254:
                    off.append(random_word(rng))
                    continue
                if excess == 0 and total < 2 * fp.HIDDEN:
                    target = total
                elif excess == 1 and total >= 2 * fp.HIDDEN:
                    target = total // 2
                else:
                    target = rng.randint(fp.HIDDEN, 2 * fp.HIDDEN - 1)
                target += rng.choice([0, 0, 1, -1])
                target = min(max(target, fp.HIDDEN), 2 * fp.HIDDEN - 1)
                off.append(word_of(target, exponent, rng.getrandbits(1)))
            cases.append((n, diagonal, off))
    return cases


def directed_cases(defl_shift):
    """Exact boundaries g = 0 and g = 1, zero neighbours and odd words."""
    one = fp.ONE
    minus_one = fp.ONE | 1 << fp.SIGN_BIT
    half_up = word_of(fp.HIDDEN + 8, fp.BIAS - 5)
    level = fp.BIAS - defl_shift
    cases = []
    if level >= 2:
        # g = 0: M_e equal to S, then one above (b zero, so S = M_a)
        cases.append((2, [one, 0], [word_of(fp.HIDDEN, level)]))
        cases.append((2, [one, 0], [word_of(fp.HIDDEN + 1, level)]))
        # g = 0 with the smaller operand truncated to the larger grid
        total, _ = aligned_sum(one, half_up)
        cases.append((2, [one, half_up], [word_of(total, level)]))
        cases.append((2, [one, half_up], [word_of(total + 1, level)]))
        # g = 1: M_e equal to S / 2, then one above, with negative neighbours
        cases.append((2, [minus_one, minus_one], [word_of(fp.HIDDEN, level + 1)]))
        cases.append((2, [minus_one, minus_one], [word_of(fp.HIDDEN + 1, level + 1)]))
        # g = -1 always deflates, g = 2 never
        cases.append((3, [one, one, one], [word_of(2 * fp.HIDDEN - 1, level - 1),
                                           word_of(fp.HIDDEN, level + 2)]))
    # Both neighbours zero, then a word with a zero exponent that is not zero
    cases.append((2, [0, 0], [one]))
    cases.append((3, [0, 0, one], [1 << fp.SIGN_BIT, one]))
    # Inner deflation: e_1 and e_4 deflate, a block waits above the window
    small = word_of(fp.HIDDEN, max(1, fp.BIAS - defl_shift - 3))
    cases.append((8, [one, 0, minus_one, one, one, one, minus_one, one],
                  [one, small, one, one, small, one, one]))
    # Equal diagonal neighbours of the window take the lower side
    cases.append((4, [one, one, minus_one, minus_one], [one, 0, one]))
    return cases


def hermitian(n, rng):
    a = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))
    return (a + a.conj().T) / 2


def covariance(n, rng, rank=None):
    columns = n if rank is None else rank
    h = rng.standard_normal((n, columns)) + 1j * rng.standard_normal((n, columns))
    return h @ h.conj().T / (2 * columns)


def repeated(n, rng):
    q, _ = np.linalg.qr(rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n)))
    values = np.repeat([1.5, -0.25, 0.75, 2.0], 2)[:n]
    return q @ np.diag(values) @ q.conj().T


def hollow(n, rng):
    """Zero diagonal and a real positive sub-diagonal."""
    t = np.zeros((n, n), dtype=complex)
    for k in range(n - 1):
        t[k + 1, k] = t[k, k + 1] = rng.uniform(0.25, 1.0)
    return t


TOEPLITZ = np.kron(np.eye(2), np.array([[2.0, 1, 0, 0], [1, 2, 1, 0], [0, 1, 2, 1],
                                        [0, 0, 1, 2]])).astype(complex)


# Deflation shifts, one testbench phase each: d, all model runs or a few, directed runs
PHASES = [(18, True, True), (8, False, False), (30, False, False), (0, False, False),
          (63, False, False)]
RANDOM_CASES = 60
SHORT_ORDERS = (3, 6, 8)
SHORT_CAP = 8


def model_mix(rng, full):
    """(label, matrix, shift, cap) of the model runs of one deflation shift."""
    mix = []
    if not full:
        return [("covariance", covariance(n, rng), int(rng.integers(2)), SHORT_CAP)
                for n in SHORT_ORDERS]
    for n in ORDERS:
        for shift in (evd.RAYLEIGH, evd.WILKINSON):
            mix.append(("hermitian", hermitian(n, rng), shift, evd.ITER_CAP_MAX))
            mix.append(("covariance", covariance(n, rng), shift, evd.ITER_CAP_MAX))
        mix.append(("covariance", covariance(n, rng), int(rng.integers(2)), 1))
        mix.append(("hermitian", hermitian(n, rng), int(rng.integers(2)),
                    int(rng.integers(2, 6))))
    return mix


def directed_mix(rng):
    mix = [("diagonal", np.diag([-1.0, -2.0]).astype(complex), evd.RAYLEIGH, 1),
           ("diagonal", np.diag([-1.0, -2.0, -3.0, -4.0, -5.0, -6.0, -7.0, -8.0]).astype(complex),
            evd.WILKINSON, evd.ITER_CAP_MAX),
           ("diagonal", np.diag([2.0, -0.5, 1.0, 0.0]).astype(complex), evd.RAYLEIGH, 1),
           ("zero", np.zeros((4, 4), dtype=complex), evd.WILKINSON, evd.ITER_CAP_MAX),
           ("zero", np.zeros((6, 6), dtype=complex), evd.RAYLEIGH, 3),
           ("hollow", np.array([[0, 1], [1, 0]], dtype=complex), evd.RAYLEIGH, evd.ITER_CAP_MAX),
           ("hollow", hollow(5, rng), evd.WILKINSON, evd.ITER_CAP_MAX),
           ("toeplitz", TOEPLITZ, evd.RAYLEIGH, evd.ITER_CAP_MAX),
           ("toeplitz", TOEPLITZ, evd.WILKINSON, evd.ITER_CAP_MAX),
           ("repeated", repeated(6, rng), evd.RAYLEIGH, evd.ITER_CAP_MAX),
           ("repeated", repeated(8, rng), evd.WILKINSON, evd.ITER_CAP_MAX),
           ("lowrank", covariance(8, rng, rank=3), evd.WILKINSON, evd.ITER_CAP_MAX),
           ("lowrank", covariance(5, rng, rank=2), evd.RAYLEIGH, evd.ITER_CAP_MAX)]
    return mix




def summarize(summary, decisions, n):
    for decision in decisions:
        summary["decisions"] += 1
        if decision.done:
            summary["done, capped" if decision.flags else "done, window empty"] += 1
            if decision.iterations == 0:
                summary["done at the first decision"] += 1
        if decision.mask and not decision.done:
            if decision.mask >> decision.hi:
                summary["deflation below the window"] += 1
            if decision.mask & ((1 << decision.lo) - 1):
                summary["deflation above the window"] += 1
        if decision.upper:
            summary["upper side"] += 1
        summary[f"order {n} decisions"] += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "dv" / "tests" / "cases" / "evd_decisions.hex"))
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)
    word_rng = random.Random(SEED)
    recorder = Recorder(group_writes)
    recorder.install()

    lines = []
    jobs = 0
    summary = collections.Counter()
    for defl_shift, with_model, with_directed in PHASES:
        mix = model_mix(rng, with_model)
        if with_directed:
            mix += directed_mix(rng)
        for label, matrix, shift, cap in mix:
            words, result, decisions = model_job(label, matrix, shift, cap, defl_shift, recorder)
            lines += words
            jobs += 1
            summarize(summary, decisions, matrix.shape[0])
            summary[f"{label} runs"] += 1
            summary["iterations max"] = max(summary["iterations max"], result.iterations)
        crafted = [("boundary", case) for case in directed_cases(defl_shift)]
        crafted += [("boundary", case) for case in boundary_cases(defl_shift, word_rng)]
        for _ in range(RANDOM_CASES):
            n = word_rng.choice(list(ORDERS))
            diagonal = [random_word(word_rng) for _ in range(n)]
            off = [random_word(word_rng, 100 - defl_shift, 150 - defl_shift)
                   if word_rng.random() < 0.8 else 0 for _ in range(n - 1)]
            crafted.append(("random", (n, diagonal, off)))
        for label, (n, diagonal, off) in crafted:
            words, decision = crafted_job(label, n, diagonal, off, defl_shift, word_rng)
            lines += words
            jobs += 1
            summarize(summary, [decision], n)
            summary[f"{label} cases"] += 1

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with open(out, "w") as handle:
        handle.write("// Generated by dv/unit/um_evd/make_cases.py from the reference model "
                     "(um_model.evd)\n")
        for value in [jobs] + lines:
            handle.write(f"{value:016x}\n")
    print(f"make_cases: wrote {len(lines) + 1} words, {jobs} jobs to {out}")
    for key in sorted(summary):
        print(f"make_cases: {key}: {summary[key]}")


if __name__ == "__main__":
    main()

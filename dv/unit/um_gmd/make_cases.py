#!/usr/bin/env python3
"""Write the GMD decision testbench cases from the reference model."""

import argparse
import collections
import math
import random
import sys
from pathlib import Path

import numpy as np
import scipy.stats

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from um_model import fp, gmd, job, pe  # noqa: E402

ORDERS = range(2, 9)
SEED = 20261220
GROUPS_PER_STEP = 4
EARLY_FLUSH = 0.3
RISING_TRIES = 50

# Write sources, as um_gmd_src_e
SRC = {"NONE": 0, "G": 1, "MEAN": 2, "GMP": 3, "EQC": 4, "EQT": 5, "EQU1": 6}
DEC_RANK = 1
DEC_ROUND = 2
ITEM_WRITE = 1
ITEM_REQUEST = 2
ITEM_VALUE = 3
ITEM_WORDS = 5
VALUES_PER_ITEM = 4
VALUE_HEAD_W = 13
TARGET_CODE = {0: 0, 1: 1, 4: 2}
LABELS = {"gaussian": 0, "flat": 1, "graded": 2, "deficient": 3, "lone": 4, "spread": 5,
          "rising": 6, "boundary": 7, "singular": 8, "near": 9, "hidden": 10, "zero": 11}

# Node entries T0, T1 and T3 of slots 0 to 3 and T2 of odd nodes, as in the design
SLOT_T0 = (16, 18, 24, 26)
SLOT_T1 = (20, 21, 17, 28)
SLOT_T3 = (22, 23, 19, 30)
ODD_T2 = {1: 25, 3: 27, 5: 29, 7: 31}


# Case file: the job count, then per job a header (order in bits 3:0, rank shift
# in 13:8, kind in 23:16, item count in 47:32) and its items of five words. A
# write item has kind 1 in bits 63:60 and the eight banks in the next four words,
# two per word, each {source, upper entry bits, data}. A request item has kind 2
# and the point in bits 2:0, then the expected answer: payload in 15:0, done in
# 16, fallback in 17, flags in 31:24 and iterations in 39:32. A value item has
# kind 3 and belongs to the write item before it. Its first word holds up to
# four element writes of 13 bits, each {valid, re, im, bank, word}, and the
# next four words their data, the real part in 26:0 and the imaginary in 58:32.


class Recorder:
    """Collects the groups, written values and decisions of one model run.

    The model has no hook for its scalar writes, so its group and decision
    methods are wrapped.
    """

    def __init__(self):
        self.records = []

    def install(self):
        recorder = self
        add = gmd._Context._add
        decide = gmd._Context.decide

        def record_add(context, *args, **kwargs):
            add(context, *args, **kwargs)
            group = context.trace[-1]
            values = {entry: context.scalars[entry] for entry in group.writes}
            upper = {(r, c): tuple(context.value[r][c]) for r, c in group.value if c == r + 1}
            recorder.records.append(("group", group, values, context.n, upper))

        def record_decide(context, name, *args, **kwargs):
            decide(context, name, *args, **kwargs)
            recorder.records.append(("decide", name))

        gmd._Context._add = record_add
        gmd._Context.decide = record_decide


def design_entries():
    """Scalar entry of the design for each entry of the model, by node and role."""
    mapping = {}
    for k in range(1, 8):
        slot = (k - 1) // 2
        wanted = (SLOT_T0[slot], SLOT_T1[slot], ODD_T2.get(k, k), SLOT_T3[slot], 8 + k)
        for model_entry, entry in zip(gmd.node_entries(k), wanted):
            assert mapping.setdefault(model_entry, entry) == entry, (k, model_entry)
    return mapping


ENTRY = design_entries()


def entry_of(model_entry):
    return ENTRY.get(model_entry, model_entry)


def source(group, n):
    if group.name in ("LC2R", "LR2Z"):
        return SRC["G"] if group.writes else SRC["NONE"]
    if group.name == "GMT":
        return SRC["MEAN"] if group.args[0] == gmd.tree_levels(n) else SRC["NONE"]
    return SRC.get(group.name, SRC["NONE"])


def pack_steps(records, rng):
    """Split groups into steps as a packer might, never across a decision."""
    items = []
    step = []

    def flush():
        writes = {}
        upper = {}
        for group, values, n, elements in step:
            upper.update(elements)
            tag = source(group, n)
            for model_entry, word in values.items():
                entry = entry_of(model_entry)
                bank = entry % gmd.SCALAR_BANKS
                assert bank not in writes
                writes[bank] = (tag, entry // gmd.SCALAR_BANKS, word)
        if writes or upper:
            items.append(("write", writes))
            elements = sorted(upper.items())
            for first in range(0, len(elements), VALUES_PER_ITEM):
                items.append(("value", elements[first:first + VALUES_PER_ITEM], n))
        step.clear()

    def fits(group):
        if len(step) >= GROUPS_PER_STEP:
            return False
        written = [entry_of(e) for e in group.writes]
        touched = [entry_of(e) for e in group.reads + group.writes]
        banks = {entry_of(e) % gmd.SCALAR_BANKS for g, _, _, _ in step for e in g.writes}
        entries = {entry_of(e) for g, _, _, _ in step for e in g.reads + g.writes}
        value = set().union(*(g.value for g, _, _, _ in step)) if step else set()
        if banks & {e % gmd.SCALAR_BANKS for e in written}:
            return False
        if entries & set(touched):
            return False
        return not value & group.value

    for record in records:
        if record[0] == "decide":
            flush()
            items.append(("decide", record[1]))
            continue
        _, group, values, n, upper = record
        if step and (not fits(group) or rng.random() < EARLY_FLUSH):
            flush()
        step.append((group, values, n, upper))
    flush()
    return items


def expected_answers(records, result, n):
    """Answer of every decision point, taken from what the model went on to do.

    The rank point is answered at once, and the rank test comes with the plan of round 1.
    """
    answers = []
    groups_after = collections.defaultdict(list)
    decision = -1
    for record in records:
        if record[0] == "decide":
            decision += 1
        elif decision >= 0:
            groups_after[decision].append(record[1])
    decisions = [record[1] for record in records if record[0] == "decide"]
    fallback = bool(result.flags & (1 << job.FLAG_RANK_FALLBACK))
    counted = 0
    active = [k for k in range(1, n) if k % 2 == 1]
    for index, name in enumerate(decisions):
        after = groups_after[index]
        if name == "RANK":
            answers.append((DEC_RANK, 0, 0, 0, 0, 0))
        elif fallback:
            answers.append((DEC_ROUND, 0, 0, 1, 1 << job.FLAG_RANK_FALLBACK, 0))
        elif name == "START":
            active = [g.args[0] for g in after if g.name == "EQA"]
            mask = sum(1 << k for k in active)
            answers.append((DEC_ROUND, mask, 0, 0, 0, counted))
        else:
            last = index == len(decisions) - 1
            if last:
                flags = result.flags & (1 << job.FLAG_ROUND_CAP)
                answers.append((DEC_ROUND, 0, 1, 0, flags, counted))
            else:
                targets = {g.args[0]: g.args[1] for g in after if g.name == "EQD"}
                assert sorted(targets) == sorted(active)
                payload = sum(1 << k for k in active)
                for k, entry in targets.items():
                    code = TARGET_CODE[gmd.node_entries(k).index(entry)]
                    payload |= code << (8 + 2 * ((k - 1) // 2))
                answers.append((DEC_ROUND, payload, 0, 0, 0, counted))
                counted += 1 if active else 0
    assert counted == result.rounds, (counted, result.rounds)
    return answers


def fallback_run(words, n):
    """Groups of a rank-deficient job up to the plan of round 1, which the model leaves out."""
    context = gmd._Context(words, n)
    context.bidiagonalize()
    context.decide('RANK', value=[(k, k) for k in range(n)])
    odd = list(range(1, n, 2))
    for k in range(n):
        context.hlog(k)
    context.tree()
    context.prefix(odd)
    for k in odd:
        context.eqt(k)
    context.decide('ROUND')


def unitary(rng, n):
    return scipy.stats.unitary_group.rvs(n, random_state=rng) if n > 1 else np.ones((1, 1))


def matrix(kind, n, rng):
    if kind == "gaussian":
        return (rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))) / math.sqrt(2)
    if kind == "flat":
        return 0.75 * unitary(rng, n)
    if kind == "graded":
        singular = 2.0 ** -np.arange(n) * rng.uniform(0.5, 1.0, n)
        return unitary(rng, n) @ np.diag(singular) @ unitary(rng, n).conj().T
    if kind == "deficient":
        h = (rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))) / math.sqrt(2)
        h[:, -1] = h[:, 0] - 0.5 * h[:, 1] if n > 2 else 2 * h[:, 0]
        return h
    if kind == "lone":
        h = np.triu(rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n)))
        h[-1, -1] = 2.0 ** -6
        return h
    if kind == "rising":
        h = np.diag(2.0 ** (np.arange(n) - n + 1)).astype(complex)
        return h + np.triu(0.01 * rng.standard_normal((n, n)), 1)
    if kind == "boundary":
        return np.diag([1.0] + [2.0 ** -4] * (n - 1)).astype(complex)
    if kind == "spread":
        singular = np.where(np.arange(n) % 2 == 0, 1.0, 2.0 ** -24)
        return np.diag(singular).astype(complex)
    if kind == "singular":
        h = 0.2 * (rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n)))
        h[-1] = h[0]
        return h
    if kind == "near":
        singular = 2.0 ** -rng.uniform(6.0, 14.0, n) * rng.uniform(0.5, 1.0, n)
        singular[0] = 1.0
        return unitary(rng, n) @ np.diag(singular) @ unitary(rng, n).conj().T
    if kind == "hidden":
        # Equal diagonal under a large superdiagonal, so b_min = b_max and only
        # the recurrence sees the small singular value
        upper = 2.0 ** rng.uniform(4.0, 6.0, n - 1)
        return (np.eye(n) + np.diag(upper, 1)).astype(complex)
    if kind == "zero":
        upper = rng.uniform(0.5, 1.0, n - 1)
        diagonal = rng.uniform(0.5, 1.0, n)
        diagonal[rng.integers(1, n - 1)] = 0.0
        return (np.diag(diagonal) + np.diag(upper, 1)).astype(complex)
    raise ValueError(kind)


def rank_gap(words, n):
    """M - S of the rank test, the shift at which the outcome changes."""
    context = gmd._Context(words, n)
    context.bidiagonalize()
    d = [fp.unpack(context.value[k][k][0])[1] for k in range(n)]
    e = [max(fp.unpack(part)[1] for part in context.value[k][k + 1]) for k in range(n - 1)]
    level = smallest = d[0]
    for exponent, above in zip(d[1:], e):
        level = exponent - max(0, above - level)
        smallest = min(smallest, level)
    return max(d + e) - smallest


# Job mix: (rank shift, kind, count per order)
MIX = [
    (16, "gaussian", 4),
    (16, "flat", 1),
    (16, "graded", 1),
    (16, "lone", 1),
    (16, "deficient", 1),
    (16, "rising", 2),
    (4, "gaussian", 2),
    (4, "graded", 1),
    (4, "boundary", 1),
    (63, "spread", 1),
    (63, "graded", 1),
    (13, "singular", 3),
    (13, "hidden", 1),
    (13, "zero", 1),
    (None, "near", 4),
]

# Orders at which a kind can be drawn
KIND_ORDERS = {"zero": range(3, 9)}


def chooses_s1(records):
    return any(record[0] == "group" and record[1].name == "EQD"
               and gmd.node_entries(record[1].args[0]).index(record[1].args[1]) == 0
               for record in records)


def make_job(kind, n, shift, rng, pack_rng, recorder):
    # Draw rising matrices until one of them takes s1 as a target
    for attempt in range(RISING_TRIES if kind == "rising" else 1):
        while True:
            h = matrix(kind, n, rng)
            desc, data = job.make_job(h, job.IN_B32, job.OUT_B32)
            loaded = job.load(desc, data)
            if loaded.status == job.ST_OK and not loaded.flags:
                break

        # Put a near job on either side of its threshold
        if kind == "near":
            gap = rank_gap(loaded.words, n)
            shift = min(max(gap - int(rng.integers(0, 2)), 0), 63)
        recorder.records.clear()
        result = gmd.run(loaded.words, n, shift)
        if result.flags & (1 << job.FLAG_RANK_FALLBACK):
            recorder.records.clear()
            fallback_run(loaded.words, n)
        if kind != "rising" or chooses_s1(recorder.records):
            break
    records = list(recorder.records)
    answers = expected_answers(records, result, n)
    items = pack_steps(records, pack_rng)

    words = []
    answer = iter(answers)
    quarter = int(pack_rng.randrange(64))
    for item in items:
        if item[0] == "value":
            head = ITEM_VALUE << 60
            data = [0] * VALUES_PER_ITEM
            for i, ((r, c), (re, im)) in enumerate(item[1]):
                word = quarter if n <= 4 else (quarter & 0x3C) | (r >> 1)
                bank = gmd.value_bank(r, c, n)
                head |= ((1 << 12) | (3 << 10) | (bank << 6) | word) << (VALUE_HEAD_W * i)
                data[i] = re | (im << 32)
            words += [head] + data
        elif item[0] == "write":
            banks = [0] * gmd.SCALAR_BANKS
            for bank, (tag, hi, data) in item[1].items():
                banks[bank] = (tag << 29) | (hi << 27) | data
            words.append(ITEM_WRITE << 60)
            words += [banks[2 * i] | (banks[2 * i + 1] << 32) for i in range(4)]
        else:
            point, payload, done, fallback, flags, iterations = next(answer)
            words.append((ITEM_REQUEST << 60) | point)
            words.append(payload | (done << 16) | (fallback << 17) | (flags << 24)
                         | (iterations << 32))
            words += [0, 0, 0]
    assert next(answer, None) is None
    header = n | (shift << 8) | (LABELS[kind] << 16) | ((len(words) // ITEM_WORDS) << 32)
    return [header] + words, result


def conversion_vectors(rng):
    """Words around every range of the fixed conversion, with the model's result."""
    exponents = [0, 1, 100, 103, 104, 105, 122, 123, 124, 127, 134, 135, 136, 137, 200, 255]
    exponents += [int(e) for e in rng.integers(95, 140, 200)]
    fractions = [0, 1, fp.FRAC_MASK, 1 << (fp.FRAC_W - 1), (1 << (fp.FRAC_W - 1)) - 1]
    vectors = []
    for exponent in exponents:
        for fraction in fractions + [int(f) for f in rng.integers(0, 1 << fp.FRAC_W, 4)]:
            for sign in (0, 1):
                word = (sign << fp.SIGN_BIT) | (exponent << fp.FRAC_W) | fraction
                vectors.append(word | ((pe._to_wide(word) & 0xFFFFFFFF) << 32))
    return vectors


def write_hex(path, values, what):
    out = Path(path)
    out.parent.mkdir(parents=True, exist_ok=True)
    with open(out, "w") as handle:
        handle.write("// Generated by dv/unit/um_gmd/make_cases.py from the reference model "
                     f"(um_model.{what})\n")
        for value in values:
            handle.write(f"{value:016x}\n")
    print(f"make_cases: wrote {len(values)} words to {out}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "dv" / "tests" / "cases" / "gmd_decisions.hex"))
    parser.add_argument("--fix-out", default=str(ROOT / "dv" / "tests" / "cases" / "gmd_fix.hex"))
    args = parser.parse_args()
    vectors = conversion_vectors(np.random.default_rng(SEED))
    write_hex(args.fix_out, [len(vectors)] + vectors, "pe")
    rng = np.random.default_rng(SEED)
    pack_rng = random.Random(SEED)
    recorder = Recorder()
    recorder.install()

    lines = []
    jobs = 0
    summary = collections.Counter()
    for shift, kind, count in MIX:
        for n in KIND_ORDERS.get(kind, ORDERS):
            for _ in range(count):
                words, result = make_job(kind, n, shift, rng, pack_rng, recorder)
                lines += words
                jobs += 1
                for record in recorder.records:
                    if record[0] == "group" and record[1].name == "EQD":
                        k, entry = record[1].args
                        summary[f"target T{gmd.node_entries(k).index(entry)}"] += 1
                if result.flags & (1 << job.FLAG_RANK_FALLBACK):
                    summary["rank fallback"] += 1
                    summary[f"rank fallback, {kind}"] += 1
                elif result.flags & (1 << job.FLAG_ROUND_CAP):
                    summary["round cap"] += 1
                elif result.rounds == 0:
                    summary["no round"] += 1
                else:
                    summary["equalized"] += 1
                summary[f"order {n} rounds max"] = max(summary[f"order {n} rounds max"],
                                                       result.rounds)

    write_hex(args.out, [jobs] + lines, "gmd")
    print(f"make_cases: {jobs} jobs")
    for key in sorted(summary):
        print(f"make_cases: {key}: {summary[key]}")


if __name__ == "__main__":
    main()

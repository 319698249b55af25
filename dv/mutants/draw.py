#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
from pathlib import Path

UNITS = ["um_regs", "um_jobq", "um_alloc", "um_ld", "um_st", "um_ctx", "um_pe",
         "um_seq", "um_evd", "um_gmd"]

# Files named apart from their unit
UNIT_OF_FILE = {"um_pev": "um_pe", "um_peb": "um_pe"}

CONFIG = "dv/mutants/draw.conf"

COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]

HEADER = ("# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py\n"
          "# applies to a copy of rtl/ and runs against the named test. The design\n"
          "# itself never holds them.\n")

ASSERTION = re.compile(r"assert|assume|cover|property|UM_ASSERT|UM_COVER|\|->|\|=>|##")
CONTROL_NAMES = re.compile(
    r"valid|ready|state|count|cnt|ptr|full|empty|grant|req|ack|busy|done|last|abort|"
    r"err|fire|stall|hazard|credit|enable|_en\b|flag|phase|head|tail|free|claim|pend")
CONTROL_SYNTAX = re.compile(r"\bif\b|\bcase\b|\?|==|!=|&&|\|\||[^<]<[^<=]|[^>=]>[^>=]")
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|import\b|localparam\b|parameter\b|input\b|"
    r"output\b|inout\b|typedef\b|logic\b|wire\b|reg\b|genvar\b|for\s*\(|end\b|begin\b|"
    r"else\s*$|default:\s*;|\)|\(|function\b|endfunction|task\b|endtask)"
    r"|\$error|\$display|\$fatal|\$info|\$warning")

# Declarations of a package type, and lint sinks that drive nothing
DECLARATION = re.compile(r"^\s*(\w+::)?\w+_[te]\b(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[,;]")
LINT_SINK = re.compile(r"^\s*assign\s+unused\w*\s*=")


def op_swap(pattern, replacement):
    def apply(text):
        match = re.search(pattern, text)
        if not match:
            return None
        return text[:match.start("op")] + replacement + text[match.end("op"):]
    return apply


def op_invert_if(text):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", text)
    if not match or text.count("(") != text.count(")"):
        return None
    condition = match.group(1)
    return text[:match.start(1)] + f"!({condition})" + text[match.end(1):]


def op_constant(text):
    match = re.search(r"1'b([01])", text)
    if not match:
        return None
    flipped = "1" if match.group(1) == "0" else "0"
    return text[:match.start(1)] + flipped + text[match.end(1):]


def op_drop_term(text):
    match = re.match(r"^(\s*\w+_d\b[^=<]*?(<=|=)\s*)(.+?)\s*;(.*)$", text)
    if not match:
        return None
    expression = match.group(3)
    depth = 0
    cut = None
    for index, char in enumerate(expression):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in "|&^+-" and index > 0:
            neighbours = expression[index - 1:index + 2]
            if neighbours[0] in "|&" or neighbours[-1] in "|&:>=":
                continue
            cut = index
    if cut is None:
        return None
    kept = expression[:cut].rstrip()
    return f"{match.group(1)}{kept};{match.group(4)}"


# Fixed operator list, in the order used for the choice
OPERATORS = [
    ("eq-to-ne", op_swap(r"(?<![=!<>])(?P<op>==)(?!=)", "!=")),
    ("ne-to-eq", op_swap(r"(?P<op>!=)(?!=)", "==")),
    ("and-to-or", op_swap(r"(?P<op>&&)", "||")),
    ("or-to-and", op_swap(r"(?P<op>\|\|)", "&&")),
    ("lt-to-le", op_swap(r"(?<!<)(?P<op><)(?![<=])", "<=")),
    ("gt-to-ge", op_swap(r"(?<![>=-])(?P<op>>)(?![>=])", ">=")),
    ("ge-to-gt", op_swap(r"(?<![>])(?P<op>>=)", ">")),
    ("plus-to-minus", op_swap(r"[\w)\]]\s*(?P<op>\+)(?![+:=])", "-")),
    ("minus-to-plus", op_swap(r"[\w)\]]\s*(?P<op>-)(?![-:>=])", "+")),
    ("invert-if", op_invert_if),
    ("flip-constant", op_constant),
    ("drop-d-term", op_drop_term),
]


def mutations(text):
    found = []
    for name, operator in OPERATORS:
        new = operator(text)
        if new is not None and new != text:
            found.append((name, new))
    return found


def unit_of(path):
    stem = path.stem
    if stem in UNIT_OF_FILE:
        return UNIT_OF_FILE[stem]
    for unit in sorted(UNITS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def candidate_lines(rtl_dir, exclude=()):
    candidates = []
    for path in sorted(rtl_dir.glob("um_*.sv")):
        if path.stem.endswith("_pkg") or path.name in exclude:
            continue
        skipping = 0
        in_assertion = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            stripped = line.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                skipping += 1
            elif skipping and stripped.startswith("`endif"):
                skipping -= 1
                continue
            if skipping or not stripped:
                continue

            # Skip assertions to the end of their statement
            if ASSERTION.search(line):
                in_assertion = ";" not in line
                continue
            if in_assertion:
                in_assertion = ";" not in line
                continue
            if SKIP_LINE.search(line) or DECLARATION.search(line) or LINT_SINK.search(line):
                continue
            code = stripped.split("//")[0].strip()
            if not code or not mutations(code):
                continue
            control = bool(CONTROL_NAMES.search(code) or CONTROL_SYNTAX.search(code))
            candidates.append((unit_of(path), path, number, code, control))
    return candidates


def random_source(seed, path, size=1 << 20):
    # Write a byte stream from the seed for shuf to draw from
    with open(path, "wb") as stream:
        counter = 0
        while counter * 32 < size:
            stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
            counter += 1


def shuf_pick(items, count, source):
    if not items or count <= 0:
        return []
    keys = [str(index) for index in range(len(items))]
    output = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True).stdout.split()
    return [items[int(key)] for key in output]


def test_for(root, unit):
    unit_dir = root / "dv" / "unit" / unit
    if (unit_dir / "tb.f").exists():
        return f"unit/{unit}"
    modules = sorted(unit_dir.glob("test_*.py"))
    if modules:
        return f"unit/{unit}/{modules[0].stem}"
    return "-"


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE):
        rows.append(row)
    return rows


def write_table(path, rows):
    with open(path, "w", newline="") as table:
        table.write(HEADER)
        writer = csv.DictWriter(table, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar="\\", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def read_config(path):
    settings = {}
    if path.exists():
        for line in path.read_text().splitlines():
            text = line.split("#")[0].strip()
            if text:
                key, _, value = text.partition("=")
                settings[key.strip()] = value.split()
    return settings


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the table.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", help=f"default: seed in {CONFIG}")
    parser.add_argument("--count", type=int, default=None)
    parser.add_argument("--exclude", nargs="*", default=None,
                        help="file names under rtl/ never drawn")
    parser.add_argument("--units", nargs="*", default=None,
                        help="draw only from these units (default: every unit)")
    parser.add_argument("--files", nargs="*", default=None,
                        help="draw only from these file names under rtl/ (default: every file)")
    parser.add_argument("--append", action="store_true",
                        help="add rows to an existing table")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    root = Path(args.root).resolve()

    # Take what the command line leaves open from the config
    settings = read_config(root / CONFIG)
    if args.seed is None:
        if not settings.get("seed"):
            print(f"draw: no --seed and no seed in {CONFIG}")
            return 1
        args.seed = settings["seed"][0]
    if args.count is None:
        args.count = int(settings.get("count", ["30"])[0])
    if args.exclude is None:
        args.exclude = settings.get("exclude", [])
    print(f"draw: seed {args.seed}, {args.count} rows, excluding {' '.join(args.exclude) or 'nothing'}"
          f", units {' '.join(args.units) if args.units else 'all'}"
          f", files {' '.join(args.files) if args.files else 'all'}")

    table_path = root / args.table
    rows = read_table(table_path)
    if rows and not args.append:
        print(f"draw: {args.table} exists; later draws only add rows (--append)")
        return 1

    # List the lines that an operator applies to
    taken = {(row["file"], int(row["line"])) for row in rows}
    candidates = [c for c in candidate_lines(root / "rtl", set(args.exclude))
                  if (str(c[1].relative_to(root)), c[2]) not in taken
                  and (not args.units or c[0] in args.units)
                  and (not args.files or c[1].name in args.files)]
    control = [c for c in candidates if c[4]]
    datapath = [c for c in candidates if not c[4]]
    print(f"draw: {len(candidates)} candidate lines, {len(control)} in control logic")

    # Draw half in control logic
    work = root / args.work
    work.mkdir(parents=True, exist_ok=True)
    sources = {}
    for part in ("control", "datapath"):
        sources[part] = work / f"random-{args.seed}-{part}.bin"
        random_source(f"{args.seed}:{part}", sources[part])
    control_count = min(len(control), args.count // 2)
    drawn = shuf_pick(control, control_count, sources["control"])
    drawn += shuf_pick(datapath, args.count - control_count, sources["datapath"])
    if len(drawn) < args.count:
        print(f"draw: only {len(drawn)} lines could be drawn")

    # Pick each line's fault from the operator list
    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    for unit, path, number, code, _ in drawn:
        options = mutations(code)
        digest = hashlib.sha256(f"{args.seed}:{path.name}:{number}".encode()).digest()
        name, new = options[digest[0] % len(options)]
        rows.append({"id": f"M{next_id:02d}", "unit": unit,
                     "file": str(path.relative_to(root)), "line": number,
                     "old": code, "new": new, "test": test_for(root, unit)})
        print(f"draw: M{next_id:02d} {unit} {path.name}:{number} {name}")
        next_id += 1

    table_path.parent.mkdir(parents=True, exist_ok=True)
    write_table(table_path, rows)
    print(f"draw: {len(rows)} rows in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line and branch coverage of the top-level tests"""

import argparse
import collections
import concurrent.futures
import json
import re
import resource
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from run_tests import TEST_PATTERN, long_rank

TOP_MODULE = "um_mdp"
# Verilator takes the carry-save tree's level array for a combinational loop,
# though each level reads only the one before. That costs speed, not results.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--assert", "-Wno-UNOPTFLAT"]

# Modules built once as hierarchical blocks. A flat build gives each of the 16
# instances of a PE its own copy of the code, which is two thirds of the C++.
# The coverage points stay those of the flat build, each instance counted.
BLOCKS = ["um_pe_value", "um_pe_basis"]

# Rate batches that coverage leaves out unless named: they repeat the 8x8 GMD
# jobs of test_gmd8_rate with other data, and running all 17 under the
# coverage simulator would take CI past its limit on 2 cores. make test runs them.
COVERAGE_LEFT_OUT = re.compile(r"^test_gmd\.test_gmd8_rate_(batch_\d+|heaviest|rho\d_\d+)$")

# Units, and files named apart from their unit
UNITS = ["um_regs", "um_jobq", "um_alloc", "um_ld", "um_st", "um_ctx", "um_pe", "um_seq",
         "um_evd", "um_gmd"]
UNIT_OF_FILE = {"um_pev": "um_pe", "um_peb": "um_pe", "um_fifo": "shared",
                "um_dec_port": "shared", "um_ram_1r1w": "shared", "um_ram_1r1w_mask": "shared",
                "um_mdp": "top"}

# Points left out of the figures, each with its reason: file name, a regular
# expression searched in the whole file, the branch arm (None for every point
# on the lines), and the reason. A point is left out when its line lies within
# a match. An entry that matches nothing fails the run, so that it cannot
# outlive the code it was written for.
# Verilator counts no branch of a function that ends in return, because it
# places the counter after the return. Such points show as missed even where
# they run, and they stay in the figures.
UNREACHABLE = "unreachable in this design"
ELABORATION = "not run-time logic"
EXCLUSIONS = [
    ("um_ld_ctl.sv", r"default: begin\n\s*state_q\[s\] <= SLOT_FREE;", None,
     f"{UNREACHABLE}: a slot state takes only the seven named values of its 3-bit "
     "enum, from reset and from every arm of the case, so its default arm never runs"),
    ("um_ld_herm.sv", r"default: begin\n\s*state_q <= HERM_IDLE;", None,
     f"{UNREACHABLE}: the 2-bit state has four named values and the case lists all four"),
    ("um_jobq_rec.sv", r"A_REQ: begin\n\s*if \(rec_req_ready_i\) begin", "else",
     f"{UNREACHABLE}: the collector starts only while its four-entry burst FIFO has room "
     "and pushes to it only when the store unit accepts. The store unit releases each "
     "burst no later than the FIFO does, so it always has room for the request"),
    ("um_ld_ctl.sv", r"end else if \(start_free\) begin", "else",
     f"{UNREACHABLE}: a claimed context comes from a free that the sequencer sends a "
     "cycle after it has set the context idle, and the sequencer takes starts from the "
     "second cycle after reset, long before a job can be loaded. So start_ready_i is high "
     "whenever start_valid_o is"),
    ("um_pe_norm.sv", r"end else if \(high\) begin\n.*?exponent: '1, fraction: '1};", None,
     f"{UNREACHABLE}: it needs a result of 2^128 or more. The load unit scales each "
     "matrix below 2, so values, norms and logs stay below 2^7. Only HEXP goes further, "
     "and its GMD argument stays below ln 23 + 1.5 x 63 ln 2 < 69, because the rank test "
     "(RANK_SHIFT at most 63) bounds the spread of the diagonal and equalization never "
     "raises |S_k|"),
    ("um_pe_rot_stage.sv", r"assign next_z = angle_dir_i \? z_i \+ step : z_i - step;",
     "cond_then",
     f"{UNREACHABLE}: this angle arm is built only for an ANGLE_W of 2 or less, which "
     "only the basis PE instantiates, and the basis PE ties angle_dir_i low"),
    ("um_pe_basis.sv", r"\? \(in_i\.dir \^ \(in_i\.ctrl\.mirror \? MIRROR_MASK : '0\)\)",
     "cond_then",
     f"{UNREACHABLE}: every step generator gives a basis lane DSRC_LOCK, so a valid "
     "basis operation never replays a stored word, mirrored or not"),
    ("um_pe_hexp.sv",
     r"if \(saturate\) begin\n\s*magnitude = x_i\.sign \? WIDE_W'\(64'd1 << \(WIDE_W - 1\)\)",
     None,
     f"{UNREACHABLE}: it needs an x operand of magnitude 2^9 or more. The load unit "
     "scales each matrix below 2, so no value, norm or eigenvalue reaches 2^9, and the "
     "logs of internal floats and their GMD sums stay below 2^8"),
    ("um_gmd_fix.sv", r"assign magnitude = saturate_q \?", "cond_then",
     f"{UNREACHABLE}: it needs a scalar of magnitude 2^9 or more, which no GMD scalar "
     "reaches for the reason given for um_pe_hexp"),
    ("um_pe_csa_tree.sv",
     r"function automatic int unsigned rows_after\(.*?endfunction", None,
     f"{ELABORATION}: a constant function called only for localparams, so the "
     "simulator runs it at elaboration and never counts it"),
    ("um_pe_csa_tree.sv",
     r"function automatic int unsigned level_count\(.*?endfunction", None,
     f"{ELABORATION}: a constant function called only for localparams, so the "
     "simulator runs it at elaboration and never counts it"),
    ("um_pe_gain.sv", r"function automatic logic \[PROD_W-1:0\] base_row\(.*?endfunction", None,
     f"{ELABORATION}: a constant function called only for localparams, so the "
     "simulator runs it at elaboration and never counts it"),
]

# Bench cover points of the test plan, and the aims it sets
# ST_UNSUPPORTED is left out because this build runs every mode and order, so
# validation never reports it.
STATUSES = ["OK", "BAD_MODE", "BAD_ORDER", "BAD_ITER_CAP", "MISALIGNED", "WINDOW", "NONFINITE",
            "NOT_HERMITIAN", "READ_ERROR", "DESC_ERROR", "WRITE_ERROR", "ABORTED"]
PLAN_POINTS = ([f"desc_burst_{n}" for n in range(1, 9)] + [f"record_burst_{n}" for n in range(1, 9)]
               + ["desc_burst_to_page_end", "desc_burst_to_sq_wrap", "record_burst_to_cq_wrap",
                  "cq_wrapped", "sq_slot_rewritten", "desc_burst_error", "record_burst_error",
                  "output_write_error", "output_out_of_ring_order"]
               + [f"status_ST_{name}" for name in STATUSES]
               + [f"sqrd_first_pivot_{column}" for column in range(8)]
               + [f"sqrd_perm_moved_n{order}" for order in range(2, 9)]
               + [f"sqrd_{kind}" for kind in ("copy", "negated", "times_i", "three_copies",
                                               "unit_columns", "equal_norms", "zero_column",
                                               "zero_columns", "zero_row", "zero_matrix", "rank")]
               + [f"sqrd_abort_{kind}" for kind in ("computing_aborted", "computing_stored",
                                                     "stored_ok", "late_load_aborted",
                                                     "unloaded_aborted")]
               + [f"evd_order_{order}" for order in range(2, 9)]
               + ["evd_rayleigh", "evd_wilkinson", "evd_iter_cap", "evd_zero_iterations",
                  "evd_capped", "evd_deflated", "evd_aborted_computing"]
               + [f"gmd_order_{order}" for order in range(2, 9)]
               + [f"gmd_rank_fallback_n{order}" for order in range(2, 9)]
               + [f"gmd_exact_singular_n{order}" for order in range(2, 9)]
               + [f"gmd_round_cap_n{order}" for order in (2, 3, 4, 5, 7)]
               + [f"gmd_overtaken_n{order}" for order in (3, 5, 6, 7)]
               + ["gmd_zero_line", "gmd_zero_iterations", "gmd_last_round", "gmd_odd_lone_first",
                  "gmd_odd_lone_last", "gmd_beside_other_modes", "gmd_aborted_at_reread",
                  "gmd_reread_error", "gmd_aborted_in_equalization"]
               + ["cq_cons_refused", "reset_without_clock_edge"])
PLAN_MAXIMA = {"reads_outstanding": None, "writes_outstanding": None, "entries_held": None,
               "contexts_in_flight_at_read_error": 31, "output_bursts_started_in_stall": None,
               "worst_recon_log2": None, "worst_unitarity_log2": None,
               "sqrd_qrd_pairs_in_flight": None, "sqrd_computing_at_reset": None,
               "sqrd_in_flight_at_read_error": 31, "evd_other_pairs_in_flight": None,
               "entries_held_at_refused_cq_cons": 128}

CHECKER_REASON = ("checker logic under `ifndef SYNTHESIS, which feeds an assertion, is not "
                  "synthesized and takes its error branch only when the design is wrong")


def unit_of(path):
    stem = Path(path).stem
    if stem.endswith("_pkg"):
        return "packages"
    if stem in UNIT_OF_FILE:
        return UNIT_OF_FILE[stem]
    for unit in sorted(UNITS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def read_filelist(root, filelist):
    sources = []
    for line in (root / filelist).read_text().splitlines():
        text = line.split("//")[0].split("#")[0].strip()
        if text:
            sources.append(str((root / text).resolve()) if not Path(text).is_absolute() else text)
    return sources


def read_points(paths):
    # Sum the counters of every run, one key per point and instance
    points = collections.Counter()
    fields = {}
    for path in paths:
        for line in Path(path).read_text(errors="replace").splitlines():
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                continue
            key = match.group(1)
            points[key] += int(match.group(2))
            if key not in fields:
                attributes = {}
                for item in key.split("\x01"):
                    if "\x02" in item:
                        name, value = item.split("\x02", 1)
                        attributes[name] = value
                fields[key] = attributes
    return points, fields


def classify(attributes):
    page = attributes.get("page", "")
    kind = page.split("/")[0]
    return {"v_line": "line", "v_branch": "branch", "v_user": "user"}.get(kind)


def spans(text):
    # Expand a list of line spans such as 74-77,84-86
    lines = []
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def merge_instances(points, fields, rtl):
    # Fold the instances of one source point together: hit if any instance is.
    # Lines are those of the blocks and branch arms, from their spans.
    merged = {}
    for key, count in points.items():
        attributes = fields[key]
        kind = classify(attributes)
        source = attributes.get("f", "")
        if kind is None or not source:
            continue
        source = str(Path(source).resolve())
        if not source.startswith(rtl):
            continue
        line = int(attributes.get("l", 0))
        if kind != "line":
            ident = (kind, source, line, attributes.get("n", ""), attributes.get("o", ""))
            merged[ident] = max(merged.get(ident, 0), count)
        if kind in ("line", "branch"):
            for number in spans(attributes.get("S", "")):
                ident = ("line", source, number, "", "")
                merged[ident] = max(merged.get(ident, 0), count)
    return merged


def checker_lines(lines):
    # Mark the lines between `ifndef SYNTHESIS and its `endif
    marked = set()
    depth = 0
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            depth += 1
        elif depth and stripped.startswith("`ifn") or depth and stripped.startswith("`ifdef"):
            depth += 1
        elif depth and stripped.startswith("`endif"):
            depth -= 1
        elif depth:
            marked.add(number)
    return marked


def excluded_lines(text):
    # Lines spanned by the matches of each exclusion of a file, by entry number
    name_lines = {}
    for number, (_, pattern, _, _) in enumerate(EXCLUSIONS):
        lines = set()
        for match in re.finditer(pattern, text, re.DOTALL):
            first = text.count("\n", 0, match.start()) + 1
            last = text.count("\n", 0, max(match.start(), match.end() - 1)) + 1
            lines.update(range(first, last + 1))
        name_lines[number] = lines
    return name_lines


def excluded(ident, texts, used):
    _, source, line, _, arm = ident
    name = Path(source).name
    if source not in texts:
        text = Path(source).read_text()
        lines = text.splitlines()
        texts[source] = (checker_lines(lines), excluded_lines(text))
    checker, matched = texts[source]
    if line in checker:
        return CHECKER_REASON
    for number, (file_name, _, only_arm, reason) in enumerate(EXCLUSIONS):
        if file_name != name or line not in matched[number]:
            continue
        if only_arm is None or only_arm == arm:
            used.add(number)
            return reason
    return None


def read_bench_covers(paths):
    # Sum the bench's cover points over the logs, and keep the highest maxima
    counts = collections.Counter()
    maxima = {}
    for path in paths:
        for line in Path(path).read_text(errors="replace").splitlines():
            match = re.search(r"\bcover (\S+)\s+(max )?(-?\d+)\s*$", line)
            if not match:
                continue
            name, is_max, value = match.group(1), match.group(2), int(match.group(3))
            if is_max:
                maxima[name] = max(maxima.get(name, value), value)
            else:
                counts[name] += value
    return counts, maxima


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests for coverage.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--filelist", default=f"rtl/{TOP_MODULE}.f")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--jobs", type=int, default=2,
                        help="compiler jobs for the build, and simulations at once")
    parser.add_argument("--out", default="build/coverage", help="folder for the build and counters")
    parser.add_argument("--report-only", action="store_true",
                        help="report the counters of the last run without running")
    parser.add_argument("--modules", default="",
                        help="comma-separated test modules or MODULE.TEST names to run, keeping "
                             "the counters of the others")
    parser.add_argument("--reuse-build", action="store_true",
                        help="run against the last build instead of building again")
    parser.add_argument("--build-only", action="store_true",
                        help="build the coverage model and stop")
    parser.add_argument("--flat", action="store_true",
                        help="build the PEs into the model instead of as hierarchical blocks")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    out = root / args.out
    modules = sorted((root / "dv" / "tests").glob("test_*.py"))
    if args.modules:
        chosen = {name.split(".")[0] for name in args.modules.split(",")}
        modules = [module for module in modules if module.stem in chosen]
    if not modules:
        print("coverage: no top-level tests in dv/tests")
        return 1

    if args.build_only:
        build_model(root, out, args)
        return 0

    if args.report_only:
        # Keep the test failures recorded by the last run
        summary_path = out / "summary.json"
        if not summary_path.exists():
            print(f"coverage: no {summary_path} from an earlier run")
            return 1
        failed = json.loads(summary_path.read_text()).get("failed", [])
    else:
        failed = run_tests(root, out, modules, args)
        if args.modules and (out / "summary.json").exists():
            # Keep the failures of the modules not run this time
            earlier = json.loads((out / "summary.json").read_text()).get("failed", [])
            failed = sorted(set(failed) | {entry for entry in earlier
                                           if entry.split(":")[0].split(".")[0] not in chosen})
    data_files = sorted(out.glob("test_*/*.dat"))
    if not data_files:
        print("coverage: the runs wrote no coverage data")
        return 1

    # Annotate the sources
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info")]
                   + [str(path) for path in data_files], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated")]
                   + [str(path) for path in data_files], check=True,
                   stdout=subprocess.DEVNULL)

    # Count line, branch and cover points of rtl/
    points, fields = read_points(data_files)
    merged = merge_instances(points, fields, str((root / "rtl").resolve()))
    texts = {}
    used = set()
    reasons = collections.Counter()
    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    covers = []
    for ident, count in sorted(merged.items()):
        kind, source, line, _, comment = ident
        if kind == "user":
            covers.append((Path(source).name, line, comment, count))
            continue
        reason = excluded(ident, texts, used)
        if reason:
            reasons[reason] += 1
            continue
        for unit in (unit_of(source), "total"):
            table[unit][kind][1] += 1
            table[unit][kind][0] += 1 if count else 0
        if not count:
            missed.append(f"{Path(source).name}:{line} {kind} {comment}".rstrip())

    # Report by unit
    print(f"coverage: {'unit':<10} {'lines':>16} {'branches':>16}")
    summary = {}
    for unit in sorted(table, key=lambda name: (name == "total", name)):
        line_hit, line_total = table[unit]["line"]
        branch_hit, branch_total = table[unit]["branch"]
        summary[unit] = {"lines": [line_hit, line_total], "branches": [branch_hit, branch_total]}
        print(f"coverage: {unit:<10} {line_hit:>6}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:>6}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    for reason, count in sorted(reasons.items()):
        print(f"coverage: excluded {count} points: {reason}")
    for name, line, comment, count in covers:
        print(f"coverage: cover {name}:{line} {comment or '-'} hit {count}")
    bench_counts, bench_maxima = read_bench_covers(sorted(out.glob("test_*/sim.log")))
    for name in sorted(bench_counts):
        print(f"coverage: bench {name} {bench_counts[name]}")
    for name in sorted(bench_maxima):
        print(f"coverage: bench {name} max {bench_maxima[name]}")
    (out / "missed.txt").write_text("\n".join(missed) + "\n")
    summary["covers"] = [list(cover) for cover in covers]
    summary["bench_counts"] = dict(bench_counts)
    summary["bench_maxima"] = bench_maxima
    summary["failed"] = failed
    (out / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    print(f"coverage: annotated sources in {out / 'annotated'}, missed points in {out / 'missed.txt'}")

    # Check against the goal
    line_hit, line_total = table["total"]["line"]
    branch_hit, branch_total = table["total"]["branch"]
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"coverage: lines {line_hit}/{line_total} ({line_percent:.1f}%), "
          f"branches {branch_hit}/{branch_total} ({branch_percent:.1f}%), goal {args.goal:.0f}%")
    problems = list(failed)
    for number, (file_name, pattern, arm, _) in enumerate(EXCLUSIONS):
        if number not in used:
            problems.append(f"exclusion {pattern!r} ({arm or 'every point'}) matches no point "
                            f"of {file_name}")
    if not line_total:
        problems.append("no line coverage points in rtl/")
    if not branch_total:
        problems.append("no branch coverage points in rtl/")
    if not covers:
        problems.append("no cover points in rtl/")
    for name, line, comment, count in covers:
        if not count:
            problems.append(f"cover point {comment} ({name}:{line}) not hit")
    if not bench_counts and not bench_maxima:
        problems.append("no bench cover points in the logs")
    for name in PLAN_POINTS:
        if not bench_counts.get(name):
            problems.append(f"plan cover point {name} not hit")
    for name, aim in PLAN_MAXIMA.items():
        if name not in bench_maxima:
            problems.append(f"plan cover point {name} not reported")
        elif aim is not None and bench_maxima[name] < aim:
            problems.append(f"plan cover point {name} reached {bench_maxima[name]}, aim {aim}")
    if line_percent < args.goal:
        problems.append(f"line coverage {line_percent:.1f}% below {args.goal:.0f}%")
    if branch_percent < args.goal:
        problems.append(f"branch coverage {branch_percent:.1f}% below {args.goal:.0f}%")
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    return 1 if problems else 0


def build_model(root, out, args):
    import cocotb_tools.runner

    # Hold the compiler to the job count
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.jobs

    # Make only the top ports public, because the tests reach nothing below them
    # and a design that is public throughout compiles to half as much C++ again.
    # Compile the evaluation code at -O1, because -Os takes minutes a file where the
    # step package functions are inlined into the sequencer.
    class CoverageBuild(cocotb_tools.runner.Verilator):
        def _build_command(self):
            verilate, make = super()._build_command()
            verilate.remove("--public-flat-rw")
            return [verilate, make + ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]]

    # Build once with coverage counters
    out.mkdir(parents=True, exist_ok=True)
    ports = out / "ports.vlt"
    blocks = [] if args.flat else BLOCKS
    ports.write_text(f'`verilator_config\npublic_flat_rw -module "{TOP_MODULE}" -var "*"\n'
                     + "".join(f'hier_block -module "{block}"\n' for block in blocks))
    sources = read_filelist(root, "dv/macros/macros.f") + read_filelist(root, args.filelist)
    print(f"coverage: building {TOP_MODULE} from {len(sources)} files", flush=True)
    start = time.monotonic()
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    CoverageBuild().build(sources=[str(ports)] + sources, includes=[str(root / "rtl")],
                          hdl_toplevel=TOP_MODULE,
                          build_args=COVERAGE_ARGS + ["-j", str(args.jobs)]
                          + (["--hierarchical"] if blocks else []),
                          build_dir=str(out / "sim"), timescale=("1ns", "1ps"), always=True)
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    spent = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
    print(f"coverage: built in {time.monotonic() - start:.0f} s, {spent:.0f} s of processor "
          "time", flush=True)


def run_tests(root, out, modules, args):
    from cocotb_tools.runner import get_runner

    if args.reuse_build and (out / "sim").is_dir():
        print(f"coverage: reusing the build in {out / 'sim'}", flush=True)
    else:
        build_model(root, out, args)

    # The runner passes sys.path on to the simulator
    sys.path[:0] = [str(root / "dv"), str(root / "dv" / "tests")]
    known = set()
    known_path = root / "dv" / "known_issues.txt"
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])

    # List every test, each run in its own simulation so that long modules spread out
    picked = set(args.modules.split(",")) if args.modules else set()
    runs = []
    for module in modules:
        names = TEST_PATTERN.findall(module.read_text())
        if not names:
            runs.append((module.stem, None))
        runs += [(module.stem, name) for name in names
                 if not picked or module.stem in picked or f"{module.stem}.{name}" in picked]
    left_out = [run for run in runs if COVERAGE_LEFT_OUT.match(run_name(*run))
                and run_name(*run) not in picked]
    runs = [run for run in runs if run not in left_out]
    if left_out:
        print(f"coverage: leaves out {len(left_out)} rate batches that repeat "
              f"test_gmd.test_gmd8_rate with other data (run by make test)", flush=True)

    # Drop the counters of earlier runs of these tests, and of every test on a full run
    stale = out.glob("test_*") if not args.modules else \
        [out / module.stem for module in modules] + [out / run_name(*run) for run in runs]
    for path in stale:
        if path.is_dir():
            shutil.rmtree(path)

    # Start the longest of the last run first, then the ones never timed, the
    # known long runs of the test step ahead of the others
    times_path = out / "times.json"
    times = json.loads(times_path.read_text()) if times_path.exists() else {}
    runs.sort(key=lambda run: (-times.get(run_name(*run), 1e9), long_rank(run_name(*run))))

    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, get_runner, out, module, test, args.seed, known)
                   for module, test in runs]
        for future in concurrent.futures.as_completed(futures):
            name, seconds, problems = future.result()
            times[name] = round(seconds)
            failed += problems
    times_path.write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")
    return sorted(failed)


def run_name(module, test):
    return f"{module}.{test}" if test else module


def run_one(get_runner, out, module, test, seed, known):
    name = run_name(module, test)
    test_dir = out / name
    test_dir.mkdir(parents=True, exist_ok=True)
    for stale in list(test_dir.glob("*.dat")) + list(test_dir.glob("results.xml")):
        stale.unlink()
    print(f"coverage: running {name}", flush=True)
    start = time.monotonic()
    failed = []

    # Keep going when a simulation ends abnormally, for example on an assertion
    results = test_dir / "results.xml"
    abnormal = None
    try:
        get_runner("verilator").test(
            hdl_toplevel=TOP_MODULE, hdl_toplevel_lang="verilog", test_module=module,
            test_filter=rf"^{re.escape(module)}\.{re.escape(test)}$" if test else None,
            test_dir=str(test_dir), build_dir=str(out / "sim"), seed=int(seed),
            results_xml=str(results), log_file=str(test_dir / "sim.log"))
    except (Exception, SystemExit) as error:
        abnormal = error

    cases = []
    if results.exists():
        cases = list(ElementTree.parse(results).iter("testcase"))

    # Count a run in which every test skipped itself as skipped. Such a run
    # ends at time 0 without a clock edge, and the build with hierarchical
    # blocks then crashes in its exit before it writes any counts.
    if cases and all(case.find("skipped") is not None for case in cases):
        seconds = time.monotonic() - start
        exit_note = f", the simulator then ended abnormally ({abnormal})" if abnormal else ""
        print(f"coverage: {name} skipped by the test itself{exit_note}", flush=True)
        return name, seconds, []
    if abnormal is not None:
        failed.append(f"{name}: simulation ended abnormally ({abnormal})")
    bad = [case.get("name") for case in cases
           if (case.find("failure") is not None or case.find("error") is not None)
           and f"tests/{module}.{case.get('name')}" not in known]
    listed = [case.get("name") for case in cases
              if f"tests/{module}.{case.get('name')}" in known]
    if listed:
        print(f"coverage: known issues in {module}: {', '.join(listed)}", flush=True)
    if not cases or bad:
        failed.append(f"{name}: {', '.join(bad) or 'no results'}")
    if not list(test_dir.glob("*.dat")):
        failed.append(f"{name}: no coverage data")
    seconds = time.monotonic() - start
    verdict = "failed" if failed else "passed"
    print(f"coverage: {name} {verdict} in {seconds:.0f} s", flush=True)
    return name, seconds, failed


if __name__ == "__main__":
    sys.exit(main())

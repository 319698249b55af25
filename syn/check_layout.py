#!/usr/bin/env python3
"""Layout sign-off figures"""

import argparse
import json
import subprocess
import sys
from pathlib import Path

CHECKS = [
    ("6_report.json", "finish__timing__setup__ws", "setup worst slack", lambda v: v >= 0),
    ("6_report.json", "finish__timing__hold__ws", "hold worst slack", lambda v: v >= 0),
    ("6_report.json", "finish__timing__setup__ws__corner:WC", "setup worst slack, slow corner",
     lambda v: v >= 0),
    ("6_report.json", "finish__timing__hold__ws__corner:WC", "hold worst slack, slow corner",
     lambda v: v >= 0),
    ("6_report.json", "finish__timing__setup__ws__corner:BC", "setup worst slack, fast corner",
     lambda v: v >= 0),
    ("6_report.json", "finish__timing__hold__ws__corner:BC", "hold worst slack, fast corner",
     lambda v: v >= 0),
    ("6_report.json", "finish__timing__setup__tns", "setup total negative slack", lambda v: v == 0),
    ("6_report.json", "finish__timing__hold__tns", "hold total negative slack", lambda v: v == 0),
    ("5_2_route.json", "detailedroute__route__drc_errors", "router DRC violations",
     lambda v: v == 0),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "antenna violations",
     lambda v: v == 0),
]

# Figures of the one-line summary, in order
SUMMARY = [
    ("cells", "6_report.json", "finish__design__instance__count__stdcell", "{:.0f}"),
    ("macros", "6_report.json", "finish__design__instance__count__macros", "{:.0f}"),
    ("area_um2", "6_report.json", "finish__design__instance__area", "{:.1f}"),
    ("setup_wc_ps", "6_report.json", "finish__timing__setup__ws__corner:WC", "{:+.1f}"),
    ("hold_wc_ps", "6_report.json", "finish__timing__hold__ws__corner:WC", "{:+.1f}"),
    ("setup_bc_ps", "6_report.json", "finish__timing__setup__ws__corner:BC", "{:+.1f}"),
    ("hold_bc_ps", "6_report.json", "finish__timing__hold__ws__corner:BC", "{:+.1f}"),
    ("drc", "5_2_route.json", "detailedroute__route__drc_errors", "{:.0f}"),
]


def read_figures(log_dir):
    figures = {}
    for name in sorted({check[0] for check in CHECKS} | {item[1] for item in SUMMARY}):
        path = log_dir / name
        if path.exists():
            figures[name] = json.loads(path.read_text())
    return figures


def check(log_dir, figures):
    failed = False
    for name, key, label, passes in CHECKS:
        if name not in figures:
            print(f"pnr: FAIL {label}: no {log_dir / name}")
            failed = True
            continue
        if key not in figures[name]:
            print(f"pnr: FAIL {label}: {key} missing from {log_dir / name}")
            failed = True
            continue
        value = figures[name][key]
        verdict = "ok" if passes(value) else "FAIL"
        failed |= verdict == "FAIL"
        print(f"pnr: {verdict} {label} {value}")

    # Count the routed nets against the design's nets
    route = figures.get("5_2_route.json", {})
    report = figures.get("6_report.json", {})
    keys = ("detailedroute__route__net", "detailedroute__route__net__special")
    if all(key in route for key in keys) and "finish__design__nets" in report:
        routed = route[keys[0]] + route[keys[1]]
        total = report["finish__design__nets"]
        verdict = "ok" if routed == total else "FAIL"
        failed |= verdict == "FAIL"
        print(f"pnr: {verdict} nets routed {routed} of {total}")
    else:
        print("pnr: FAIL nets routed: net counts missing from the route or final report")
        failed = True
    return failed


def equivalence(path):
    if path is None or not path.exists():
        return "missing"
    try:
        return json.loads(path.read_text()).get("verdict", "missing")
    except json.JSONDecodeError:
        return "unreadable"


def commit(given):
    if given:
        return given
    try:
        return subprocess.run(["git", "describe", "--always", "--dirty", "--abbrev=7"],
                              capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown"


def summary_line(args, figures):
    fields = [f"pnr: {args.unit} {args.verdict}"]
    for label, name, key, form in SUMMARY:
        value = figures.get(name, {}).get(key)
        fields.append(f"{label} {'missing' if value is None else form.format(value)}")
    fields.append(f"equivalence {equivalence(args.equivalence)}")
    fields.append(f"minutes {args.minutes}")
    fields.append(f"commit {commit(args.commit)}")
    return " ".join(fields)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log_dir", type=Path)
    parser.add_argument("--unit", help="print one summary line for this unit")
    parser.add_argument("--verdict", default="pass")
    parser.add_argument("--minutes", default="?")
    parser.add_argument("--equivalence", type=Path)
    parser.add_argument("--commit", help="commit the run started from")
    args = parser.parse_args()

    figures = read_figures(args.log_dir)

    # Summary mode reports what the run left, missing figures included
    if args.unit:
        print(summary_line(args, figures))
        return 0 if args.verdict == "pass" else 1
    return 1 if check(args.log_dir, figures) else 0


if __name__ == "__main__":
    sys.exit(main())

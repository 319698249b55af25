#!/usr/bin/env python3
"""Layout sign-off figures"""

import json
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


def main():
    if len(sys.argv) != 2:
        print("usage: check_layout.py LOG_DIR")
        return 2
    log_dir = Path(sys.argv[1])
    failed = False
    for name, key, label, passes in CHECKS:
        path = log_dir / name
        if not path.exists():
            print(f"pnr: FAIL {label}: no {path}")
            failed = True
            continue
        figures = json.loads(path.read_text())
        if key not in figures:
            print(f"pnr: FAIL {label}: {key} missing from {path}")
            failed = True
            continue
        value = figures[key]
        verdict = "ok" if passes(value) else "FAIL"
        failed |= verdict == "FAIL"
        print(f"pnr: {verdict} {label} {value}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

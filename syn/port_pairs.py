#!/usr/bin/env python3
"""Connections between units with logic at both ends.

Reads the port lists that tools/port_logic.tcl writes for each unit's
synthesized netlist and pairs the ports through the instances of um_mdp.
A need is the time a bit's worst path takes inside its unit, from the
launching clock to the port for an output, and from the port to the
capturing clock, setup included, for an input.
"""

import argparse
import collections
import re
from pathlib import Path

UNITS = ("um_regs", "um_jobq", "um_ld", "um_seq", "um_gmd", "um_evd", "um_ctx",
         "um_pev", "um_peb", "um_st")
PERIOD = 1739
INPUT_DELAY = 0.30 * PERIOD
UNCERTAINTY = 50


def instances(top):
    """Map each unit instance's ports to the expressions wired to them."""
    text = re.sub(r"//.*", "", Path(top).read_text())
    wiring = {}
    for unit, body in re.findall(r"\b(um_\w+)\s+u_\w+\s*\((.*?)\);", text, re.S):
        if unit in UNITS:
            wiring[unit] = dict(re.findall(r"\.(\w+)\s*\(([^()]*)\)", body))
    return wiring


def read_ports(path):
    """Read the per-bit lines of port_logic.tcl, grouped by port name.

    A bit whose worst path passes through the unit keeps the far port.
    """
    ports = collections.defaultdict(dict)
    for line in Path(path).read_text().splitlines():
        direction, bit, kind, cells, slack, far, far_kind = line.split("\t")
        name, index = re.fullmatch(r"([^\[]+)(?:\[(\d+)\])?", bit).groups()
        through = {re.sub(r"\[.*", "", far)} if far_kind == "port" else set()
        ports[name][int(index or 0)] = (direction, kind, int(cells), slack, far, through)
    return ports


def need(slack):
    """Time inside the unit of a bit's worst path at the default port delays (ps)."""
    if slack in ("-", "unconstrained"):
        return None
    return round(PERIOD - UNCERTAINTY - INPUT_DELAY - float(slack), 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="rtl/um_mdp.sv")
    parser.add_argument("--build", default="build/impl", help="folder of <unit>/synth/ports.tsv")
    parser.add_argument("--all", action="store_true", help="also list one-sided connections")
    args = parser.parse_args()

    # Read every unit's port lines
    wiring = instances(args.top)
    ports = {}
    for unit in UNITS:
        path = Path(args.build) / unit / "synth" / "ports.tsv"
        if not path.exists():
            raise SystemExit(f"port-pairs: no {path}, run tools/port_logic.tcl on {unit}")
        ports[unit] = read_ports(path)

    # Find the driver and receivers of each net
    drivers, receivers = {}, collections.defaultdict(list)
    for unit, connections in wiring.items():
        for port, expression in connections.items():
            if port in ("clk_i", "rst_ni"):
                continue
            if port not in ports[unit]:
                raise SystemExit(f"port-pairs: {unit}.{port} missing from its netlist")
            direction = next(iter(ports[unit][port].values()))[0]
            for net in re.findall(r"[A-Za-z_]\w*", expression):
                if direction == "output":
                    drivers[net] = (unit, port)
                else:
                    receivers[net].append((unit, port, expression.strip() != net))

    # Pair the bits of each connection
    print("driver\tbits\tcells\tneed_ps\treceiver\tbits\tcells\tneed_ps\tglue\tthrough")
    for net in sorted(receivers):
        if net not in drivers:
            if not net.startswith(("m_axi", "s_axil")):
                print(f"# no unit drives {net}, read by " + " ".join(f"{u}.{p}" for u, p, _ in receivers[net]))
            continue
        driver_unit, driver_port = drivers[net]
        driver_bits = ports[driver_unit][driver_port]
        for unit, port, glue in receivers[net]:
            bits = ports[unit][port]
            if len(bits) != len(driver_bits) and not glue:
                print(f"# width differs: {driver_unit}.{driver_port} {unit}.{port}")
            if glue:
                pairs = [(d, r) for d in driver_bits.values() for r in bits.values()]
            else:
                pairs = [(driver_bits[i], bits[i]) for i in bits if i in driver_bits]
            both = [(d, r) for d, r in pairs if d[1] == "logic" and r[1] == "logic"]
            if not both and not args.all:
                continue
            shown = both or pairs
            through = {"from " + port for d, _ in shown for port in d[5]}
            through |= {"to " + port for _, r in shown for port in r[5]}
            driver_need = max((need(d[3]) or 0) for d, _ in shown)
            receiver_need = max((need(r[3]) or 0) for _, r in shown)
            print("\t".join(str(field) for field in (
                f"{driver_unit}.{driver_port}", sum(d[1] == "logic" for d in driver_bits.values()),
                max(d[2] for d, _ in shown), driver_need,
                f"{unit}.{port}", sum(r[1] == "logic" for r in bits.values()),
                max(r[2] for _, r in shown), receiver_need, "yes" if glue else "",
                " ".join(sorted(through)))))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Drop hierarchy levels from the names of one side of an RTL equivalence proof

A module split adds instance levels to the names of the registers it moves,
and the equivalence checker pairs registers by name. The script removes the
given levels from every name in the side's netlist, reference and synthesis
stages, in place. The renaming must be one to one. A moved name that meets
a name of the top module, typically the wire that carries a moved
register's value out of its new module, takes the plain name, and the top
module's name gets a suffix. A moved name that meets a port keeps its level
as a suffix. Any collision left stops the script, so a proof of the renamed
files holds for the originals.
"""
import argparse
import gzip
import pathlib
import re
import sys

ESCAPED = re.compile(r"\\(\S+)")
PLAIN = re.compile(r"(?<![\S])([A-Za-z_][^\s\\]*)")
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
TOKEN = re.compile(r"\\(\S+)|([A-Za-z_][A-Za-z0-9_$]*)")
PORT = re.compile(r"^\s*(?:input|output|inout)\b[^;]*?(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*;", re.M)


def read_text(path):
    raw = path.read_bytes()
    zipped = raw[:2] == b"\x1f\x8b"
    return (gzip.decompress(raw) if zipped else raw).decode(), zipped


def write_text(path, text, zipped):
    data = text.encode()
    path.write_bytes(gzip.compress(data) if zipped else data)


def strip_levels(name, levels):
    parts = name.split(".")
    kept = [part for part in parts if part not in levels]
    dropped = [part for part in parts if part in levels]
    return ".".join(kept), "_".join(dropped)


def build_map(texts, levels):
    names = set()
    ports = set()
    for text in texts:
        names.update(ESCAPED.findall(text))
        names.update(IDENT.findall(ESCAPED.sub(" ", text)))
        ports.update(name.lstrip("\\") for name in PORT.findall(text))
    moved = {name for name in names
             if any(part in levels for part in name.split(".")) and strip_levels(name, levels)[0]}
    fixed = names - moved
    mapping = {}
    for name in sorted(moved):
        stripped, dropped = strip_levels(name, levels)
        if stripped in ports or stripped in mapping.values():
            stripped = f"{stripped}__{dropped}"
        elif stripped in fixed:
            mapping[stripped] = f"{stripped}__top"
        mapping[name] = stripped
    targets = list(mapping.values())
    if len(set(targets)) != len(targets) or set(targets) & (fixed - set(mapping)):
        sys.exit("equiv_rename: the renaming is not one to one")
    return mapping


def rename(text, mapping, verilog):
    if verilog:
        def swap(match):
            if match.group(1) is not None:
                return "\\" + mapping.get(match.group(1), match.group(1))
            name = match.group(2)
            return mapping.get(name, name)
        return TOKEN.sub(swap, text)
    text = ESCAPED.sub(lambda m: "\\" + mapping.get(m.group(1), m.group(1)), text)
    return PLAIN.sub(lambda m: mapping.get(m.group(1), m.group(1)), text)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--levels", required=True, help="instance names to drop, comma separated")
    parser.add_argument("side", type=pathlib.Path, help="folder with net.v, ref.v and stages/")
    args = parser.parse_args()
    levels = set(filter(None, args.levels.split(",")))

    files = [args.side / "net.v", args.side / "ref.v"]
    files += sorted(p for p in (args.side / "stages").iterdir() if p.is_file())
    for path in files[:2]:
        if not path.is_file():
            sys.exit(f"equiv_rename: no {path}")

    # Take the names of both designs, then rename every file the same way
    contents = {path: read_text(path) for path in files}
    mapping = build_map([contents[path][0] for path in files[:2]], levels)
    print(f"equiv_rename: {len(mapping)} names lose a level of {sorted(levels)}")
    for path, (text, zipped) in contents.items():
        write_text(path, rename(text, mapping, path.suffix == ".v"), zipped)
        print(f"equiv_rename: renamed {path}")


if __name__ == "__main__":
    main()

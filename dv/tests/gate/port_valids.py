#!/usr/bin/env python3
"""Valid bits inside the struct ports of a unit"""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
FLAG_NAME = re.compile(r"(?:\w+_)?(?:valid|ready)$")
INTEGER_WIDTHS = {"byte": 8, "shortint": 16, "int": 32, "integer": 32, "longint": 64}


class Layout:
    """Widths and flag bits of the packed types in slang's AST dump."""

    def __init__(self, tree):
        self.nodes = {}
        self._index(tree)

    def _index(self, node):
        if isinstance(node, dict):
            if "addr" in node and "kind" in node:
                self.nodes.setdefault(node["addr"], node)
            for value in node.values():
                self._index(value)
        elif isinstance(node, list):
            for value in node:
                self._index(value)

    def resolve(self, node):
        # Follow a reference written as "ADDR NAME" and type aliases to the type itself
        while True:
            if isinstance(node, str):
                addr = int(node.split()[0])
                if addr not in self.nodes:
                    raise ValueError(f"type {node} not found in the AST dump")
                node = self.nodes[addr]
            elif node.get("kind") == "TypeAlias":
                node = node["target"]
            else:
                return node

    def width(self, node):
        node = self.resolve(node)
        kind = node["kind"]
        if kind == "ScalarType":
            return 1
        if kind == "PredefinedIntegerType":
            return INTEGER_WIDTHS[node["name"]]
        if kind == "EnumType":
            return self.width(node["baseType"])
        if kind == "PackedArrayType":
            left, right = bounds(node["range"])
            return (abs(left - right) + 1) * self.width(node["elementType"])
        if kind == "PackedStructType":
            return max(field["bitOffset"] + self.width(field["type"])
                       for field in fields(node))
        if kind == "PackedUnionType":
            return max(self.width(field["type"]) for field in fields(node))
        raise ValueError(f"no packed width for a {kind}")

    def flags(self, node, name="", offset=0):
        """Yield (path, bit) for every one-bit valid or ready field below a packed type."""
        node = self.resolve(node)
        kind = node["kind"]
        if kind == "PackedArrayType":
            left, right = bounds(node["range"])
            element = self.resolve(node["elementType"])
            if element["kind"] == "ScalarType":
                return
            step = self.width(element)
            for index in range(min(left, right), max(left, right) + 1):
                yield from self.flags(element, f"{name}[{index}]",
                                      offset + abs(index - right) * step)
        elif kind == "PackedStructType":
            for field in fields(node):
                path = f"{name}.{field['name']}" if name else field["name"]
                bit = offset + field["bitOffset"]
                if FLAG_NAME.match(field["name"]) and self.width(field["type"]) == 1:
                    yield path, bit
                else:
                    yield from self.flags(field["type"], path, bit)


def bounds(text):
    left, right = re.fullmatch(r"\[(-?\d+):(-?\d+)\]", text).groups()
    return int(left), int(right)


def fields(node):
    return [member for member in node.get("members", []) if member.get("kind") == "Field"]


def find_instance(node, kind):
    # Find the first node of the given kind, depth first
    if isinstance(node, dict):
        if node.get("kind") == kind:
            return node
        values = node.values()
    elif isinstance(node, list):
        values = node
    else:
        return None
    for value in values:
        found = find_instance(value, kind)
        if found is not None:
            return found
    return None


def port_flags(unit, filelist, extra_lists):
    """Map each output port of a unit to its valid and ready bits, counted from bit 0."""
    with tempfile.TemporaryDirectory() as folder:
        dump = Path(folder) / "ast.json"
        command = ["slang", "--quiet", "--top", unit, "+incdir+rtl", "--ast-json", str(dump),
                   "--ast-json-detailed-types"]
        for name in extra_lists + [filelist]:
            command += ["-f", name]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or not dump.is_file():
            raise RuntimeError(f"slang failed on {unit}:\n{result.stdout}{result.stderr}")
        tree = json.loads(dump.read_text())

    layout = Layout(tree)
    body = find_instance(tree["design"], "InstanceBody")
    if body is None or body.get("name") != unit:
        raise RuntimeError(f"no instance body of {unit} in the AST dump")
    ports = {}
    for member in body["members"]:
        if member.get("kind") != "Port" or member.get("direction") != "Out":
            continue
        found = list(layout.flags(member["type"]))
        if found:
            ports[member["name"]] = {"width": layout.width(member["type"]),
                                     "bits": [[path, bit] for path, bit in found]}
    return ports


def main():
    parser = argparse.ArgumentParser(description="List the valid and ready bits inside the "
                                     "struct output ports of a unit.")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--filelist", required=True, help="file list, relative to the root")
    parser.add_argument("--extra", action="append", default=[],
                        help="further file list read first, such as macro stubs")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    ports = port_flags(args.unit, args.filelist, args.extra)
    Path(args.out).write_text(json.dumps(ports, indent=1) + "\n")
    count = sum(len(port["bits"]) for port in ports.values())
    print(f"port-valids: {args.unit} has {count} valid and ready bits in {len(ports)} "
          f"struct output ports, written to {args.out}")
    for name, port in ports.items():
        print(f"port-valids:   {name} ({port['width']} bits): {len(port['bits'])} bits, "
              f"first {port['bits'][0][0]} at bit {port['bits'][0][1]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Register bits lost between a unit and the whole design

import argparse
import collections
import re
import sys
from pathlib import Path

INDEX = re.compile(r"\[\d+\]")


def read_removed(path):
    if not path.is_file():
        sys.exit(f"removed-registers: no register report {path}")
    fates = {}
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3:
            sys.exit(f"removed-registers: unparsed line in {path}: {line!r}")
        fates[fields[0]] = (fields[1], fields[2])
    if not fates:
        sys.exit(f"removed-registers: {path} lists no register bit")
    return fates


def pattern(name):
    return INDEX.sub("[*]", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", type=Path, required=True, help="report of the unit alone")
    parser.add_argument("--whole", type=Path, required=True, help="report of the whole design")
    parser.add_argument("--instance", required=True, help="instance of the unit in the whole design")
    parser.add_argument("--groups", type=int, default=40, help="largest groups to list")
    args = parser.parse_args()

    # Read both reports
    print(f"removed-registers: reading {args.unit} and {args.whole}")
    unit = read_removed(args.unit)
    whole = read_removed(args.whole)
    prefix = args.instance + "."

    # Sort the unit's bits by their fate in the whole design
    kept_alone = [name for name, (fate, _) in unit.items() if fate == "kept"]
    kept_whole = [name for name, (fate, _) in whole.items()
                  if fate == "kept" and name.startswith(prefix)]
    groups = collections.defaultdict(list)
    for name in kept_alone:
        fate, why = whole.get(prefix + name, ("absent", "-"))
        if fate != "kept":
            groups[(pattern(name), fate, why)].append(name)
    gained = [name for name in kept_whole if unit.get(name[len(prefix):], ("absent",))[0] != "kept"]

    # Print the totals
    lost = sum(len(names) for names in groups.values())
    print(f"kept alone {len(kept_alone)}")
    print(f"kept in the whole design {len(kept_whole)}")
    print(f"lost {lost}")
    print(f"gained {len(gained)}")
    by_fate = collections.Counter()
    for (_, fate, why), names in groups.items():
        by_fate[(fate, why)] += len(names)
    for (fate, why), count in by_fate.most_common():
        print(f"fate {fate}\t{why}\t{count}")

    # Print the largest groups with an example each
    ranked = sorted(groups.items(), key=lambda item: -len(item[1]))
    for (name, fate, why), names in ranked[:args.groups]:
        print(f"group {len(names)}\t{fate}\t{why}\t{name}\t{sorted(names)[0]}")
    if len(ranked) > args.groups:
        rest = sum(len(names) for _, names in ranked[args.groups:])
        print(f"group {rest}\t...\t...\t{len(ranked) - args.groups} smaller groups\t-")
    for name in sorted(gained)[:10]:
        print(f"gained {name}")


if __name__ == "__main__":
    main()

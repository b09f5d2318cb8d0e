#!/usr/bin/env python3
"""Routed netlist for the equivalence check."""

import argparse
import fnmatch
import re
import sys
from collections import Counter
from pathlib import Path

INSTANCE_START = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule"}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--drop", action="append", default=[], help="master pattern of a physical-only cell")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    if not args.netlist.is_file():
        print(f"routed netlist: missing {args.netlist}")
        return 1

    dropped = Counter()
    kept = Counter()
    modules = 0
    skipping = False

    # Copy every line but the statements of dropped instances
    with args.netlist.open() as source, args.output.open("w") as target:
        for line in source:
            if skipping:
                skipping = not line.rstrip().endswith(";")
                continue
            match = INSTANCE_START.match(line)
            if match and match.group(1) not in KEYWORDS:
                master = match.group(1)
                if any(fnmatch.fnmatchcase(master, pattern) for pattern in args.drop):
                    dropped[master] += 1
                    skipping = not line.rstrip().endswith(";")
                    continue
                kept[master] += 1
            elif line.startswith("module "):
                modules += 1
            target.write(line)

    if skipping:
        print("routed netlist: the file ends inside an instance")
        return 1
    if modules != 1:
        print(f"routed netlist: {modules} modules, a flat netlist has one")
        return 1

    # Report what was left out and what stays
    for master, count in sorted(dropped.items()):
        print(f"routed netlist: dropped {count} {master}")
    if not dropped:
        print("routed netlist: no physical-only cells in the netlist")
    print(f"routed netlist: {sum(kept.values())} instances of {len(kept)} masters kept, written to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

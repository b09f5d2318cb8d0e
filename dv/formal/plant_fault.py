#!/usr/bin/env python3
"""Write a copy of one source file with one planted fault from a fault table."""

import sys
from pathlib import Path


def read_table(path):
    """Return the faults of a table as name -> (source, old text, new text)."""
    faults = {}
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4:
            raise SystemExit(f"plant_fault: malformed row in {path}: {line}")
        faults[fields[0]] = tuple(fields[1:])
    return faults


def main():
    if len(sys.argv) == 3 and sys.argv[2] == "--list":
        print(" ".join(read_table(sys.argv[1])))
        return 0
    if len(sys.argv) != 4:
        print("usage: plant_fault.py TABLE --list | TABLE NAME FOLDER", file=sys.stderr)
        return 2
    faults = read_table(sys.argv[1])
    name = sys.argv[2]
    if name not in faults:
        print(f"plant_fault: no fault {name} in {sys.argv[1]}", file=sys.stderr)
        return 2
    source, old, new = faults[name]
    text = Path(source).read_text()
    count = text.count(old)
    if count != 1:
        print(f"plant_fault: {name} matches {count} places, expected 1", file=sys.stderr)
        return 1
    copy = Path(sys.argv[3]) / Path(source).name
    copy.write_text(text.replace(old, new))
    print(f"plant_fault: {name} written to {copy}")
    print(f"source {source}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

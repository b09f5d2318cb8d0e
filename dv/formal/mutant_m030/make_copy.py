#!/usr/bin/env python3
"""Write the mutated copy of one table row, with its module renamed for a miter."""

import argparse
import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "mutants"))

from run import locate_line, read_table  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row id in the mutant table")
    parser.add_argument("output", help="path of the mutated copy")
    parser.add_argument("--table", default=str(REPO / "dv" / "mutants" / "mutants.tsv"))
    args = parser.parse_args()

    # Find the row and its line
    rows = [row for row in read_table(args.table) if row["id"] == args.id]
    if len(rows) != 1:
        print(f"make_copy: {args.id} is not one row of {args.table}", file=sys.stderr)
        return 1
    row = rows[0]
    source = REPO / row["file"]
    lines = source.read_text().split("\n")
    number = locate_line(lines, row)
    if number is None:
        print(f"make_copy: old text of {args.id} not found in {row['file']}", file=sys.stderr)
        return 1
    print(f"make_copy: {args.id} changes {row['file']} line {number}")

    # Apply the row and rename the module
    line = lines[number - 1]
    lines[number - 1] = line[: len(line) - len(line.lstrip())] + row["new"]
    text = "\n".join(lines)
    module = source.stem
    text, renamed = re.subn(rf"^module {module}\b", f"module {module}_{args.id}", text, flags=re.M)
    if renamed != 1:
        print(f"make_copy: module {module} not found once in {row['file']}", file=sys.stderr)
        return 1
    Path(args.output).parent.mkdir(parents=True, exist_ok=True)
    Path(args.output).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())

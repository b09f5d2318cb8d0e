#!/usr/bin/env python3
"""Line and branch coverage of the RTL from merged Verilator data."""

import argparse
import os
import re
import sys
from collections import defaultdict

TARGET = 90
RTL_ROOT = "rtl/"
SKIPPED_DIRS = ("rtl/models/", "rtl/assert/")


class ReportError(Exception):
    """A problem that leaves no figure to report."""


def parse_key(key):
    fields = {}
    for part in key.split("\001"):
        if "\002" in part:
            name, value = part.split("\002", 1)
            fields[name] = value
    return fields


def span_lines(span, first_line):
    if not span:
        return {first_line}
    lines = set()
    for item in span.split(","):
        if "-" in item:
            low, high = item.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(item))
    return lines


def rtl_path(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    path = os.path.normpath(path)
    while path.startswith("../"):
        path = path[3:]
    return path


def read_points(data_path, root):
    """Sum every point over its instances, keyed by file, line, column, type and kind."""
    points = defaultdict(lambda: [0, set()])
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(data_path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise ReportError(f"unparsed line {number} of {data_path}")
            fields = parse_key(match.group(1))
            for name in ("f", "l", "t"):
                if name not in fields:
                    raise ReportError(f"point without '{name}' on line {number} of {data_path}")
            path = rtl_path(fields["f"], root)
            if not path.startswith(RTL_ROOT) or path.startswith(SKIPPED_DIRS):
                continue
            line = int(fields["l"])
            key = (path, line, int(fields.get("n", "0")), fields["t"], fields.get("o", ""))
            entry = points[key]
            entry[0] += int(match.group(2))
            entry[1] |= span_lines(fields.get("S", ""), line)
    return points


def read_exclusions(path):
    """Each row: file | first-last line | text on the first line | reason."""
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 4 or not all(parts):
                raise ReportError(f"exclusion row {number} needs file | lines | anchor | reason")
            span = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1])
            if not span:
                raise ReportError(f"exclusion row {number} has no line range")
            first = int(span.group(1))
            last = int(span.group(2) or first)
            rows.append({"row": number, "file": parts[0], "first": first, "last": last,
                         "anchor": parts[2], "reason": parts[3], "points": 0, "hit": 0})
    return rows


def percent(hit, total):
    if total == 0:
        return "-"
    return f"{(hit * 1000 // total) / 10:.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--holes", help="file to write every missed line and branch to")
    parser.add_argument("--summary", metavar="LABEL",
                        help="end with one line of totals under this label instead of the verdicts")
    args = parser.parse_args()
    try:
        return report(args)
    except (ReportError, OSError, ValueError) as error:
        if args.summary:
            print(f"coverage: {args.summary}: no figures, {error}")
            return 1
        print(f"coverage: {error}")
        for name in ("lines", "branches"):
            print(f"TEST coverage.{name} FAIL {error}")
        return 1


def report(args):
    if not os.path.isfile(args.data):
        raise ReportError(f"no file {args.data}")
    points = read_points(args.data, args.root)
    if not points:
        raise ReportError(f"no RTL points in {args.data}")
    exclusions = read_exclusions(args.exclusions)

    # Check that every exclusion still sits on its anchor text
    sources = {}
    stale = []
    for row in exclusions:
        path = os.path.join(args.root, row["file"])
        if row["file"] not in sources:
            if not os.path.isfile(path):
                stale.append(f"row {row['row']}: no file {row['file']}")
                continue
            with open(path, encoding="utf-8") as source:
                sources[row["file"]] = source.read().split("\n")
        lines = sources[row["file"]]
        if row["last"] > len(lines) or row["anchor"] not in lines[row["first"] - 1]:
            stale.append(f"row {row['row']}: '{row['anchor']}' is not on line {row['first']} of {row['file']}")

    # Drop the points that start inside an excluded range
    kept = {}
    for key, (count, lines) in points.items():
        path, line = key[0], key[1]
        owner = None
        for row in exclusions:
            if row["file"] == path and row["first"] <= line <= row["last"]:
                owner = row
                break
        if owner is None:
            kept[key] = (count, lines)
        else:
            owner["points"] += 1
            owner["hit"] += count > 0

    # Count lines and branches per file
    line_state = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed_branches = []
    for (path, line, column, kind, comment), (count, lines) in kept.items():
        for number in lines:
            line_state[path][number] = line_state[path].get(number, False) or count > 0
        if kind == "branch":
            branches[path][1] += 1
            if count > 0:
                branches[path][0] += 1
            else:
                missed_branches.append((path, line, comment))

    files = sorted(set(line_state) | set(branches))
    width = max(len(path) for path in files) + 2
    header = f"{'file':<{width}}{'lines':>14}{'%':>7}{'branches':>14}{'%':>7}"
    print(header)
    print("-" * len(header))
    totals = [0, 0, 0, 0]
    units = defaultdict(lambda: [0, 0, 0, 0])
    for path in files:
        states = line_state[path]
        row = [sum(states.values()), len(states), branches[path][0], branches[path][1]]
        unit = path.split("/")[1]
        for index in range(4):
            totals[index] += row[index]
            units[unit][index] += row[index]
        print(f"{path:<{width}}{row[0]:>8}/{row[1]:<5}{percent(row[0], row[1]):>7}"
              f"{row[2]:>8}/{row[3]:<5}{percent(row[2], row[3]):>7}")
    print("-" * len(header))
    for unit in sorted(units):
        row = units[unit]
        name = f"rtl/{unit}/"
        print(f"{name:<{width}}{row[0]:>8}/{row[1]:<5}{percent(row[0], row[1]):>7}"
              f"{row[2]:>8}/{row[3]:<5}{percent(row[2], row[3]):>7}")
    print("-" * len(header))
    print(f"{'total':<{width}}{totals[0]:>8}/{totals[1]:<5}{percent(totals[0], totals[1]):>7}"
          f"{totals[2]:>8}/{totals[3]:<5}{percent(totals[2], totals[3]):>7}")

    # List the exclusions with what they removed
    print()
    print(f"coverage: {len(exclusions)} exclusions")
    for row in exclusions:
        note = f", {row['hit']} of them hit" if row["hit"] else ""
        print(f"  {row['file']}:{row['first']}-{row['last']} {row['points']} points{note}: {row['reason']}")
    empty = [row for row in exclusions if row["points"] == 0]
    for row in empty:
        stale.append(f"row {row['row']}: {row['file']}:{row['first']}-{row['last']} removes no point")

    # Write the holes, largest runs of missed lines first
    if args.holes:
        holes = []
        for path in files:
            missed = sorted(number for number, hit in line_state[path].items() if not hit)
            start = None
            previous = None
            for number in missed + [None]:
                if start is not None and (number is None or number != previous + 1):
                    holes.append((previous - start + 1, path, start, previous))
                    start = None
                if number is not None and start is None:
                    start = number
                previous = number
        holes.sort(key=lambda hole: (-hole[0], hole[1], hole[2]))
        with open(args.holes, "w", encoding="utf-8") as out:
            out.write("# missed lines, largest runs first: count file first-last\n")
            for size, path, first, last in holes:
                out.write(f"{size} {path} {first}-{last}\n")
            out.write("# missed branches: file line kind\n")
            for path, line, comment in sorted(missed_branches):
                out.write(f"{path} {line} {comment}\n")
        print(f"coverage: {len(holes)} runs of missed lines and {len(missed_branches)} missed branches "
              f"listed in {args.holes}")

    if args.summary:
        print(f"coverage: {args.summary}: lines {totals[0]}/{totals[1]} ({percent(totals[0], totals[1])} %), "
              f"branches {totals[2]}/{totals[3]} ({percent(totals[2], totals[3])} %)")
        return 0

    status = 0
    if stale:
        for text in stale:
            print(f"coverage: stale exclusion, {text}")
        print(f"TEST coverage.exclusions FAIL {len(stale)} stale rows")
        status = 1
    else:
        print(f"TEST coverage.exclusions PASS {len(exclusions)} rows")
    for name, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        verdict = "PASS" if total > 0 and hit * 100 >= TARGET * total else "FAIL"
        status |= verdict == "FAIL"
        print(f"TEST coverage.{name} {verdict} {percent(hit, total)} target {TARGET}")
    return status


if __name__ == "__main__":
    sys.exit(main())

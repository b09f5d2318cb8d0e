#!/usr/bin/env python3
"""Cover points of the test plan, counted from the logs of the top-level tests."""

import argparse
import os
import re
import sys

SECTION = "Cover points"


def read_points(path):
    """Each row: point, test line, pattern with one group that captures the count, meaning."""
    points = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 4 or not all(field.strip() for field in fields):
                raise ValueError(f"{path}:{number} needs point, test, pattern and meaning, tab separated")
            pattern = re.compile(fields[2])
            if pattern.groups != 1:
                raise ValueError(f"{path}:{number} pattern must capture exactly one count")
            points.append({"name": fields[0], "test": fields[1], "pattern": pattern, "meaning": fields[3]})
    names = [point["name"] for point in points]
    if len(set(names)) != len(names):
        raise ValueError(f"{path} names a point twice")
    return points


def documented_names(path):
    """The first column of the table under the cover point heading of the test plan."""
    with open(path, encoding="utf-8") as document:
        lines = document.read().split("\n")
    names = []
    inside = False
    for index, line in enumerate(lines):
        underline = index + 1 < len(lines) and re.fullmatch(r"[-~=^]{3,}", lines[index + 1] or "")
        if underline and line.strip():
            inside = line.strip().startswith(SECTION)
            continue
        if inside:
            match = re.match(r"^\s*\* - ``([a-z0-9_.]+)``\s*$", line)
            if match:
                names.append(match.group(1))
    return names


def ran_tests(tests_file):
    """Names of the lines that the last test-top run selected."""
    with open(tests_file, encoding="utf-8") as listing:
        return {line.split()[0] for line in listing if line.strip()}


def count_point(point, log_dir, ran, since):
    """The count of one point, or None with the reason it cannot be read."""
    if point["test"] not in ran:
        return None, f"{point['test']} was not run"
    log = os.path.join(log_dir, point["test"] + ".log")
    if not os.path.isfile(log) or os.path.getmtime(log) < since:
        return None, f"no log of this run for {point['test']}"
    with open(log, encoding="utf-8", errors="replace") as text:
        matches = point["pattern"].findall(text.read())
    if not matches:
        return None, f"no count line in {log}"
    return int(matches[-1].replace(",", "")), None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True, help="cover point table")
    parser.add_argument("--logs", required=True, help="folder of the top-level test logs")
    parser.add_argument("--tests", required=True, help="list of the test lines that test-top ran")
    parser.add_argument("--doc", required=True, help="test plan that lists the points")
    args = parser.parse_args()

    try:
        points = read_points(args.table)
        documented = documented_names(args.doc)
        ran = ran_tests(args.tests)
        since = os.path.getmtime(args.tests)
    except (OSError, ValueError, re.error) as error:
        print(f"cover: {error}")
        print("TEST coverage.cover_points FAIL the points cannot be read")
        return 1

    # The table and the test plan must name the same points
    problems = []
    names = [point["name"] for point in points]
    for name in sorted(set(documented) - set(names)):
        problems.append(f"{name} is in {args.doc} but not in {args.table}")
    for name in sorted(set(names) - set(documented)):
        problems.append(f"{name} is in {args.table} but not in {args.doc}")

    # Count every point from the log of its test
    missed = 0
    print(f"cover: {len(points)} points from the logs in {args.logs}")
    for point in points:
        count, reason = count_point(point, args.logs, ran, since)
        if count is None:
            print(f"COVER {point['name']} - {reason}")
            problems.append(f"{point['name']}: {reason}")
        else:
            print(f"COVER {point['name']} {count} ({point['test']})")
            if count < 1:
                missed += 1
                problems.append(f"{point['name']} not hit in {point['test']}")
    for problem in problems:
        print(f"cover: {problem}")
    if problems:
        print(f"TEST coverage.cover_points FAIL {missed} of {len(points)} points not hit, "
              f"{len(problems) - missed} other problems")
        return 1
    print(f"TEST coverage.cover_points PASS {len(points)} points hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())

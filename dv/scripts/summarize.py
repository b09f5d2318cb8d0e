#!/usr/bin/env python3
"""Count test results in run logs."""

import re
import sys
from pathlib import Path

RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL)(.*)$")
WALL = re.compile(r"^WALL (\S+) (\d+) s$")
LONGEST = 10


def load_known(folder):
    known = {}
    lines = []
    for path in sorted(folder.glob("known_failures*.txt")):
        lines += path.read_text().splitlines()
    for line in lines:
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def main():
    if len(sys.argv) < 3:
        print("usage: summarize.py KNOWN_FAILURES_FOLDER LOG...", file=sys.stderr)
        return 2
    known = load_known(Path(sys.argv[1]))
    results = {}
    walls = {}
    for log in sys.argv[2:]:
        path = Path(log)
        if not path.exists():
            results[f"log.{path.name}"] = ("FAIL", "log missing")
            continue
        for line in path.read_text(errors="replace").splitlines():
            match = RESULT.match(line.strip())
            if match:
                results[match.group(1)] = (match.group(2), match.group(3).strip())
            match = WALL.match(line.strip())
            if match:
                walls[match.group(1)] = int(match.group(2))
    passed = sorted(name for name, (state, _) in results.items() if state == "PASS")
    failed = sorted(name for name, (state, _) in results.items() if state == "FAIL")
    unexpected = [name for name in failed if name not in known]
    if walls:
        print(f"longest of {len(walls)} timed tests:")
        for name in sorted(walls, key=lambda name: (-walls[name], name))[:LONGEST]:
            print(f"  {walls[name]:5d} s  {name}")
    for name in failed:
        tag = "known issue" if name in known else "NEW FAILURE"
        print(f"failed ({tag}): {name} {results[name][1]}")
    for name in sorted(known):
        if name in results and results[name][0] == "PASS":
            print(f"listed as known issue but passed: {name}")
    if not results:
        print("no test results found")
        print("0 passed, 1 failed")
        return 1
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())

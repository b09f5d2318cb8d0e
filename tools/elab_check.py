#!/usr/bin/env python3
"""Elaboration warnings against their waivers."""

import fnmatch
import re
import sys

WARNING = re.compile(r"^Warning: \[([A-Z]+-\d+)\] ([^:\s]+)(?::\d+)?:? (.*)$")


def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                raise ValueError(f"{path}:{number} needs code | file | reason")
            waivers.append({"code": parts[0], "file": parts[1], "reason": parts[2], "used": 0})
    return waivers


def main():
    if len(sys.argv) != 3:
        print("usage: elab_check.py LOG WAIVERS")
        return 2
    log_path, waiver_path = sys.argv[1:]
    try:
        waivers = read_waivers(waiver_path)
        with open(log_path, encoding="utf-8", errors="replace") as log:
            lines = log.read().splitlines()
    except (OSError, ValueError) as error:
        print(f"elab: {error}")
        print("TEST elab.warnings FAIL waivers or log unreadable")
        return 1

    # Match every warning to a waiver
    unexplained = []
    for line in lines:
        if not line.lower().startswith("warning"):
            continue
        match = WARNING.match(line)
        owner = None
        if match:
            for waiver in waivers:
                if waiver["code"] == match.group(1) and fnmatch.fnmatch(match.group(2), waiver["file"]):
                    owner = waiver
                    break
        if owner is None:
            unexplained.append(line)
        else:
            owner["used"] += 1
            print(f"elab: waived {match.group(1)} in {match.group(2)}: {owner['reason']}")

    # Report waivers that no longer match
    stale = [waiver for waiver in waivers if waiver["used"] == 0]
    for waiver in stale:
        print(f"elab: waiver {waiver['code']} {waiver['file']} matches no warning")
    for line in unexplained:
        print(f"elab: unexplained: {line}")
    if unexplained or stale:
        print(f"TEST elab.warnings FAIL {len(unexplained)} unexplained warnings, {len(stale)} unused waivers")
        return 1
    print(f"TEST elab.warnings PASS {len(waivers)} waived, none unexplained")
    return 0


if __name__ == "__main__":
    sys.exit(main())

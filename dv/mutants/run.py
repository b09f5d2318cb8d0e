#!/usr/bin/env python3
"""Run the unit tests against mutated copies of the RTL."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL)\s*(.*)$")
PROBE_LINE = "`rdl_mutant_probe_undefined_macro"


def read_table(path):
    rows = []
    header = None
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
            continue
        if len(fields) != len(header):
            raise SystemExit(f"run: malformed row in {path}: {line}")
        rows.append(dict(zip(header, fields)))
    return rows


def copy_rtl(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    shutil.copytree(REPO / "rtl", destination / "rtl")
    return destination / "rtl"


def apply_fault(rtl_copy, row):
    """Change one line of the copy, or say why it cannot be done."""
    relative = Path(row["file"]).relative_to("rtl")
    path = rtl_copy / relative
    if not path.is_file():
        return f"file {row['file']} is gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return f"old text not at line {number} of {row['file']}"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


MAKEFILE = []


def run_target(target, rtl_copy, build, log_path, timeout):
    """Run one make target on a copy; return (exit code or None on time-out, output)."""
    command = ["make", "--no-print-directory", *MAKEFILE, target, f"RTL_ROOT={rtl_copy}", f"BUILD={build}"]
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=REPO, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, Path(log_path).read_text(errors="replace")


def verdict(code, output):
    """killed, survived, timeout, build-error or no-result, with a detail."""
    if code is None:
        return "timeout", "wall-clock limit reached"
    results = [RESULT.match(line.strip()) for line in output.splitlines()]
    results = [match for match in results if match]
    failures = [match for match in results if match.group(2) == "FAIL"]
    kills = [match for match in failures if not match.group(3).lower().startswith(("build", "timeout"))]
    if kills:
        return "killed", f"{kills[0].group(1)} {kills[0].group(3)}".strip()
    if failures and failures[0].group(3).lower().startswith("timeout"):
        return "timeout", f"{failures[0].group(1)} {failures[0].group(3)}"
    if failures or (code != 0 and not results):
        return "build-error", f"exit {code}, no testbench result"
    if code != 0:
        return "build-error", f"exit {code} after passing results"
    if not results:
        return "no-result", "the target printed no TEST line"
    return "survived", f"{len(results)} results passed"


def check_target(target, work, timeout):
    """The clean copy must pass and a broken copy must not build."""
    clean = copy_rtl(work / "clean")
    code, output = run_target(target, clean, work / "clean" / "build", work / "clean.log", timeout)
    state, detail = verdict(code, output)
    if state != "survived":
        return f"clean copy gives {state} ({detail}), see {work / 'clean.log'}"

    # Break every unit file in a second copy, so that a target which reads rtl/ instead shows up
    probe = copy_rtl(work / "probe")
    for path in probe.rglob("*.sv"):
        if "/models/" not in str(path):
            path.write_text(path.read_text() + "\n" + PROBE_LINE + "\n")
    code, output = run_target(target, probe, work / "probe" / "build", work / "probe.log", timeout)
    state, _ = verdict(code, output)
    if state == "survived":
        return f"target ignores RTL_ROOT (a copy that cannot compile passed), see {work / 'probe.log'}"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(REPO / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--unit", action="append", help="units to run (default all)")
    parser.add_argument("--id", action="append", help="row ids to run (default all)")
    parser.add_argument("--timeout", type=int, default=900, help="seconds for one test run")
    parser.add_argument("--stale", action="store_true", help="only list rows whose line is gone")
    parser.add_argument("--makefile", help="another makefile for the test targets")
    args = parser.parse_args()
    if args.makefile:
        MAKEFILE.extend(["-f", str(Path(args.makefile).resolve())])

    rows = read_table(args.table)
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        print("run: no rows selected")
        print("TEST mutant.selection FAIL no rows")
        return 1

    # List rows whose old text is no longer at its line
    if args.stale:
        stale = 0
        for row in rows:
            path = REPO / row["file"]
            lines = path.read_text().split("\n") if path.is_file() else []
            number = int(row["line"])
            if number > len(lines) or lines[number - 1].strip() != row["old"]:
                print(f"run: {row['id']} stale: old text not at {row['file']}:{number}")
                stale += 1
        print(f"run: {stale} of {len(rows)} rows stale")
        return 1 if stale else 0

    work = (REPO / args.build / "mutants").resolve()
    work.mkdir(parents=True, exist_ok=True)
    results_path = work / "results.tsv"
    targets = sorted({row["target"] for row in rows})

    # Check each target once on a clean copy and on a broken one
    target_problem = {}
    for target in targets:
        print(f"run: checking {target} on a clean and a broken copy")
        target_problem[target] = check_target(target, work / f"check_{target}", args.timeout)
        if target_problem[target]:
            print(f"run: {target}: {target_problem[target]}")

    counts = {}
    with open(results_path, "w") as results:
        results.write("id\tunit\ttarget\tstatus\tseconds\tdetail\n")
        for row in rows:
            started = time.monotonic()
            folder = work / row["id"]
            if target_problem[row["target"]]:
                state, detail = "not-run", target_problem[row["target"]]
            else:
                rtl_copy = copy_rtl(folder)
                problem = apply_fault(rtl_copy, row)
                if problem:
                    state, detail = "stale", problem
                else:
                    print(f"run: {row['id']} {row['file']}:{row['line']} {row['operator']} -> {row['target']}")
                    code, output = run_target(row["target"], rtl_copy, folder / "build", folder / "log.txt", args.timeout)
                    state, detail = verdict(code, output)
            seconds = time.monotonic() - started
            counts[state] = counts.get(state, 0) + 1
            results.write(f"{row['id']}\t{row['unit']}\t{row['target']}\t{state}\t{seconds:.0f}\t{detail}\n")
            results.flush()
            if state == "killed":
                print(f"TEST mutant.{row['id']} PASS")
            elif state == "survived":
                print(f"TEST mutant.{row['id']} FAIL survived")
            else:
                print(f"TEST mutant.{row['id']} FAIL {state}: {detail}")

    summary = ", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
    print(f"run: {len(rows)} mutants: {summary}; results in {results_path}")
    return 0 if counts.get("killed", 0) == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())

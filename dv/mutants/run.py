#!/usr/bin/env python3
"""Run the unit tests against mutated copies of the RTL."""

import argparse
import concurrent.futures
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


def copy_tree(destination):
    """Copy the repository without its build products, so every test sees only the copy."""
    if destination.exists():
        shutil.rmtree(destination)
    destination.parent.mkdir(parents=True, exist_ok=True)
    shutil.copytree(REPO, destination, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    return destination


def locate_line(lines, row):
    """Find the row's line: at its number, or the one line elsewhere with its text."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply_fault(tree, row):
    """Change one line of the copy, or say why it cannot be done."""
    path = tree / row["file"]
    if not path.is_file():
        return f"file {row['file']} is gone"
    lines = path.read_text().split("\n")
    number = locate_line(lines, row)
    if number is None:
        return f"old text not at line {row['line']} of {row['file']} and not found once elsewhere"
    if number != int(row["line"]):
        print(f"run: {row['id']} old text moved from line {row['line']} to {number}", flush=True)
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def run_target(target, tree, log_path, timeout):
    """Run one make target inside a copy; return (exit code or None on time-out, output)."""
    command = ["make", "--no-print-directory", target, "BUILD=build", "COVERAGE=0"]
    with open(log_path, "w") as log:
        log.write(f"cd {tree} && " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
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
    """A copy with every RTL file broken must fail, so a target cannot pass without reading the copy."""
    probe = copy_tree(work / "probe")
    for path in (probe / "rtl").rglob("*.sv"):
        if "/models/" not in str(path):
            path.write_text(path.read_text() + "\n" + PROBE_LINE + "\n")
    code, output = run_target(target, probe, work / "probe.log", timeout)
    state, _ = verdict(code, output)
    if state == "survived":
        return f"target passed on a copy that cannot compile, see {work / 'probe.log'}"
    return None


def run_row(row, work, timeout, target_problem):
    """Apply one mutant to its own copy and run its test."""
    started = time.monotonic()
    folder = work / row["id"]
    if target_problem[row["target"]]:
        state, detail = "not-run", target_problem[row["target"]]
    else:
        tree = copy_tree(folder / "tree")
        problem = apply_fault(tree, row)
        if problem:
            state, detail = "stale", problem
        else:
            print(f"run: {row['id']} {row['file']}:{row['line']} {row['operator']} -> {row['target']}", flush=True)
            code, output = run_target(row["target"], tree, folder / "log.txt", timeout)
            state, detail = verdict(code, output)
            if state == "killed":
                shutil.rmtree(tree, ignore_errors=True)
    return row, state, detail, time.monotonic() - started


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(REPO / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--unit", action="append", help="units to run (default all)")
    parser.add_argument("--id", action="append", help="row ids to run (default all)")
    parser.add_argument("--timeout", type=int, default=900, help="seconds for one test run")
    parser.add_argument("--stale", action="store_true", help="only list rows whose line is gone or has moved")
    parser.add_argument("--renumber", action="store_true",
                        help="rewrite the line number of each row whose text has moved, then stop")
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at once")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        print("run: no rows selected")
        print("TEST mutant.selection FAIL no rows")
        return 1

    # Rewrite moved line numbers in the table, keeping every other field
    if args.renumber:
        moved = {}
        for row in rows:
            path = REPO / row["file"]
            lines = path.read_text().split("\n") if path.is_file() else []
            number = locate_line(lines, row)
            if number is not None and number != int(row["line"]):
                moved[row["id"]] = number
        table_lines = Path(args.table).read_text().split("\n")
        for index, line in enumerate(table_lines):
            fields = line.split("\t")
            if fields[0] in moved:
                print(f"run: {fields[0]} line {fields[3]} -> {moved[fields[0]]}")
                fields[3] = str(moved[fields[0]])
                table_lines[index] = "\t".join(fields)
        Path(args.table).write_text("\n".join(table_lines))
        print(f"run: {len(moved)} rows renumbered")
        return 0

    # List rows whose old text is no longer at its line
    if args.stale:
        stale = 0
        for row in rows:
            path = REPO / row["file"]
            lines = path.read_text().split("\n") if path.is_file() else []
            number = locate_line(lines, row)
            if number is None:
                print(f"run: {row['id']} stale: old text not at {row['file']}:{row['line']}")
                stale += 1
            elif number != int(row["line"]):
                print(f"run: {row['id']} moved: {row['file']}:{row['line']} is now line {number}")
        print(f"run: {stale} of {len(rows)} rows stale")
        return 1 if stale else 0

    work = (REPO / args.build / "mutants").resolve()
    work.mkdir(parents=True, exist_ok=True)
    results_path = work / "results.tsv"
    targets = sorted({row["target"] for row in rows})

    # Check each target once on a clean copy and on a broken one
    target_problem = {}
    for target in targets:
        print(f"run: checking that {target} fails on a broken copy", flush=True)
        target_problem[target] = check_target(target, work / f"check_{target}", args.timeout)
        if target_problem[target]:
            print(f"run: {target}: {target_problem[target]}")

    counts = {}
    with open(results_path, "w") as results, concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results.write("id\tunit\ttarget\tstatus\tseconds\tdetail\n")
        jobs = [pool.submit(run_row, row, work, args.timeout, target_problem) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, state, detail, seconds = job.result()
            counts[state] = counts.get(state, 0) + 1
            results.write(f"{row['id']}\t{row['unit']}\t{row['target']}\t{state}\t{seconds:.0f}\t{detail}\n")
            results.flush()
            if state == "killed":
                print(f"TEST mutant.{row['id']} PASS", flush=True)
            elif state == "survived":
                print(f"TEST mutant.{row['id']} FAIL survived", flush=True)
            else:
                print(f"TEST mutant.{row['id']} FAIL {state}: {detail}", flush=True)

    summary = ", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
    print(f"run: {len(rows)} mutants: {summary}; results in {results_path}")
    return 0 if counts.get("killed", 0) == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())

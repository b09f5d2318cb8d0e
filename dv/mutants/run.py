#!/usr/bin/env python3
"""Run the unit tests against mutated copies of the RTL."""

import argparse
import itertools
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

# Print whole lines from the worker threads. print() writes the text and its newline apart, so two
# threads could join their lines and hide a TEST line from the tally.
PRINT_LOCK = threading.Lock()


def say(text):
    with PRINT_LOCK:
        sys.stdout.write(text + "\n")
        sys.stdout.flush()


REPO = Path(__file__).resolve().parents[2]
RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL)\s*(.*)$")
# The clean run of a target may take this many row limits, and a row may take this many clean runs
CLEAN_TIMEOUT_FACTOR = 4
ROW_TIMEOUT_FACTOR = 2
TIME_OUT = re.compile(r"time-?out|timed out|exit status 124\b")
PROBE_LINE = "`rdl_mutant_probe_undefined_macro"

# Extra make variables of a target, set once the job count is known
TARGET_VARIABLES = {}

# Targets whose build can run on its own, so that their rows start beside the clean run of their tests:
# the make target and its variables
BUILD_STEPS = {"test-top": ("dv-build", [])}

# Targets that can run named tests alone: the make variable, the prefix of a result name and whether the
# variable takes the name without its prefix
TEST_FILTERS = {"test-top": ("DV_TESTS", "top.", True)}

# Name the runs of a unit target in UNIT_TESTS. Given a name that none of its runs has, the target builds
# and lints its testbenches and runs nothing, which makes its build step.
for unit_makefile in sorted((REPO / "dv" / "unit").glob("*/unit.mk")):
    unit_target = f"test-unit-{unit_makefile.parent.name}"
    TEST_FILTERS[unit_target] = ("UNIT_TESTS", f"{unit_makefile.parent.name}.", False)
    BUILD_STEPS[unit_target] = (unit_target, ["UNIT_TESTS=none"])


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


def copy_tree(destination, source=REPO):
    """Copy the repository without its build products, so every test sees only the copy."""
    if destination.exists():
        shutil.rmtree(destination)
    destination.parent.mkdir(parents=True, exist_ok=True)
    shutil.copytree(source, destination, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    return destination


def copy_seeded(destination, clean_tree):
    """Copy the clean tree with its build folder, keeping file times, so make rebuilds only what the fault touches."""
    copy_tree(destination, clean_tree)
    if (clean_tree / "build").is_dir():
        try:
            shutil.copytree(clean_tree / "build", destination / "build", symlinks=True,
                            ignore=shutil.ignore_patterns("mutants", "logs"))
        except shutil.Error as error:
            # Skip files that the clean run, which may still go on, removed during the copy
            if any(Path(source).exists() for source, _, _ in error.args[0]):
                raise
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
        say(f"run: {row['id']} old text moved from line {row['line']} to {number}")
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def read_results(output):
    """Map each test name to (state, reason). A name printed by several seeds fails if any of them fails."""
    results = {}
    for line in output.splitlines():
        match = RESULT.match(line.strip())
        if match and results.get(match.group(1), ("PASS", ""))[0] == "PASS":
            results[match.group(1)] = (match.group(2), match.group(3).strip())
    return results


def failure_kind(reason):
    """build, timeout or check for the reason of a FAIL line."""
    text = reason.lower()
    if text.startswith("build"):
        return "build"
    if "watchdog" not in text and TIME_OUT.search(text):
        return "timeout"
    return "check"


def first_kill(results, clean):
    """The first test that passed on the clean copy and fails here by a check, or None."""
    for name, (state, reason) in results.items():
        if state == "FAIL" and clean.get(name) == "PASS" and failure_kind(reason) == "check":
            return name, reason
    return None


def test_filter(target, names):
    """Make variables that run only the named tests of a target, or none when it cannot."""
    if target not in TEST_FILTERS or not names or "-" in names:
        return []
    variable, prefix, strip = TEST_FILTERS[target]
    if not all(name.startswith(prefix) for name in names):
        return []
    return [f"{variable}={' '.join(sorted({name[len(prefix):] if strip else name for name in names}))}"]


def run_target(target, tree, log_path, timeout, clean=lambda: None, variables=()):
    """Run one make target inside a copy; return (exit code, or None on time-out, output).

    Once clean() gives the results of the clean copy, the run stops at the first kill, because no later
    result can change the verdict."""
    command = (["make", "--no-print-directory", target, "BUILD=build", "COVERAGE=0"] +
               TARGET_VARIABLES.get(target, []) + list(variables))
    with open(log_path, "w") as log:
        log.write(f"cd {tree} && " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        deadline = time.monotonic() + timeout
        code = None
        while True:
            try:
                code = process.wait(timeout=2)
                break
            except subprocess.TimeoutExpired:
                pass
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
                break
            if clean() is not None:
                output = Path(log_path).read_text(errors="replace")
                kill = first_kill(read_results(output), clean())
                if kill:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    log.write(f"run: stopped after the first kill, {kill[0]}\n")
                    code = 1
                    break
    return code, Path(log_path).read_text(errors="replace")


def verdict(code, output, clean):
    """killed, survived, timeout, build-error or no-result, with a detail.

    Only a test that passed on the clean copy can kill, so a known failure never counts."""
    results = read_results(output)
    kill = first_kill(results, clean)
    if kill:
        return "killed", f"{kill[0]} {kill[1]}".strip()
    if code is None:
        return "timeout", "wall-clock limit reached"
    failures = {name: reason for name, (state, reason) in results.items()
                if state == "FAIL" and clean.get(name) == "PASS"}
    timeouts = [name for name, reason in failures.items() if failure_kind(reason) == "timeout"]
    if timeouts:
        return "timeout", f"{timeouts[0]} {failures[timeouts[0]]}"
    if failures:
        name = next(iter(failures))
        return "build-error", f"{name} {failures[name]}"
    missing = [name for name, state in clean.items() if state == "PASS" and name not in results]
    if missing:
        return "build-error", f"exit {code}, no result for {missing[0]} and {len(missing) - 1} more"
    if not results:
        return "no-result", "the target printed no TEST line"
    passed = sum(1 for state, _ in results.values() if state == "PASS")
    return "survived", f"{passed} results passed"


def clean_run(target, work, timeout, tree=None, variables=()):
    """Run the target on a clean copy; return its tree, its results, its seconds and a problem or None."""
    tree = tree or copy_tree(work / "clean")
    started = time.monotonic()
    code, output = run_target(target, tree, work / "clean.log", timeout, variables=variables)
    seconds = time.monotonic() - started
    results = {name: state for name, (state, _) in read_results(output).items()}
    if code is None:
        return tree, results, seconds, f"timed out on a clean copy, see {work / 'clean.log'}"
    if not any(state == "PASS" for state in results.values()):
        return tree, results, seconds, f"no test passed on a clean copy, see {work / 'clean.log'}"
    return tree, results, seconds, None


def needs_build(tree, target):
    """True when make would run a simulator build for the target in this tree."""
    dry = subprocess.run(["make", "-n", "--no-print-directory", target, "BUILD=build", "COVERAGE=0"], cwd=tree,
                         capture_output=True, text=True)
    return any("verilator" in line and ("--binary" in line or "--build" in line or "--exe" in line)
               for line in dry.stdout.splitlines())


def check_target(target, work, timeout, variables=()):
    """A copy with every RTL file broken must fail, so a target cannot pass without reading the copy."""
    probe = copy_tree(work / "probe")
    for path in (probe / "rtl").rglob("*.sv"):
        if "/models/" not in str(path):
            path.write_text(path.read_text() + "\n" + PROBE_LINE + "\n")
    code, _ = run_target(target, probe, work / "probe.log", timeout, variables=variables)
    shutil.rmtree(probe, ignore_errors=True)
    if code == 0:
        return f"target passed on a copy that cannot compile, see {work / 'probe.log'}"
    return None


class Scheduler:
    """Worker threads that take the waiting job of lowest priority number first."""

    def __init__(self, jobs):
        self.waiting = queue.PriorityQueue()
        self.sequence = itertools.count()
        for _ in range(jobs):
            threading.Thread(target=self.work, daemon=True).start()

    def submit(self, priority, function, *arguments):
        self.waiting.put((priority, next(self.sequence), function, arguments))

    def work(self):
        while True:
            _, _, function, arguments = self.waiting.get()
            function(*arguments)


class Target:
    """One test target: checked on a broken and a clean copy, with its rows queued once it is built."""

    def __init__(self, name, rows, priority, work, timeout, whole=False):
        self.name = name
        self.rows = rows
        self.priority = priority
        self.work = work / f"check_{name}"
        self.row_work = work
        self.timeout = timeout
        self.tree = None
        self.clean = {}
        self.problem = None
        self.seconds = 0
        self.done = threading.Event()
        self.whole = whole
        self.every_test = None
        self.every_test_lock = threading.Lock()

        # Run only the tests that the rows name, when every row names one and the target can
        self.variables = [] if whole else test_filter(name, [row.get("test", "-") for row in rows])

    def submit_rows(self, scheduler, finished, timeout):
        # Queue the rows that run the whole target first, because they take longest
        for row in sorted(self.rows, key=lambda row: row.get("test", "-") != "-"):
            scheduler.submit(self.priority, run_row, row, self.row_work, timeout, self, finished)

    def run(self, scheduler, finished):
        submitted = False
        try:
            say(f"run: {self.name} on a broken copy and on a clean one")
            self.problem = check_target(self.name, self.work, self.timeout, self.variables)

            # Build a target with a build step first, and start its rows beside its clean tests
            if not self.problem and self.name in BUILD_STEPS:
                self.tree = copy_tree(self.work / "clean")
                started = time.monotonic()
                step, step_variables = BUILD_STEPS[self.name]
                code, _ = run_target(step, self.tree, self.work / "clean_build.log",
                                     CLEAN_TIMEOUT_FACTOR * self.timeout, variables=step_variables)
                self.seconds = time.monotonic() - started
                if code != 0:
                    self.problem = f"did not build on a clean copy, see {self.work / 'clean_build.log'}"
                else:
                    say(f"run: {self.name} built on a clean copy in {self.seconds:.0f} s, its rows start beside "
                          "its clean tests")
                    self.submit_rows(scheduler, finished, CLEAN_TIMEOUT_FACTOR * self.timeout)
                    submitted = True
            if not self.problem:
                self.tree, self.clean, seconds, self.problem = clean_run(self.name, self.work,
                                                                          CLEAN_TIMEOUT_FACTOR * self.timeout,
                                                                          self.tree, self.variables)
                self.seconds += seconds
                self.timeout = max(self.timeout, round(ROW_TIMEOUT_FACTOR * seconds))
        except Exception as error:  # noqa: BLE001, a crash must still end every row
            self.problem = f"check crashed: {error}"
        if self.problem:
            say(f"run: {self.name}: {self.problem}")
        else:
            failed = sorted(name for name, state in self.clean.items() if state != "PASS")
            note = f", {len(failed)} fail there and cannot kill ({', '.join(failed[:3])})" if failed else ""
            say(f"run: {self.name}: {len(self.clean) - len(failed)} tests pass on a clean copy{note}, "
                  f"{self.seconds:.0f} s")
        self.done.set()
        if not submitted:
            self.submit_rows(scheduler, finished, self.timeout)

    def clean_results(self):
        """The results of the clean copy, or None while its run goes on."""
        return self.clean if self.done.is_set() and not self.problem else None

    def every_test_results(self):
        """The results of every test on the clean copy, run once when the clean run ran only named tests.

        An empty dictionary means that they could not be had."""
        with self.every_test_lock:
            if self.every_test is None:
                if not self.variables:
                    self.every_test = self.clean
                else:
                    say(f"run: {self.name}: every test on the clean copy")
                    log_path = self.work / "clean_every_test.log"
                    code, output = run_target(self.name, self.tree, log_path, CLEAN_TIMEOUT_FACTOR * self.timeout)
                    results = {name: state for name, (state, _) in read_results(output).items()}
                    self.every_test = results if code is not None else {}
            return self.every_test


def run_row(row, work, timeout, target, finished):
    """Apply one mutant to its own copy of the clean tree, run its test and report."""
    started = time.monotonic()
    try:
        state, detail = mutate_and_run(row, work, timeout, target)
    except Exception as error:  # noqa: BLE001, a crash is reported, never lost
        state, detail = "error", f"run.py: {error}"
    finished.put((row, state, detail, time.monotonic() - started))


def mutate_and_run(row, work, timeout, target):
    if target.problem:
        return "not-run", target.problem
    variables = [] if target.whole else test_filter(target.name, [row.get("test", "-")])
    folder = work / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    tree = copy_seeded(folder / "tree", target.tree)
    problem = apply_fault(tree, row)
    if problem:
        return "stale", problem

    # Build from scratch when make would rebuild nothing, so a test never runs the clean binary
    if not needs_build(tree, row["target"]):
        say(f"run: {row['id']}: the clean build would be reused, building from scratch")
        shutil.rmtree(tree / "build", ignore_errors=True)
    say(f"run: {row['id']} {row['file']}:{row['line']} {row['operator']} -> {row['target']}")
    code, output = run_target(row["target"], tree, folder / "log.txt", timeout, target.clean_results, variables)

    # Judge only against the finished clean run, and a row that runs one test only against that test
    target.done.wait()
    if target.problem:
        return "not-run", target.problem
    clean = target.clean
    if variables:
        clean = {name: state for name, state in clean.items() if name == row["test"]}
        if clean.get(row["test"]) != "PASS":
            return "not-run", f"{row['test']} does not pass on a clean copy"
    state, detail = verdict(code, output, clean)

    # Run every test when the named one no longer kills, so that a stale name never turns a kill into a survivor
    if state == "survived" and variables:
        every_test = target.every_test_results()
        if not every_test:
            return state, f"{detail}, only {row['test']} ran, every test failed to run on a clean copy"
        say(f"run: {row['id']}: {row['test']} passed, running every test of {row['target']}")
        code, output = run_target(row["target"], tree, folder / "log_every_test.txt", timeout, lambda: every_test)
        state, detail = verdict(code, output, every_test)
        if state == "killed":
            detail += f" (the table names {row['test']}, which passed)"
    if state == "killed":
        shutil.rmtree(tree, ignore_errors=True)
    return state, detail


def default_jobs():
    """Half the cores this process may use, because every build and test run takes two."""
    return max(1, len(os.sched_getaffinity(0)) // 2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(REPO / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--unit", action="append", help="units to run (default all)")
    parser.add_argument("--id", action="append", help="row ids to run (default all)")
    parser.add_argument("--timeout", type=int, default=900,
                        help="least seconds for one mutant run (at least twice the clean run of its target)")
    parser.add_argument("--stale", action="store_true", help="only list rows whose line is gone or has moved")
    parser.add_argument("--renumber", action="store_true",
                        help="rewrite the line number of each row whose text has moved, then stop")
    parser.add_argument("--jobs", type=int, default=default_jobs(), help="mutants run at once")
    parser.add_argument("--whole", action="store_true",
                        help="run every test of the target for each row, not only the test it names")
    parser.add_argument("--record", action="store_true",
                        help="write the test that killed each row into its test column")
    parser.add_argument("--rst", action="store_true", help="print the rows as the table of the test plan, then stop")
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

    # Print the table of doc/verification.rst
    if args.rst:
        print(".. list-table::")
        print("   :header-rows: 1")
        print("   :widths: 8 34 8 22 28")
        print()
        for cells in [("Row", "Line", "Class", "Fault", "Target and killing test")] + [
                (row["id"], f"``{row['file'].removeprefix('rtl/')}:{row['line']}``", row["class"],
                 f"``{row['operator']}``",
                 f"``{row['target']}``, " + (f"``{row['test']}``" if row["test"] != "-" else "-")) for row in rows]:
            print(f"   * - {cells[0]}")
            for cell in cells[1:]:
                print(f"     - {cell}")
        return 0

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
    os.environ.setdefault("CCACHE_DIR", str(work.parent / "ccache"))
    results_path = work / "results.tsv"
    started = time.monotonic()

    # Let the top-level tests, the longest target, simulate as many tests at once as there are jobs
    TARGET_VARIABLES["test-top"] = [f"DV_JOBS={max(2, args.jobs)}"]

    # Start the slowest targets first, the top level before the units
    weight = {}
    for row in rows:
        weight[row["target"]] = weight.get(row["target"], 0) + (10 if row["target"] == "test-top" else 1)
    names = sorted(weight, key=lambda name: (-weight[name], name))
    say(f"run: {len(rows)} mutants on {len(names)} targets, {args.jobs} at a time")

    counts = {}
    killers = {}
    finished = queue.Queue()
    scheduler = Scheduler(args.jobs)
    for priority, name in enumerate(names):
        target = Target(name, [row for row in rows if row["target"] == name], priority, work, args.timeout,
                        args.whole)
        scheduler.submit(priority, target.run, scheduler, finished)
    with open(results_path, "w") as results:
        results.write("id\tunit\ttarget\tstatus\tseconds\tdetail\n")
        for _ in rows:
            row, state, detail, seconds = finished.get()
            counts[state] = counts.get(state, 0) + 1
            results.write(f"{row['id']}\t{row['unit']}\t{row['target']}\t{state}\t{seconds:.0f}\t{detail}\n")
            results.flush()
            if state == "killed":
                killers[row["id"]] = detail.split()[0]
                say(f"TEST mutant.{row['id']} PASS")
            elif state == "survived":
                say(f"TEST mutant.{row['id']} FAIL survived")
            else:
                say(f"TEST mutant.{row['id']} FAIL {state}: {detail}")

    # Name the killing test of each row in the table
    if args.record and killers:
        table_lines = Path(args.table).read_text().split("\n")
        header = next(line.split("\t") for line in table_lines if line.startswith("id\t"))
        column = header.index("test")
        for index, line in enumerate(table_lines):
            fields = line.split("\t")
            if fields[0] in killers and fields[column] != killers[fields[0]]:
                fields[column] = killers[fields[0]]
                table_lines[index] = "\t".join(fields)
        Path(args.table).write_text("\n".join(table_lines))
        say(f"run: killing tests of {len(killers)} rows written to {args.table}")

    summary = ", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
    say(f"run: {len(rows)} mutants in {time.monotonic() - started:.0f} s: {summary}; results in {results_path}")
    return 0 if counts.get("killed", 0) == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Plan the simulator runs of the concurrent twins of the proved properties."""

import argparse
import importlib.util
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from plant_fault import read_table  # noqa: E402

TWIN_FIELDS = ("proof", "rule", "assertion", "bench", "table", "fault")


def read_faults(path):
    """Return the faults of a table, or of the MSHR fault script, as name -> (source, old, new)."""
    if not path.endswith(".py"):
        return read_table(path)
    spec = importlib.util.spec_from_file_location("unit_faults", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return {
        name: (module.FAULT_FILES.get(name, module.MSHR_FILE), old, new)
        for name, (old, new) in module.FAULTS.items()
    }


def read_benches(path):
    """Return the benches as name -> (top, arguments, files)."""
    benches = {}
    for line in Path(path).read_text().splitlines():
        if not line.strip():
            continue
        head, _, files = line.partition(" -- ")
        words = head.split()
        if len(words) < 2 or not files.split():
            raise SystemExit(f"twin_runs: malformed bench line: {line}")
        benches[words[0]] = (words[1], words[2:], files.split())
    return benches


def read_twins(path):
    """Return the rows of the twin table as dictionaries."""
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(TWIN_FIELDS):
            raise SystemExit(f"twin_runs: malformed row in {path}: {line}")
        rows.append(dict(zip(TWIN_FIELDS, fields)))
    return rows


def run_line(name, top, expect, arguments, files):
    return "|".join([name, top, expect, " ".join(arguments), " ".join(files)])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("benches", help="bench list written from the unit hooks")
    parser.add_argument("twins", help="table of properties, assertions and faults")
    parser.add_argument("work", help="folder for the planted copies")
    parser.add_argument("--output", required=True, help="run list to write")
    options = parser.parse_args()

    benches = read_benches(options.benches)
    twins = read_twins(options.twins)
    work = Path(options.work)
    lines = []
    errors = 0

    # Clean run of every bench
    for name, (top, arguments, files) in benches.items():
        lines.append(run_line(f"clean.{name}", top, "-", arguments, files))

    # Plant each fault in a copy and point its bench at it
    tables = {}
    for row in twins:
        run = f"{row['proof']}.{row['fault']}"
        if row["bench"] not in benches:
            print(f"twin_runs: {run} names the unknown bench {row['bench']}")
            lines.append(run_line(run, "-", row["assertion"], [], ["missing-bench"]))
            errors += 1
            continue
        top, arguments, files = benches[row["bench"]]
        if row["table"] not in tables:
            tables[row["table"]] = read_faults(row["table"])
        fault = tables[row["table"]].get(row["fault"])
        source = fault[0] if fault else None
        folder = work / run
        folder.mkdir(parents=True, exist_ok=True)
        problem = None
        if fault is None:
            problem = f"no fault {row['fault']} in {row['table']}"
        elif source not in files:
            problem = f"{source} is not a file of bench {row['bench']}"
        else:
            text = Path(source).read_text()
            count = text.count(fault[1])
            if count != 1:
                problem = f"the fault text matches {count} places in {source}"
        if problem:
            print(f"twin_runs: {run}: {problem}")
            lines.append(run_line(run, "-", row["assertion"], [], ["unplanted"]))
            errors += 1
            continue
        copy = folder / Path(source).name
        copy.write_text(text.replace(fault[1], fault[2]))
        planted = [str(copy) if f == source else f for f in files]
        lines.append(run_line(run, top, row["assertion"], arguments, planted))
        print(f"twin_runs: {run} planted in {copy}, bench {row['bench']}, expects {row['assertion']}")

    Path(options.output).write_text("\n".join(lines) + "\n")
    print(f"twin_runs: {len(benches)} clean runs and {len(twins)} faults written to {options.output}")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

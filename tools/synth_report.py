#!/usr/bin/env python3
"""Summarize the synthesis reports of rdl_top."""

import argparse
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

# Flip-flop guides by unit group: name, instances, guide
GUIDES = [
    ("load queue", ["u_lq"], 6300),
    ("store queue", ["u_sq"], 3800),
    ("store buffer", ["u_sb"], 2550),
    ("MSHRs, fill and victim buffers", ["u_mshr"], 2000),
    ("TLB and PMP", ["u_tlb"], 3600),
    ("cache state, PLRU and pipe registers", ["u_dc", "u_agu pipe"], 2500),
    ("predictor", ["u_mdp"], 300),
    ("retire check", ["u_rchk"], 600),
    ("AGU, coherence and registered ports", ["u_agu other", "u_coh", "u_csr", "rdl_top"], 1750),
]
FLOP_BUDGET = 24000
UNIT_INSTANCES = ["u_lq", "u_sq", "u_sb", "u_agu", "u_tlb", "u_dc", "u_mshr", "u_coh", "u_csr", "u_mdp", "u_rchk"]

# Register names that carry a pipe stage after the AG stage
PIPE_STAGE = re.compile(r"(^|[_.])(tag|data|wb|second)([_.]|$)")

# Tags are one copy of eight ways for each of the three pipes
MACROS_EXPECTED = {"fakeram_256x64": 16, "fakeram7_64x28": 24, "fakeregfile_32x46": 8}
PREDICTOR_MACROS = {"fakeregfile_64x64": 2}

WORST_PATHS = 10


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text(errors="replace")
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


def parse_results(path):
    fields = {}
    for line in read_text(path).splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack)\s+(\S+)$", line.strip())
        if match:
            fields[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in fields:
            raise ReportError(f"{path}: no '{key}' line")
    return fields


def parse_area(path):
    for line in read_text(path).splitlines():
        match = re.match(r"^area\s+([0-9.]+)$", line.strip())
        if match:
            return float(match.group(1))
    raise ReportError(f"{path}: no area line")


def parse_module_areas(path):
    areas = {}
    for match in re.finditer(r"Chip area for module '\\?([^']+)': ([0-9.]+)", read_text(path)):
        areas[match.group(1)] = float(match.group(2))
    if not areas:
        raise ReportError(f"{path}: no module areas")
    return areas


def parse_paths(path):
    paths = []
    for line in read_text(path).splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^Endpoint (\S+), slack (\S+), from (\S+)$", line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
        paths.append((float(match.group(2)), match.group(3), match.group(1)))
    if len(paths) < WORST_PATHS:
        raise ReportError(f"{path}: {len(paths)} endpoints, {WORST_PATHS} needed")
    return paths


def parse_path_units(path):
    """Top-level instances that each full path passes, in order."""
    crossings = []
    current = None
    for line in read_text(path).splitlines():
        if line.startswith("Endpoint "):
            current = []
            crossings.append(current)
            continue
        if current is None:
            continue
        match = re.search(r"\s(\S+)/[^/\s]+ -> \S+ \(", line)
        if match:
            unit = unit_of(match.group(1) + "/pin") if "/" in match.group(1) else "rdl_top"
            if not current or current[-1] != unit:
                current.append(unit)
    if len(crossings) < WORST_PATHS:
        raise ReportError(f"{path}: {len(crossings)} full paths, {WORST_PATHS} needed")
    return crossings


def register_group(pin):
    """A register pin without its bit index and cell tag."""
    name = pin.rsplit("/", 1)[0]
    return re.sub(r"\[\d+\]", "", name.split("$", 1)[0])


def parse_registers(path):
    rows = read_text(path).splitlines()
    if rows[0].split("\t") != ["kind", "instance", "cell"]:
        raise ReportError(f"{path}: unexpected header")
    cells = []
    for row in rows[1:]:
        parts = row.split("\t")
        if len(parts) != 3 or parts[0] not in ("flop", "latch", "macro"):
            raise ReportError(f"{path}: unparsed line: {row}")
        cells.append(parts)
    return cells


def parse_estimate(path):
    for line in read_text(path).splitlines():
        if "[FLOW-040]" in line:
            text = line.split("]", 1)[1].strip()
            match = re.search(r"met with (-?[0-9.]+) ps to spare|missed by (-?[0-9.]+) ps", text)
            if match and match.group(1) is not None:
                return text, float(match.group(1))
            if match:
                return text, -float(match.group(2))
            return text, None
    raise ReportError(f"{path}: no timing estimate note")


def unit_of(instance):
    """Top-level instance of a register, by the hierarchy separator."""
    if "/" in instance:
        return instance.split("/", 1)[0]
    return "rdl_top"


def register_leaf(instance):
    name = instance.split("/")[-1]
    return re.sub(r"\[.*$", "", name.split("$", 1)[0])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path)
    parser.add_argument("--log", type=Path, required=True)
    args = parser.parse_args()
    folder = args.folder

    try:
        results = parse_results(folder / "results.txt")
        area = parse_area(folder / "area.txt")
        module_areas = parse_module_areas(folder / "cells.txt")
        paths = parse_paths(folder / "paths_end.txt")
        crossings = parse_path_units(folder / "paths.txt")
        cells = parse_registers(folder / "registers.tsv")
        estimate_text, estimate_slack = parse_estimate(args.log)
        if not (folder / "rdl_top.v").is_file():
            raise ReportError(f"missing netlist {folder / 'rdl_top.v'}")
    except ReportError as error:
        print(f"synth report: {error}")
        print("TEST synth.reports FAIL report section missing")
        return 1

    # Count flops by unit
    flops = [instance for kind, instance, _ in cells if kind == "flop"]
    latches = [instance for kind, instance, _ in cells if kind == "latch"]
    macros = Counter(cell for kind, _, cell in cells if kind == "macro")
    by_unit = Counter()
    for instance in flops:
        unit = unit_of(instance)
        if unit == "u_agu":
            unit = "u_agu pipe" if PIPE_STAGE.search(register_leaf(instance)) else "u_agu other"
        by_unit[unit] += 1
    known = set(UNIT_INSTANCES) | {"rdl_top", "u_agu pipe", "u_agu other"}
    stray = sorted(unit for unit in by_unit if unit not in known)
    if stray:
        print(f"synth report: flops in unexpected top-level instances: {', '.join(stray)}")
        print("TEST synth.reports FAIL unknown unit")
        return 1
    if len(flops) + len(latches) != int(results["registers"]):
        print(f"synth report: {len(flops)} flops and {len(latches)} latches listed, "
              f"{results['registers']} registers in the results")
        print("TEST synth.reports FAIL register counts disagree")
        return 1

    # Write the parsed tables
    with open(folder / "flops.tsv", "w") as handle:
        handle.write("unit\tflops\n")
        for unit in sorted(by_unit):
            handle.write(f"{unit}\t{by_unit[unit]}\n")
    with open(folder / "worst_paths.tsv", "w") as handle:
        handle.write("rank\tslack_ps\tstart\tend\n")
        for rank, (slack, start, end) in enumerate(paths[:WORST_PATHS], 1):
            handle.write(f"{rank}\t{slack:.1f}\t{start}\t{end}\n")

    # Print the summary
    lines = []
    lines.append(f"cells {results['cells']}")
    lines.append(f"cell_area_um2 {area:.1f}")
    lines.append(f"flops {len(flops)}")
    lines.append(f"latches {len(latches)}")
    lines.append(f"worst_slack_ideal_ps {float(results['worst slack']):.1f}")
    lines.append(f"total_negative_slack_ps {float(results.get('total negative slack', 'nan')):.1f}")
    if estimate_slack is None:
        lines.append("worst_slack_estimate_ps unknown")
    else:
        lines.append(f"worst_slack_estimate_ps {estimate_slack:.1f}")
    for name in sorted(set(MACROS_EXPECTED) | set(PREDICTOR_MACROS) | set(macros)):
        lines.append(f"macro {name} {macros.get(name, 0)}")
    for module in sorted(module_areas):
        lines.append(f"module_area_um2 {module} {module_areas[module]:.1f}")
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")

    print(f"synth: {results['cells']} cells, area {area:.1f} um2, {len(flops)} flops, {len(latches)} latches")
    print(f"synth: estimate of the layout: {estimate_text}")
    print(f"synth: worst setup slack with ideal clocks {float(results['worst slack']):.1f} ps")
    print("synth: flops by unit")
    for unit in sorted(by_unit, key=lambda name: -by_unit[name]):
        print(f"  {unit:<14} {by_unit[unit]:>7}")

    # Split the top level into its flattened instances and its own registers
    top_parts = Counter()
    for instance in flops:
        if unit_of(instance) == "rdl_top":
            first = instance.split(".", 1)[0]
            top_parts[first if "." in instance and first.startswith("u_") else "port registers"] += 1
    for part in sorted(top_parts, key=lambda name: -top_parts[name]):
        print(f"    rdl_top {part:<20} {top_parts[part]:>7}")
    print("synth: flops against the guides")
    over = []
    for name, units, guide in GUIDES:
        count = sum(by_unit.get(unit, 0) for unit in units)
        mark = "over" if count > guide else ""
        if count > guide:
            over.append(name)
        print(f"  {name:<40} {count:>7} / {guide:>6} {mark}")
    print(f"  {'total':<40} {len(flops):>7} / {FLOP_BUDGET:>6} {'over' if len(flops) > FLOP_BUDGET else ''}")
    print("synth: macros")
    for name in sorted(set(MACROS_EXPECTED) | set(PREDICTOR_MACROS) | set(macros)):
        print(f"  {name:<20} {macros.get(name, 0)}")
    print(f"synth: {WORST_PATHS} worst setup endpoints (ideal clocks)")
    for (slack, start, end), units in zip(paths[:WORST_PATHS], crossings):
        print(f"  {slack:>9.1f}  {start} -> {end}  through {' > '.join(units)}")
    print(f"synth: worst setup slack of each end register, up to {WORST_PATHS} (ideal clocks)")
    seen = set()
    for slack, start, end in paths:
        group = register_group(end)
        if group in seen:
            continue
        seen.add(group)
        print(f"  {slack:>9.1f}  {register_group(start)} -> {group}")
        if len(seen) == WORST_PATHS:
            break

    # Checks against the budget, the clock and the macro plan
    print("TEST synth.reports PASS")
    if len(flops) > FLOP_BUDGET:
        print(f"TEST synth.flop_budget FAIL {len(flops)} flops over {FLOP_BUDGET}")
    else:
        print("TEST synth.flop_budget PASS")
    if over:
        print(f"TEST synth.unit_guides FAIL over: {'; '.join(over)}")
    else:
        print("TEST synth.unit_guides PASS")
    if estimate_slack is None or estimate_slack < 0:
        print("TEST synth.setup FAIL clock missed by the estimate of the layout")
    else:
        print("TEST synth.setup PASS")
    expected = dict(MACROS_EXPECTED)
    if "u_mdp" in by_unit:
        expected.update(PREDICTOR_MACROS)
    wrong = [f"{name} {macros.get(name, 0)} of {count}" for name, count in expected.items() if macros.get(name, 0) != count]
    extra = [name for name in macros if name not in expected]
    if wrong or extra:
        print(f"TEST synth.macros FAIL {'; '.join(wrong + extra)}")
    else:
        print("TEST synth.macros PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

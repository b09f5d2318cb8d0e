#!/usr/bin/env python3
"""Write the eqcheck job that proves a netlist against the RTL."""

import argparse
import sys
from pathlib import Path

# Findings of the reference that let an x of the RTL take any value
X_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--findings", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--clock", required=True)
    parser.add_argument("--reset", required=True, help="active-low reset input")
    parser.add_argument("--wall", type=int, required=True)
    parser.add_argument("--threads", type=int, required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    if not args.findings.is_file():
        print(f"eq job: missing findings {args.findings}")
        return 1
    kinds = {}
    for line in args.findings.read_text().splitlines():
        kind, _, place = line.partition(" ")
        if kind in X_KINDS:
            kinds.setdefault(kind, []).append(place)
        if kind == "stop":
            print(f"eq job: the reference was not written: {place}")
            return 1

    # Say which RTL places make the x rule necessary
    if kinds:
        golden_x = "dont_care"
        for kind, places in sorted(kinds.items()):
            print(f"eq job: golden_x dont_care for {kind}: {', '.join(places[:5])}")
    else:
        golden_x = "free"

    libs = ", ".join(f"'{lib}'" for lib in args.lib)
    args.output.write_text(
        "input_paths:\n"
        "  - ['in/ref.v', 'in/ref.v.boxes']\n"
        "  - ['in/net.v', 'in/ref.v.boxes']\n"
        f"verilog_design1_top: '{args.top}'\n"
        f"verilog_design2_top: '{args.top}'\n"
        f"liberty_files: [{libs}]\n"
        "mode: replace\n"
        f"golden_x: {golden_x}\n"
        "coarse_cells: true\n"
        f"clock: ['{args.clock}']\n"
        f"reset: {{{args.reset}: 0}}\n"
        "reset_cycles: 2\n"
        "hints: ['in/stages']\n"
        f"threads: {args.threads}\n"
        f"budget_wall_s: {args.wall}\n"
        "report_json: 'report.json'\n"
        "log_file: 'eq.log'\n"
    )
    print(f"eq job: written to {args.output} (golden_x {golden_x})")
    return 0


if __name__ == "__main__":
    sys.exit(main())

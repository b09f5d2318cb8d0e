#!/usr/bin/env python3
"""Summarize the metrics of a layout run of the stock flow."""

import json
import sys
from pathlib import Path

# Stages from last to first, as the flow names them in its metrics
STAGES = ["finish", "detailedroute", "globalroute", "cts", "detailedplace", "placeopt", "globalplace", "floorplan"]
FIGURES = [
    ("timing__setup__ws", "worst setup slack"),
    ("timing__setup__tns", "total negative setup slack"),
    ("timing__hold__ws", "worst hold slack"),
    ("design__instance__area", "instance area"),
    ("design__instance__utilization", "utilization"),
    ("route__drc_errors", "routing rule faults"),
]


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py PNR_DIR TOP")
        return 2
    logs = Path(sys.argv[1]) / "logs" / "asap7" / sys.argv[2] / "base"
    metrics = {}
    files = sorted(logs.glob("*.json"))
    for path in files:
        try:
            metrics.update(json.loads(path.read_text()))
        except (OSError, ValueError) as error:
            print(f"pnr report: cannot read {path}: {error}")
            print("TEST pnr.reports FAIL unreadable metrics")
            return 1
    if not metrics:
        print(f"pnr report: no metrics in {logs}")
        print("TEST pnr.reports FAIL metrics missing")
        return 1

    # Report each figure from the last stage that has it
    found = 0
    for key, label in FIGURES:
        for stage in STAGES:
            name = f"{stage}__{key}"
            if name in metrics:
                print(f"pnr: {label} ({stage}) {metrics[name]}")
                found += 1
                break
    if found == 0:
        print("pnr report: none of the expected figures is in the metrics")
        print("TEST pnr.reports FAIL figures missing")
        return 1
    print("TEST pnr.reports PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

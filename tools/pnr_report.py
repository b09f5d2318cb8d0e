#!/usr/bin/env python3
"""Summarize the metrics of a layout run of the stock flow."""

import json
import re
import sys
from pathlib import Path

# Stages from last to first, as the flow names them in its metrics
STAGES = ["finish", "detailedroute", "globalroute", "cts", "detailedplace", "placeopt", "globalplace", "floorplan"]
FIGURES = [
    ("timing__setup__ws", "worst setup slack"),
    ("timing__setup__tns", "total negative setup slack"),
    ("timing__hold__ws", "worst hold slack"),
    ("timing__hold__tns", "total negative hold slack"),
    ("design__instance__area", "instance area"),
    ("design__instance__utilization", "utilization"),
    ("route__drc_errors", "routing rule faults"),
]


def last_stage(metrics, key):
    """The figure of the last stage that has it, with the stage name."""
    for stage in STAGES:
        name = f"{stage}__{key}"
        if name in metrics:
            return stage, metrics[name]
    return None, None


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
        stage, value = last_stage(metrics, key)
        if stage is not None:
            print(f"pnr: {label} ({stage}) {value}")
            found += 1
    if found == 0:
        print("pnr report: none of the expected figures is in the metrics")
        print("TEST pnr.reports FAIL figures missing")
        return 1

    # Report the slack of each corner where the flow gives it
    for name in sorted(metrics):
        match = re.match(r"^finish__timing__(setup|hold)__ws__corner:(\S+)$", name)
        if match:
            print(f"pnr: worst {match.group(1)} slack at corner {match.group(2)} (finish) {metrics[name]}")
    print("TEST pnr.reports PASS")

    # Judge the finished layout, which only the last stage can show
    checks = [
        ("setup", "timing__setup__ws", lambda value: value >= 0, "negative setup slack"),
        ("hold", "timing__hold__ws", lambda value: value >= 0, "negative hold slack"),
        ("routing", "route__drc_errors", lambda value: value == 0, "routing rule faults"),
    ]
    for name, key, passes, fault in checks:
        stage, value = last_stage(metrics, key)
        if stage is None:
            print(f"TEST pnr.{name} FAIL no figure")
        elif stage not in ("finish", "detailedroute"):
            print(f"TEST pnr.{name} FAIL layout not finished, last figure from {stage}")
        elif not passes(float(value)):
            print(f"TEST pnr.{name} FAIL {fault} ({value}, {stage})")
        else:
            print(f"TEST pnr.{name} PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

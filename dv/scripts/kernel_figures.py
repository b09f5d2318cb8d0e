#!/usr/bin/env python3
"""Kernel figures from the logs of make test-kernels."""

import argparse
import re
import sys
from pathlib import Path

MODES = ("conservative", "basic", "aggressive")
FLUSH_TARGET = 2.0
SPILL_TARGET = 15.0
SPILL_KERNEL = "spill_loop"
KERNEL_LINE = re.compile(r"^KERNEL (\S+) mode (\S+) cycles (\d+) loads (\d+) flushes_per_1000_loads (\S+)$")
MEASURE_LINE = re.compile(r"^MEASURE kernel_(\S+)_(conservative|basic|aggressive)_(retire_stalls|replays|core) (.*)$")


def pairs(text):
    fields = text.split()
    return {fields[i]: fields[i + 1] for i in range(0, len(fields) - 1, 2)}


def read_logs(folder, kernels):
    runs = {}
    for kernel in kernels:
        path = folder / ("kernel_%s.log" % kernel)
        if not path.exists():
            continue
        for line in path.read_text(errors="replace").splitlines():
            match = KERNEL_LINE.match(line)
            if match and match.group(1) == kernel:
                run = runs.setdefault((kernel, match.group(2)), {})
                run["cycles"] = int(match.group(3))
                run["loads"] = int(match.group(4))
                continue
            match = MEASURE_LINE.match(line)
            if match and match.group(1) == kernel:
                runs.setdefault((kernel, match.group(2)), {})[match.group(3)] = pairs(match.group(4))
    return runs


def main(argv):
    parser = argparse.ArgumentParser(description="Print the kernel figures and check them against their targets.")
    parser.add_argument("logs", help="folder with kernel_<name>.log")
    parser.add_argument("kernels", nargs="+", help="kernel names")
    args = parser.parse_args(argv[1:])
    runs = read_logs(Path(args.logs), args.kernels)

    # Every kernel must have every mode, or no figure is given
    missing = ["%s %s" % (k, m) for k in args.kernels for m in MODES
               if not {"cycles", "retire_stalls", "replays", "core"} <= set(runs.get((k, m), {}))]
    if missing:
        print("TEST top.kernel_figures FAIL no figures for %s" % ", ".join(missing))
        return 1

    # Cycles and flushes per kernel
    print("[figures] %-15s %-12s %8s %6s %8s %7s %6s" % ("kernel", "mode", "cycles", "loads", "replays",
                                                          "per_1k", "ipc"))
    for kernel in args.kernels:
        for mode in MODES:
            run = runs[(kernel, mode)]
            replays = int(run["replays"]["replays"])
            print("[figures] %-15s %-12s %8d %6d %8d %7.2f %6s" % (
                kernel, mode, run["cycles"], run["loads"], replays, 1000.0 * replays / run["loads"],
                run["core"]["ipc"]))

    # Stall classes per kernel
    classes = list(runs[(args.kernels[0], MODES[0])]["retire_stalls"])
    classes.remove("cycles")
    print("[figures] stalls %s" % " ".join(classes))
    for kernel in args.kernels:
        for mode in MODES:
            stalls = runs[(kernel, mode)]["retire_stalls"]
            print("[figures] stalls %s %s %s" % (kernel, mode, " ".join(stalls[c] for c in classes)))

    # Flushes per 1,000 loads over the set
    status = 0
    failed = []
    for mode in MODES[1:]:
        replays = sum(int(runs[(k, mode)]["replays"]["replays"]) for k in args.kernels)
        loads = sum(runs[(k, mode)]["loads"] for k in args.kernels)
        rate = 1000.0 * replays / loads
        print("MEASURE kernel_set_%s_flushes_per_1000_loads %.2f target %.0f" % (mode, rate, FLUSH_TARGET))
        if rate > FLUSH_TARGET:
            failed.append("%s mode %.2f" % (mode, rate))
    if failed:
        print("TEST top.kernel_flush_rate FAIL %s flushes per 1,000 loads, target %.0f" % (", ".join(failed),
                                                                                       FLUSH_TARGET))
        status = 1
    else:
        print("TEST top.kernel_flush_rate PASS")

    # Cycles the spill-code loop saves against conservative mode
    if SPILL_KERNEL in args.kernels:
        base = runs[(SPILL_KERNEL, MODES[0])]["cycles"]
        failed = []
        for mode in MODES[1:]:
            saved = 100.0 * (base - runs[(SPILL_KERNEL, mode)]["cycles"]) / base
            print("MEASURE kernel_spill_loop_%s_saving_percent %.1f target %.0f" % (mode, saved, SPILL_TARGET))
            if saved < SPILL_TARGET:
                failed.append("%s mode %.1f%%" % (mode, saved))
        if failed:
            print("TEST top.kernel_spill_saving FAIL %s fewer cycles than conservative mode, target %.0f%%" % (
                ", ".join(failed), SPILL_TARGET))
            status = 1
        else:
            print("TEST top.kernel_spill_saving PASS")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))

#!/usr/bin/env python3
"""Kernel figures from the logs of make test-kernels."""

import argparse
import re
import sys
from pathlib import Path

MODES = ("conservative", "basic", "aggressive")
PIPES = ("on", "off")
FLUSH_TARGET = 2.0
SPILL_TARGET = 15.0
SPILL_KERNEL = "spill_loop"
KERNEL_LINE = re.compile(r"^KERNEL (\S+) mode (\S+) load_pipe (on|off) cycles (\d+) loads (\d+) "
                         r"flushes_per_1000_loads (\S+)$")
MEASURE_LINE = re.compile(r"^MEASURE kernel_(\S+)_(conservative|basic|aggressive)(_pipe_off)?_(retire_stalls|replays|core) "
                          r"(.*)$")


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
                run = runs.setdefault((kernel, match.group(2), match.group(3)), {})
                run["cycles"] = int(match.group(4))
                run["loads"] = int(match.group(5))
                continue
            match = MEASURE_LINE.match(line)
            if match and match.group(1) == kernel:
                pipe = "off" if match.group(3) else "on"
                runs.setdefault((kernel, match.group(2), pipe), {})[match.group(4)] = pairs(match.group(5))
    return runs


def main(argv):
    parser = argparse.ArgumentParser(description="Print the kernel figures and check them against their targets.")
    parser.add_argument("logs", help="folder with kernel_<name>.log")
    parser.add_argument("kernels", nargs="+", help="kernel names")
    args = parser.parse_args(argv[1:])
    runs = read_logs(Path(args.logs), args.kernels)

    # Every kernel must have every mode with the load pipe on and off, or no figure is given
    missing = ["%s %s pipe %s" % (k, m, p) for k in args.kernels for m in MODES for p in PIPES
               if not {"cycles", "retire_stalls", "replays", "core"} <= set(runs.get((k, m, p), {}))]
    if missing:
        print("TEST top.kernel_figures FAIL no figures for %s" % ", ".join(missing))
        return 1

    # Cycles and flushes per kernel
    print("[figures] %-15s %-12s %-4s %8s %6s %8s %7s %6s" % ("kernel", "mode", "pipe", "cycles", "loads",
                                                               "replays", "per_1k", "ipc"))
    for kernel in args.kernels:
        for mode in MODES:
            for pipe in PIPES:
                run = runs[(kernel, mode, pipe)]
                replays = int(run["replays"]["replays"])
                print("[figures] %-15s %-12s %-4s %8d %6d %8d %7.2f %6s" % (
                    kernel, mode, pipe, run["cycles"], run["loads"], replays, 1000.0 * replays / run["loads"],
                    run["core"]["ipc"]))

    # Stall classes per kernel
    classes = list(runs[(args.kernels[0], MODES[0], PIPES[0])]["retire_stalls"])
    classes.remove("cycles")
    print("[figures] stalls %s" % " ".join(classes))
    for kernel in args.kernels:
        for mode in MODES:
            for pipe in PIPES:
                stalls = runs[(kernel, mode, pipe)]["retire_stalls"]
                print("[figures] stalls %s %s pipe_%s %s" % (kernel, mode, pipe, " ".join(stalls[c] for c in classes)))

    # Flushes per 1,000 loads over the set, with the load pipe on and off
    status = 0
    failed = []
    for mode in MODES[1:]:
        for pipe in PIPES:
            replays = sum(int(runs[(k, mode, pipe)]["replays"]["replays"]) for k in args.kernels)
            loads = sum(runs[(k, mode, pipe)]["loads"] for k in args.kernels)
            rate = 1000.0 * replays / loads
            suffix = "" if pipe == "on" else "_pipe_off"
            print("MEASURE kernel_set_%s%s_flushes_per_1000_loads %.2f target %.0f" % (mode, suffix, rate,
                                                                                     FLUSH_TARGET))
            if rate > FLUSH_TARGET:
                failed.append("%s mode, load pipe %s, %.2f" % (mode, pipe, rate))
    if failed:
        print("TEST top.kernel_flush_rate FAIL %s flushes per 1,000 loads, target %.0f" % (", ".join(failed),
                                                                                       FLUSH_TARGET))
        status = 1
    else:
        print("TEST top.kernel_flush_rate PASS")

    # No kernel may slow down with the load pipe on
    slower = []
    for kernel in args.kernels:
        for mode in MODES:
            on = runs[(kernel, mode, "on")]["cycles"]
            off = runs[(kernel, mode, "off")]["cycles"]
            print("MEASURE kernel_%s_%s_load_pipe_saving_percent %.1f" % (kernel, mode, 100.0 * (off - on) / off))
            if on > off:
                slower.append("%s %s mode %d cycles on, %d off" % (kernel, mode, on, off))
    if slower:
        print("TEST top.kernel_load_pipe FAIL more cycles with the load pipe on: %s" % ", ".join(slower))
        status = 1
    else:
        print("TEST top.kernel_load_pipe PASS")

    # Cycles the spill-code loop saves against conservative mode, with the load pipe on
    if SPILL_KERNEL in args.kernels:
        base = runs[(SPILL_KERNEL, MODES[0], "on")]["cycles"]
        base_off = runs[(SPILL_KERNEL, MODES[0], "off")]["cycles"]
        for mode in MODES[1:]:
            saved = 100.0 * (base_off - runs[(SPILL_KERNEL, mode, "off")]["cycles"]) / base_off
            print("MEASURE kernel_spill_loop_%s_pipe_off_saving_percent %.1f" % (mode, saved))
        failed = []
        for mode in MODES[1:]:
            saved = 100.0 * (base - runs[(SPILL_KERNEL, mode, "on")]["cycles"]) / base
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

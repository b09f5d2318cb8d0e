#!/usr/bin/env python3
"""Independent LSU trace check."""

import argparse
import sys

# This file shares no code with spike_trace.py on purpose, so that one bug
# cannot hide in both.
M64 = (1 << 64) - 1
LOAD_KINDS = {"ld", "lr"}
AMO_KINDS = {"amo_swap", "amo_add", "amo_xor", "amo_and", "amo_or",
             "amo_min", "amo_max", "amo_minu", "amo_maxu"}
ALL_KINDS = {"ld", "st", "lr", "sc", "fence"} | AMO_KINDS
INSN_CLASSES = {"alu", "branch", "mul", "div", "mem", "system", "fp"}
MAX_REPORT = 10


class BadTrace(Exception):
    pass


def hexnum(tok, what, lineno):
    if not tok or tok.startswith(("0x", "0X", "-", "+")):
        raise BadTrace("line %d: %s %r is not plain hex" % (lineno, what, tok))
    try:
        v = int(tok, 16)
    except ValueError:
        raise BadTrace("line %d: %s %r is not hex" % (lineno, what, tok))
    if v > M64:
        raise BadTrace("line %d: %s %r exceeds 64 bits" % (lineno, what, tok))
    return v


def decnum(tok, what, lineno):
    try:
        return int(tok, 10)
    except ValueError:
        raise BadTrace("line %d: %s %r is not decimal" % (lineno, what, tok))


def to_signed(v, nbits):
    return v - (1 << nbits) if v >> (nbits - 1) else v


def extend(raw, size, unsigned):
    if unsigned or size == 8:
        return raw
    return to_signed(raw, 8 * size) & M64


def amo_new(kind, old, src, size):
    nbits = 8 * size
    mask = (1 << nbits) - 1
    a, b = old & mask, src & mask
    if kind == "amo_swap":
        return b
    if kind == "amo_add":
        return (a + b) & mask
    if kind == "amo_xor":
        return a ^ b
    if kind == "amo_and":
        return a & b
    if kind == "amo_or":
        return a | b
    if kind == "amo_min":
        return a if to_signed(a, nbits) <= to_signed(b, nbits) else b
    if kind == "amo_max":
        return a if to_signed(a, nbits) >= to_signed(b, nbits) else b
    if kind == "amo_minu":
        return min(a, b)
    return max(a, b)                                  # amo_maxu


def parse(path):
    """Return (image, ops, sc_fail {seq}, amo_note {seq: (rs2, wdata)}, insns)."""
    image = {}
    ops = []
    insns = []
    sc_fail = set()
    amo_note = {}
    end_count = None
    end_insns = None
    mem_insn = None

    # Split into lines
    with open(path) as f:
        lines = f.read().split("\n")
    if lines and lines[-1] == "":
        lines.pop()

    # Parse each record
    for lineno, line in enumerate(lines, 1):
        if end_count is not None:
            raise BadTrace("line %d: content after the end record" % lineno)

        # Collect atomic annotations
        if line.startswith("#"):
            t = line[1:].split()
            if len(t) == 2 and t[0] == "sc_fail":
                sc_fail.add(decnum(t[1], "sc_fail seq", lineno))
            elif len(t) == 4 and t[0] == "amo" and t[2].startswith("rs2=") \
                    and t[3].startswith("wdata="):
                amo_note[decnum(t[1], "amo seq", lineno)] = (
                    hexnum(t[2][4:], "rs2", lineno), hexnum(t[3][6:], "wdata", lineno))
            continue

        # Pair every op record with the mem instruction just before it
        t = line.split(" ")
        if mem_insn is not None and t[0] != "op":
            raise BadTrace("line %d: mem instruction on line %d has no op record after it"
                           % (lineno, mem_insn["line"]))

        # Load the initial image
        if t[0] == "mem":
            if len(t) != 3:
                raise BadTrace("line %d: mem record needs 2 fields" % lineno)
            if ops or insns:
                raise BadTrace("line %d: mem record after the first op or insn record" % lineno)
            addr = hexnum(t[1], "paddr", lineno)
            if addr % 8:
                raise BadTrace("line %d: paddr %x not 8-byte aligned" % (lineno, addr))
            if len(t[2]) != 16:
                raise BadTrace("line %d: mem bytes must be exactly 16 hex digits" % lineno)
            data = hexnum(t[2], "bytes", lineno)
            if addr in image:
                raise BadTrace("line %d: duplicate mem record for %x" % (lineno, addr))
            for k in range(8):
                image[addr + k] = (data >> (8 * k)) & 0xFF

        # Parse an op record
        elif t[0] == "op":
            if len(t) != 12:
                raise BadTrace("line %d: op record needs 11 fields, has %d" % (lineno, len(t) - 1))
            op = dict(
                line=lineno,
                seq=decnum(t[1], "seq", lineno),
                pc=hexnum(t[2], "pc", lineno),
                kind=t[3],
                size=decnum(t[4], "size", lineno),
                unsigned=decnum(t[5], "unsigned", lineno),
                vaddr=hexnum(t[6], "vaddr", lineno),
                base=hexnum(t[7], "base", lineno),
                offset=decnum(t[8], "offset", lineno),
                value=hexnum(t[9], "value", lineno),
                value_tok=t[9],
                dep_base=decnum(t[10], "dep_base", lineno),
                dep_data=decnum(t[11], "dep_data", lineno),
            )
            if op["seq"] != len(ops):
                raise BadTrace("line %d: seq %d, expected %d" % (lineno, op["seq"], len(ops)))
            if mem_insn is None or mem_insn["pc"] != op["pc"]:
                raise BadTrace("line %d: op record without a mem instruction of its pc before it"
                               % lineno)
            op["insn"] = mem_insn
            mem_insn["seq"] = op["seq"]
            mem_insn = None
            ops.append(op)

        # Parse an instruction record
        elif t[0] == "insn":
            if len(t) != 6:
                raise BadTrace("line %d: insn record needs 5 fields, has %d" % (lineno, len(t) - 1))
            insn = dict(line=lineno, pc=hexnum(t[1], "pc", lineno), cls=t[2],
                        rd=decnum(t[3], "rd", lineno), rs1=decnum(t[4], "rs1", lineno),
                        rs2=decnum(t[5], "rs2", lineno), seq=None)
            if insn["cls"] not in INSN_CLASSES:
                raise BadTrace("line %d: unknown instruction class %r" % (lineno, insn["cls"]))
            if not all(0 <= insn[r] < 32 for r in ("rd", "rs1", "rs2")):
                raise BadTrace("line %d: register number outside 0 to 31" % lineno)
            if insn["cls"] == "mem":
                mem_insn = insn
            insns.append(insn)

        # Take the end counts
        elif t[0] == "end":
            if len(t) != 3:
                raise BadTrace("line %d: end record needs 2 fields" % lineno)
            end_count = decnum(t[1], "count", lineno)
            end_insns = decnum(t[2], "insn count", lineno)
        else:
            raise BadTrace("line %d: unknown record %r" % (lineno, t[0]))

    # Check the end count
    if end_count is None:
        raise BadTrace("no end record (truncated trace?)")
    if end_count != len(ops):
        raise BadTrace("end says %d ops, trace has %d" % (end_count, len(ops)))
    if end_insns != len(insns):
        raise BadTrace("end says %d instructions, trace has %d" % (end_insns, len(insns)))
    return image, ops, sc_fail, amo_note, insns


def check_registers(insns, ops):
    """Follow load dependences through the instruction records and compare each op's."""
    errors = []
    youngest = [-1] * 32
    for insn in insns:
        cls, rd = insn["cls"], insn["rd"]
        value = -1
        if cls == "mem":
            op = ops[insn["seq"]]
            k = op["kind"]
            want = (youngest[insn["rs1"]], youngest[insn["rs2"]] if k not in LOAD_KINDS else -1)
            if k == "fence":
                want = (-1, -1)
            if (op["dep_base"], op["dep_data"]) != want:
                errors.append("line %d: op %d: dep_base %d dep_data %d, the registers give %d %d"
                              % (op["line"], op["seq"], op["dep_base"], op["dep_data"],
                                 want[0], want[1]))
            if rd and k in ("st", "fence"):
                errors.append("line %d: %s with destination x%d" % (insn["line"], k, rd))
            if k in LOAD_KINDS or k in AMO_KINDS:
                value = op["seq"]

        # Link registers, CSR reads and floating-point results carry no load
        elif cls in ("alu", "mul", "div"):
            value = max(youngest[insn["rs1"]], youngest[insn["rs2"]])
        if rd:
            youngest[rd] = value
    return errors


def check_fields(op, ops):
    """Check the fields of one op record and return an error string or None."""
    k, seq = op["kind"], op["seq"]
    if k not in ALL_KINDS:
        return "unknown kind %r" % k

    # Check a fence
    if k == "fence":
        if (op["size"], op["unsigned"], op["vaddr"], op["base"], op["offset"]) != (0, 0, 0, 0, 0):
            return "fence with non-zero size/unsigned/vaddr/base/offset"
        if len(op["value_tok"]) != 2:
            return "fence pred/succ must be two hex digits"
        if (op["dep_base"], op["dep_data"]) != (-1, -1):
            return "fence with dependencies"
        return None

    # Check size, flag, offset and alignment
    size = op["size"]
    if size not in ((4, 8) if k != "ld" and k != "st" else (1, 2, 4, 8)):
        return "bad size %d for %s" % (size, k)
    if op["unsigned"] not in (0, 1) or (op["unsigned"] and (k != "ld" or size == 8)):
        return "bad unsigned flag %d for %s size %d" % (op["unsigned"], k, size)
    if not -2048 <= op["offset"] <= 2047:
        return "offset %d outside the 12-bit immediate range" % op["offset"]
    if k != "ld" and k != "st" and op["offset"] != 0:
        return "atomic with non-zero offset"
    if (op["base"] + op["offset"]) & M64 != op["vaddr"]:
        return "base %x + offset %d != vaddr %x" % (op["base"], op["offset"], op["vaddr"])
    if op["vaddr"] % size:
        return "vaddr %x not aligned to size %d" % (op["vaddr"], size)
    if k in ("st", "sc") and op["value"] >> (8 * size):
        return "store value %x wider than %d bytes" % (op["value"], size)

    # Check that dependencies point to earlier loads
    for name in ("dep_base", "dep_data"):
        d = op[name]
        if d == -1:
            continue
        if not 0 <= d < seq:
            return "%s %d is not an earlier seq" % (name, d)
        if ops[d]["kind"] not in LOAD_KINDS and ops[d]["kind"] not in AMO_KINDS:
            return "%s %d points to a %s, not a load" % (name, d, ops[d]["kind"])
    if k in LOAD_KINDS and op["dep_data"] != -1:
        return "load with dep_data"
    return None


def check(path):
    image, ops, sc_fail, amo_note, insns = parse(path)
    mem = dict(image)
    errors = check_registers(insns, ops)
    n_load = n_store = n_amo = n_fence = 0

    def read(addr, size):
        return sum(mem.get(addr + i, 0) << (8 * i) for i in range(size))

    def write(addr, size, value):
        for i in range(size):
            mem[addr + i] = (value >> (8 * i)) & 0xFF

    # Replay the ops in seq order
    for op in ops:
        err = check_fields(op, ops)
        k, a, size = op["kind"], op["vaddr"], op["size"]
        if err is None:
            if k == "fence":
                n_fence += 1
            elif k in LOAD_KINDS:
                n_load += 1
                want = extend(read(a, size), size, op["unsigned"])
                if op["value"] != want:
                    err = "load value %x, memory holds %x" % (op["value"], want)
            elif k == "st":
                n_store += 1
                write(a, size, op["value"])
            elif k == "sc":
                n_store += 1
                if op["seq"] not in sc_fail:
                    write(a, size, op["value"])
            else:
                n_amo += 1
                old = read(a, size)
                want = extend(old, size, 0)
                if op["value"] != want:
                    err = "amo old value %x, memory holds %x" % (op["value"], want)
                elif op["seq"] not in amo_note:
                    err = "amo without a '# amo <seq> rs2= wdata=' comment"
                else:
                    rs2, wdata = amo_note[op["seq"]]
                    if amo_new(k, old, rs2, size) != wdata:
                        err = "amo wdata %x inconsistent with old %x and rs2 %x" % (
                            wdata, old, rs2)
                    else:
                        write(a, size, wdata)
        if err is not None:
            errors.append("line %d: op %d (pc %x %s %d @ %x): %s"
                          % (op["line"], op["seq"], op["pc"], k, size, a, err))
    return len(ops), len(insns), n_load, n_store, n_amo, n_fence, len(image) // 8, errors


def main(argv):
    ap = argparse.ArgumentParser(
        description="Replay Ronda-LSU kernel traces against their own initial memory image "
                    "and check every load value and the syntax of every record.",
        epilog="The format and the checks are described in doc/kernels.rst. The exit "
               "status is 0 when every trace passes and 1 otherwise, and the first bad "
               "ops of each failing trace are printed.")
    ap.add_argument("traces", nargs="+", metavar="TRACE", help="trace written by spike_trace.py")
    args = ap.parse_args(argv[1:])

    # Check each trace
    status = 0
    for path in args.traces:
        try:
            n, ni, nl, ns, na, nf, nmem, errors = check(path)
        except (BadTrace, OSError) as e:
            print("trace_check: %s: FAIL: %s" % (path, e))
            status = 1
            continue

        # Report the result
        if errors:
            print("trace_check: %s: FAIL: %d bad op(s) of %d" % (path, len(errors), n))
            for e in errors[:MAX_REPORT]:
                print("  " + e)
            if len(errors) > MAX_REPORT:
                print("  ... %d more" % (len(errors) - MAX_REPORT))
            status = 1
        else:
            print("trace_check: %s: OK: %d instructions, %d ops (%d loads checked, %d stores, "
                  "%d amo, %d fence) against %d initial doublewords" % (path, ni, n, nl, ns, na,
                                                                         nf, nmem))
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))

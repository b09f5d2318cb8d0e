#!/usr/bin/env python3
"""Spike commit log to LSU trace converter."""

import argparse
import os
import re
import struct
import sys

M64 = (1 << 64) - 1


class TraceError(Exception):
    pass


class Elf:
    """Load segments and symbols of a little-endian ELF64 file."""

    PT_LOAD = 1
    SHT_SYMTAB = 2

    def __init__(self, path):
        with open(path, "rb") as f:
            data = f.read()

        # Check the header
        if data[:4] != b"\x7fELF":
            raise TraceError("%s: not an ELF file" % path)
        if data[4] != 2 or data[5] != 1:
            raise TraceError("%s: not a little-endian ELF64 file" % path)
        (e_type, e_machine, _ver, self.entry, e_phoff, e_shoff, _flags,
         _ehsize, e_phentsize, e_phnum, e_shentsize, e_shnum,
         _shstrndx) = struct.unpack_from("<HHIQQQIHHHHHH", data, 16)
        if e_machine != 243:
            raise TraceError("%s: not a RISC-V ELF (e_machine %d)" % (path, e_machine))

        # Collect load segments with their zero fill
        self.segments = []
        for i in range(e_phnum):
            (p_type, p_flags, p_offset, p_vaddr, p_paddr, p_filesz, p_memsz,
             _align) = struct.unpack_from("<IIQQQQQQ", data, e_phoff + i * e_phentsize)
            if p_type != self.PT_LOAD or p_memsz == 0:
                continue
            body = data[p_offset:p_offset + p_filesz] + bytes(p_memsz - p_filesz)
            self.segments.append((p_paddr, p_vaddr, body, p_flags))

        # Collect symbols
        self.symbols = {}
        sections = [struct.unpack_from("<IIQQQQIIQQ", data, e_shoff + i * e_shentsize)
                    for i in range(e_shnum)]
        for sh in sections:
            if sh[1] != self.SHT_SYMTAB:
                continue
            strtab = sections[sh[6]]
            str_off = strtab[4]
            for k in range(sh[5] // 24):
                st_name, _info, _other, _shndx, st_value, _size = struct.unpack_from(
                    "<IBBHQQ", data, sh[4] + k * 24)
                if st_name == 0:
                    continue
                end = data.index(b"\0", str_off + st_name)
                name = data[str_off + st_name:end].decode("ascii", "replace")
                self.symbols.setdefault(name, st_value)

    def contains(self, addr):
        return any(v <= addr < v + len(b) for (_p, v, b, _f) in self.segments)

    def read(self, addr, n):
        for (_p, v, b, _f) in self.segments:
            if v <= addr and addr + n <= v + len(b):
                return b[addr - v:addr - v + n]
        return None


AMO_FUNCT5 = {
    0b00001: "amo_swap", 0b00000: "amo_add", 0b00100: "amo_xor",
    0b01100: "amo_and", 0b01000: "amo_or", 0b10000: "amo_min",
    0b10100: "amo_max", 0b11000: "amo_minu", 0b11100: "amo_maxu",
}
LOAD_F3 = {0: (1, 0), 1: (2, 0), 2: (4, 0), 3: (8, 0), 4: (1, 1), 5: (2, 1), 6: (4, 1)}
STORE_F3 = {0: 1, 1: 2, 2: 4, 3: 8}


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def bits(w, hi, lo):
    return (w >> lo) & ((1 << (hi - lo + 1)) - 1)


class Insn:
    # The dep field says how rd is tracked. "prop" takes the youngest load
    # among srcs, "none" clears it and "load" gives rd the seq of this op.
    # The class sets the latency the core model gives the instruction.
    __slots__ = ("mem", "srcs", "rd", "dep", "note", "fp", "cls")

    def __init__(self, mem=None, srcs=(), rd=None, dep="prop", note=None, fp=False, cls="alu"):
        self.mem = mem
        self.srcs = tuple(srcs)
        self.rd = rd if rd else None      # x0 is never a destination
        self.dep = dep
        self.note = note
        self.fp = fp                      # rd is an x register only when logged
        self.cls = "mem" if mem is not None else ("fp" if fp else cls)


def fp_mem_error(name):
    raise TraceError("floating-point memory instruction %s in the memory-op stream "
                     "(kernels must not use fld/fsd/flw/fsw)" % name)


def decode32(w):
    op = w & 0x7F
    rd = bits(w, 11, 7)
    f3 = bits(w, 14, 12)
    rs1 = bits(w, 19, 15)
    rs2 = bits(w, 24, 20)
    if op == 0x03:                                    # LOAD
        if f3 not in LOAD_F3:
            raise TraceError("invalid load funct3 %d" % f3)
        size, uns = LOAD_F3[f3]
        mem = dict(kind="ld", size=size, unsigned=uns, rs1=rs1, rs2=None, rd=rd,
                   imm=sext(w >> 20, 12))
        return Insn(mem, (rs1,), rd, "load")
    if op == 0x07:
        fp_mem_error("(LOAD-FP opcode, insn 0x%08x)" % w)
    if op == 0x23:                                    # STORE
        if f3 not in STORE_F3:
            raise TraceError("invalid store funct3 %d" % f3)
        imm = sext((bits(w, 31, 25) << 5) | bits(w, 11, 7), 12)
        mem = dict(kind="st", size=STORE_F3[f3], unsigned=0, rs1=rs1, rs2=rs2, rd=None, imm=imm)
        return Insn(mem, (rs1, rs2), None)
    if op == 0x27:
        fp_mem_error("(STORE-FP opcode, insn 0x%08x)" % w)
    if op == 0x2F:                                    # AMO
        if f3 not in (2, 3):
            raise TraceError("invalid AMO width funct3 %d" % f3)
        size = 4 if f3 == 2 else 8
        f5 = bits(w, 31, 27)
        aqrl = bits(w, 26, 25)
        if f5 == 0b00010:
            if rs2 != 0:
                raise TraceError("lr with rs2 != 0")
            mem = dict(kind="lr", size=size, unsigned=0, rs1=rs1, rs2=None, rd=rd, imm=0, aqrl=aqrl)
            return Insn(mem, (rs1,), rd, "load")
        if f5 == 0b00011:
            mem = dict(kind="sc", size=size, unsigned=0, rs1=rs1, rs2=rs2, rd=rd, imm=0, aqrl=aqrl)
            return Insn(mem, (rs1, rs2), rd, "none")
        if f5 in AMO_FUNCT5:
            mem = dict(kind=AMO_FUNCT5[f5], size=size, unsigned=0, rs1=rs1, rs2=rs2, rd=rd,
                       imm=0, aqrl=aqrl)
            return Insn(mem, (rs1, rs2), rd, "load")
        raise TraceError("unknown AMO funct5 0x%x" % f5)
    if op == 0x0F:                                    # MISC-MEM
        if f3 == 0:
            fm = bits(w, 31, 28)
            mem = dict(kind="fence", size=0, unsigned=0, rs1=0, rs2=None, rd=None, imm=0,
                       pred=bits(w, 27, 24), succ=bits(w, 23, 20), fm=fm)
            return Insn(mem, (), None)
        if f3 == 1:
            return Insn(None, (), None, note="fence.i", cls="system")
        raise TraceError("unsupported MISC-MEM funct3 %d (cache-block op?)" % f3)
    if op in (0x13, 0x1B):                            # OP-IMM, OP-IMM-32
        return Insn(None, (rs1,), rd)
    if op in (0x33, 0x3B):                            # OP, OP-32 (incl. M)
        cls = "alu"
        if bits(w, 31, 25) == 1:
            cls = "mul" if f3 < 4 else "div"
        return Insn(None, (rs1, rs2), rd, cls=cls)
    if op in (0x37, 0x17):                            # LUI, AUIPC
        return Insn(None, (), rd, "none")
    if op == 0x6F:                                    # JAL
        return Insn(None, (), rd, "none", cls="branch")
    if op == 0x67:                                    # JALR
        return Insn(None, (rs1,), rd, "none", cls="branch")
    if op == 0x63:                                    # BRANCH
        return Insn(None, (rs1, rs2), None, cls="branch")
    if op == 0x73:                                    # SYSTEM (CSR, ecall, mret, wfi)
        return Insn(None, (rs1,) if f3 in (1, 2, 3) else (), rd if f3 else None, "none",
                    cls="system")
    if op in (0x53, 0x43, 0x47, 0x4B, 0x4F):          # FP compute (may write x reg)
        return Insn(None, (), rd, "none", fp=True)
    raise TraceError("cannot decode instruction 0x%08x (opcode 0x%02x)" % (w, op))


def decode16(h):
    q = h & 3
    f3 = bits(h, 15, 13)
    rdp = 8 + bits(h, 4, 2)           # rd' / rs2'
    rs1p = 8 + bits(h, 9, 7)          # rs1' / rd'
    rd = bits(h, 11, 7)
    rs2 = bits(h, 6, 2)
    if h == 0:
        raise TraceError("illegal instruction 0x0000")
    if q == 0:
        if f3 == 0:                                   # c.addi4spn
            return Insn(None, (2,), rdp)
        if f3 in (1, 5):
            fp_mem_error("c.fld/c.fsd (insn 0x%04x)" % h)
        if f3 in (2, 6):                              # c.lw / c.sw
            imm = (bits(h, 12, 10) << 3) | (bits(h, 6, 6) << 2) | (bits(h, 5, 5) << 6)
            if f3 == 2:
                mem = dict(kind="ld", size=4, unsigned=0, rs1=rs1p, rs2=None, rd=rdp, imm=imm)
                return Insn(mem, (rs1p,), rdp, "load")
            mem = dict(kind="st", size=4, unsigned=0, rs1=rs1p, rs2=rdp, rd=None, imm=imm)
            return Insn(mem, (rs1p, rdp), None)
        if f3 in (3, 7):                              # c.ld / c.sd
            imm = (bits(h, 12, 10) << 3) | (bits(h, 6, 5) << 6)
            if f3 == 3:
                mem = dict(kind="ld", size=8, unsigned=0, rs1=rs1p, rs2=None, rd=rdp, imm=imm)
                return Insn(mem, (rs1p,), rdp, "load")
            mem = dict(kind="st", size=8, unsigned=0, rs1=rs1p, rs2=rdp, rd=None, imm=imm)
            return Insn(mem, (rs1p, rdp), None)
        raise TraceError("cannot decode compressed instruction 0x%04x (Zcb?)" % h)
    if q == 1:
        if f3 in (0, 1):                              # c.addi/c.nop, c.addiw
            return Insn(None, (rd,), rd)
        if f3 == 2:                                   # c.li
            return Insn(None, (), rd, "none")
        if f3 == 3:
            if rd == 2:                               # c.addi16sp
                return Insn(None, (2,), 2)
            return Insn(None, (), rd, "none")         # c.lui
        if f3 == 4:
            f2 = bits(h, 11, 10)
            if f2 in (0, 1, 2):                       # c.srli c.srai c.andi
                return Insn(None, (rs1p,), rs1p)
            return Insn(None, (rs1p, rdp), rs1p)      # c.sub/xor/or/and/subw/addw
        if f3 == 5:                                   # c.j
            return Insn(None, (), None, cls="branch")
        return Insn(None, (rs1p,), None, cls="branch")  # c.beqz / c.bnez
    # Quadrant 2
    if f3 == 0:                                       # c.slli
        return Insn(None, (rd,), rd)
    if f3 in (1, 5):
        fp_mem_error("c.fldsp/c.fsdsp (insn 0x%04x)" % h)
    if f3 == 2:                                       # c.lwsp
        imm = (bits(h, 12, 12) << 5) | (bits(h, 6, 4) << 2) | (bits(h, 3, 2) << 6)
        if rd == 0:
            raise TraceError("reserved c.lwsp with rd=x0")
        mem = dict(kind="ld", size=4, unsigned=0, rs1=2, rs2=None, rd=rd, imm=imm)
        return Insn(mem, (2,), rd, "load")
    if f3 == 3:                                       # c.ldsp
        imm = (bits(h, 12, 12) << 5) | (bits(h, 6, 5) << 3) | (bits(h, 4, 2) << 6)
        if rd == 0:
            raise TraceError("reserved c.ldsp with rd=x0")
        mem = dict(kind="ld", size=8, unsigned=0, rs1=2, rs2=None, rd=rd, imm=imm)
        return Insn(mem, (2,), rd, "load")
    if f3 == 4:
        if bits(h, 12, 12) == 0:
            if rs2 == 0:                              # c.jr
                return Insn(None, (rd,), None, cls="branch")
            return Insn(None, (rs2,), rd)             # c.mv
        if rs2 == 0 and rd == 0:                      # c.ebreak
            return Insn(None, (), None, cls="system")
        if rs2 == 0:                                  # c.jalr
            return Insn(None, (rd,), 1, "none", cls="branch")
        return Insn(None, (rd, rs2), rd)              # c.add
    if f3 == 6:                                       # c.swsp
        imm = (bits(h, 12, 9) << 2) | (bits(h, 8, 7) << 6)
        mem = dict(kind="st", size=4, unsigned=0, rs1=2, rs2=rs2, rd=None, imm=imm)
        return Insn(mem, (2, rs2), None)
    # c.sdsp
    imm = (bits(h, 12, 10) << 3) | (bits(h, 9, 7) << 6)
    mem = dict(kind="st", size=8, unsigned=0, rs1=2, rs2=rs2, rd=None, imm=imm)
    return Insn(mem, (2, rs2), None)


_decode_cache = {}


def decode(hexword):
    d = _decode_cache.get(hexword)
    if d is None:
        w = int(hexword, 16)
        if len(hexword) == 4:
            if w & 3 == 3:
                raise TraceError("16-bit log word 0x%s has 32-bit encoding" % hexword)
            d = decode16(w)
        elif len(hexword) == 8:
            if w & 3 != 3:
                raise TraceError("32-bit log word 0x%s has compressed encoding" % hexword)
            d = decode32(w)
        else:
            raise TraceError("instruction word 0x%s is neither 16 nor 32 bits" % hexword)
        _decode_cache[hexword] = d
    return d


RE_COMMIT = re.compile(r"^core\s+(\d+):\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
RE_DISASM = re.compile(r"^core\s+(\d+):\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(\s.*)?$")
RE_SYMBOL = re.compile(r"^core\s+(\d+):\s+>>>>\s+\S+\s*$")
RE_EXCEPT = re.compile(r"^core\s+(\d+):\s+exception\s+(\S+),\s+epc\s+0x([0-9a-f]+)\s*$")
RE_TVAL = re.compile(r"^core\s+(\d+):\s+tval\s+0x([0-9a-f]+)\s*$")
RE_XREG = re.compile(r"^x(\d+)$")
RE_FREG = re.compile(r"^f(\d+)$")
RE_CSR = re.compile(r"^c(\d+)_\w+$")
RE_HEX = re.compile(r"^0x[0-9a-f]+$")


def parse_commit_tail(tail):
    """Return (xwrites [(reg, val)], reads [addr], writes [(addr, val, digits)])."""
    toks = tail.split()
    xw, rd_, wr = [], [], []
    i = 0
    n = len(toks)

    def hexat(k):
        if k >= n or not RE_HEX.match(toks[k]):
            raise TraceError("expected a hex value after %r" % toks[k - 1])
        return int(toks[k], 16)

    while i < n:
        t = toks[i]

        # Record integer register writes
        m = RE_XREG.match(t)
        if m:
            xw.append((int(m.group(1)), hexat(i + 1)))
            i += 2
            continue

        # Skip floating-point and CSR writes
        if RE_FREG.match(t) or RE_CSR.match(t):
            hexat(i + 1)
            i += 2
            continue

        # Split memory reads from writes
        if t == "mem":
            addr = hexat(i + 1)
            if i + 2 < n and RE_HEX.match(toks[i + 2]):
                wr.append((addr, int(toks[i + 2], 16), len(toks[i + 2]) - 2))
                i += 3
            else:
                rd_.append(addr)
                i += 2
            continue

        raise TraceError("unknown commit-log token %r" % t)
    return xw, rd_, wr


def amo_result(kind, old, src, size):
    mask = (1 << (8 * size)) - 1
    a, b = old & mask, src & mask
    sa, sb = sext(a, 8 * size), sext(b, 8 * size)
    if kind == "amo_swap":
        r = b
    elif kind == "amo_add":
        r = a + b
    elif kind == "amo_xor":
        r = a ^ b
    elif kind == "amo_and":
        r = a & b
    elif kind == "amo_or":
        r = a | b
    elif kind == "amo_min":
        r = a if sa < sb else b
    elif kind == "amo_max":
        r = a if sa > sb else b
    elif kind == "amo_minu":
        r = min(a, b)
    elif kind == "amo_maxu":
        r = max(a, b)
    else:
        raise TraceError("not an AMO: %s" % kind)
    return r & mask


class Converter:
    def __init__(self, elf):
        self.elf = elf
        self.regs = [0] * 32            # architectural x-register values
        self.dep = [-1] * 32            # youngest load seq feeding each register
        self.ops = []                   # output lines (op records and annotations)
        self.nops = 0
        self.counts = {"ld": 0, "st": 0, "lr": 0, "sc": 0, "amo": 0, "fence": 0}
        self.skipped = 0
        self.skipped_insns = 0
        self.after_tohost = 0
        self.ninsns = 0
        self.classes = {}
        self.fence_i = 0
        self.exceptions = []
        self.tohost = elf.symbols.get("tohost")
        self.tohost_value = None

        # Keep a byte image only to recover the old value of an AMO with rd
        # x0, because Spike does not log writes to x0.
        self.mem = {}
        for (_p, v, body, _f) in elf.segments:
            for k, byte in enumerate(body):
                self.mem[v + k] = byte

    def mem_read(self, addr, size):
        return sum(self.mem.get(addr + k, 0) << (8 * k) for k in range(size))

    def mem_write(self, addr, size, value):
        for k in range(size):
            self.mem[addr + k] = (value >> (8 * k)) & 0xFF

    def feed(self, lineno, line):
        line = line.rstrip("\n")
        if not line.strip():
            return

        # Convert commit lines
        m = RE_COMMIT.match(line)
        if m:
            if m.group(1) != "0":
                raise TraceError("line %d: hart %s: only single-hart logs are supported"
                                 % (lineno, m.group(1)))
            self.commit(lineno, int(m.group(3), 16), m.group(4), m.group(5))
            return

        # Skip disassembly, symbol and tval lines
        if RE_DISASM.match(line) or RE_SYMBOL.match(line) or RE_TVAL.match(line):
            return

        # Keep traps for the final check
        m = RE_EXCEPT.match(line)
        if m:
            self.exceptions.append((lineno, m.group(2), int(m.group(3), 16)))
            return

        raise TraceError("line %d: cannot parse log line: %r" % (lineno, line))

    def commit(self, lineno, pc, hexword, tail):
        try:
            insn = decode(hexword)
            xw, reads, writes = parse_commit_tail(tail)
        except TraceError as e:
            raise TraceError("line %d (pc 0x%x, insn 0x%s): %s" % (lineno, pc, hexword, e))

        # Drop the spin after the pass or fail report, because Spike only
        # polls tohost every few thousand instructions.
        if self.tohost_value is not None:
            if reads or writes:
                raise TraceError("line %d (pc 0x%x): memory access after the tohost store"
                                 % (lineno, pc))
            self.after_tohost += 1
            return

        # Compare the word with the ELF
        in_elf = self.elf.contains(pc)
        if in_elf:
            raw = self.elf.read(pc, len(hexword) // 2)
            if raw is not None and int.from_bytes(raw, "little") != int(hexword, 16):
                raise TraceError("line %d: instruction 0x%s at pc 0x%x differs from the ELF"
                                 % (lineno, hexword, pc))

        # Cross-check the destination with the log
        logged = [reg for (reg, _v) in xw if reg]
        rd = insn.rd
        if insn.fp and not logged:
            rd = None                         # FP result went to an f register
        if logged != ([rd] if rd else []):
            raise TraceError("line %d (pc 0x%x, insn 0x%s): log writes %s but the decoded "
                             "destination is %s" % (lineno, pc, hexword,
                                                    ",".join("x%d" % r for r in logged) or "nothing",
                                                    "x%d" % rd if rd else "none"))

        # Count fence.i
        if insn.note == "fence.i" and in_elf:
            self.fence_i += 1

        # List every instruction of the image with its registers
        if in_elf:
            if insn.mem is not None:
                srcs = [insn.mem["rs1"] or 0, insn.mem["rs2"] or 0]
            else:
                srcs = [s for s in insn.srcs if s] + [0, 0]
            self.ops.append("insn %x %s %d %d %d" % (pc, insn.cls, rd or 0, srcs[0], srcs[1]))
            self.ninsns += 1
            self.classes[insn.cls] = self.classes.get(insn.cls, 0) + 1
        else:
            self.skipped_insns += 1

        # Trace memory ops inside the image
        seq = None
        if insn.mem is not None:
            if in_elf:
                seq = self.memop(lineno, pc, insn, xw, reads, writes)
            else:
                self.skipped += 1
        elif reads or writes:
            raise TraceError("line %d (pc 0x%x): non-memory instruction 0x%s has memory "
                             "accesses in the log" % (lineno, pc, hexword))

        # Track the load dependency of rd
        if rd is not None:
            if insn.dep == "load":
                self.dep[rd] = seq if seq is not None else -1
            elif insn.dep == "none":
                self.dep[rd] = -1
            else:
                self.dep[rd] = max([self.dep[s] for s in insn.srcs if s] + [-1])

        # Update the register copy
        for (reg, val) in xw:
            if reg:
                self.regs[reg] = val

    def memop(self, lineno, pc, insn, xw, reads, writes):
        m = insn.mem
        kind, size = m["kind"], m["size"]
        where = "line %d (pc 0x%x, %s)" % (lineno, pc, kind)
        seq = self.nops
        mask = (1 << (8 * size)) - 1
        logged_rd = dict(xw)
        dep_base = self.dep[m["rs1"]] if m["rs1"] else -1
        dep_data = -1
        notes = []

        # Trace a fence
        if kind == "fence":
            if reads or writes:
                raise TraceError("%s: fence with memory accesses" % where)
            pp = (m["pred"] << 4) | m["succ"]
            if m["fm"] == 0b1000:
                notes.append("# fence.tso %d" % seq)
            self.ops.append("op %d %x fence 0 0 0 0 0 %02x -1 -1" % (seq, pc, pp))
            self.ops.extend(notes)
            self.counts["fence"] += 1
            self.nops += 1
            return seq

        # Form the address and store data
        base = self.regs[m["rs1"]]
        vaddr = (base + m["imm"]) & M64
        if m["rs2"] is not None:
            dep_data = self.dep[m["rs2"]] if m["rs2"] else -1
            data = self.regs[m["rs2"]] & mask

        # Check the access against the log
        if kind in ("ld", "lr"):
            if len(reads) != 1 or writes:
                raise TraceError("%s: expected one read access, log has %d reads, %d writes"
                                 % (where, len(reads), len(writes)))
            if reads[0] != vaddr:
                raise TraceError("%s: log address 0x%x != base 0x%x + offset %d"
                                 % (where, reads[0], base, m["imm"]))
            if m["rd"] not in logged_rd:
                raise TraceError("%s: load to x%d without a logged register write"
                                 % (where, m["rd"]))
            value = logged_rd[m["rd"]]
            self.counts[kind] += 1
        elif kind == "st":
            if len(writes) != 1 or reads:
                raise TraceError("%s: expected one write access, log has %d reads, %d writes"
                                 % (where, len(reads), len(writes)))
            addr, value, _digits = writes[0]
            if addr != vaddr:
                raise TraceError("%s: log address 0x%x != base 0x%x + offset %d"
                                 % (where, addr, base, m["imm"]))
            value &= mask
            if value != data:
                raise TraceError("%s: logged store data 0x%x != x%d value 0x%x"
                                 % (where, value, m["rs2"], data))
            self.mem_write(vaddr, size, value)
            self.counts["st"] += 1
        elif kind == "sc":
            status = logged_rd.get(m["rd"], None) if m["rd"] else None
            if writes:
                addr, logged, _d = writes[0]
                if len(writes) != 1 or addr != vaddr or (logged & mask) != data:
                    raise TraceError("%s: inconsistent sc store in log" % where)
                if status not in (None, 0):
                    raise TraceError("%s: sc stored but reported failure" % where)
                self.mem_write(vaddr, size, data)
            else:
                if status == 0:
                    raise TraceError("%s: sc reported success without a store" % where)
                notes.append("# sc_fail %d" % seq)
            value = data
            self.counts["sc"] += 1
        else:                                         # amo_*
            if len(reads) != 1 or len(writes) != 1:
                raise TraceError("%s: expected one read and one write access" % where)
            if reads[0] != vaddr or writes[0][0] != vaddr:
                raise TraceError("%s: log address != base 0x%x" % (where, base))
            wdata = writes[0][1] & mask
            if m["rd"]:
                if m["rd"] not in logged_rd:
                    raise TraceError("%s: AMO to x%d without a logged register write"
                                     % (where, m["rd"]))
                value = logged_rd[m["rd"]]
            else:
                old = self.mem_read(vaddr, size)
                value = sext(old, 8 * size) & M64
                notes.append("# amo_rd_x0 %d (value from the converter's memory model)" % seq)
            if amo_result(kind, value, data, size) != wdata:
                raise TraceError("%s: logged AMO result 0x%x inconsistent with old 0x%x and "
                                 "rs2 0x%x" % (where, wdata, value, data))
            notes.append("# amo %d rs2=%x wdata=%x" % (seq, data, wdata))
            self.mem_write(vaddr, size, wdata)
            self.counts["amo"] += 1

        # Catch tohost and write the op record
        if kind == "st" and self.tohost is not None and vaddr == self.tohost:
            self.tohost_value = value
        self.ops.append("op %d %x %s %d %d %x %x %d %x %d %d" % (
            seq, pc, kind, size, m["unsigned"], vaddr, base, m["imm"], value,
            dep_base, dep_data))
        self.ops.extend(notes)
        self.nops += 1
        return seq


def mem_records(elf):
    """Return the mem records of the load segments without the stack."""
    image = {}
    for (paddr, _v, body, _f) in elf.segments:
        for k, byte in enumerate(body):
            image[paddr + k] = byte
    lo = elf.symbols.get("__stack_bottom")
    hi = elf.symbols.get("__stack_top")
    dwords = sorted({a & ~7 for a in image})
    out = []
    for d in dwords:
        if lo is not None and hi is not None and lo <= d and d + 8 <= hi:
            continue
        value = sum(image.get(d + k, 0) << (8 * k) for k in range(8))
        out.append("mem %x %016x" % (d, value))
    return out


def convert(elf_path, log_path, out_path, name=None, quiet=False):
    elf = Elf(elf_path)
    if elf.symbols.get("tohost") is None:
        raise TraceError("%s: no tohost symbol" % elf_path)

    # Replay the log
    conv = Converter(elf)
    with open(log_path, "r", errors="strict") as f:
        for lineno, line in enumerate(f, 1):
            conv.feed(lineno, line)

    # Require a pass in tohost and no trap
    if conv.tohost_value is None:
        raise TraceError("%s: the run never wrote tohost (did Spike stop early?)" % log_path)
    if conv.tohost_value != 1:
        code = conv.tohost_value >> 1
        raise TraceError("%s: kernel wrote tohost = 0x%x: self-check failed with code %d "
                         "(0x%x)" % (log_path, conv.tohost_value, code, code))
    if conv.exceptions:
        ln, cause, epc = conv.exceptions[0]
        raise TraceError("%s: line %d: unexpected trap %s at epc 0x%x"
                         % (log_path, ln, cause, epc))

    # Write the trace through a temporary file so that make never sees a
    # partial one.
    name = name or os.path.splitext(os.path.basename(elf_path))[0]
    mems = mem_records(elf)
    c = conv.counts
    loads = c["ld"] + c["lr"]
    stores = c["st"] + c["sc"]
    tmp = out_path + ".tmp"
    with open(tmp, "w") as f:
        f.write("# Ronda-LSU kernel trace (format: doc/kernels.rst)\n")
        f.write("# kernel %s\n" % name)
        f.write("# elf %s entry %x tohost %x\n" % (os.path.basename(elf_path), elf.entry,
                                                   elf.symbols["tohost"]))
        f.write("# ops %d loads %d stores %d amo %d fence %d\n"
                % (conv.nops, loads, stores, c["amo"], c["fence"]))
        f.write("# dep_base/dep_data: youngest load feeding the register, tracked through "
                "integer ALU instructions\n")
        f.write("# insns %d %s\n" % (conv.ninsns, " ".join(
            "%s %d" % (k, conv.classes[k]) for k in sorted(conv.classes))))
        if conv.skipped:
            f.write("# %d memory op(s) outside the ELF image (Spike boot ROM) not traced\n"
                    % conv.skipped)
        if conv.after_tohost:
            f.write("# %d instruction(s) after the tohost store not traced\n" % conv.after_tohost)
        if conv.skipped_insns:
            f.write("# %d instruction(s) outside the ELF image (Spike boot ROM) not traced\n"
                    % conv.skipped_insns)
        if conv.fence_i:
            f.write("# %d fence.i instruction(s) not traced\n" % conv.fence_i)
        for line in mems:
            f.write(line + "\n")
        for line in conv.ops:
            f.write(line + "\n")
        f.write("end %d %d\n" % (conv.nops, conv.ninsns))
    os.replace(tmp, out_path)

    # Report the summary
    if not quiet:
        print("spike_trace: %-15s %6d insns, %6d ops: %6d loads, %6d stores, %d amo, %d fence; "
              "%d mem records -> %s" % (name, conv.ninsns, conv.nops, loads, stores, c["amo"],
                                         c["fence"], len(mems), out_path))
    return conv


def main(argv=None):
    ap = argparse.ArgumentParser(
        description="Convert a Spike commit log of a Ronda-LSU kernel into an LSU op trace.",
        epilog="The log must come from spike -l --log-commits. The trace format and "
               "the dependency rule are described in doc/kernels.rst. The exit status is 1 "
               "when a log line, instruction or value cannot be accounted for, and when the "
               "kernel did not write the pass value 1 to tohost.")
    ap.add_argument("--elf", required=True, help="kernel ELF")
    ap.add_argument("--log", required=True, help="spike -l --log-commits log")
    ap.add_argument("--out", "-o", required=True, help="trace file to write")
    ap.add_argument("--name", help="kernel name for the summary (default: ELF basename)")
    ap.add_argument("--quiet", "-q", action="store_true", help="no summary line")
    args = ap.parse_args(argv)
    try:
        convert(args.elf, args.log, args.out, args.name, args.quiet)
    except (TraceError, OSError, UnicodeDecodeError) as e:
        print("spike_trace: error: %s" % e, file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

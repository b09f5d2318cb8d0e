LSU kernel traces
=================

This page shows you how to build the Ronda-LSU kernel set, how each kernel
becomes a trace of memory operations with every expected load value, and
how to read that trace.  You use the traces to drive the LSU and L1 data
cache from the C++ harness and to compare every load the RTL returns with
the value Spike computed.

.. contents::
   :local:

Quick start
-----------

From the repository root::

    make -f dv/kernels.mk kernels            # or: make kernels (top Makefile)

For each kernel you see one progress line per step (compile, isa check,
spike, convert, check) and at the end a table of op counts.  The traces land
in ``$(BUILD)/kernels/<name>.trace`` (``BUILD`` defaults to ``build``), next
to the ELF, its disassembly (``.dis``) and the Spike log (``.log``).

You need:

* ``riscv64-unknown-elf-gcc`` (Debian package ``gcc-riscv64-unknown-elf``;
  no libc is used),
* Spike with commit logging: ``pip install spike`` puts a ``spike`` binary
  on your ``PATH``,
* ``dtc`` (Debian package ``device-tree-compiler``): Spike runs it to build
  its device tree and stops with ``Failed to run dtc`` without it,
* Python 3 (standard library only).

You can override ``RISCV_PREFIX`` (default ``riscv64-unknown-elf-``),
``SPIKE`` (default ``spike``), ``PYTHON`` (default ``python3``) and
``BUILD`` on the make command line.  ``make -f dv/kernels.mk kernels-clean``
removes ``$(BUILD)/kernels``.

The kernels
-----------

Sources are in ``dv/tests/cases/kernels/``.  Each kernel is a bare-metal,
machine-mode program: the shared ``common/crt0.S`` sets ``gp``, ``sp`` and
``mtvec``, zeroes ``.bss``, calls ``main`` and writes the result to the HTIF
``tohost`` word (1 = pass, ``(code << 1) | 1`` = failure with ``code``);
``common/link.ld`` places everything, including an 8 KiB stack, in one RAM
region at ``0x80000000``.  Every kernel checks its own result, so a kernel
that computes wrongly on Spike fails the build instead of producing a trace.

The op counts below include crt0 (the ``.bss`` clearing loop and the final
``tohost`` store).  They were measured with GCC 14.2.0; another compiler
version may shift them slightly.

.. list-table::
   :header-rows: 1
   :widths: 16 50 10 10 10

   * - Kernel
     - What it does
     - Ops
     - Loads
     - Stores
   * - ``spill_loop`` (C)
     - A loop that keeps 16 values live and makes 12 short-lived temporaries
       per iteration, compiled with ``s2``-``s11`` and ``t3``-``t6``
       reserved (``-ffixed-<reg>``) so that GCC has to spill.  You get
       register-starved code: temporaries stored to a stack slot and
       reloaded from 3 to about 170 instructions later, spilled values
       reloaded, updated and stored back to the same slot, plus three
       independent table loads per iteration.  150 iterations; the result
       must equal a constant computed by the same C code on the host.
     - 7969
     - 5118
     - 2851
   * - ``llist_insert`` (C)
     - Sorted insertion of 100 nodes with 12-bit keys into a singly linked
       list.  Each insertion walks the list through a pointer-to-pointer:
       a load of ``next``, then a load of the key at that address (pointer
       chasing, ``dep_base`` set on almost every load), then two stores
       splice the node in.  Checks count, order, key sum and stability.
     - 6198
     - 5689
     - 509
   * - ``memcpy_overlap`` (assembly)
     - Nine copies within one 512-byte buffer whose source and destination
       overlap: ``memmove`` forward and backward with doublewords (plus byte
       tail) or bytes, and blind forward byte, word and doubleword copies
       with ``dst = src + 1, 3, 8, 12`` that re-read what they just wrote.
       After each copy 64 ``ld`` read the whole buffer back.  The checksum
       must match ``memcpy_overlap_ref.py``.
     - 3047
     - 1802
     - 1245
   * - ``quicksort`` (C)
     - Recursive Hoare-partition quicksort of 256 unsigned 64-bit values
       (recursing on the smaller part): converging load scans, swaps, and
       call frames on the stack.  Checks order, sum and xor.
     - 6368
     - 4375
     - 1993
   * - ``hash_update`` (C)
     - Open-addressing hash table, 256 buckets of ``{key, count, last}``,
       linear probing, 1200 updates over 150 keys: probe loads, a key store
       to claim an empty bucket, read-modify-write of ``count`` (``ld``/``sd``)
       and of a 32-bit shadow counter (``lw``/``sw``).  Checks every count.
     - 9838
     - 5233
     - 4605

Atomics appear only if you ask for them: ``make -f dv/kernels.mk kernels
HASH_USE_AMO=1`` builds ``hash_update`` with ``-DHASH_USE_AMO``, which
claims buckets with ``lr.d``/``sc.d`` and counts with ``amoadd.d`` (8788
ops: 4183 loads including 150 ``lr``, 3405 stores including 150 ``sc``, 1200
``amo_add``).  The default build contains no atomics and the isa check step
fails if any kernel does.  No kernel uses floating point; the isa check
fails on any ``fl*``/``fs*`` in the disassembly, and the converter rejects
them in the log too.

How a trace is made
-------------------

For each kernel the make fragment ``dv/kernels.mk`` runs:

#. **Compile**: ``riscv64-unknown-elf-gcc -march=rv64gc -mabi=lp64d
   -mcmodel=medany -O2 -g -ffreestanding -fno-builtin
   -fno-tree-loop-distribute-patterns -fno-common -nostdlib -nostartfiles
   -static -T common/link.ld common/crt0.S <kernel>.c|.S``.
#. **ISA check**: ``objdump -d``; no floating-point loads or stores, no
   atomics unless ``HASH_USE_AMO=1``.
#. **Spike**::

       spike --isa=rv64gc -m0x80000000:0x200000 --log-commits -l \
             --instructions=1000000 --log=<name>.log <name>.elf

   2 MiB of RAM at the link address; ``-l`` with ``--log-commits`` writes
   a disassembly line and a commit line (register writes and memory
   accesses) per instruction.  Spike stops when the kernel writes
   ``tohost`` and exits with the kernel's failure code (0 on pass).  The
   instruction cap only stops a runaway kernel; such a run never writes
   ``tohost`` and the converter rejects it.
#. **Convert**: ``dv/scripts/spike_trace.py --elf <name>.elf --log
   <name>.log --out <name>.trace`` writes the trace and prints a summary.
#. **Check**: ``dv/scripts/trace_check.py <name>.trace`` replays the trace.

The converter
~~~~~~~~~~~~~

``spike_trace.py`` reads the ELF itself (no binutils needed): the
``PT_LOAD`` segments become the ``mem`` records, and the ``tohost`` symbol
tells it where the kernel reports.  It follows the commit log instruction
by instruction, keeps its own copy of the integer registers from the
logged writes, decodes every instruction word (compressed forms included)
and, for each memory instruction, writes one ``op`` record.  It
cross-checks as it goes and stops with a non-zero exit status and the log
line number when:

* a log line is neither a commit line, a disassembly line, a ``>>>>``
  symbol line nor an exception line,
* an instruction cannot be decoded, or is a floating-point load or store,
* the address Spike logged is not ``base + offset`` from its register
  copy, a logged store value differs from the source register, the logged
  destination register differs from the decoded one, or the instruction
  word differs from the ELF,
* the kernel trapped, never wrote ``tohost``, or wrote a failure code.

Two things are deliberately left out of the trace:

* the one load of Spike's boot ROM at ``0x100c`` (it fetches the entry
  address; the boot ROM is not part of the ELF image), noted in a comment;
* ``fence.i`` (it orders instruction fetch, not data), noted in a comment.

The checker
~~~~~~~~~~~

``trace_check.py`` shares no code with the converter.  It builds a
byte-addressed memory from the ``mem`` records (every other byte is zero),
replays the ops in ``seq`` order and asserts that every load value equals
what memory holds (for each byte, the youngest earlier store to it, else
the initial image), extended to 64 bits by size and the ``unsigned`` flag.
It also checks the syntax of every record, ``seq`` numbering, the ``end``
count, ``base + offset == vaddr``, the offset range, natural alignment,
store values that fit their size and that ``dep_base``/``dep_data`` point
to earlier loads.  It prints ``OK`` with counts, or ``FAIL`` with the first
bad ops, and exits 1 on failure.  If you change one load value in a trace
by hand it reports that op; if you change one store value it reports the
later loads that read it.

Trace format
------------

A trace is a text file, one record per line, fields separated by single
spaces.  Numbers marked hex are lower-case hexadecimal without ``0x`` and
without leading zeros, except where a fixed width is given.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Record / field
     - Meaning
   * - ``# ...``
     - Comment; allowed anywhere.  The header comments name the kernel and
       give its op counts.
   * - ``mem <paddr> <bytes>``
     - Initial memory image, one doubleword per record.  ``paddr``: hex,
       8-byte aligned.  ``bytes``: exactly 16 hex digits holding one
       little-endian doubleword (the byte at ``paddr`` is the least
       significant).  Every doubleword of every loadable segment is listed
       (``.text``, ``.rodata``, ``.tohost``, ``.data``, ``.bss`` as zeros),
       except the stack region.  Memory not listed is zero.  All ``mem``
       records come before the first ``op``.
   * - ``op <seq> <pc> <kind> <size> <unsigned> <vaddr> <base> <offset> <value> <dep_base> <dep_data>``
     - One record per retired memory instruction, in program order, crt0
       included.
   * - ``seq``
     - Decimal counter from 0, over memory ops only.
   * - ``pc``
     - Hex address of the instruction.
   * - ``kind``
     - ``ld``, ``st``, ``lr``, ``sc``, ``amo_swap``, ``amo_add``,
       ``amo_xor``, ``amo_and``, ``amo_or``, ``amo_min``, ``amo_max``,
       ``amo_minu``, ``amo_maxu`` or ``fence``.
   * - ``size``
     - Access size in bytes, decimal: 1, 2, 4 or 8.
   * - ``unsigned``
     - 1 for ``lbu``, ``lhu``, ``lwu``; otherwise 0.
   * - ``vaddr``
     - Hex effective address.
   * - ``base``
     - Hex value of the base register ``rs1``.
   * - ``offset``
     - Signed decimal 12-bit immediate (compressed forms decoded);
       ``base + offset == vaddr`` modulo 2\ :sup:`64`.  0 for atomics.
   * - ``value``
     - Hex.  Loads, ``lr`` and AMOs: the value written to ``rd`` exactly as
       Spike logs it (sign- or zero-extended to 64 bits).  Stores and
       ``sc``: the stored bytes as a 64-bit value whose low ``size`` bytes
       are stored (upper bytes zero).
   * - ``dep_base``
     - Decimal ``seq`` of the youngest earlier load op (``ld``, ``lr`` or
       ``amo_*``) that the value of ``rs1`` depends on, or -1.
   * - ``dep_data``
     - The same for ``rs2`` of stores, ``sc`` and AMOs; -1 for loads and
       when there is none.
   * - ``op <seq> <pc> fence 0 0 0 0 0 <ps> -1 -1``
     - A ``fence``: ``ps`` is two hex digits, predecessor set in the high
       digit and successor set in the low digit, bits I O R W = 8 4 2 1
       (``fence rw,w`` gives ``31``, ``fence`` gives ``ff``).  ``fence.tso``
       appears as ``33`` followed by a ``# fence.tso <seq>`` comment.
   * - ``end <count>``
     - Last line: the number of ``op`` records.

How dependencies are tracked
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The converter tracks dependencies through ALU instructions rather than
resetting them to -1.  For every integer register it remembers the ``seq``
of the youngest load whose value the register depends on.  A load, ``lr``
or AMO sets its destination to its own ``seq``.  Any other instruction that
writes an integer register gets the largest (youngest) value among its
integer source registers, so in::

    ld   a5, 0(a0)      # seq 10
    slli a5, a5, 3
    add  a5, a5, a1
    ld   a4, 0(a5)      # seq 11: dep_base 10

the chain survives the address arithmetic.  Registers whose new value does
not come from integer registers get -1: ``lui``, ``auipc``, the link
register of ``jal``/``jalr``, CSR reads, the success flag of ``sc``, and
floating-point instructions that write an integer register (floating-point
registers are not tracked).  ``x0`` is always -1.  The dependency follows
registers only, not memory: a load that reads a value an earlier store
wrote does not inherit the store's dependencies.

Annotations for atomics
~~~~~~~~~~~~~~~~~~~~~~~

The ``op`` record of an AMO carries the old value only.  The converter adds
comment lines that ``trace_check.py`` reads and that any other reader may
ignore:

* ``# amo <seq> rs2=<hex> wdata=<hex>`` after every AMO: the ``rs2``
  operand and the value written back to memory;
* ``# amo_rd_x0 <seq> ...`` when the AMO's ``rd`` is ``x0`` (for example
  ``amoadd.d zero, a5, (a4)``): Spike does not log writes to ``x0``, so
  ``value`` is the old memory value from the converter's own memory model;
* ``# sc_fail <seq>`` after an ``sc`` that failed and stored nothing.

Adding a kernel
---------------

#. Put ``<name>.c`` or ``<name>.S`` in ``dv/tests/cases/kernels/``.  Provide
   ``int main(void)`` that returns 0 on success and a small non-zero code
   on failure; include ``kernel.h`` for the LCG and mix helpers.
#. Make it check its own result and keep it between about 2,000 and 20,000
   memory ops.
#. Add ``<name>`` to ``KERNELS`` in ``dv/kernels.mk`` (and a
   ``KERNEL_CFLAGS_<name>`` line if it needs extra flags).
#. Run ``make -f dv/kernels.mk kernels`` and add the op counts to the
   table above.

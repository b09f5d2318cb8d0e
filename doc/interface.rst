Interface
=========

Ronda-LSU has one clock, ``clk_i``, and one asynchronous active-low reset, ``rst_ni``. Every input is captured in a register before any logic uses it, and every output comes straight from a register. Widths, structures and encodings are defined in ``rdl_pkg``. A packed structure is laid out with its first field in the most significant bits.

Port timing
-----------

The timing constraints assume that the logic on the other side of every port sits on the same clock tree as this block, with a clock latency of about 170 ps at the fast corner. Every port is timed at both corners with the delays below, measured from the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Ports
     - Max delay
     - Min delay
     - Min delay covers
   * - inputs, the release of ``rst_ni`` included
     - 1,000 ps
     - 200 ps
     - 170 ps of latency and the launching flop's clock-to-output
   * - outputs
     - 1,000 ps
     - -190 ps
     - 170 ps of latency and 20 ps of hold time at the receiving flop

If your neighbours are placed differently, you must time the ports against their own latencies.

Reset
-----

``rst_ni`` may be asserted at any time, must stay low across at least one rising edge of ``clk_i`` and must be released synchronously to ``clk_i``. Its release is timed as an input (see Port timing), so it must come from a flop on the same clock tree. The first cycle after reset is the one that ends with the first rising edge of ``clk_i`` at which ``rst_ni`` is high.

Every valid and ready output is low while ``rst_ni`` is low and in the first cycle after reset. ``lsu_core_dispatch_ready_o`` stays low while the predictor table is cleared after reset, which takes 64 cycles, and rises in the 66th cycle after reset at the earliest. Inputs are ignored while ``rst_ni`` is low. The block has one reset domain and no partial reset. A reset in mid-traffic discards every queued operation, every miss in flight and the contents of the store buffer. The cache is empty after reset, and the L2 must treat every line of this core as absent.

The cluster port has no reset handshake, so the L2 side of this core's port must be reset in the same cycles as ``rst_ni``. You must drop every request, grant beat, PutM beat, PutAck and snoop in flight on its four channels, and remove this core from every sharer and owner record. Data that only this cache held in M is lost, and the L2's older copy stands. Resetting one core while the others run is therefore safe only for lines that this core has not written since they were last written back. A retired store counts as a write from its retire, even while it waits in the store buffer.

When one core is reset while the others run, the L2 must also do the following. A snoop to this core that is queued, offered or accepted and not fully answered counts as answered with SnpAck, and the request behind it goes on with the L2's copy. The data of a SnpAckData of which only beat 0 was taken is discarded. A GetS or GetM of this core that waits for snoops to other cores ends without a grant once they are answered, and a line whose grant to this core waits for its GrantAck is free at once. A PutM of this core that the L2 has not yet performed, including one whose two beats it has taken, is discarded. After reset the core holds no line, so the L2 snoops it only for lines it requests again.

The walker must be reset with the block too, because the DTLB takes no response after reset for a walk it requested before.

After reset both queue pointers are zero and ``rdl_mdpctl`` selects conservative mode.

Core ports
----------

Dispatch
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_dispatch_valid_i[1:0]``
     - in
     - slot valid. Slot 0 is older than slot 1, and slot 1 may be valid alone.
   * - ``core_lsu_dispatch_op_i[1:0]``
     - in
     - ``dispatch_op_t``: ``rob_tag``, ``pc``, ``opcode``
   * - ``lsu_core_dispatch_ready_o``
     - out
     - both slots are accepted in this cycle
   * - ``lsu_core_lq_tail_o``
     - out
     - LQ allocation pointer
   * - ``lsu_core_sq_tail_o``
     - out
     - SQ allocation pointer

A dispatch transfer takes place in a cycle in which ready is high. Ready is high only when two more operations of any kind fit, so both slots are always accepted together. It is also low through a predictor sweep, one cycle behind it (see Registers), and while the predictor's queue of deferred reads is nearly full. The ``opcode`` field is ``mem_opcode_t``.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - ``op``
     - LQ entry
     - SQ entry
     - Operands
   * - ``MEM_LOAD``
     - yes
     - no
     - address to the LQ entry
   * - ``MEM_STORE``
     - no
     - yes
     - address and data to the SQ entry
   * - ``MEM_LR``, ``MEM_SC``, ``MEM_AMO``
     - yes
     - yes
     - address to the LQ entry, data (SC and AMO only) to the SQ entry
   * - ``MEM_FENCE``
     - yes
     - no
     - no operands
   * - ``MEM_SFENCE``
     - yes
     - yes
     - ``rs1`` as the address to the LQ entry (``base``, offset 0), ``rs2`` as data to the SQ entry

An operation that holds an LQ entry has its address issued to the LQ entry (``target`` is ``QUEUE_LQ``), and a store to its SQ entry. LR has no data operand. A FENCE carries its predecessor and successor sets in ``fence_pred`` and ``fence_succ`` (bit 0 W, bit 1 R, bit 2 O, bit 3 I), and FENCE.TSO is a FENCE with R and W in both sets and ``amo`` equal to 1 (``FENCE_MODE_TSO``). An SFENCE.VMA sets ``fence_pred`` bit 0 when its ``rs1`` is not ``x0`` and bit 1 when its ``rs2`` is not ``x0``. Its address and data operands are issued even when the register is ``x0``, with any value.

Entries are assigned consecutively in dispatch order. An LQ pointer (``lq_ptr_t``) is an index from 0 to 31 with a wrap bit above it, and an SQ pointer (``sq_ptr_t``) an index from 0 to 23 with a wrap bit. Each pointer advances by one per entry taken, and the wrap bit toggles when the index passes its last value. You must keep your own copy of both tails, because every later transfer names the operation by its pointer. After a flush the tails equal the flush pointers. The tail outputs show the LSU's own tails with a delay of two cycles, so they match your copies once dispatch has been idle for two cycles.

Operand issue
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_addr_valid_i[2:0]``
     - in
     - address slot valid
   * - ``core_lsu_addr_i[2:0]``
     - in
     - ``addr_issue_t``: ``target`` (``QUEUE_LQ`` or ``QUEUE_SQ``), ``index`` (the pointer), ``base``, ``offset`` (12-bit, sign-extended)
   * - ``core_lsu_data_valid_i``
     - in
     - store-data slot valid
   * - ``core_lsu_data_i``
     - in
     - ``data_issue_t``: ``index`` (SQ pointer), ``data`` (register value, the low bytes are stored)

The operand slots have no ready signal, because every operation already owns its entry. Each operand of an operation must be issued exactly once, no earlier than the cycle after the operation's dispatch transfer, in any order. Address slots 0 and 1 take the address of any operation. Address slot 2 takes the address of a plain load only (``MEM_LOAD``, a split load included), never of a store, LR, SC, AMO, FENCE or SFENCE.VMA. The address is ``base + offset`` on 64 bits.

Slot n feeds pipe n, and pipe 2 is the load pipe. While the load pipe is turned off in ``rdl_lsuctl``, an operand on slot 2 is still accepted, kept in its LQ entry and issued later into pipe 0 or 1 with a longer latency. An operand on slot 2 whose operation is not a plain load is a protocol error of the core. The LSU ignores it, so that operation never completes until its address is issued again on slot 0 or 1, and the testbench's checker stops the simulation on it.

Writeback
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``lsu_core_wb_valid_o[2:0]``
     - out
     - writeback slot valid
   * - ``lsu_core_wb_o[2:0]``
     - out
     - ``writeback_t``: ``rob_tag``, ``exception``, ``cause``, ``data``

Every writeback must be accepted. A load writes back once, when it has its value, with ``data`` sign-extended or zero-extended from its size as RISC-V defines for ``rd``. A store writes back once, when its address has been translated without fault, with ``data`` zero. An exception carries its cause, and its ``tval`` in ``data`` as given below. The three slots carry no order between them. Slot n carries the writebacks of pipe n, so slot 2 carries loads only.

A load that hits in the L1, meets no older store with an unknown address and wins its data bank writes back exactly four cycles after its operand-issue transfer, on every address slot, when it enters its pipe in the next cycle. It is instead kept in its LQ entry and issued later with a longer latency when in that cycle:

* its pipe takes the second part of a split access whose first part was issued on the same slot in the cycle before,
* its pipe takes an LQ replay (on pipes 0 and 1 also an SQ replay, and on pipe 0 a store buffer lookup),
* its pipe's tag port is blocked, which each snoop and each eviction does to pipe 2 for one cycle (to pipe 0 while the load pipe is off), and each fill to every pipe for one cycle,
* it was issued on slot 2 while the load pipe is off.

An operand whose address is out of range (translated and not canonical, or untranslated with any of VA bits 63:40 set) enters its pipe at once and writes back its fault with the exact VA. It waits in its LQ or SQ entry instead when it is held behind an older SFENCE.VMA or behind an older FENCE with W before and R after (a store only once that FENCE is committed), or when it arrives on slot 2 while the load pipe is off. The entry keeps VA bits 47:0 only, so such an access reports ``tval`` with bits 47:0 of its address and bits 63:48 set to the inverse of VA bit 47 when it is translated, or to all ones when it is not. That value is out of range as well, and the access never causes a walk request. Every other fault, that of a part 1 whose part 0 is in range included, reports the exact VA of the faulting part.

When thirty loads that hit in the L1 in distinct banks in groups of three are dispatched ahead of their operands with no store in the SQ, and their operands are issued three a cycle, the last writes back no later than 14 cycles after the first operand issue.

Misaligned accesses
~~~~~~~~~~~~~~~~~~~

A load or store whose bytes cross an 8-byte boundary is split into two parts. Part 0 runs from the address to the end of its doubleword, and part 1 holds the remaining bytes from the start of the next doubleword. The parts may lie in different lines and pages, but you see one operation. A load writes back once with the value an aligned load of the same bytes would return, and a store writes back once and reaches the L1 once, in program order with the other stores. Every rule of this page for loads and stores applies to each part on its own bytes, including forwarding and waiting on older stores, the retire check and replays after an eviction.

A split load whose two parts lie in one page, hit in the L1, meet no older store with an unknown address and win their data banks writes back exactly five cycles after its operand-issue transfer. Part 1 follows part 0 through the same address slot one cycle later, so an operand issued in that slot in the next cycle does not get the four-cycle latency. The latency of an access that crosses a page is not specified. It needs one of the two page-crossing entries of its queue, and it waits while both are in use. The last free entry of the SQ goes only to the oldest unretired store, and the last free entry of the LQ only to the oldest unretired load, LR or AMO, so the oldest such operation always gets one.

When a part faults, the access writes back that fault. The VA of part 0 is the access address, and that of part 1 is the access address rounded down to a multiple of 8, plus 8. When both parts fault, which of the two faults is reported is not specified. A faulting access neither returns nor writes any bytes, even when its other part has already performed.

A split store that crosses a line is written into the L1 in two parts, first part first, so another core can see its first part before its second, as RISC-V allows for a misaligned store.

Retire and load retire status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_retire_valid_i[1:0]``
     - in
     - retire slot valid. Slot 0 is older.
   * - ``core_lsu_retire_i[1:0]``
     - in
     - ``retire_op_t``: ``lq_valid``, ``lq_index``, ``sq_valid``, ``sq_index``
   * - ``lsu_core_retire_status_o``
     - out
     - ``retire_status_t``: ``ready_index``, ``replay_valid``, ``replay_index``, ``replay_rob_tag``

Operations retire in program order, up to two per cycle, and a retire names the LQ entry, the SQ entry or both that the operation holds. The rules are:

* A load can be retired after its writeback, while its LQ pointer is older than ``ready_index``. Every load entry older than ``ready_index`` may retire without a further check.
* A store can be retired after its writeback, and only if its data was issued at least one cycle earlier. A retired store is committed. It reaches the L1 later, exactly once and in program order.
* An operation that wrote back an exception is never retired. You take the trap and flush it.

Stores are checked against the performed loads in program order, before and independently of their retire. A store is checked once it holds its translated address and its data, no earlier than the second cycle after its address writeback, and up to two stores are checked per cycle. An SC or AMO is checked when it performs at the head of the store buffer, with the bytes it writes (none for a failed SC), and younger stores wait for that check. An LR is passed without a check. A store that faulted stops the checks until you flush it.

A load's status is final once every older store has been checked against it, or as soon as it performs when every older store address was known by then (an ordered load). ``ready_index`` only passes a load that has performed (or faulted), whose status is final, and that needs no replay. The check of a store shows at this port no later than the second cycle after the check, so a load that is not ordered can retire no earlier than the fourth cycle after the address writeback of its youngest older store. A retired store is moved to the store buffer only after its check.

When ``replay_valid`` is high, the load at ``replay_index`` must not retire. You flush from that load, inclusive, and dispatch it and everything younger again. A load replays when an older store, at its check, writes a byte that differs from the byte the load read, or when its line was evicted after it performed and it was not the oldest unretired load at that time. An eviction that arrives after a load became ready withdraws its readiness within two cycles. In conservative mode a load never reads a wrong value, because it performs only when every older store address is known, but it can still replay after an eviction.

Atomics, fences and SFENCE.VMA
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LSU performs LR, SC, AMOs, FENCE and SFENCE.VMA only after you commit them by retiring them. You must retire nothing younger before the committed operation has written back, so at most one of them is committed and waiting at a time. You may commit such an operation when it is the oldest unretired operation, its LQ pointer is older than ``ready_index``, and (SC, AMO and SFENCE.VMA only) its data operand was issued at least one cycle earlier. It may retire in slot 1 beside an older operation in slot 0. ``ready_index`` passes an LR, SC or AMO once its address has been translated, and one that faulted only after its exception writeback. It passes a FENCE or SFENCE.VMA once its address operand (SFENCE.VMA only) has arrived. An operation that wrote back an exception is never committed. The retire of an LR, SC, AMO or SFENCE.VMA names both its LQ and its SQ entry, and that of a FENCE names its LQ entry.

Every committed operation writes back exactly once after its commit, and never before it unless it faults, with the outcome below. The ``aq`` and ``rl`` bits are accepted on every atomic and change no result.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Operation
     - Performed
     - ``data`` written back
   * - LR.W, LR.D
     - reads memory and sets the reservation
     - the loaded value, sign-extended from 32 bits for LR.W
   * - SC.W, SC.D
     - writes ``rs2`` when it holds the reservation, and clears the reservation
     - 0 on success, 1 on failure
   * - AMO*.W, AMO*.D
     - reads memory, writes the result of the operation on the old value and ``rs2``
     - the old memory value, sign-extended from 32 bits for .W
   * - FENCE, FENCE.TSO
     - orders as below
     - 0
   * - SFENCE.VMA
     - waits for older stores to reach the L1, then invalidates DTLB entries (see SFENCE.VMA below)
     - 0

An LR, SC or AMO that faults, including on a misaligned address, writes back its exception when its address is issued and is not performed. LR takes the load causes, and SC and AMOs the store causes. A .W operation reads and writes the four bytes at its address, and the operand is the low 32 bits of ``rs2``. AMOMIN and AMOMAX compare as signed numbers of the operation's width, AMOMINU and AMOMAXU as unsigned ones.

An atomic is performed after every older store has been written into the L1, with the line held in M, and no snoop can come between its read and its write. A load younger than an SC or AMO that overlaps the atomic's bytes never takes data from the atomic's operand. It waits until the atomic has written the L1 and then reads the new value. A load younger than an LR is not held.

Reservation
~~~~~~~~~~~

The reservation granule is the aligned 64-byte line. An LR sets the reservation to its line, replacing any earlier one. An SC succeeds only when a valid reservation covers its address, so an SC to another line fails. Every SC clears the reservation whether it succeeds or fails, and a failed SC writes nothing. Reset and the events under Invalidation marks and the reservation clear it too. A store of this core to the reserved line does not clear it, so LR, SW to the same line, SC succeeds. A miss to another line of the reserved line's set may evict the reserved line, and the victim way is not specified, so an SC after such a miss may fail.

FENCE
~~~~~

A FENCE with W in its predecessor set and R in its successor set writes back only after every store older than it has been written into the L1, and no load younger than it performs before that writeback. Every other FENCE, and FENCE.TSO, writes back without waiting for the store buffer. R-to-R, R-to-W and W-to-W order hold for every FENCE without action, because loads that performed out of order are caught by the invalidation marks and replayed, and stores leave the LSU only after they retire. FENCE.TSO does not order W before R, as RISC-V defines. The I and O bits are ignored, because this release has no I/O accesses.

Flush
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_flush_valid_i``
     - in
     - flush
   * - ``core_lsu_flush_i``
     - in
     - ``flush_t``: ``lq_index``, ``sq_index``

A flush names a point in program order by the first LQ entry and the first SQ entry at or after it, or by the tail when the queue holds no entry after that point, and discards every entry from those pointers to the tails. It must never discard a retired operation. Operations dispatched in the cycle of the flush are younger than it, are kept and take their entries from the flush pointers.

In the cycle after a flush, a writeback can still name a discarded operation, and ``ready_index`` can still show the state before the flush. You must ignore both. ``replay_valid`` is low in that cycle.

Translation context
~~~~~~~~~~~~~~~~~~~

``core_lsu_xlate_ctx_i`` (``xlate_ctx_t``) holds the effective privilege for data accesses (``priv``), the satp mode and ASID (``mode``, ``asid``), SUM and MXR. It may change only while no memory operation is in flight. An operation is in flight from its dispatch until it retires, and a committed operation until its writeback. Retired stores waiting in the store buffer are not. An access is translated when ``mode`` is ``SATP_SV39`` or ``SATP_SV48`` and ``priv`` is not ``PRIV_MACHINE``. Otherwise the physical address is VA[39:0], and an address with any of bits 63:40 set raises an access fault.

A translated address must be canonical (VA[63:38] all equal under Sv39, VA[63:47] under Sv48), or the access raises a page fault. The DTLB holds 32 leaf translations of 4 KB, 2 MB and 1 GB. Each entry is tagged with its VPN, the ASID of the context that caused the walk and the PTE's G bit, and a lookup hits an entry whose page contains the address and which is global or carries the context's ASID. A 512 GB Sv48 leaf is entered as the 1 GB page that contains the access, so every access to that 1 GB page gets PA = {PPN[43:27], VA[38:0]}. Entries do not record the satp mode, so you must execute SFENCE.VMA after changing the mode under one ASID.

A hit is checked against the leaf PTE as follows, where a load needs read permission and a store, SC or AMO (store-class) needs read and write permission. The first rule that applies decides.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Condition
     - Outcome
   * - the walk for the page ended in a page fault, or the leaf has A clear
     - page fault
   * - the walk for the page ended in an access fault
     - access fault
   * - ``priv`` is user and U is clear, or ``priv`` is supervisor, U is set and SUM is clear
     - page fault
   * - load, with R clear and not (MXR set and X set)
     - page fault
   * - store-class, with R or W clear, or with D clear
     - page fault
   * - the leaf PPN has a bit set at or above PA bit 40 (PTE bits 53:38)
     - access fault
   * - the PMP check below fails
     - access fault
   * - otherwise
     - the access proceeds with PA = {PPN above the page offset, VA page offset}

Hardware never updates A or D and never retries a walker fault. A fault is cached like a translation until SFENCE.VMA removes it, so you must execute SFENCE.VMA after making a PTE valid, setting its A or D bit, widening its permissions or changing PMP. Page faults carry cause 13 (load) or 15 (store-class) and access faults cause 5 or 7, with ``tval`` as given under Writeback.

A miss of a load or store sends one walk and parks the access until the walk returns, and the access then looks the DTLB up again. An access that was translated and then waits for another reason (a fill, a bank conflict, an older store or its data) keeps its physical address and is not looked up again. Any other access that misses while a walk is in flight waits for that walk and then looks up again, so it may send the next walk. The DTLB walks speculatively, for accesses that are later flushed as well.

Physical memory protection
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every access, translated or not, is checked against 16 PMP entries (``pmpcfg0``, ``pmpcfg2``, ``pmpaddr0`` to ``pmpaddr15``, see Registers) on each doubleword part of the access. The granule is 8 bytes, so a part lies in exactly one granule. The entry with the lowest number that matches the part decides, and no higher entry is consulted. It grants a load if its R is set and a store-class access if R and W are both set. In machine mode an unlocked matching entry (L clear) grants the access whatever its R and W, and a part that matches nothing is granted. In supervisor and user mode every matching entry applies, and a part that matches nothing fails. A failed check raises an access fault. An access that passed its check and then waits inside the LSU keeps that result, so a PMP write reaches only the accesses translated after it takes effect.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - A field
     - Region of entry i
   * - 0, OFF
     - none
   * - 1, TOR
     - ``pmpaddr(i-1)`` x 4 <= PA < ``pmpaddr(i)`` x 4, with ``pmpaddr(-1)`` = 0 and bit 0 of both addresses taken as 0
   * - 2, NA4
     - not selectable. A write of 2 is stored as 0 (OFF).
   * - 3, NAPOT
     - ``pmpaddr(i)`` with k trailing ones covers 2^(k+3) bytes aligned to its size

SFENCE.VMA
~~~~~~~~~~

After its commit an SFENCE.VMA waits until the store buffer has drained every older store. The DTLB then removes the entries that match the operands and discards any walk in flight, and the SFENCE.VMA writes back. No load or store younger than the SFENCE.VMA enters a pipe before that writeback, so each of them translates with the new page tables.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - ``rs1``
     - ``rs2``
     - Entries removed
   * - ``x0``
     - ``x0``
     - every entry
   * - ``x0``
     - given
     - every non-global entry whose ASID equals ``rs2`` bits 15:0
   * - given
     - ``x0``
     - every entry whose page contains the VA in ``rs1``, global or not
   * - given
     - given
     - every non-global entry whose page contains the VA in ``rs1`` and whose ASID equals ``rs2`` bits 15:0

The page of an entry is compared with VA bits 47:12 of ``rs1`` at the entry's page size. Cached faults are non-global 4 KB entries and are removed by the same rules. The response to a discarded walk is dropped, and an access that waited on it looks the DTLB up again.

CSR access
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_csr_valid_i``
     - in
     - access valid, one per cycle at most
   * - ``core_lsu_csr_i``
     - in
     - ``csr_req_t``: ``write``, ``addr``, ``wdata``
   * - ``lsu_core_csr_valid_o``
     - out
     - response valid, two cycles after the access
   * - ``lsu_core_csr_o``
     - out
     - ``csr_resp_t``: ``error``, ``rdata`` (the value before a write)

The registers are listed below under Registers.

Page-table walker
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``lsu_ptw_req_valid_o``
     - out
     - walk request valid
   * - ``lsu_ptw_req_o``
     - out
     - ``walk_req_t``: ``vpn`` (VA bits 47:12), ``is_store``
   * - ``ptw_lsu_req_ready_i``
     - in
     - request taken
   * - ``ptw_lsu_resp_valid_i``
     - in
     - walk response valid, one cycle per walk
   * - ``ptw_lsu_resp_i``
     - in
     - ``walk_resp_t``: ``pte``, ``level``, ``page_fault``, ``access_fault``

A request is held unchanged until ready is high. The LSU has at most one walk outstanding and sends no request from the cycle a request is taken until the cycle after its response. You must answer each taken request with exactly one response, at least one cycle later, and never send a response without a request. Ready may be low for any number of cycles.

The walker walks the page table of the satp in force when it takes the request, for the address whose VA bits 47:12 are ``vpn``. A walk can still be in flight when the translation context changes, because it may belong to a flushed access. The LSU drops a response that arrives after the context's ``mode`` or ``asid`` has changed since the request. Under Sv39 only ``vpn`` bits 26:0 are used. ``is_store`` is set when the access that missed was store-class. It is only a hint and must not change the response, because the answer serves every later access to the page.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Response
     - Meaning
   * - ``page_fault``
     - the walk found an invalid PTE (V clear, or W set with R clear), a reserved bit set (bits 63:54), a pointer at level 0, or a misaligned superpage leaf
   * - ``access_fault``
     - a PTE read failed its physical address check, or its PMP check as a supervisor-mode load, whatever the privilege of the access that missed
   * - neither
     - ``pte`` is the leaf PTE (V set, R or X set) and ``level`` is its level: 0 for 4 KB, 1 for 2 MB, 2 for 1 GB, 3 for 512 GB (Sv48 only)

At most one of ``page_fault`` and ``access_fault`` is set. The walker checks nothing of the leaf beyond the table above. The LSU checks A, D, U, R, W, X and the PA width itself, and a leaf with A clear is valid to return. The walker sets no A or D bit.

Cluster ports
-------------

The cluster side has four channels with valid and ready, and a transfer takes place in a cycle in which both are high. A line travels as two beats of 256 bits, and beat 0 carries bytes 0 to 31 of the line.

The response ready output is high whenever the one-entry response port register is empty, so the LSU takes at most one response transfer every two cycles, and the two beats of a grant are at least two cycles apart.

.. list-table::
   :header-rows: 1
   :widths: 22 10 20 48

   * - Channel
     - Dir
     - Payload
     - Messages
   * - request
     - out
     - ``cluster_req_t``
     - ``REQ_GET_S``, ``REQ_GET_M``, ``REQ_PUT_M`` (two beats in consecutive transfers)
   * - response
     - in
     - ``cluster_resp_t``
     - ``RESP_GRANT_S``, ``RESP_GRANT_E``, ``RESP_GRANT_M`` (two beats each), ``RESP_GRANT_M_CLEAN`` and ``RESP_PUT_ACK`` (one transfer)
   * - snoop
     - in
     - ``cluster_snoop_t``
     - ``SNOOP_INV``, ``SNOOP_SHARED``
   * - snoop response
     - out
     - ``cluster_sresp_t``
     - ``SRESP_SNOOP_ACK``, ``SRESP_SNOOP_ACK_DATA`` (two beats), ``SRESP_GRANT_ACK``

``txn_id`` names the MSHR (0 to 7) for GetS, GetM, their grant and the GrantAck, and the victim entry (8 or 9) for PutM and its PutAck. ``REQ_GET_M`` with ``holds_shared`` set is an upgrade from S. The L2 may answer it with ``RESP_GRANT_M_CLEAN`` only when its directory still lists the requester as a sharer, and must send data otherwise. After writing a granted line into the cache, the LSU sends ``SRESP_GRANT_ACK`` with the same ``txn_id`` and the line address. The L2 must not snoop that line at anyone before the GrantAck has arrived. An MSHR can be given a new line, and send a new GetS or GetM with its ``txn_id``, while the GrantAck of its previous line still waits on the snoop response channel, so the L2 must match a GrantAck by its line address. The MSHR is freed when its GrantAck enters the snoop response register, not when the L2 takes it, so a new GetS or GetM for the same line (an upgrade of a line granted in S, for example) can leave before that GrantAck has been taken. The L2 must hold such a request until the line's GrantAck has arrived, as for any busy line. GrantAck and snoop responses leave the port in the order the LSU produced them, and the L2 may take them in that order only.

The LSU evicts S and E lines silently and M lines with PutM. It sends no GetS or GetM for a line whose PutM has not yet received its PutAck. The L2 must send a PutAck only after it has taken both beats of its PutM, because the LSU frees the victim entry on the PutAck. Responses are accepted in any order, and a grant never waits for a PutAck. No beat of another grant may come between the two beats of a grant, but a PutAck or ``RESP_GRANT_M_CLEAN`` may. The fill buffer holds one grant at a time, and beat 0 of another grant in between would stall the response channel for good.

Snoops
~~~~~~

The LSU answers every snoop with one response on the snoop response channel, in arrival order, carrying the snoop's line address and ``txn_id`` zero. ``SRESP_SNOOP_ACK`` is one transfer with ``beat`` zero and no data. ``SRESP_SNOOP_ACK_DATA`` is two transfers, beat 0 then beat 1, with no other message between them. The outcome depends on where the line is found:

.. list-table::
   :header-rows: 1
   :widths: 30 24 23 23

   * - Line found
     - Response
     - State after ``SNOOP_INV``
     - State after ``SNOOP_SHARED``
   * - cache, M
     - ``SRESP_SNOOP_ACK_DATA``
     - I
     - S
   * - cache, E or S
     - ``SRESP_SNOOP_ACK``
     - I
     - S
   * - victim entry (PutM queued or sent)
     - ``SRESP_SNOOP_ACK_DATA`` with the victim's data
     - absent
     - absent
   * - nowhere
     - ``SRESP_SNOOP_ACK``
     - absent
     - absent

A line that answered from a victim entry still leaves with its PutM, or has already left. The L2 must treat a PutM from a core that its directory no longer lists as the owner as stale, discard its data and send the PutAck as usual. A snoop that takes a dirty line out of the cache before its eviction has read it cancels that eviction, so no PutM is sent for it.

A snoop to a line with a GetS or GetM in flight is answered from the state the cache holds, because the L2 sends no snoop for a line before the GrantAck of its grant. When ``SNOOP_INV`` takes the S copy of a line whose upgrade is waiting, the GetM carries ``holds_shared`` clear if it was not yet offered on the request channel. A GetM that was already offered keeps ``holds_shared`` set and must be answered with data, by the rule above, because the directory no longer lists the core as a sharer. ``SNOOP_SHARED`` leaves the S copy, and the upgrade stands.

The snoop ready output is high whenever the snoop port buffer (two entries) has room. The L2 must take snoop responses without waiting for any request, response or PutAck of this core. A GetS or GetM for a line can be offered before the response to an earlier snoop of that line has been taken, so the L2 must hold the request until that response has arrived.

Snoop latency
~~~~~~~~~~~~~

A snoop transferred in cycle A has the first transfer of its response valid on the port in cycle A + 6 when it is not held, no earlier snoop is still waiting in the LSU, and no GrantAck is waiting in the snoop response register. Beat 1 of ``SRESP_SNOOP_ACK_DATA`` is valid in the cycle after you take beat 0. While you hold beat 0 of a line read from the cache, loads to banks 4 to 7 retry, so you should take snoop responses promptly. A fill, eviction or upgrade that already holds the cache line port can delay it by at most two cycles more. A store buffer drain of this core that has started, to any line, or the lookup of the store buffer head that leads to one, can delay it by at most eight cycles more.

A snoop is held, and its response delayed beyond that, only by the three cases below. A snoop that is not answered within 100 cycles of reaching the head of the snoop port buffer, with the snoop response channel always ready, is a fault.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Hold
     - Rule
   * - drain
     - A store buffer drain of this core is between its start and the write of its last doubleword, the store buffer head's own lookup has found its line in E or M and its drain has not yet started, or an atomic of this core is between its tag lookup and its write. The hold applies to a snoop to any line and lasts at most eight cycles. A snoop that has waited three cycles, not counting the cycles in which an earlier snoop is served, keeps further drains from starting until it is taken, except the drain that follows the head's own lookup.
   * - fill pin
     - A line written by a fill is pinned for 16 cycles from the cycle after its state write. A snoop to any line of a set that holds a pinned line waits while the pin lasts, for at most 16 cycles in all. The pinned way is never chosen as a victim.
   * - LR hold
     - After an LR performs, snoops to its line wait for 64 cycles, or until the reservation is cleared, whichever comes first. A snoop waits for LR holds for at most 64 cycles in all. 64 cycles cover a constrained LR/SC loop of 16 instructions.

Each snoop counts the cycles it waited for pins and for LR holds, so it is held at most once by each, and a later pin or a core spinning on LR cannot keep it waiting longer. A snoop that waited for a pin can still wait for an LR that the fill served, which gives that LR its SC. The two counts can run in the same cycles.

Invalidation marks and the reservation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``SNOOP_INV`` that finds the line in S, E or M marks every performed load to the line, and the loads to it in the TAG, DATA and WB stages of every pipe, as an eviction does. A marked load that was not the oldest unretired load when it performed replays at retire, and a mark withdraws readiness at the load retire status port within two cycles. ``SNOOP_SHARED`` marks no load, because the line keeps its value until a later ``SNOOP_INV`` takes it.

The reservation of LR is cleared by an SC of this core (whether it succeeds or not), by a ``SNOOP_INV`` to the reserved line and by an eviction of the line. ``SNOOP_SHARED`` and a flush leave it in place.

Oldest load behind a partly covering store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load that an older store covers only in part waits until that store's store buffer entry is written into the L1. Every older store reaches the L1 first, in program order, so the wait grows with the stores ahead and with the L2's grant times. It is bounded because each store buffer entry finishes once it is the head, by this design rule:

* A head whose line is held in E or M with a known way starts as soon as no snoop or line operation is being served, and its bank read waits at most 8 cycles before it reserves its banks ahead of the loads.
* A head with no known way gets a pipe slot for its lookup within 8 cycles. A lookup that finds its line in S or missing sends at most one GetM, or waits for the GetS or GetM already in flight for the line. After the grant the line is pinned until the head's next lookup has passed TAG, and from that lookup until the drain's last write every snoop waits, so the head never needs a second request for the same line.

To check the bound at the ports, start counting in the first cycle in which the load is the oldest unretired load-class operation, its operand has been issued and every older store has retired. Count a cycle only when no GetS, GetM or PutM of this core is offered on the request channel or waits for its grant or PutAck, and no snoop to this core is between its transfer and the last transfer of its response. The load writes back before the count exceeds 1,500 cycles, which covers 48 cycles for each of the 24 store queue entries and 4 store buffer entries, and the load's own replay. The LSU does not bound cycles spent waiting for the L2, so a four-core run with contended lines can show waits of several thousand cycles.

Registers
---------

The LSU owns the CSRs below, and an access to any other address answers with ``error`` set and changes nothing. The C header ``sw/include/rdl_csr.h`` gives the addresses and fields.

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 54

   * - Address
     - Name
     - Reset
     - Fields
   * - ``0x7C0``
     - ``rdl_mdpctl``
     - 0
     - bits 1:0 predictor mode (0 conservative, 1 basic, 2 aggressive), a write of 3 leaves the mode unchanged. Bit 8 clears the predictor table: a write of 1 starts a sweep and bit 8 reads 1 while it runs. Other bits read 0 and ignore writes
   * - ``0x7C1``
     - ``rdl_mdpmon``
     - ``0x0010_0040``
     - bits 15:0 port monitor window in cycles, bits 31:16 threshold in idle slots. Other bits read 0 and ignore writes
   * - ``0x7C2``
     - ``rdl_lsuctl``
     - 1
     - bit 0 load pipe enable. Bits 63:1 read 0 and ignore writes
   * - ``0x3A0``
     - ``pmpcfg0``
     - 0
     - configuration bytes of PMP entries 0 to 7, byte n for entry n
   * - ``0x3A2``
     - ``pmpcfg2``
     - 0
     - configuration bytes of PMP entries 8 to 15, byte n for entry 8+n
   * - ``0x3B0`` to ``0x3BF``
     - ``pmpaddr0`` to ``pmpaddr15``
     - 0
     - bits 37:0 PA bits 39:2 of the region, bits 63:38 read 0

Each PMP configuration byte holds R (bit 0), W (bit 1), X (bit 2), A (bits 4:3) and L (bit 7). Bits 6:5 read 0. A write of A = 2 (NA4) stores 0, and a write with W set and R clear stores W clear. X is stored and read back, but data accesses do not use it. While the entry's A field is OFF or TOR, bit 0 of its ``pmpaddr`` reads 0. The stored bit is kept, and is used again if the entry becomes NAPOT.

A set L bit locks its entry until reset. A write leaves a locked configuration byte unchanged while the other bytes of the register are written, and a write to a locked entry's ``pmpaddr`` is ignored. When entry i+1 is locked and its A field is TOR, a write to ``pmpaddr(i)`` is ignored as well. A write takes effect for accesses in DATA from the second cycle after the request cycle, so you must not change PMP while a memory operation is in flight (see Translation context).

The predictor sweep takes 64 cycles. It runs from the first cycle after reset, and from the third cycle after the request cycle of a write that sets bit 8 (a write during a sweep starts it again). A read reports the sweep state of the cycle after its request. Dispatch ready is low from the second cycle of the sweep to the cycle after its last, and the other ports keep working. Write ``0x103`` to clear the table without changing the mode. A mode write takes effect for loads entering the pipes from the second cycle after the request cycle.

While bit 0 of ``rdl_lsuctl`` is clear, no load enters pipe 2. Loads already in it finish, operands on slot 2 are kept in their entries, and the LQ issues every load into pipe 0 or 1. The bit takes effect for loads entering the pipes from the second cycle after the request cycle of the write, and you may change it at any time, with memory operations in flight.

The port monitor counts idle slots against two memory operations a cycle, whether the load pipe is on or off. In a cycle in which a load is held back by its color alone, it counts two less the number of operations that enter the pipes in that cycle, or none when two or more enter.

In basic and aggressive mode a load whose predicted color is no higher than the global color may perform before older store addresses are known. Its writeback can then carry a stale value, which a replay corrects before the load retires.

Meeting on one address or resource
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - load and older store to the same bytes
     - the load returns the store's bytes. It waits for the store's address, then for its data if the store covers the load, or until the store is written into the L1 if it covers the load only in part
   * - load and an older split store, on either of its doublewords
     - as for any older store. The load takes the bytes of the part that lies in its doubleword, or waits
   * - load and younger store to the same bytes
     - the load never sees the younger store
   * - two stores to the same bytes
     - they reach the L1 in program order, so the younger one's bytes remain
   * - two or three loads to one data bank in one cycle
     - the oldest load in program order (by LQ pointer) reads, whichever pipe it is in, and the younger ones retry in a later cycle. Every load returns correct data, and only latency differs.
   * - a snoop that hit an M line and a load to one data bank
     - the snoop reads beat 0 from banks 0 to 3 and, in the next cycle, beat 1 from banks 4 to 7, and keeps each group until its beat has entered the snoop response register, which for beat 1 is when you take beat 0. A load to such a bank retries, as after a bank conflict
   * - a fill and a load to one set
     - the fill takes every bank for one cycle and the load retries. A load that missed the line before the fill's tag write merges into the same MSHR and replays.
   * - a store buffer drain and a load to one line
     - the load takes the committed store's bytes from the store buffer until the cycle in which the last byte of the store buffer entry is written into the L1, and from the L1 after it. A load that the entry covers only in part waits until that cycle
   * - a store buffer drain and a load to the same data bank
     - the drain takes the bank only when no pipe reads it in that cycle, unless the drain reserves its banks (store buffer full, a fence or atomic waiting, a snoop or line operation waiting, or 8 cycles of waiting). A load that meets reserved banks retries, as after a bank conflict. The drain's write stage takes the banks of its partly written doublewords ahead of the pipes for one cycle
   * - a store buffer drain and a snoop, eviction or downgrade of its line
     - the drain writes only into a line that this core holds in E or M. A way that the store or the store buffer head recorded for the line is forgotten when the line is evicted, invalidated or downgraded, before any drain could use it, and the entry then looks the line up again and asks for ownership
   * - retire and flush in one cycle
     - the retire applies to the older operations and the flush to the younger ones
   * - two loads to the same address
     - they may perform in any order. Both return the same value when no store intervenes in program order.
   * - misses to the same line
     - they share one MSHR, so at most one request per line is outstanding, also when up to three pipes miss on the line in one cycle
   * - three misses to three new lines in one cycle
     - at most two MSHRs are allocated in a cycle. The miss to the third line retries in a later cycle, as does any miss that finds no free MSHR
   * - two or three accesses miss the DTLB in one cycle
     - the access in the lowest-numbered pipe sends the walk when no walk is in flight. The others wait for it and look up again.
   * - accesses miss the DTLB on one page
     - one walk is sent, and the others hit the new entry when they look up again
   * - a walk response and an SFENCE.VMA in one cycle
     - the response is dropped and the SFENCE.VMA completes
   * - a walk response and a lookup of its page in one cycle
     - the lookup misses and waits, and hits when it looks up again
   * - AMO or SC and a younger load to the same bytes
     - the load returns the value the atomic wrote (for a failed SC, the value before it)
   * - LR, a store of this core to the line, then SC
     - the SC succeeds when nothing else cleared the reservation
   * - SC to a line other than the reserved one
     - the SC fails, writes nothing and clears the reservation
   * - a snoop and an LR, SC or AMO to one line
     - the snoop is answered either before the atomic's read or after its write, never between them
   * - FENCE with W before and R after, an older store and a younger load to the same bytes
     - the load returns the store's value

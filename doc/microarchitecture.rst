Microarchitecture
=================

Ronda-LSU is built from eleven units around three pipes: two symmetric address pipes and a load pipe for plain loads. :doc:`interface` specifies the behaviour at the ports, and ``rdl_pkg`` holds the shared widths, structures and opcodes.

.. list-table::
   :header-rows: 1
   :widths: 14 28 58

   * - Unit
     - Holds
     - Job
   * - ``rdl_top``
     - port registers, CSRs
     - connects the units. ``rdl_top_core`` holds the core port registers and dispatch routing, ``rdl_top_retire`` the retire, color and commit fan-out and the load retire status register, ``rdl_top_cluster`` the walker and cluster port buffers with the request skid, ``rdl_top_csr`` the CSRs, and ``rdl_top_train`` builds the predictor updates.
   * - :doc:`units/rdl_agu`
     - three pipes (AG, TAG, DATA, WB)
     - slot arbitration, address add and checks, forwarding and cache decisions, results and writeback
   * - :doc:`units/rdl_lq`
     - 32 load entries
     - allocation, parking, eligibility, oldest-first select, waits, loaded bytes, ready index
   * - :doc:`units/rdl_sq`
     - 24 store entries
     - address and data capture, oldest unknown address, forwarding, store check staging, commit
   * - :doc:`units/rdl_sb`
     - 4 line entries, atomic slot
     - coalescing, in-order drain, forwarding of committed stores, atomics and fences
   * - :doc:`units/rdl_dc`
     - tags, MESI state, PLRU, data banks
     - tag lookup, bank arbitration, drain pipeline, fills, evictions, snoop reads
   * - :doc:`units/rdl_mshr`
     - 8 MSHRs, fill buffer, 2 victim entries
     - misses, ownership requests, fills, write-backs
   * - :doc:`units/rdl_coh`
     - snoop response register, reservation
     - cluster channels, snoops, LR reservation and holds
   * - :doc:`units/rdl_tlb`
     - DTLB, PMP check
     - translation and permission checks for every pipe, walks, SFENCE.VMA
   * - :doc:`units/rdl_mdp`
     - predictor tables, global color
     - color-set memory dependence prediction
   * - :doc:`units/rdl_rchk`
     - two staged stores
     - value-matched check of the stores ahead of retire, marks, replay decision

LQ and SQ entries are named by a pointer that holds the index and a wrap bit (``lq_ptr_t``, ``sq_ptr_t``). The wrap bit toggles each time a pointer passes the last entry, so two live pointers are ordered by ``lq_ptr_older`` and ``sq_ptr_older``. The SQ index runs from 0 to 23. Each LQ entry records ``sq_boundary``, the SQ tail when it was dispatched, so the stores older than a load are exactly those older than its boundary.

Pipes
-----

Each pipe carries one operation per stage, and a load hit writes back four cycles after its operand issue.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - AG
     - slot arbitration, fields of a fresh operand read from its queue, 64-bit add, range and doubleword checks, tag read and TLB lookup
   * - TAG
     - PA from the TLB, tag compare, bank request and grant, forwarding lookup to the SQ and the store buffer
   * - DATA
     - bank data, forwarding answers, outcome, alignment and extension, miss request
   * - WB
     - writeback port register, result to the LQ, the SQ or the store buffer, pipe drain and atomic writes

Each pipe takes, in order of priority, an urgent store buffer lookup, the second part of a split access, the SQ and LQ replay candidates, the fresh operand of its slot, and a pending lookup (see :doc:`units/rdl_agu`). Pipe 2 takes only plain loads (the second part of a split load, LQ candidates and the operand of slot 2), never a drain or a store, and while ``rdl_lsuctl`` turns it off a slot 2 operand is parked and replays through pipe 0 or 1. A fresh operand that is not eligible or loses its slot is parked in its entry and becomes a replay candidate. A replay starts from the VA in its entry, unless a ``translated`` bit says the entry already holds the PA of a translated, PMP-checked access that had to wait, which then skips the DTLB and PMP. A load or store that crosses an 8-byte boundary goes down one pipe as two parts in consecutive cycles, keeps one queue entry, and takes one of two page-crossing side table entries of its queue when it crosses a page. The last free side table entry goes only to the oldest unretired store of the SQ, or to the oldest load, LR or AMO of the LQ. A flush removes every operation in AG, TAG and DATA whose pointer is not older than the flush pointer of its queue, and never a drain.

A load that cannot complete in DATA waits in its entry on one of the events listed in :doc:`units/rdl_lq`, released by a level that the LQ evaluates every cycle, including the cycle in which the wait is written, so no wake-up is lost.

Stores and the store buffer
---------------------------

A store's address arrives through a pipe and its data on the store-data slot, in either order. The SQ reports its oldest entry with an unknown address, and a load in conservative mode is eligible when that entry is not older than its ``sq_boundary``. Forwarding takes a request in TAG and answers in DATA from the youngest older overlapping store: a hit when it covers the load and has data, otherwise a wait for the data, for the store to leave the SQ, or for a store buffer entry to drain. A store is visible to forwarding from the cycle after its address is written until its bytes are written into the banks.

The committed head moves to the store buffer once it has data and has been checked, a split store in two transfers. The store buffer coalesces a store into its youngest entry while that entry has not started to drain. A store that found its line in E or M records the way, which travels with it into the store buffer. ``rdl_dc`` reports every line that leaves its way or loses E or M on ``dc_way_drop_t``, and every holder of a way drops a match in that cycle, so a held way always names a line in E or M. Entries with a known way drain in order through a pipeline in ``rdl_dc`` beside the pipes (start, bank read, bank write), one new entry per cycle, taking banks that no pipe may request unless they reserve them. A head with no known way, and every atomic, takes a pipe slot for its lookup, and a lookup that finds S or a miss requests ownership.

Cache, misses and fills
-----------------------

Tags are kept in three copies, one per pipe, read in AG with VA[11:6]. Snoops and evictions read the copy of pipe 2, or of pipe 0 while the load pipe is off. MESI state and PLRU are flip-flops, and PLRU touches are applied in DATA. Data sits in eight banks selected by PA[5:3], each of two 256 x 64 macros. Bank arbitration is decided in TAG for the DATA cycle from registered hints and age bits that the AGU computes in AG, so the oldest load wins a contested bank in any pipe and no grant waits for a hit. A miss allocates an MSHR, or merges into the MSHR that holds its line, in DATA, and at most two MSHRs are allocated in a cycle. The MSHR picks and evicts its victim way when it sends the request and reserves the way for the fill, and a dirty victim leaves through a victim entry with PutM. The fill buffer writes its data into the banks in one cycle and the tag and state in the next, and the MSHR keeps accepting merges until the second cycle after that tag write, because a load that read the old tags may still be between TAG and DATA.

Speculative loads and the retire check
--------------------------------------

In basic and aggressive mode a load may issue while older store addresses are unknown, if its color has arrived and is no higher than the global color of ``rdl_mdp``. Colors are read at dispatch and written into the queue entries one or two cycles later. A load is ordered when no store older than its boundary had an unknown address in its AG cycle, and an ordered load needs no retire check.

Every store is compared by ``rdl_rchk`` with the performed younger loads once it holds its address and data, in program order and ahead of its retire, and only checked stores leave for the store buffer. A differing byte sets the load's exception bit and an equal byte clears it. Evictions and invalidations mark the performed loads with a part in the line and the loads in TAG, DATA and WB. Each part of a split load counts as performed once its bytes are read, so the check and the marks apply to a performed part while the other waits. A load is final once the SQ check pointer has passed its boundary, and replays when it is final with an exception bit set, or when it is marked and was not the oldest unretired load when it performed. At retire ``rdl_top_train`` sends success updates (a retiring plain load that is not ordered with its issue color, a leaving store that set no bit with the global color) and a collision update for each replay that exception bits caused. LR, SC, AMO, FENCE and SFENCE.VMA send no success update.

Atomics, fences and SFENCE.VMA
------------------------------

LR, SC, AMOs, FENCE and SFENCE.VMA hold an LQ entry, and all but FENCE also an SQ entry. An LR, SC or AMO address goes through a pipe for translation and its checks only and writes back only a fault, after which its entry waits in ``LQ_COMMIT_WAIT``, which the ready index passes. A FENCE waits there from allocation, and an SFENCE.VMA once its address is parked. At the commit ``rdl_top`` reads the LQ entry's opcode and address and the SQ entry's data and hands them to the store buffer, which performs the operation after every older store and writes it back through a free writeback slot of a pipe. The LQ and SQ entries are freed at the commit, and the SQ entry of an LR or SFENCE.VMA leaves when the store buffer takes the operation. Dispatch ready still counts one entry of each queue the operation held until the cycle after its writeback, because the core counts the operation in flight until then.

A load younger than a FENCE with W before and R after, or younger than an SFENCE.VMA, does not enter a pipe until that barrier has written back, and neither does an atomic or a store address younger than an SFENCE.VMA. Before the commit the LQ holds registered pointers to the oldest barrier of each kind, and from the commit until the writeback the store buffer's ``sb_lq_fence_active`` holds every operation. A load gets the oldest-at-perform bit only at the LQ head while no committed LR, SC or AMO waits for its writeback, so a load after an SC.aqrl or an AMO.aq is never exempt from a mark.

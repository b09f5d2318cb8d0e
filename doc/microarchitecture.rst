Microarchitecture
=================

Ronda-LSU is built from eleven units around two symmetric address pipes. The port-level behaviour seen by the core and the cluster is specified in :doc:`interface`. Shared widths, structures and opcodes are in ``rdl_pkg``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Unit
     - Holds
     - Job
   * - ``rdl_top``
     - port registers, CSRs
     - core, walker and cluster ports, dispatch routing, retire and flush fan-out, load retire status register. The core port registers and dispatch routing are in ``rdl_top_core``, the retire, color and commit fan-out with the status register in ``rdl_top_retire``, and the walker and cluster port buffers with the request skid in ``rdl_top_cluster``. ``rdl_top`` itself only connects the units.
   * - ``rdl_agu``
     - both pipes (AG, TAG, DATA, WB)
     - pipe slot arbitration, 64-bit address add, canonical check, forwarding and cache decisions, results and writeback
   * - ``rdl_lq``
     - 32 load entries
     - allocation, operand parking, eligibility, oldest-first select, wait events, loaded bytes, ready index
   * - ``rdl_sq``
     - 24 store entries
     - address and data capture, oldest unknown address, forwarding, commit to the store buffer
   * - ``rdl_sb``
     - 4 line entries
     - coalescing, in-order drain, forwarding of committed stores
   * - ``rdl_dc``
     - tags, MESI state, PLRU, data banks
     - tag lookup for two pipes, bank arbitration, fills, evictions, drain writes
   * - ``rdl_mshr``
     - 8 MSHRs, fill buffer, 2 victim entries
     - misses, ownership requests, fills, write-backs
   * - ``rdl_coh``
     - cluster channel logic
     - request, response, snoop and snoop response channels
   * - ``rdl_tlb``
     - DTLB and PMP
     - translation and permission checks for both pipes
   * - ``rdl_mdp``
     - predictor tables, global color
     - color-set memory dependence prediction
   * - ``rdl_rchk``
     - compare logic
     - value-matched violation check of the stores ahead of retire

Queue pointers
--------------

LQ and SQ entries are named by a pointer that holds the entry index and a wrap bit (``lq_ptr_t``, ``sq_ptr_t``). The wrap bit toggles each time a pointer passes the last entry, so two live pointers are ordered by ``lq_ptr_older`` and ``sq_ptr_older``. The SQ has 24 entries, so its index runs from 0 to 23 before it wraps. Each LQ entry records ``sq_boundary``, the SQ tail at the moment it was dispatched, so the stores older than a load are exactly those older than its boundary.

Pipes
-----

Each pipe carries one operation per stage. A load hit writes back four cycles after its operand issue.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - AG
     - slot arbitration, entry fields of a fresh operand read from its queue, 64-bit add, canonical and physical-width check, 8-byte boundary check, tag read and TLB lookup started
   * - TAG
     - physical address from the TLB, tag compare, bank request and grant, forwarding lookup sent to the SQ and the store buffer
   * - DATA
     - bank read data, forwarding answers, alignment and sign extension, miss request to the MSHRs
   * - WB
     - writeback port register, result written to the LQ, the SQ or the store buffer, atomic write into the banks

Slot arbitration in AG gives each pipe one of the following, in priority order:

#. nothing that needs the tag port while ``rdl_dc`` blocks that pipe's tag port,
#. a store buffer head lookup (its way is unknown, or it is an atomic) when the buffer marks it urgent,
#. the SQ replay candidate, then the LQ replay candidates, oldest first,
#. the fresh operand of the same slot,
#. a pending non-urgent head lookup, which is given a slot at least once every 8 cycles.

A store buffer entry whose way is known takes no slot. It drains through the bank arbiter of ``rdl_dc`` beside the pipes.

A fresh operand that fails an address check then takes its own pipe from whatever this order placed there, which tries again later (see :doc:`units/rdl_agu`). A fresh operand that loses its slot, or a load that is not eligible, is parked. Its VA and address fault flag are written into its entry in AG, and the entry becomes a replay candidate once it is eligible.

A replay normally starts from the VA in its entry and is translated again. Each LQ and SQ entry also keeps a ``translated`` bit, cleared at allocation and at a park. It is set by a pipe result that writes the PA into the entry, which is the result of an access that was translated, passed PMP and then has to wait for a fill, a bank, an older store or store data. A replay with the bit set skips the DTLB and the PMP check and uses the PA as it is. A result that waits on a walk, a split access that did not complete and the operand of SFENCE.VMA write the VA and clear the bit. SC and AMO are looked up as stores (W and D permission, store-class causes), LR as a load, and the ``rs1`` operand of SFENCE.VMA is not looked up at all. A load or store that crosses an 8-byte boundary is split into two parts, which go down one pipe in consecutive cycles and are reported together by the second part (see :doc:`units/rdl_agu`). A split store keeps one SQ entry and a split load one LQ entry. The second doubleword is the next one, or, across a page, the first doubleword of the page whose number the queue keeps in one of its two side table entries (see :doc:`units/rdl_sq` and :doc:`units/rdl_lq`). The last free side table entry goes only to the oldest unretired store of the SQ, or to the oldest load, LR or AMO of the LQ.

A flush removes every operation in AG, TAG and DATA whose queue pointer is not older than the flush pointer of its queue. Drains are never flushed.

Outcome of a load
-----------------

In DATA the pipe decides one outcome for each load, in this order:

#. an address fault, a translation fault or a PMP fault is written back as an exception,
#. if the SQ reports an overlapping older store, its answer is used, otherwise the store buffer's answer is used: a full cover with data present forwards the store bytes, anything else waits on the event named in the answer,
#. a tag hit whose bank request was granted reads the bank,
#. a tag hit whose bank request lost waits on ``WAIT_RETRY``,
#. a miss requests an MSHR and waits on ``WAIT_FILL`` with the MSHR id, or on ``WAIT_MSHR_FREE`` when the request was refused.

A load that waits stays in its entry. Every wait is released by a level condition that the LQ evaluates each cycle, including the cycle in which the wait is written, so a wake-up cannot be lost.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Wait
     - Id
     - Released when
   * - ``WAIT_RETRY``
     - none
     - at once
   * - ``WAIT_FILL``
     - MSHR id
     - ``mshr_busy[id]`` is low
   * - ``WAIT_MSHR_FREE``
     - none
     - any ``mshr_busy`` bit is low
   * - ``WAIT_STORE_DATA``
     - SQ pointer
     - the store's data is present, or the SQ head has passed it
   * - ``WAIT_SQ_LEAVE``
     - SQ pointer
     - the SQ head has passed the store
   * - ``WAIT_SB_DRAIN``
     - store buffer index
     - that store buffer entry is not valid
   * - ``WAIT_WALK``
     - none
     - the DTLB has no walk in flight (``tlb_lq_walk_busy``), for loads in the LQ and stores in the SQ

Store queue and store buffer
----------------------------

A store's address arrives through a pipe and is written at WB. Its data arrives on the store-data slot, before or after the address. The SQ reports its oldest entry with an unknown address, so a load in conservative mode is eligible when that entry is not older than the load's ``sq_boundary``.

Forwarding takes a request in TAG (``fwd_req_t``) and answers in DATA (``fwd_resp_t``). Among the stores older than the boundary that have a part in the load's doubleword whose bytes overlap the load, the youngest is chosen. The answer is a hit when it covers every load byte and its data is present, ``WAIT_STORE_DATA`` when it covers them without data, and ``WAIT_SQ_LEAVE`` when it covers them only in part. The store buffer answers the same way with ``WAIT_SB_DRAIN``. A store is visible to forwarding from the cycle after its address is written until the cycle its bytes are written into the data banks.

Retired stores are marked committed. The head entry moves to the store buffer when it is committed and its data is present, a split store in two transfers, one for each doubleword. The store buffer coalesces a store into its youngest entry when both name the same line and that entry has not started to drain.

A store that finds its line in E or M in TAG records the way in its SQ entry, unless its two parts lie in different lines. The way travels with the store to the store buffer, and a buffer entry takes the way of the store that opened it, or of a later coalescing store when it has none. ``rdl_dc`` reports every line that leaves its way or loses E or M (fill, SnpInv and SnpShared in the cycle of the state write, an eviction in the cycle after it) by set and way on ``dc_way_drop_t``. Every holder of a way drops a match in that cycle: SQ entries, store buffer entries, stores in DATA and WB, the commit transfer to the store buffer, a coalescing store and the head's lookup in the pipe. A held way therefore always names a line in E or M.

Entries drain in order through a pipeline beside the pipes, with a start, a bank read and a bank write stage, and a new entry can start every cycle. The start closes the entry to coalescing and writes its line to M. In the read stage the entry writes its fully written doublewords and reads its partly written ones, and in the write stage it writes those merged with its bytes, after which it is freed. The read stage takes only banks that the entry ahead does not write and that neither pipe may request in that cycle, which each pipe names from its TAG registers. It takes them ahead of the pipes when it reserves them: while the buffer is full, a fence or atomic waits, a snoop or line operation waits, or it has waited 8 cycles. A head with no known way, and every atomic, takes a pipe slot. A lookup that finds the line in E or M gives the head its way, and the head starts in the next cycle that allows it. A lookup that finds S or a miss requests ownership from the MSHRs, and the head waits on the MSHR and looks up again.

Cache, misses and fills
-----------------------

Tags are kept in two copies, one per pipe, read in AG with VA[11:6]. MESI state and PLRU are flip-flops. Data sits in eight banks selected by PA[5:3], each of two 256 x 64 macros. Bank arbitration is decided in TAG for the DATA cycle. Fills and victim reads take all eight banks and win. When both pipes want one bank, pipe 0 wins and pipe 1 retries.

A miss allocates an MSHR, or merges into the MSHR that already holds its line, in DATA. The MSHR picks its victim way when it sends the request, evicts it at once and reserves the way for its fill. A way with an upgrade in flight, a way reserved for another fill, the known way of the store buffer head, and the way of a drain between its start or lookup and its last write are never chosen. A dirty victim is read into one of two victim entries and leaves with PutM. A request whose victim is dirty waits for a free victim entry, and a request for a line that is still in a victim entry waits for that line's PutAck. The fill buffer holds one line. Its data is written into the banks in one cycle and its tag and state in the next. The MSHR stays busy, and keeps accepting merges for its line, until the second cycle after that tag write, because a load that read the old tags may still be between TAG and DATA.

Speculative loads and the retire check
--------------------------------------

In basic and aggressive mode a load may also issue when older store addresses are unknown, if its predictor color has arrived and is no higher than the global color in ``rdl_mdp``. Colors are read at dispatch and written into the LQ and SQ entries one or two cycles later. The AGU counts the pipe slots left idle while a load is held back by its color alone and sends the count to the predictor's port monitor.

Every store is compared by ``rdl_rchk`` with the performed younger loads in the LQ once it holds its address and data, in program order and ahead of its retire, using the two oldest unchecked SQ entries staged in registers. A split store fills both staged registers, one for each doubleword, and a split load is compared on both of its doublewords, each with its own lanes. A differing byte sets the load's exception bit and an equal byte clears it. Retire moves only checked stores to the store buffer. MSHR evictions mark performed loads with a part in the victim line and the loads in TAG, DATA and WB, where the merged result of a split load offers the line of each part. A load split across an 8-byte boundary counts as performed for each part once that part's bytes are read. Each part forwards, waits and performs on its own lanes, and the retire check and the invalidation marks apply to the lanes of a performed part while the other part still waits. The LQ keeps the performed part's lanes and page number, and the other part replays alone. The oldest-at-perform bit is set only if it held when the first part was read. If either part faults, the load writes back that fault with ``tval`` set to the VA of the faulting part, and the results of the other part are discarded. A split load whose two parts hit writes back five cycles after issue (measured by ``top.split_hit_latency`` in ``make test``). A load's status is final once the SQ check pointer has passed its boundary. A load replays when it is final and has an exception bit set, or when it is final, marked and was not the LQ head when it performed. Otherwise it may retire once it is complete and final.

A load is ordered when no store older than its boundary had an unknown address in its AG cycle. The AGU computes this for every pass through AG, and the LQ keeps it with the performed result. An ordered load read the youngest older overlapping store or the cache, so its value is right with respect to every older store. It may retire as soon as it has performed, without waiting to be final, and its exception bits never replay it, because an older store that a younger older store overwrites can set a bit that is cleared only later. Marks apply to an ordered load as to any other load. A mark on an ordered load that was not the head when it performed withdraws its readiness within two cycles and replays it once it is final. No load is named for replay in the cycle after it could retire, because the core may already be retiring it on the registered status.

A load in TAG in the cycle in which an older store to the same bytes writes back its address does not see that store and retries, because the store can retire before the load performs. At retire, ``rdl_top_train`` sends success updates (a retiring load with its issue color, a retiring store that set no bit with the global color) and one collision update for each replay caused by exception bits. An ordered load is never replayed by its exception bits, so it gives no collision update. It gives no success update either, because it never tested its color.

Atomics, fences and SFENCE.VMA
------------------------------

LR, SC, AMOs, FENCE and SFENCE.VMA hold an LQ entry, and all but FENCE also hold an SQ entry. The address of an LR, SC or AMO goes through a pipe for translation and its checks only. It reads no bank, sends no forwarding lookup and requests no MSHR, and it writes back only a fault. Its LQ entry then waits in ``LQ_COMMIT_WAIT``, which the ready index passes. A FENCE waits there from its allocation, and an SFENCE.VMA once its address is parked. The retire of such an operation is its commit. ``rdl_top`` reads the entry's opcode and address and the SQ entry's operand and hands them to the store buffer, which performs the operation after every older store and writes it back through a free writeback slot of a pipe. The LQ and SQ entries are freed at the commit, and an LR or SFENCE.VMA SQ entry, which writes nothing, leaves the SQ when the store buffer takes the operation. Dispatch ready still counts one entry of each queue the operation held until the cycle after its writeback, because the core counts the operation in flight until it sees that writeback.

A load younger than a FENCE with W before and R after, or younger than an SFENCE.VMA, does not enter a pipe until that barrier has written back, and neither does an atomic or a store address younger than an SFENCE.VMA. Before the commit the LQ holds registered pointers to the oldest barrier of each kind, and every fresh operand, LQ replay and SQ replay compares its pointer with them once. From the commit until the writeback, the store buffer's ``sb_lq_fence_active`` holds every such operation, because all of them are younger. A fresh operand that fails its address checks while a barrier holds it is parked with its fault flag and raises the fault on its replay, so it does not write back before the barrier either. The parked address keeps VA bits 47:0 only, so the ``tval`` of such a fault is exact only for a VA below 2\ :sup:`47`. A load gets the oldest-at-perform bit only at the LQ head and while no committed LR, SC or AMO waits for its writeback, so a load after an SC.aqrl or an AMO.aq is never exempt from a mark.

Rules from the plan reviews
---------------------------

The following rule comes from a review of the plan. Row 16 of :doc:`design_review` names the tests that check it.

* An LR never extends the hold of a snoop that is already waiting for its line. When the hold ends, the snoop is answered before another LR to the line performs.

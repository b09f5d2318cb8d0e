rdl_agu
=======

``rdl_agu`` holds the two address pipes of Ronda-LSU. Each pipe carries one operation per stage through AG, TAG, DATA and WB, and the WB register of each pipe is the writeback port register seen by the core. An operation is a load, a store address or a store buffer drain. Drains run on pipe 0 only, and up to three of them can follow one another through TAG, DATA and WB.

The unit is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``rdl_agu``
     - the ports, the links between the stages and the line marks
   * - ``rdl_agu_slot``
     - AG: fresh operands, replay candidates, slot arbitration, parking, grants, tag reads and TLB lookups
   * - ``rdl_agu_tag``
     - the TAG register of both pipes, bank and forwarding requests, the store race check
   * - ``rdl_agu_data``
     - the DATA register of both pipes, outcomes and miss requests
   * - ``rdl_agu_wb``
     - the WB register of both pipes, results, the drain write and the writeback port
   * - ``rdl_agu_addr``
     - 64-bit address add, range and doubleword checks for one fresh operand (two instances)
   * - ``rdl_agu_outcome``
     - DATA stage decision, alignment and extension for one pipe (two instances)

The stage payload structures and the pointer helpers are in the package ``rdl_agu_pkg``.

The file list is ``rtl/agu/rdl_agu.f``. Assertions are in ``rtl/assert/rdl_agu_checker.sv``, which binds itself to every ``rdl_agu`` instance.

Timing
------

An operand that the core issues in cycle t is in the top's input register in cycle t+1, which is AG. The operation is in TAG in t+2 and in DATA in t+3, and its result is in the WB register in t+4. A load that hits therefore writes back four cycles after its issue.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - AG
     - entry fields of the fresh operand, VA = base + sign-extended offset, checks, slot arbitration, parking, grants, tag read (set = VA[11:6]) and TLB lookup (VA[47:0])
   * - TAG
     - physical address from the TLB, lookup tag PA[39:12], bank request, forwarding request to the SQ and the store buffer
   * - DATA
     - bank data and forwarding answers, outcome, miss request to the MSHRs, alignment and extension
   * - WB
     - LQ, SQ or store buffer result, drain write, writeback port

Address checks
--------------

Each fresh operand is checked in AG. A fresh operation that fails a check takes its own pipe ahead of everything else and travels down the pipe as an exception, because a parked entry keeps only 48 VA bits and the exception value (tval) is the full 64-bit VA. SC and AMO take the store column of the table below and LR the load column. The ``rs1`` operand of SFENCE.VMA is not an access, so it gets no check, no TLB lookup and no tag read (see Translated replays and SFENCE.VMA).

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Check
     - Fails when
     - Load cause
     - Store cause
   * - doubleword boundary
     - a store crosses an 8-byte boundary
     - 4
     - 6
   * - atomic alignment
     - an LR, SC or AMO address is not a multiple of its size
     - 4 (LR)
     - 6 (SC, AMO)
   * - range, no translation
     - VA[63:40] is not zero
     - 5
     - 7
   * - range, Sv39
     - VA[63:38] are not all equal
     - 13
     - 15
   * - range, Sv48
     - VA[63:47] are not all equal
     - 13
     - 15

The boundary and alignment checks rank first. A load that crosses an 8-byte boundary passes the check and is split (see below). The pipe translates when satp selects Sv39 or Sv48 and the privilege is not machine mode.

The checks decide the last gates of slot arbitration, so none of them waits for the 64-bit sum. The address is built in two parts:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Source
   * - VA[11:0] and the low carry
     - a 12-bit add of base[11:0] and the offset, on a prefix carry tree
   * - VA[63:12]
     - base[63:12], base[63:12] + 1 or base[63:12] - 1, picked by the offset sign and the low carry
   * - doubleword boundary
     - a 3-bit add of base[2:0] and offset[2:0]
   * - range checks
     - the low carry, the offset sign and AND and OR reductions of the base above bit 11

The tag RAM set index (VA[11:6]) therefore comes from the 12-bit add alone. The increment and decrement of the upper part are written as prefix terms, because synthesis shares a ``+`` and a ``-`` under one select and that would put the low carry in front of a 52-bit add.

Slot arbitration
----------------

In AG each pipe is given at most one operation, in this order:

#. a store buffer drain on pipe 0, when the buffer marks it urgent or it is overdue,
#. the second part of a split access whose first part took this pipe in the previous cycle,
#. the SQ replay candidate, then the LQ replay candidates, oldest first,
#. the fresh operand of the same slot,
#. a pending drain on pipe 0.

A load or a drain never starts on a pipe whose tag port is blocked (``dc_agu_tag_block_ag_i``), except a fresh load that failed a check, which reads no tags. A store address reads the tags only when its port is free, and it is never held back for them, so the SQ candidate is placed on a blocked free pipe when there is one, which leaves the other pipe to a load. ``agu_dc_bank_hint_tag_o[p]`` names, from the TAG stage registers, the bank a load in TAG may read or the banks of a drain, so the cache can give the drain pipeline banks without waiting for the tag compare. The way a store finds in E or M is carried through DATA and WB beside the stage registers and given to the SQ on ``agu_sq_way_wb_o`` with the result, and the way a store buffer head's lookup finds goes to the store buffer on ``agu_sb_drain_way_wb_o``. The way is written as unknown when ``dc_way_drop_i`` names its set and way in TAG, DATA or WB, when the store read no tags, and when the parts of a split store lie in two lines. Otherwise each replay candidate takes the lowest free pipe it may use. A drain is offered only when its banks are disjoint from those of a drain in TAG or DATA, because the cache keeps a drain's banks reserved in DATA and WB and would refuse it. At WB a drain is written only when its entry is the store buffer head (``sb_agu_drain_head_i``). A drain that was granted behind one that failed therefore ends as ``WAIT_RETRY`` without writing, and the store buffer offers it again in order.

A fresh operand that failed a check then takes its own pipe, whatever the order above gave it. What the order placed on that pipe is not granted. A replay candidate or a drain tries again in a later cycle, and a second part is dropped as described under Split accesses. The faults are applied after the arbitration because the range checks settle late in AG, so the add and the checks meet the arbitration only in the grants and in the last mux of the TAG payload.

A drain that is offered but loses pipe 0 is counted. After seven lost cycles it is overdue and ranks as an urgent drain, so a pending drain wins pipe 0 within 8 cycles unless the tag port of pipe 0 is blocked or a faulting fresh operand holds pipe 0.

A fresh load is eligible when ``!sq_agu_oldest_unknown_valid_i || !sq_ptr_older(sq_agu_oldest_unknown_i, sq_boundary)``. A fresh operand that is not eligible, or that does not get its pipe, is parked with its VA (``park_t`` with ``addr = VA[47:0]`` and ``addr_fault = 0``). Parking happens in the same cycle, on the LQ or the SQ port of that slot. A fresh LR, SC or AMO is eligible whatever the older store addresses, because it only translates. A fresh operand is not eligible while ``sb_agu_fence_active_i`` is high, or when it is younger than the barrier of its kind from the LQ: a load than ``lq_agu_load_barrier_i``, an atomic than ``lq_agu_sfence_lq_i`` and a store address than ``lq_agu_sfence_sq_i``. The SQ replay candidate is held by the same SFENCE.VMA rule.

An LR, SC or AMO from the LQ carries the ``atomic`` bit down the pipe beside ``store_class``. In TAG it sends no bank request, no forwarding lookup and no line to the marks. In DATA it completes like a store once translated and requests no MSHR. Its result reaches the LQ as performed, but it writes back only a fault, because its value comes from the store buffer after its commit.

The selects of one pipe are one-hot, so the TAG payload is an AND-OR of the candidates, and a pipe with no winner keeps the fresh operand as its payload. The tag read and TLB lookup valids are taken from the selects and the exception bits of the fresh operand and the second part, the only two that can carry one.

Split accesses
--------------

A load or store whose bytes cross an 8-byte boundary is split into two parts. Each part is an ordinary access to one doubleword with its own byte lanes and its own TLB lookup. A load part also reads its own tags and bank, sends its own forwarding lookup and meets the store race check on its own bytes.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Part
     - Address
     - Lanes
   * - first
     - the access address
     - from VA[2:0] to lane 7
   * - second
     - VA[63:3] + 1, with VA[2:0] = 0, which can lie in the next page
     - from lane 0 to the last byte of the access, wrapped around the doubleword

The first part takes a pipe by the usual rules, as a fresh operand or as an LQ or SQ replay. It is copied into a one-entry register of that pipe, and the second part is derived from the register and enters AG in the next cycle, ahead of everything except a faulting fresh operand and an urgent or overdue drain. The second part is translated by its own TLB lookup, and its VA gets the range check of the table above again, because it can cross into the next page or out of the range. A second part that fails the range check travels down the pipe as an exception. The pipe is reserved for it in that cycle even when it cannot start, so a fresh operand on the same slot is parked. A second part that loses its pipe to a faulting fresh operand or to such a drain, or (a load only) finds its tag port blocked, is dropped. Its first part then ends as ``WAIT_RETRY`` (or with its own wait or exception), and the whole access replays from its queue.

When the second part follows, the first part is held in the WB register (``hold``) and sends no result and no writeback. It gives the LQ its lanes and its address on the result port, flagged by ``agu_lq_held_valid_wb_o``, and a held first part that did not perform keeps its VA for that. The second part meets it there in its DATA cycle and reports for both:

#. an exception of the first part, with the first part's cause and tval,
#. an exception of the second part, with tval = VA of the second part,
#. for a load whose one part performed while the other did not, a part result when the LQ side table has room for the performed part's page number (see below),
#. the wait of the first part, when the first part did not perform, or ``WAIT_RETRY`` when the second part retries, so that the second part can perform alone at once,
#. the wait of the second part, when the second part did not perform,
#. for an access across a page, ``WAIT_SIDE_TABLE`` when the side table of its queue has no room for it (see below),
#. otherwise the load value, or the store's completion.

The value is built from the first part's lanes (rotated back out of the held value) and the second part's lanes, rotated right by 8 x VA[2:0] and extended by size. The DATA stage rotates for every load, because for an access inside one doubleword the rotation and the old shift give the same extended value. The LQ result of a split load carries the address of the first part, the byte mask of the first part (as the LQ derives it from size and address), the lanes of both parts and, in ``second_ppn``, the page number of the second part. Its ``ordered`` bit is set only when both parts were ordered.

Its ``marked`` bit collects the marks of both parts in every stage. Each part offers its own line in TAG and DATA, and the held first part offers its line in WB. The merged result in WB keeps the first part's PA, so WB offers the second part's line as a second line (``MARK_WB_SECOND``), rebuilt as ``{second_ppn, PA[11:6] + 1}`` when PA[5:3] is 7 and as ``{second_ppn, PA[11:6]}`` otherwise. The second line is offered for every load in WB whose mask has lanes below its offset.

The first part of a split load reaches the LQ one cycle later than a load that passes TAG in the same cycle, so the TAG race check alone does not cover it. A store written back in the cycle in which the first part is in DATA could be checked before the load is recorded, and the load would keep the old bytes. The first part of a split load that is not ordered therefore also retries (``WAIT_RETRY``) when a store in WB of either pipe writes one of its bytes, on either doubleword of a split store. DATA holds no SQ boundary, so the store's age is not compared, and a younger store costs a retry only.

The SQ result of a split store carries the PA of the first part, the lanes of both parts and, in ``second_ppn``, the page number of the second part. The WB register keeps ``second_ppn`` for every operation (28 bits per pipe), so that the store race check can compare the second doubleword of a split store in WB, ``{second_ppn, PA[11:3] + 1}``, with the lanes below the store's offset.

A split store across a page needs an entry of the SQ side table, which the SQ takes when the result arrives at WB. In DATA, the second part lets such a store finish only when ``sq_agu_cross_free_i`` (free entries after this cycle's WB takes) is at least 2, or is 1 and the store is at ``sq_agu_retire_ptr_i``, the oldest unretired store. Pipe 0 is served first, and pipe 1 sees the count less pipe 0's take. Otherwise the store ends as ``WAIT_SIDE_TABLE`` and is parked with the VA of its first part.

A split load across a page needs an entry of the LQ side table in the same way. The second part lets it perform only when ``lq_agu_cross_free_i`` is at least 2, or is 1 and the load is at ``lq_agu_oldest_load_i``, the oldest load, LR or AMO in the LQ. Both pipes share the count as for stores. Otherwise the load ends as ``WAIT_SIDE_TABLE`` with the VA of its first part.

A load part result (``part.valid`` in the LQ result, ``part.second`` when the second part performed) carries the wait of the other part and, in ``second_ppn``, the performed part's page number. After a performed first part its address is the VA of the second part with the access offset in bits 2:0, and after a performed second part its lanes are the second part's. It takes an LQ side table entry by the rule below. The LQ then replays the other part alone, as an access of that part's lanes: a first part is not split, and a second part keeps its split descriptor with the access offset. In DATA such a part reads the lanes of the performed part from its LQ entry (``lq_agu_part_lanes_data_i``, named by ``agu_lq_part_index_data_o``), so the value it writes back holds both parts. A fault of either part writes back that fault and discards the other part.

A split load that hits in both halves therefore writes back in t+5, and a split store in t+4. Both parts always go down one pipe one cycle apart, and the LQ sees one result, as for any other load. A part that misses still sends its MSHR request, so a load whose two halves miss brings in both lines, then waits on the first part's fill.

Split loads are eligible by color like any other load, in the AGU and in the LQ, because the retire check and the marks cover both of their doublewords. Stores have no eligibility rule, so a split store issues like any other store.

Outcomes
--------

The DATA stage decides one outcome per operation. For a load the order is:

#. exception: a check from AG, a TLB fault (page fault) or a PMP fault (access fault),
#. TLB miss: wait on ``WAIT_WALK``,
#. SQ answer with overlap: forward its lanes on a hit, otherwise wait on its ``wait_on``,
#. store buffer answer with overlap: the same,
#. tag hit with bank grant: bank data,
#. tag hit without grant: ``WAIT_RETRY``,
#. miss: MSHR request ``{line_addr = PA[39:6], want_m = 0}``, then ``WAIT_FILL`` with the MSHR id if it was accepted, or ``WAIT_MSHR_FREE``.

A load that forwards or waits on a store sends no MSHR request. The value is the doubleword shifted right by 8 x PA[2:0] and sign- or zero-extended to 64 bits by size.

A store address ends as an exception, as ``WAIT_WALK`` on a TLB miss, or as done with its physical address. The SQ keeps a store that waits on ``WAIT_WALK`` out of its replay pick while ``tlb_lq_walk_busy_o`` is high, as the LQ does for loads.

A drain whose line hits in E or M with a bank grant writes at WB. A drain that hits in E or M without a grant waits on ``WAIT_RETRY``. A drain that misses or finds S sends an MSHR request with ``want_m = 1``, ``holds_shared`` set for S and ``shared_way`` the way it hit, and waits on ``WAIT_FILL`` or ``WAIT_MSHR_FREE``.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Operation
     - Result port
     - Writeback port
   * - load, performed
     - ``performed``, PA, byte mask, lanes, ``ordered``
     - rob tag, aligned value
   * - load, exception
     - ``exception``
     - rob tag, cause, tval
   * - load, waits
     - ``wait_on``
     - none
   * - store, done
     - ``done``, PA, byte mask
     - rob tag, data 0
   * - store, exception
     - ``exception``
     - rob tag, cause, tval
   * - store, TLB miss
     - ``wait_on = WAIT_WALK``
     - none
   * - drain
     - ``done`` or ``wait_on``
     - none, and a drain write ``{set, way, banks}`` when done

A load that waits writes back when it completes on a later pass. The result address is the PA zero-extended to 48 bits, with ``translated`` set, except for the results listed under Translated replays and SFENCE.VMA. The lanes of a load result hold the loaded bytes in their doubleword lanes, with the bytes outside the load cleared.

Translated replays and SFENCE.VMA
----------------------------------

Each LQ and SQ entry keeps a ``translated`` bit beside its address. The queue clears it at allocation and when a fresh operand is parked, and loads it from the ``translated`` bit of every result. A result carries ``translated`` = 1 and the PA when the access was translated and passed its PMP check, so a load or store that then waits (for a fill, a bank, an older store or store data) keeps its PA. Its replay candidate carries the bit, and the pipe looks it up as physical: the DTLB returns the address unchanged, starts no walk, reports no fault and leaves out the PMP check. The PMP result is thus kept with the entry. A PMP write therefore reaches an access only on its next translation.

The following results carry the VA with ``translated`` = 0, so the replay is translated again:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Result
     - Address
   * - ``WAIT_WALK``
     - the VA of the access
   * - split access that did not complete
     - the VA of the first part, because the second part may lie in another page
   * - SFENCE.VMA
     - ``rs1`` bits 47:0

The VA travels in the value field of the DATA and WB registers, which a waiting load does not use, and the WB stage picks the PA or that field by the bit. For the second part of a split access the first part's VA is rebuilt from the second part's doubleword address minus one and the split offset. A replay that is physical is never a split access, so its second part needs no translation.

The address operand of SFENCE.VMA (an LQ entry with opcode ``MEM_SFENCE``) goes down its pipe with no check, no tag read and no TLB lookup, and is never split. In DATA it completes at once, and WB writes the LQ result (``performed`` with ``rs1`` as its address) but nothing to the writeback port, because SFENCE.VMA writes back after its commit. ``lq_top_commit_addr_o`` then hands ``rs1`` to the store buffer for the SFENCE.VMA request.

Flush
-----

``top_agu_flush_valid_i`` removes every load in AG, TAG and DATA whose LQ pointer is not older than ``flush.lq_index`` and every store address whose SQ pointer is not older than ``flush.sq_index``. This includes fresh operands and replay candidates in the flush cycle, which are neither parked nor granted, and a removed operation sends no request from its stage in that cycle. Drains are never removed. An operation that is already in the WB register in the flush cycle still appears on the result and writeback ports for that cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 42 10 48

   * - Port
     - Stage
     - Use
   * - ``top_agu_issue_valid_ag_i``, ``top_agu_issue_ag_i``
     - AG
     - fresh operand of each slot, from the top's input register
   * - ``top_agu_xlate_ctx_i``
     - AG
     - privilege and satp mode for the range check and for widening a parked VA
   * - ``top_agu_flush_valid_i``, ``top_agu_flush_i``
     - all
     - registered flush
   * - ``agu_lq_info_index_ag_o``, ``lq_agu_info_ag_i`` (and the SQ pair)
     - AG
     - entry fields of the fresh operand
   * - ``lq_agu_issue_*``, ``agu_lq_issue_grant_ag_o``
     - AG
     - LQ replay candidates, [0] the oldest
   * - ``sq_agu_issue_*``, ``agu_sq_issue_grant_ag_o``
     - AG
     - SQ replay candidate
   * - ``agu_lq_park_*``, ``agu_sq_park_*``
     - AG
     - parked fresh operands
   * - ``sq_agu_oldest_unknown_*``
     - AG
     - conservative eligibility
   * - ``sq_agu_cross_free_i``, ``sq_agu_retire_ptr_i``
     - DATA
     - SQ side table room and the oldest unretired store
   * - ``lq_agu_cross_free_i``, ``lq_agu_oldest_load_valid_i``, ``lq_agu_oldest_load_i``
     - DATA
     - LQ side table room and the oldest load, LR or AMO
   * - ``sb_agu_drain_*``, ``agu_sb_drain_grant_ag_o``
     - AG
     - drain request and grant, pipe 0
   * - ``dc_agu_tag_block_ag_i``, ``agu_dc_tag_read_*``
     - AG
     - tag port block and tag read
   * - ``agu_tlb_lookup_*``
     - AG
     - TLB lookup of loads and stores without an AG exception, SC and AMO as stores, a replay that holds its PA as physical, none for SFENCE.VMA
   * - ``tlb_agu_paddr_tag_i``, ``tlb_agu_fault_tag_i``, ``tlb_agu_miss_tag_i``
     - TAG
     - translation answer
   * - ``agu_dc_lookup_tag_tag_o``, ``dc_agu_lookup_tag_i``
     - TAG
     - tag compare
   * - ``agu_dc_bank_req_*``, ``dc_agu_bank_grant_tag_i``
     - TAG
     - bank request, one bank for a load, the drain's banks for a drain
   * - ``agu_fwd_*``
     - TAG
     - forwarding lookup to the SQ and the store buffer
   * - ``tlb_agu_pmp_fault_data_i``
     - DATA
     - PMP answer
   * - ``dc_agu_read_data_i``, ``sq_agu_fwd_data_i``, ``sb_agu_fwd_data_i``
     - DATA
     - bank data and forwarding answers
   * - ``agu_mshr_req_*``, ``mshr_agu_resp_data_i``
     - DATA
     - miss request and the same-cycle answer
   * - ``agu_lq_result_*``, ``agu_sq_result_*``, ``agu_sb_drain_result_*``
     - WB
     - results
   * - ``agu_dc_drain_write_*``
     - WB
     - drain write into the banks
   * - ``agu_top_wb_valid_o``, ``agu_top_wb_o``
     - WB
     - writeback port register

Registers
---------

Each pipe register holds a valid bit per operation kind (reset) and a payload that loads only when the stage below it holds a live operation (no reset). The TAG payload loads in every cycle instead, because its enable would come from the grants and the faults at the end of AG and reach every bit.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Register
     - Fields (bits)
     - Bits per pipe
   * - TAG
     - pointer or store buffer index (6), rob tag (7), size (2), unsigned (1), SQ boundary (6), exception (1), cause (4), VA (64), byte mask or drain banks (8)
     - 99
   * - DATA
     - pointer (6), rob tag (7), size (2), unsigned (1), exception (1), cause (4), walk wait (1), VA (64), PPN (28), mask (8), tag lookup (6), bank grant (1)
     - 129
   * - WB
     - pointer (6), rob tag (7), done (1), exception (1), cause (4), wait (10), PA (40), mask (8), way (3), value or tval (64)
     - 144

For a drain, the VA field holds the line's physical address. The WB register keeps the aligned value rather than the raw lanes, and the lanes of the LQ result are rebuilt from it after the register.

Split loads add a split descriptor (valid, part and VA[2:0], 5 bits) to the TAG and DATA registers, a follow bit to DATA and a hold bit to WB, and one second-part register of 107 bits with its valid bit per pipe. The second-part register holds a copy of the first part and loads in every cycle without an enable, because an enable taken from the arbitration and the range check would reach all of its bits at the end of AG. Only its valid bit is reset. Split stores keep ``second_ppn`` (28 bits) in the WB register and a store bit (``second_store_q``, reset) beside the second-part register of each pipe, and the WB register holds a 2-bit part field (a part that replayed alone, or which part performed alone). :doc:`../flow` gives the flip-flops of each group and the timing of the AG stage.

Checker
-------

``rdl_agu_checker`` asserts that each pipe starts at most one operation, that each live fresh operand either starts or parks, that a faulting fresh operand always gets its pipe, that no load or drain reads a blocked tag port, that replay candidates are ordered and granted oldest first unless a faulting fresh operand takes the older one's pipe, that drains in consecutive stages never share a bank, that a drain writes only for the store buffer head, that an overdue drain wins, that no flushed operation survives into the next stage, and that each result has exactly one outcome and a writeback exactly when it completes. For split loads it asserts that a second part in DATA always meets its held first part in WB of the same pipe and the reverse, and that a held first part sends no result and no writeback.

Testbench
---------

You run the unit tests with ``make -f dv/unit/agu/unit.mk test-unit-agu``, which lints the unit and runs the cases below in ``build/unit_agu`` (set ``BUILD`` to move it). A reference model inside the testbench predicts every output of every cycle from the rules on this page, and stand-ins for the LQ, SQ, store buffer, cache, TLB and MSHRs answer on the ports.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Checks
   * - ``load_to_use``
     - every size, offset and extension of a fresh load hit, written back in t+4 with the value read byte by byte from the memory model
   * - ``faults``
     - access, misaligned and page faults with full tval, ahead of replays and an urgent drain, and a store across a doubleword that writes back once in t+4 without a fault
   * - ``split_load``
     - every size and offset of a split load inside one line, across two lines and across two pages, written back in t+5 with the value read byte by byte from the memory model, the fresh load beside the second part parked, a second part beyond the Bare range faulting with its own tval, the first part of an unordered split load retried beside a store in WB while an ordered one performs, and misaligned LR, SC and AMO
   * - ``priority``
     - drain, replay and fresh order, the blocked tag port, parking of losers and of an ineligible load
   * - ``flush``
     - flush in the cycle of fresh issue, a replay grant and a drain grant, with exactly the younger loads removed
   * - ``drain_fairness``
     - a pending drain wins pipe 0 within 8 cycles under full replay traffic
   * - ``tlb_bare``
     - ``rdl_tlb`` pass-through
   * - ``store_writeback``
     - 400 cycles of store buffer writebacks offered while fresh loads and stores hold neither pipe, one or both in DATA, each held until it is taken. The ready and the writeback of each pipe are checked against the model, which takes pipe 1 first. The case fails unless a writeback was offered while only pipe 0 and while only pipe 1 held an operation
   * - ``way_drop``
     - as ``random``, with a way drop in 40% of the cycles aimed at the operation in TAG, DATA or WB of either pipe. The case fails unless a way was dropped in each of the three stages
   * - ``random``
     - 20,000 cycles for each of four seeds with tag port blocks, bank conflicts, MSHR refusals, TLB and PMP faults, flushes and resets in mid-traffic, and a count of every outcome, including split loads that complete, wait, fault and lose their second part, page-crossing loads that take the last side table entry as the oldest load or wait for the table, and the second line of each split load in WB with its page number in the result. Every run checks the way of each store result and head lookup against the cache model and the drops (5% of the cycles in ``random``), and that a store across a line carries none

Limitations
-----------

A fresh operand that fails a check while a barrier holds it is parked with ``addr_fault`` set, and its replay from the LQ or SQ enters the pipe as that exception, with the cause found again from the opcode, the low address bits and the translation mode. Its ``tval`` is widened from the parked 48 VA bits, so it is exact only below 2\ :sup:`47`. Any other replay candidate carries no ``addr_fault``. A split load whose one part waits while the LQ side table has no room for the other part's page number replays whole.

Colors, marks and the store race
--------------------------------

A fresh load is eligible by color when colors are enabled and the color read from its LQ entry is valid and no higher than the global color. Every operation carries the global color of its AG cycle, which a load returns as ``issue_color``. The line of each load in TAG, DATA and WB is offered to the retire check, and a returned mark is carried with the load to its result. A load in TAG that overlaps an older store in WB of either pipe waits on ``WAIT_RETRY``, because that store's address is not yet visible to forwarding. ``agu_mdp_idle_slots_ag_o`` counts the pipes left without an operation while the LQ reports a load held back by its color alone.

Ordered loads
-------------

A load is ordered when, in its AG cycle, no store older than its ``sq_boundary`` has an unknown address. Such a load reads the youngest older overlapping store or the cache by the forwarding rule, so its value is already right with respect to every older store and the LQ need not hold it for the retire check. The pipe evaluates the condition for fresh loads and for LQ replays alike, from ``sq_agu_oldest_unknown_valid_i`` and ``sq_agu_oldest_unknown_i``. A store exactly one SQ lap before the boundary counts as older, as it does in the LQ. A load that is eligible only by its color is never ordered.

The bit is carried in the TAG, DATA and WB registers and returned as ``ordered`` in the load result, where the LQ keeps it only when the load performed. Stores and drains carry 0. The issue color, the mark and the ordered bit are not counted in the register table above.

The ``random`` case of the testbench predicts the bit for every load result. It fails unless it has seen performed loads that are ordered, performed loads that are not, and replays started one SQ lap past an unknown store.

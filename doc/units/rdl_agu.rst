rdl_agu
=======

``rdl_agu`` holds three pipes. Pipes 0 and 1 are the address pipes and take every operation, and pipe 2 is the load pipe, which takes plain loads only (``MEM_LOAD``, split loads included). Each pipe carries one operation per stage through AG, TAG, DATA and WB, and the WB register of pipe n is the port register of writeback slot n. An operation is a load, a store address or a store buffer drain. Drains run on pipe 0 only, and up to three of them can follow one another through TAG, DATA and WB.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``rdl_agu``
     - ports, links between the stages, line marks
   * - ``rdl_agu_slot``
     - AG: fresh operands, replay candidates, slot arbitration, parking, grants, tag reads and TLB lookups
   * - ``rdl_agu_tag``
     - TAG registers, bank and forwarding requests, store race check
   * - ``rdl_agu_data``
     - DATA registers, outcomes, miss requests
   * - ``rdl_agu_wb``
     - WB registers, results, drain write, writeback port
   * - ``rdl_agu_addr``
     - address add, range and doubleword checks of one fresh operand (three instances)
   * - ``rdl_agu_outcome``
     - DATA decision, alignment and extension of one pipe (three instances)

The stage payloads and pointer helpers are in ``rdl_agu_pkg``, the file list is ``rtl/agu/rdl_agu.f``, and ``rtl/assert/rdl_agu_checker.sv`` binds itself to every instance.

Stages
------

An operand issued in cycle t is in the top's input register in t+1, which is AG. It is in TAG in t+2, in DATA in t+3 and in the WB register in t+4, so a load hit writes back four cycles after issue.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - AG
     - entry fields of the fresh operand, VA = base + sign-extended offset, checks, slot arbitration, parking, grants, tag read (set VA[11:6]) and TLB lookup (VA[47:0])
   * - TAG
     - PA from the TLB, tag compare on PA[39:12], bank request, forwarding request to the SQ and the store buffer
   * - DATA
     - bank data and forwarding answers, outcome, miss request, alignment and extension
   * - WB
     - LQ, SQ or store buffer result, drain write, writeback port

Each stage register holds a valid bit per operation kind (reset) and a payload without reset that loads only when the stage below holds a live operation. The TAG payload loads in every cycle, because an enable taken from the grants and faults at the end of AG would reach every bit.

.. list-table::
   :header-rows: 1
   :widths: 12 68 20

   * - Register
     - Fields (bits)
     - Bits per pipe
   * - TAG
     - pointer or store buffer index (6), ROB tag (7), size (2), unsigned (1), SQ boundary (6), exception (1), cause (4), VA (64), byte mask or drain banks (8)
     - 99
   * - DATA
     - pointer (6), ROB tag (7), size (2), unsigned (1), exception (1), cause (4), walk wait (1), VA (64), PPN (28), mask (8), tag lookup (6), bank grant (1)
     - 129
   * - WB
     - pointer (6), ROB tag (7), done (1), exception (1), cause (4), wait (10), PA (40), mask (8), way (3), value or tval (64)
     - 144

For a drain the VA field holds the line's PA. The WB register keeps the aligned value, and the lanes of the LQ result are rebuilt from it. Split accesses add a split descriptor (valid, part and VA[2:0], 5 bits) to TAG and DATA, a follow bit to DATA, a hold bit, a 2-bit part field and ``second_ppn`` (28 bits) to WB, and per pipe a second-part register of 107 bits whose valid bit and store bit (``second_store_q``) alone are reset. The issue color, mark and ordered bits are not counted in the table. Pipe 2 has the same registers without the store bits (the store valid bits, ``second_store_q`` and the way for the SQ). The bank yields add three flip-flops, and the slot 2 operand register in ``rdl_top`` adds 84. :doc:`../flow` gives the flip-flops of each group.

Address checks
--------------

Every fresh operand is checked in AG. SC and AMO take the store causes and LR the load causes. The ``rs1`` operand of SFENCE.VMA is no access and gets no check, tag read or TLB lookup.

.. list-table::
   :header-rows: 1
   :widths: 34 36 15 15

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

The boundary and alignment checks rank first. A load that crosses an 8-byte boundary passes and is split. The pipe translates when satp selects Sv39 or Sv48 and the privilege is not machine mode.

A fresh operand that fails a check takes its own pipe ahead of everything else and travels down it as an exception, because a parked entry keeps only 48 VA bits and ``tval`` is the full VA. Whatever the arbitration placed on that pipe is not granted and tries again later. The faults are applied after the arbitration, because the range checks settle late in AG.

None of the checks waits for the 64-bit sum. The address is built in parts:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Source
   * - VA[11:0] and the low carry
     - 12-bit add of base[11:0] and the offset on a prefix carry tree
   * - VA[63:12]
     - base[63:12], base[63:12] + 1 or base[63:12] - 1, picked by the offset sign and the low carry
   * - doubleword boundary
     - 3-bit add of base[2:0] and offset[2:0]
   * - range checks
     - the low carry, the offset sign and AND and OR reductions of the base above bit 11

The increment and decrement are written as prefix terms. Synthesis would otherwise share a ``+`` and a ``-`` under one select and put the low carry in front of a 52-bit add.

Slot arbitration
----------------

In AG each pipe is given at most one operation, in this order:

#. a store buffer drain on pipe 0, when the buffer marks it urgent or it is overdue,
#. the second part of a split access whose first part took this pipe in the previous cycle,
#. the SQ replay candidate, then the LQ replay candidates, oldest first,
#. the fresh operand of the same slot,
#. a pending drain on pipe 0.

A load or drain never starts on a pipe whose tag port is blocked (``dc_agu_tag_block_ag_i``), except a faulting fresh load, which reads no tags. A store address reads the tags only when its port is free and is never held back for them, so the SQ candidate is placed on a blocked free pipe when there is one. Otherwise each replay candidate takes the lowest free pipe it may use. The selects of a pipe are one-hot, so the TAG payload is an AND-OR of the candidates, and a pipe with no winner keeps the fresh operand as its payload.

Pipe 2 follows the same order without drains and the SQ candidate. The LQ offers up to three candidates, and one that is not a plain load is never granted pipe 2, so it waits when pipe 2 is the only free pipe and a younger plain load may take it.

A slot 2 operand that is not a plain load (an SQ target, or an LQ entry of another opcode) is a protocol error. It is neither started nor parked, and ``agu_sq_info_index_ag_o[2]`` stays zero. Pipe 2 holds no store state, its lanes of ``agu_sq_park_*``, ``agu_sq_result_*`` and ``agu_sq_way_wb_o`` are tied to zero, and store buffer writebacks of atomics and fences use pipe 1 or 0.

While bit 0 of ``rdl_lsuctl`` (``top_agu_load_pipe_enable_i``) is clear, no fresh operand or replay enters pipe 2. A slot 2 operand is parked in its LQ entry with its VA, and the LQ later issues it into pipe 0 or 1. A load already in pipe 2 finishes, and so does the second part of a split load whose first part entered before the write.

A drain is offered only when its banks are disjoint from those of a drain in TAG or DATA, because the cache keeps a drain's banks reserved in DATA and WB. A drain that is offered but loses pipe 0 is counted, and after seven lost cycles it is overdue, so a pending drain wins pipe 0 within 8 cycles unless the tag port of pipe 0 is blocked or a faulting fresh operand holds it. At WB a drain is written only when its entry is the store buffer head (``sb_agu_drain_head_i``). A drain granted behind one that failed ends as ``WAIT_RETRY`` and is offered again in order.

``agu_dc_bank_hint_tag_o[p]`` names, from the TAG registers, the bank a load in TAG may read or the banks of a drain, so the cache can give the drain pipeline banks without waiting for the tag compare.

Each bank request carries ``yields`` (``dc_bank_req_t``), where bit q means that the request gives a shared bank to pipe q. Of two loads the younger by LQ pointer yields, whatever their pipes, so the oldest load is never held back by a younger one. Of any other pair the higher pipe yields, so a drain on pipe 0 keeps its banks. Exactly one request of each pair yields. The ages are compared in AG on the operations that enter TAG, and only the result is registered (one flip-flop per pair of pipes), so the cache grants banks in TAG without waiting for a hit.

Eligibility and parking
-----------------------

A fresh load is eligible when ``!sq_agu_oldest_unknown_valid_i || !sq_ptr_older(sq_agu_oldest_unknown_i, sq_boundary)``, or by color as described below. A fresh LR, SC or AMO is always eligible, because it only translates. No fresh operand is eligible while ``sb_agu_fence_active_i`` is high, or while it is younger than the barrier of its kind: a load than ``lq_agu_load_barrier_i``, an atomic than ``lq_agu_sfence_lq_i`` and a store address than ``lq_agu_sfence_sq_i``. The SQ replay candidate is held by the same SFENCE.VMA rule.

A fresh operand that is not eligible or loses its pipe is parked in the same cycle on the LQ or SQ port of its slot (``park_t`` with ``addr = VA[47:0]``). ``addr_fault`` is set when the VA is out of range, which a parked operand can only be while a barrier holds it or on slot 2 while the load pipe is off. A misaligned atomic is not flagged, because its replay finds it again from the opcode, the size and VA[2:0].

A replay enters the pipe as an exception when its ``addr_fault`` is set or it is a misaligned atomic. The cause is ranked as in AG: a misaligned atomic first, then a page fault when translating and an access fault when bare. The entry keeps VA bits 47:0 only, so the VA of a replay is rebuilt as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Replay
     - VA and ``tval``
   * - in range
     - VA[47:0] sign-extended when translating and zero-extended when bare, which is the exact VA
   * - ``addr_fault`` set
     - VA[47:0], with bits 63:48 the inverse of VA[47] when translating and all ones when bare

That value is out of range in every mode, so a trap handler never sees a valid address in place of the one that faulted. Every other fault of a replay, including a TLB or PMP fault and a second part that leaves the range, reports the exact VA of its part, because a first part in range is rebuilt exactly. A replay with an exception reads no tags and makes no DTLB lookup, so it starts no walk.

An LR, SC or AMO from the LQ carries the ``atomic`` bit beside ``store_class``. In TAG it sends no bank request, no forwarding lookup and no line to the marks. In DATA it completes like a store once translated and requests no MSHR. Its result reaches the LQ as performed, but it writes back only a fault, because its value comes from the store buffer after its commit.

Outcomes
--------

DATA decides one outcome per load, in this order:

#. exception: a check from AG, a TLB fault (page fault) or a PMP fault (access fault),
#. TLB miss: ``WAIT_WALK``,
#. SQ answer with overlap: its lanes on a hit, otherwise its ``wait_on``,
#. store buffer answer with overlap: the same,
#. tag hit with bank grant: bank data,
#. tag hit without grant: ``WAIT_RETRY``,
#. miss: MSHR request ``{line_addr = PA[39:6], want_m = 0}``, then ``WAIT_FILL`` with the MSHR id, or ``WAIT_MSHR_FREE`` when refused.

A load that forwards or waits on a store sends no MSHR request. The value is rotated right by 8 x VA[2:0] and extended by size. A store address ends as an exception, as ``WAIT_WALK``, or as done with its PA.

A drain that hits in E or M with a bank grant writes at WB, and without a grant it waits on ``WAIT_RETRY``. A drain that misses or finds S requests an MSHR with ``want_m = 1``, ``holds_shared`` set for S and ``shared_way`` the way it hit, and waits on ``WAIT_FILL`` or ``WAIT_MSHR_FREE``.

The way a store finds in E or M is carried beside the stage registers and given to the SQ with the result (``agu_sq_way_wb_o``), and the way a head lookup finds goes to the store buffer (``agu_sb_drain_way_wb_o``). It is written as unknown when ``dc_way_drop_i`` names its set and way in TAG, DATA or WB, when the store read no tags, and when the parts of a split store lie in two lines.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Operation
     - Result port
     - Writeback port
   * - load, performed
     - ``performed``, PA, byte mask, lanes, ``ordered``
     - ROB tag, aligned value
   * - load or store, exception
     - ``exception``
     - ROB tag, cause, tval
   * - load, waits
     - ``wait_on``
     - none
   * - store, done
     - ``done``, PA, byte mask
     - ROB tag, data 0
   * - store, TLB miss
     - ``wait_on = WAIT_WALK``
     - none
   * - drain
     - ``done`` or ``wait_on``
     - none, and a drain write ``{set, way, banks}`` when done

The result address is the PA zero-extended to 48 bits with ``translated`` set. The lanes of a load result hold its bytes in their doubleword lanes, and the others are cleared.

Translated replays and SFENCE.VMA
---------------------------------

A result with ``translated`` = 1 carries the PA of an access that was translated and passed PMP, so a load or store that then waits for a fill, a bank, an older store or store data keeps its PA. Its replay is looked up as physical: the DTLB returns the address unchanged, starts no walk, reports no fault and skips the PMP check. A PMP write therefore reaches an access only on its next translation. These results carry the VA with ``translated`` = 0 instead:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Result
     - Address
   * - ``WAIT_WALK``
     - VA of the access
   * - split access that did not complete
     - VA of the first part, because the second part may lie in another page
   * - SFENCE.VMA
     - ``rs1`` bits 47:0

The VA travels in the value field of DATA and WB, which a waiting load does not use. For a second part, the first part's VA is rebuilt from the second part's doubleword address minus one and the split offset. A physical replay is never split.

The SFENCE.VMA operand goes down its pipe unchecked and unsplit, completes at once in DATA, and WB writes the LQ result (``performed`` with ``rs1`` as address) but no writeback. ``lq_top_commit_addr_o`` hands ``rs1`` to the store buffer at the commit.

Split accesses
--------------

A load or store that crosses an 8-byte boundary is split into two doubleword parts. Each part has its own lanes and TLB lookup, and a load part also reads its own tags and bank, sends its own forwarding lookup and meets the store race check on its own bytes.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Part
     - Address
     - Lanes
   * - first
     - the access address
     - VA[2:0] up to lane 7
   * - second
     - VA[63:3] + 1 with VA[2:0] = 0, possibly in the next page
     - lane 0 up to the last byte, wrapped around the doubleword

The first part takes a pipe by the usual rules and is copied into a one-entry register of that pipe. The second part is derived from it and enters AG in the next cycle, ahead of everything except a faulting fresh operand and an urgent or overdue drain. It gets the range check again, because it can cross into the next page or out of range. The pipe is reserved for it even when it cannot start, so a fresh operand on that slot is parked. A second part that loses its pipe, or (a load only) finds its tag port blocked, is dropped, its first part ends as ``WAIT_RETRY`` or with its own wait or exception, and the access replays from its queue.

While the second part follows, the first part is held in WB (``hold``) and sends no result or writeback. It gives the LQ its lanes and address on the result port, flagged by ``agu_lq_held_valid_wb_o``. The second part meets it in its DATA cycle and reports for both, in this order:

#. an exception of the first part, with its cause and tval,
#. an exception of the second part, with tval the VA of the second part,
#. for a load with one part performed, a part result when the LQ side table has room for that part's page number,
#. the wait of the first part, or ``WAIT_RETRY`` when the second part retries, so that the second part can perform alone at once,
#. the wait of the second part,
#. for an access across a page, ``WAIT_SIDE_TABLE`` when its queue's side table has no room,
#. otherwise the load value or the store's completion.

The value joins the first part's lanes and the second part's, rotated right by 8 x VA[2:0] and extended. The LQ result carries the first part's address and mask, the lanes of both parts and, in ``second_ppn``, the second part's page number, and its ``ordered`` bit is set only when both parts were ordered. A split load hitting in both parts writes back in t+5 and a split store in t+4. A part that misses still sends its MSHR request, so a load whose parts both miss brings in both lines.

The ``marked`` bit collects the marks of both parts. Each part offers its line in TAG and DATA and the held first part in WB, and WB also offers the second line (``MARK_WB_SECOND``) of every load whose mask has lanes below its offset, rebuilt as ``{second_ppn, PA[11:6] + 1}`` when PA[5:3] is 7 and ``{second_ppn, PA[11:6]}`` otherwise.

The first part of a split load reaches the LQ a cycle later than a load that passes TAG in the same cycle, so a store written back while it is in DATA could be checked before the load is recorded. An unordered first part therefore also retries when a store in WB of pipe 0 or 1 writes one of its bytes, on either doubleword of a split store. DATA holds no SQ boundary, so a younger store costs a retry only. The WB register keeps ``second_ppn`` for every operation so that the race check can compare the second doubleword of a split store in WB, ``{second_ppn, PA[11:3] + 1}``.

A page-crossing access needs a side table entry of its queue, taken at WB. In DATA the second part lets a split store finish only when ``sq_agu_cross_free_i`` (free after this cycle's takes) is at least 2, or is 1 and the store is at ``sq_agu_retire_ptr_i``. A split load performs only when ``lq_agu_cross_free_i`` is at least 2, or is 1 and the load is ``lq_agu_oldest_load_i``. The pipes are served in order, and each sees the count less the takes of the lower pipes. Otherwise the access ends as ``WAIT_SIDE_TABLE`` with the VA of its first part.

A load part result (``part.valid``, and ``part.second`` when the second part performed) carries the other part's wait and the performed part's page number, and after a performed first part its address is the second part's VA with the access offset in bits 2:0. The LQ replays the other part alone: a first part unsplit, a second part with its split descriptor. In DATA such a part reads the performed lanes from its entry (``lq_agu_part_lanes_data_i``, named by ``agu_lq_part_index_data_o``), so its writeback holds both parts. A fault of either part writes back that fault and discards the other. When the side table has no room for the performed part, the whole load replays.

Colors, marks and ordered loads
-------------------------------

A fresh load is eligible by color when colors are enabled and its color is valid and no higher than the global color. Every operation carries the global color of its AG cycle, which a load returns as ``issue_color``. Split loads are eligible by color too, because the retire check and the marks cover both doublewords. ``agu_mdp_idle_slots_ag_o`` counts idle slots against two operations a cycle, not three pipes. In a cycle in which the LQ reports a load held back by its color alone (``lq_agu_color_held_ag_i``), it is two less the operations granted a pipe (fresh operands, replays, second parts and drains), and zero when two or more are. A pipe reserved for a second part that is dropped counts as idle.

The line of each load in TAG, DATA and WB is offered to the retire check, and a returned mark travels with the load to its result. A load in TAG that overlaps an older store in WB of pipe 0 or 1 waits on ``WAIT_RETRY``, because that store is not yet visible to forwarding.

A load is ordered when, in its AG cycle, no store older than its ``sq_boundary`` has an unknown address, a store exactly one SQ lap before the boundary counting as older. The pipe evaluates this for fresh loads and replays alike and carries the bit to the result. A load eligible only by its color is never ordered, and stores and drains carry 0.

Flush
-----

``top_agu_flush_valid_i`` removes every load in AG, TAG and DATA whose LQ pointer is not older than ``flush.lq_index``, and every store address whose SQ pointer is not older than ``flush.sq_index``, including fresh operands and replay candidates, which are then neither parked nor granted. A removed operation sends no request in that cycle. Drains are never removed, and an operation already in WB still appears on the result and writeback ports.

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
     - fresh operand of each slot
   * - ``top_agu_load_pipe_enable_i``
     - AG
     - load pipe enable, bit 0 of ``rdl_lsuctl``
   * - ``top_agu_xlate_ctx_i``
     - AG
     - privilege and satp mode for the range check and a parked VA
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
     - SQ side table room, oldest unretired store
   * - ``lq_agu_cross_free_i``, ``lq_agu_oldest_load_valid_i``, ``lq_agu_oldest_load_i``
     - DATA
     - LQ side table room, oldest load, LR or AMO
   * - ``sb_agu_drain_*``, ``agu_sb_drain_grant_ag_o``
     - AG
     - drain request and grant, pipe 0
   * - ``dc_agu_tag_block_ag_i``, ``agu_dc_tag_read_*``
     - AG
     - tag port block and tag read
   * - ``agu_tlb_lookup_*``
     - AG
     - TLB lookup, SC and AMO as stores, a PA replay as physical, none for SFENCE.VMA
   * - ``tlb_agu_paddr_tag_i``, ``tlb_agu_fault_tag_i``, ``tlb_agu_miss_tag_i``
     - TAG
     - translation answer
   * - ``agu_dc_lookup_tag_tag_o``, ``dc_agu_lookup_tag_i``
     - TAG
     - tag compare
   * - ``agu_dc_bank_req_*``, ``dc_agu_bank_grant_tag_i``
     - TAG
     - bank request with its yields, one bank for a load, the drain's banks for a drain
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
     - miss request and its same-cycle answer
   * - ``agu_lq_result_*``, ``agu_sq_result_*``, ``agu_sb_drain_result_*``
     - WB
     - results
   * - ``agu_dc_drain_write_*``
     - WB
     - drain write into the banks
   * - ``agu_top_wb_valid_o``, ``agu_top_wb_o``
     - WB
     - writeback port register

Checker and testbench
---------------------

``rdl_agu_checker`` asserts that each pipe starts at most one operation, that every live fresh operand starts or parks and a faulting one always gets its pipe, that no load or drain reads a blocked tag port, that replay candidates are granted oldest first, that drains in consecutive stages share no bank and write only for the head, that an overdue drain wins, that no flushed operation survives, that each result has one outcome and a writeback exactly when it completes, and that a split second part in DATA and its held first part in WB always meet. For pipe 2 it asserts that only plain loads enter it, that nothing but a second part enters while the load pipe is off, that a slot 2 operand that is not a plain load is neither started nor parked, and that each pair of bank requests has exactly one yield, by the rule above.

``make test-unit-agu`` runs the testbench in ``dv/unit/agu``, whose reference model predicts every output in every cycle while stand-ins answer for the LQ, SQ, store buffer, cache, TLB and MSHRs.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Checks
   * - ``load_to_use``
     - every size, offset and extension of a fresh load hit, written back in t+4
   * - ``faults``
     - access, misaligned and page faults with full tval ahead of replays and an urgent drain, and a store across a doubleword written back once in t+4
   * - ``split_load``
     - every split load inside a line, across lines and across pages, written back in t+5, the fresh load beside a second part parked, a second part out of range, the unordered first part retried beside a store in WB, misaligned LR, SC and AMO
   * - ``priority``
     - drain, replay and fresh order, the blocked tag port, parking of losers and of an ineligible load
   * - ``flush``
     - flushes in the cycle of a fresh issue, a replay grant and a drain grant
   * - ``drain_fairness``
     - a pending drain wins pipe 0 within 8 cycles under full replay traffic
   * - ``tlb_bare``
     - ``rdl_tlb`` pass-through
   * - ``store_writeback``
     - 400 cycles of store buffer writebacks offered while fresh operands hold neither, one or both pipes
   * - ``way_drop``
     - as ``random``, with drops in 40% of the cycles aimed at TAG, DATA and WB of either pipe
   * - ``load_pipe``
     - a replay taking pipe 2 ahead of the slot 2 operand, the slot 2 operand parked behind a replay, a second part or the load pipe off, a faulting slot 2 operand parked with its fault while off, replays placed oldest first on the lowest free pipe, an LR kept off pipe 2 while a younger load takes it, and a store and an LR on slot 2 ignored
   * - ``kept_range``
     - loads, stores, LR, SC and AMO parked out of range behind a committed fence on every slot and on slot 2 while the load pipe is off, translated and bare, replayed from what was parked, with the cause, the rebuilt ``tval``, no tag read, no DTLB lookup and no walk in the translation unit. A misaligned atomic in range keeps its exact VA, parked split accesses whose second part leaves the range report that part by the same rule, and a fresh split access still reports its exact VA.
   * - ``bank_age``
     - two loads on each pair of pipes in both age orders and three loads in all six orders, on one bank, with the yields of every request and the grant to the oldest
   * - ``monitor``
     - the idle slot count with zero to three operations entering, with and without a color-held load, and with three loads offered while the load pipe is off
   * - ``random``
     - 20,000 cycles on each of four seeds with blocks, bank conflicts, MSHR refusals, TLB and PMP faults, flushes and resets, split and page-crossing loads, store ways against the cache model, and the ordered bit of every load result. Up to three replay candidates are offered, slot 2 carries plain loads with an occasional store, the load pipe is turned off and on, and loads are color-held in 30% of the cycles.

Each case fails unless it reached the events it exists for. The ``random`` case must see fresh loads and replays on pipe 2, a slot 2 operand parked while the pipe is off, an ignored slot 2 operand, a load that lost its bank by age to a higher pipe, and color-held cycles with zero to three operations entering.

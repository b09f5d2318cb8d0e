Store buffer (rdl_sb)
=====================

The store buffer holds committed stores between the store queue and the data cache. It has four line entries kept in commit order in a ring, with the head at the oldest entry and the tail at the next free one. Stores to the same line coalesce into the youngest entry, and only the head drains into the cache.

Head and tail are kept by ``rdl_ring_ptr``, the pointer helper of the store queue (see :doc:`rdl_sq`), with a pop for each finished drain, a push for each allocation and no rewind. Its pointers carry a wrap bit above the 2-bit index, so a full ring differs from an empty one without a valid register per entry. An entry is valid exactly when it lies between head and tail. The buffer is empty when the two pointers are equal and full when only their wrap bits differ.

Entry fields
------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Contents
   * - ``line_q``
     - 34
     - line address, PA bits 39:6
   * - ``data_q``
     - 512
     - line bytes, meaningful where the mask is set
   * - ``mask_q``
     - 64
     - bytes written by the coalesced stores
   * - ``way_q``
     - 4
     - ``store_way_t``, the way of the line in the cache while it is held in E or M (reset)

The drain control is shared by the entries:

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Bits
     - Contents
   * - ``u_ring.head_q``, ``u_ring.tail_q``
     - 3 each
     - ring pointers with wrap bit (reset)
   * - ``start_ptr_q``
     - 3
     - next entry to start in the drain pipeline, between the head and the tail. Entries from the head up to it have started and take no more stores (reset)
   * - ``fresh_q``
     - 1
     - the head's way came from its own lookup and it has not started (reset)
   * - ``drain_state_q``
     - 2
     - ``DRAIN_REQUEST``, ``DRAIN_FLIGHT`` (a lookup or an atomic in the pipe), ``DRAIN_WAIT_FILL`` or ``DRAIN_WAIT_FREE`` (reset)
   * - ``drain_fill_id_q``
     - 3
     - MSHR id of a ``WAIT_FILL`` of the head

Commit and coalescing
---------------------

A store arrives on ``sq_sb_commit_valid_i`` as a doubleword address, a byte mask and lanes. A store that crosses a doubleword arrives as two transfers in consecutive commits, first part first, so a store across a line takes two entries in order. The buffer merges it into the youngest entry when that entry holds the same line and may still take the store, and newer bytes replace older ones. Otherwise it allocates a new youngest entry at the tail. When neither is possible, because the buffer is full and the youngest entry cannot take the store, ``sb_sq_commit_ready_o`` is low.

The youngest entry takes stores to its line as follows:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Youngest entry
     - Store to its line
   * - not offered for a start
     - merges
   * - offered for a start (``start_ptr_q`` points at it and its way is known)
     - merges only into a doubleword that already holds a byte of the entry, otherwise it takes a new entry
   * - started (behind ``start_ptr_q``)
     - takes a new entry

The merge decision does not look at the start ready of the same cycle. A start fixes the entry's banks, and the cache writes them from the entry's bytes of the read and write cycles, so a store merged in the start cycle into a doubleword of the start reaches the cache. A merge that turns a partial doubleword into a full one is still read and merged, which writes the same bytes.

The entry takes the way of the store that opens it. A coalescing store gives the entry its way when the entry has none. When the head's own lookup returns a way in the cycle that a store without a known way coalesces into it, the head takes the lookup's way and is not looked up again. A way on the commit port, or held in an entry, that matches ``dc_way_drop_i`` in a cycle is written as unknown in that cycle.

Drain
-----

Entries drain in order. ``start_ptr_q`` walks from the head to the tail, and each entry between the head and it has started in the drain pipeline of the cache (see :doc:`rdl_dc`). The entry at ``start_ptr_q`` is offered on ``sb_dc_drain_start_valid_o`` while its way is known and the atomic slot is empty. The start carries its set and way, its fully written and partly written doublewords as bank masks, ``reserve`` and ``fresh``. ``reserve`` is set while all four entries are valid and while the atomic slot holds an operation, because a fence or an atomic there waits for the ring to drain. A start moves ``start_ptr_q`` to the next entry, so one entry can start every cycle. ``dc_sb_drain_done_i`` frees the head, which is always the entry in the write stage. ``sb_dc_drain_data_o`` and ``sb_dc_drain_mask_o`` show the head's bytes and mask, and ``sb_dc_drain_next_data_o`` shows the bytes of the entry after the head, which the read stage uses while the head is in the write stage.

A head with no known way, which has not started, asks the pipe for a lookup on ``sb_agu_drain_valid_ag_o`` with its line address and empty ``banks``. ``sb_agu_drain_urgent_ag_o`` follows ``reserve``. The result comes at WB on ``agu_sb_drain_result_wb_i`` with the way on ``agu_sb_drain_way_wb_i``, which the pipe has already written as unknown if it met a matching drop.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lookup result
     - Next
   * - ``done`` with a known way
     - the head takes the way and ``fresh_q`` is set, and it is offered for a start from the next cycle
   * - ``done`` whose way was dropped on the way
     - request again from the next cycle
   * - ``WAIT_RETRY``
     - request again from the next cycle
   * - ``WAIT_FILL``, with an MSHR id
     - request again once ``mshr_sb_busy_i[id]`` is low
   * - ``WAIT_MSHR_FREE``
     - request again once any ``mshr_sb_busy_i`` bit is low

A wait is released by the busy levels in every cycle, including the WB cycle that reports it, so a release in that cycle is not missed. ``sb_dc_head_way_o`` gives the head's set and way while it is known, and the cache never chooses that way as a victim.

Forwarding
----------

You send a lookup in TAG on ``agu_sb_fwd_valid_tag_i[p]`` and get the answer on ``sb_agu_fwd_data_o[p]`` in DATA, as for the store queue. Every buffer entry is older than any load in flight, so the boundary is not used. The youngest valid entry whose line matches and whose bytes in the load's doubleword overlap the load is chosen.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Youngest matching entry
     - ``overlap``
     - ``hit``
     - ``wait_on``
   * - none
     - 0
     - 0
     - ``WAIT_NONE``
   * - covers every load byte
     - 1
     - 1
     - ``WAIT_NONE``
   * - covers the load in part
     - 1
     - 0
     - ``WAIT_SB_DRAIN``, entry index

On a hit, ``lanes`` is the entry's doubleword. An entry being drained stays valid, and therefore visible, through the cycle in which the cache writes its last doubleword (``dc_sb_drain_done_i``). A load waiting with ``WAIT_SB_DRAIN`` wakes when the entry's valid bit falls.

The pick, cover test, entry index and doubleword number are registered in TAG, and the doubleword is read from the entry in DATA. A freed entry is rewritten no earlier than the end of DATA, so the bytes seen are those of the TAG cycle, with one exception. A store that merges in the TAG cycle can appear in the lanes. It is older than the load, because it has already retired, so its bytes are the ones the load must see.

Atomics, fences and SFENCE.VMA
------------------------------

LR, SC, AMOs, FENCE and SFENCE.VMA are held in one slot beside the ring (``rdl_sb_atomic``). The core commits at most one of them at a time and retires nothing younger before its writeback, so one slot is enough and the operation in it is always younger than every ring entry. ``rdl_top`` hands it over on ``top_sb_barrier_valid_i`` in the cycle of its retire, as an ``sb_barrier_t`` built from the LQ entry (ROB tag, opcode, address, predictor index, and ``sq_boundary`` as ``sq_index``) and the SQ entry data.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning and exit
   * - ``SLOT_IDLE``
     - empty, takes the next record
   * - ``SLOT_ORDER``
     - waits for older stores, and for the operation's own SQ entry to leave the SQ. A FENCE needs the ring empty and ``sq_sb_head_i`` not older than ``sq_index``, and any other operation needs the ring empty and ``sq_sb_head_i`` past ``sq_index``. A FENCE without W before and R after, and FENCE.TSO, leave at once for ``SLOT_WRITEBACK``
   * - ``SLOT_PERFORM``
     - LR, SC and AMO ask for the drain slot and leave on its ``done`` result
   * - ``SLOT_CHECK``
     - SC and AMO present ``sb_sq_atomic_check_o`` until ``sq_sb_atomic_check_ready_i``
   * - ``SLOT_SFENCE_SEND``
     - one cycle of ``sb_tlb_sfence_valid_o``
   * - ``SLOT_SFENCE_WAIT``
     - waits for ``tlb_sb_sfence_done_i``
   * - ``SLOT_WRITEBACK``
     - presents ``sb_agu_wb_o`` until ``agu_sb_wb_ready_i``

The SQ may free the operation's own entry by itself or move it out on the commit port like a store. While the slot is in ``SLOT_ORDER`` and ``sq_sb_head_i`` equals its ``sq_index``, the commit port's head is that entry, so ``sb_sq_commit_ready_o`` is high and the transfer is dropped without reaching the ring. Waiting for the entry to leave keeps it from arriving as a store after the slot has written back.

An atomic performs through the ordinary drain path. It asks for the drain slot only while the ring is empty, with its line and the one bank of its doubleword, and it is urgent so that the pipes give it the next slot. The pipe needs the line in E or M as for any drain, and a miss asks for ownership with ``want_m`` and retries after the fill. In the WB cycle of a ``done`` result the cache shows the doublewords it read in DATA on ``dc_sb_drain_line_wb_i``. ``rdl_sb_amo`` takes the atomic's doubleword from it and computes the new lanes and the old value in the same cycle, and ``sb_dc_drain_data_o`` and ``sb_dc_drain_mask_o`` carry the atomic's bytes instead of the head's. LR and a failed SC write with an empty mask, so the merged write puts back the bytes that were read. The snoop hold that covers a drain between TAG and its write covers the atomic too, so no snoop can come between its read and its write.

The ALU works on 64 bits. A word operation takes the word at ``addr[2]``, extends both sides (with sign for AMOMIN and AMOMAX, with zeros otherwise) and places the 32-bit result in both halves of the lanes, where the byte mask selects one. The old value is returned sign-extended for a word.

.. list-table::
   :header-rows: 1
   :widths: 18 30 30 22

   * - Operation
     - Bytes written
     - Written back
     - Reservation
   * - LR
     - none
     - old value
     - set to its line (``sb_coh_lr_valid_o``)
   * - SC
     - ``rs2`` if ``coh_sb_resv_valid_i`` and the line matches, else none
     - 0 on success, 1 on failure
     - cleared (``sb_coh_sc_valid_o``)
   * - AMO
     - ALU result
     - old value
     - unchanged

The reservation granule is the 64-byte line, and the reservation itself is kept in ``rdl_coh``. The SC compares ``coh_sb_resv_line_i`` with its line in the WB cycle, and the reservation pulses come in that cycle too.

After an SC or AMO has performed, its written bytes replace the operand in the slot, and ``sb_sq_atomic_check_o`` carries them with the SQ index, doubleword address and predictor index for the retire check of younger loads. A failed SC is presented with an empty mask. The writeback is requested from the cycle after the check handshake. LR, FENCE and SFENCE.VMA write back without a check.

A load that looks up the buffer while an SC or AMO is in ``SLOT_ORDER`` or ``SLOT_PERFORM`` and overlaps its bytes is answered ``overlap`` with ``WAIT_RETRY``, because the atomic's bytes exist only after its write. This answer has priority over the ring, since the atomic is the youngest.

``sb_lq_fence_active_o`` is high while the slot holds a FENCE with W before and R after (not TSO) or an SFENCE.VMA, from the cycle after the commit to the cycle its writeback is taken. The LQ must keep younger loads out of the pipes while it is high.

The SFENCE.VMA request carries ``vaddr_given`` and ``asid_given`` from ``fence_pred`` bits 0 and 1, the VPN from address bits 47:12 and the ASID from data bits 15:0.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Use
   * - ``sq_sb_commit_valid_i``, ``sq_sb_commit_i``, ``sb_sq_commit_ready_o``
     - in, out
     - committed store from the store queue
   * - ``sb_agu_drain_valid_ag_o``, ``sb_agu_drain_urgent_ag_o``, ``sb_agu_drain_ag_o``
     - out
     - lookup of the head, or the atomic, asking for a pipe slot
   * - ``agu_sb_drain_grant_ag_i``
     - in
     - the lookup won a slot in AG
   * - ``agu_sb_drain_result_valid_wb_i``, ``agu_sb_drain_result_wb_i``, ``agu_sb_drain_way_wb_i``
     - in
     - lookup or atomic outcome at WB, with the way the lookup found
   * - ``sb_agu_drain_head_o``
     - out
     - index of the head
   * - ``sb_dc_drain_start_valid_o``, ``sb_dc_drain_start_o``, ``dc_sb_drain_start_ready_i``
     - out, out, in
     - drain start beside the pipes
   * - ``dc_sb_drain_done_i``
     - in
     - the head's last doubleword is written, and the head is freed
   * - ``sb_dc_drain_data_o``, ``sb_dc_drain_mask_o``, ``sb_dc_drain_next_data_o``
     - out
     - head bytes and mask for the write stage and the atomic, bytes of the entry after the head
   * - ``dc_way_drop_i``, ``sb_dc_head_way_o``
     - in, out
     - way drops from the cache, the head's known way for the victim choice
   * - ``agu_sb_fwd_valid_tag_i``, ``agu_sb_fwd_tag_i``, ``sb_agu_fwd_data_o``
     - in, out
     - forwarding lookup in TAG, answer in DATA
   * - ``mshr_sb_busy_i``
     - in
     - MSHR busy levels for ownership waits
   * - ``sb_lq_valid_o``, ``sb_top_empty_o``
     - out
     - entry valid bits by index and empty flag
   * - ``top_sb_barrier_valid_i``, ``top_sb_barrier_i``
     - in
     - committed LR, SC, AMO, FENCE or SFENCE.VMA
   * - ``sq_sb_head_i``
     - in
     - SQ head, for the order of older stores
   * - ``sb_lq_fence_active_o``
     - out
     - a committed ordering fence or SFENCE.VMA waits
   * - ``dc_sb_drain_line_wb_i``
     - in
     - doublewords the drain read, in its WB cycle
   * - ``sb_coh_lr_valid_o``, ``sb_coh_lr_line_o``, ``sb_coh_sc_valid_o``
     - out
     - set and clear the reservation
   * - ``coh_sb_resv_valid_i``, ``coh_sb_resv_line_i``
     - in
     - current reservation
   * - ``sb_sq_atomic_check_valid_o``, ``sb_sq_atomic_check_o``, ``sq_sb_atomic_check_ready_i``
     - out, out, in
     - check of the bytes an SC or AMO wrote
   * - ``sb_tlb_sfence_valid_o``, ``sb_tlb_sfence_o``, ``tlb_sb_sfence_done_i``
     - out, out, in
     - SFENCE.VMA request and completion
   * - ``sb_agu_wb_valid_o``, ``sb_agu_wb_o``, ``agu_sb_wb_ready_i``
     - out, out, in
     - writeback, loaded into the port register of a pipe whose DATA stage is empty

Size and timing
---------------

Synthesis at the slow corner counted 2,698 flops for the unit before the drain moved beside the pipes. By a count of the RTL the move adds 16 flops of way fields (4 per entry) and ``fresh_q``, and replaces ``request_ptr_q`` and ``closed_ptr_q`` with ``start_ptr_q``, 3 fewer, so the unit grows by 14. The start offer is a mux of one entry's mask and way, and the start ready comes back late from the bank arbitration of the cache, so ``start_ptr_q`` is the latest endpoint of the unit. The merge decision does not depend on the start ready.

Assertions
----------

``rtl/assert/rdl_sb_checker.sv`` is bound into every instance. It checks that the valid bits match a decode of the ring indexes, that ready is high whenever an entry is free, that at most two entries have started and the start pointer lies between head and tail, that a merge only targets the youngest entry and never a started one, that a merge into an offered entry stays inside its banks, that the head's bytes stay stable once it has started, that a start carries the entry's known way, its set and disjoint full and partial banks, that only a started head is freed and a fresh start is the head's, that a started head keeps its way, that a lookup is asked only for an unstarted head with an unknown way and is held until granted, that a result names the head and a legal wait, that the urgent flag is set exactly when the ring is full or the slot is busy, and that the forwarding pick is one-hot. For the slot it checks that a record arrives only while the slot is empty, that an atomic asks for the drain only with an empty ring, that no store commits while an atomic's drain is in flight, that an atomic writes at most one doubleword, that the check and the writeback are held until taken, that the check never overlaps the writeback, and that the SFENCE.VMA request lasts one cycle.

Unit testbench
--------------

Run ``make test-unit-sb`` from the repository root. The target is defined in ``dv/unit/sb/unit.mk``, and ``BUILD`` sets the build folder (``build`` by default). It builds two testbenches, ``tb_rdl_sb`` for the ring and ``tb_rdl_sb_atomic`` for the slot. Each case runs with seeds 1, 7 and 23 and with random initial register values, and it ends with one ``TEST sb.<case> PASS`` or ``FAIL`` line. The testbench model holds the entries in order, with their ways, and predicts ready, the lookup request, the start offer with its banks, reserve and fresh bits, the head's way, the head and next bytes and every forwarding answer in every cycle. It acts as the pipe, answering each lookup three cycles after its grant with a way that is known or dropped on the way, and as the cache, with a start ready, a read stage that waits at random and a write stage that frees the head. It drives way drops aimed at unstarted entries and at the store on the commit port, never at a started entry, whose line the cache holds. Entry indexes, the valid bits and the full and empty flags come from ``ring_model`` in ``dv/unit/common/rdl_ring_model_pkg.sv``, the ring model that the store queue testbench also uses. A separate store-once checker keeps, for every byte address, the list of committed stores that have not drained. Each finished drain must consume exactly the stores merged into that entry, in commit order, and must carry the newest value of each byte, and the read stage must show the newest bytes of its full doublewords. A drained byte outside the banks of its own start fails as lost. At the end of a case the buffer is drained, every list must be empty and the drained memory image must equal the image of all commits applied in order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Traffic
   * - ``random_traffic``
     - stores to three lines, half of them with a known way, random lookup grants and outcomes, busy MSHRs, forwarding and a rare reset
   * - ``full_urgent``
     - heavy commits with few grants and starts, so the buffer fills and ready drops
   * - ``coalesce_start``
     - a store stream into one line with starts held back until each offset from 0 to 9, then random traffic. The case fails unless a store merged into an entry in its start cycle and a store to a new doubleword of an offered entry took a new entry
   * - ``reset_traffic``
     - resets of one to four cycles in the middle of traffic
   * - ``back_to_back``
     - known ways, starts ready and reads granted in 95% of the cycles, so entries start in consecutive cycles. The case fails unless at least 200 entries started behind one in the pipeline
   * - ``way_drop``
     - drops in 60% of the cycles. The case fails unless ways were dropped in entries, on the commit port, on a coalescing store that then gave the entry its own way, and on the head's lookup
   * - ``lookup_merge``
     - a store without a way is sent into the head in the cycle that its lookup returns a way, and in a quarter of those cycles the found way is dropped, so the lookup comes back unknown. A head that took the found way must start with it and must not ask for another lookup. The case fails unless 200 such heads drained and 50 dropped ones were seen

Every case fails unless a head started right after its own lookup, a drain started behind one in the pipeline and a partial doubleword was read.

``tb_rdl_sb_atomic`` keeps two memory images, the cache as the drains leave it and program order as retire leaves it, and an SQ model that holds retired stores and a head pointer. The SQ model frees an operation's own entry by itself or presents it on the commit port with a random payload, which must not reach the cache. Each operation is preceded by up to four retired stores, often one over the atomic's own doubleword with a value from a list of sign edge cases (0, 1, -1, the largest and smallest 32-bit and 64-bit numbers and their neighbours). The expected result, written bytes and check lanes come from the testbench's own reference ALU on signed and unsigned integers, applied to program order at the commit. A drain result is ``done``, a retry, a fill wait or an MSHR wait at random, a done lookup gives the head a known way, every start is read and written in the next two cycles, and the check, writeback and TLB answer at random. The testbench checks the drain request, the written mask and bytes, the check record, the writeback value and tag, the reservation pulses, the fence-active flag, the ``WAIT_RETRY`` answer to loads over an unwritten atomic, and that nothing writes back or asks the TLB before older stores are in the cache image. A FENCE without W before and R after must write back by the second cycle after its commit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Traffic
   * - ``amo_ops``
     - 1,200 AMOs, every operation in both sizes
   * - ``lr_sc``
     - LR then SC to its line, to the other line, or after the reservation is lost, and unpaired SCs
   * - ``fences``
     - FENCE with random sets, FENCE.TSO and SFENCE.VMA with every operand flag
   * - ``check_stall``
     - LR, SC and AMO with the check and writeback ready 10% of cycles
   * - ``mixed_reset``
     - every kind, with a reset of one to three cycles while an operation is in the slot
   * - ``alu_sweep``
     - a second ``rdl_sb_amo`` compared with the reference for every operation, both sizes and both word halves, on every pair of edge values and 400 random pairs each, as AMO and as SC

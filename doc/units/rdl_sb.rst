Store buffer (rdl_sb)
=====================

The store buffer holds committed stores between the store queue and the data cache. It has four line entries in commit order, with the head at the oldest. Stores to the same line coalesce into the youngest entry, and entries drain into the cache in order through the drain pipeline of ``rdl_dc``, beside the pipes. A slot beside the ring (``rdl_sb_atomic``) performs LR, SC, AMOs, FENCE and SFENCE.VMA.

Head and tail are kept by ``rdl_ring_ptr`` (see :doc:`rdl_sq`) with a pop for each finished drain and a push for each allocation. Their wrap bits tell a full ring from an empty one, and an entry is valid exactly when it lies between head and tail.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Register
     - Bits
     - Contents
   * - ``line_q``
     - 34
     - line address PA[39:6], per entry
   * - ``data_q``
     - 512
     - line bytes, meaningful where the mask is set, per entry
   * - ``mask_q``
     - 64
     - bytes written by the coalesced stores, per entry
   * - ``way_q``
     - 4
     - ``store_way_t``, the line's way while it is held in E or M, per entry (reset)
   * - ``u_ring.head_q``, ``u_ring.tail_q``
     - 3 each
     - ring pointers with wrap bit (reset)
   * - ``start_ptr_q``
     - 3
     - next entry to start. Entries from the head up to it have started and take no more stores (reset)
   * - ``fresh_q``
     - 1
     - the head's way came from its own lookup and it has not started (reset)
   * - ``drain_state_q``
     - 2
     - ``DRAIN_REQUEST``, ``DRAIN_FLIGHT`` (a lookup or atomic in the pipe), ``DRAIN_WAIT_FILL`` or ``DRAIN_WAIT_FREE`` (reset)
   * - ``drain_fill_id_q``
     - 3
     - MSHR id of the head's ``WAIT_FILL``

Commit and coalescing
---------------------

A store arrives on ``sq_sb_commit_valid_i`` as a doubleword address, byte mask, lanes and way. A split store arrives as two transfers, first part first, so a store across a line takes two entries in order. The store merges into the youngest entry when that entry holds its line and can take it, newer bytes replacing older ones, and otherwise opens a new entry. ``sb_sq_commit_ready_o`` is low when the ring is full and the youngest entry cannot take the store.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Youngest entry
     - Store to its line
   * - not offered for a start
     - merges
   * - offered for a start (at ``start_ptr_q`` with a known way)
     - merges only into a doubleword that already holds a byte of the entry, otherwise opens a new entry
   * - started
     - opens a new entry

The merge decision does not look at the start ready of the same cycle. A start fixes the entry's banks, and the cache writes them from the entry's bytes in the read and write cycles, so a store merged in the start cycle into one of them still reaches the cache.

An entry takes the way of the store that opens it, or of a coalescing store when it has none. When the head's lookup returns a way in the cycle that a store without a way coalesces into it, the head takes the lookup's way and is not looked up again. A way on the commit port or in an entry that matches ``dc_way_drop_i`` is written as unknown in that cycle.

Drain
-----

The entry at ``start_ptr_q`` is offered on ``sb_dc_drain_start_valid_o`` while its way is known and the atomic slot is empty, with its set and way, its fully and partly written doublewords as bank masks, ``reserve`` and ``fresh``. ``reserve`` is set while all four entries are valid or the slot holds an operation, because a fence or atomic there waits for the ring to drain. A start advances ``start_ptr_q``, so one entry can start every cycle, and ``dc_sb_drain_done_i`` frees the head, which is always the entry in the write stage. ``sb_dc_drain_data_o`` and ``sb_dc_drain_mask_o`` show the head's bytes, and ``sb_dc_drain_next_data_o`` the bytes of the entry after it for the read stage.

An unstarted head with no known way asks for a pipe lookup on ``sb_agu_drain_valid_ag_o`` with its line and empty ``banks``, urgent (``sb_agu_drain_urgent_ag_o``) when ``reserve`` would be set. The result comes at WB with the way on ``agu_sb_drain_way_wb_i``, already unknown if a drop met it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lookup result
     - Next
   * - ``done`` with a known way
     - the head takes the way, ``fresh_q`` is set, and it is offered for a start from the next cycle
   * - ``done`` with a dropped way, or ``WAIT_RETRY``
     - request again from the next cycle
   * - ``WAIT_FILL`` with an MSHR id
     - request again once ``mshr_sb_busy_i[id]`` is low
   * - ``WAIT_MSHR_FREE``
     - request again once any ``mshr_sb_busy_i`` bit is low

The busy levels are read in every cycle, including the WB cycle that reports the wait. ``sb_dc_head_way_o`` gives the head's set and way while it is known, and the cache never chooses that way as a victim. ``start_ptr_q`` is the latest endpoint of the unit, because the start ready comes back late from the bank arbitration.

Forwarding
----------

A lookup in TAG on ``agu_sb_fwd_valid_tag_i[p]`` is answered on ``sb_agu_fwd_data_o[p]`` in DATA. Every entry is older than any load in flight, so no boundary is used, and the youngest valid entry of the line whose bytes overlap the load is chosen. Each of the three pipes has its own search and pick register (8 flip-flops for pipe 2), and head lookups use pipes 0 and 1 only.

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

On a hit ``lanes`` is the entry's doubleword. A draining entry stays valid and visible through the cycle of ``dc_sb_drain_done_i``. The pick is registered in TAG and the doubleword read in DATA, so a store that merges in the TAG cycle can appear in the lanes, which is correct because it is older than the load.

Atomics, fences and SFENCE.VMA
------------------------------

The core commits at most one of these operations at a time and retires nothing younger before its writeback, so one slot suffices and its operation is younger than every ring entry. ``rdl_top`` hands it over on ``top_sb_barrier_valid_i`` in its retire cycle as an ``sb_barrier_t``: ROB tag, opcode, address, MDP index and ``sq_boundary`` as ``sq_index`` from the LQ entry, and the SQ entry's data.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning and exit
   * - ``SLOT_IDLE``
     - empty
   * - ``SLOT_ORDER``
     - waits for the ring to be empty and for ``sq_sb_head_i`` to pass ``sq_index`` (a FENCE only needs the head not older than ``sq_index``). A FENCE without W before and R after, and FENCE.TSO, go straight to ``SLOT_WRITEBACK``
   * - ``SLOT_PERFORM``
     - LR, SC and AMO take the drain slot and leave on its ``done`` result
   * - ``SLOT_CHECK``
     - SC and AMO present ``sb_sq_atomic_check_o`` until ``sq_sb_atomic_check_ready_i``
   * - ``SLOT_SFENCE_SEND``
     - one cycle of ``sb_tlb_sfence_valid_o``
   * - ``SLOT_SFENCE_WAIT``
     - waits for ``tlb_sb_sfence_done_i``
   * - ``SLOT_WRITEBACK``
     - presents ``sb_agu_wb_o`` until ``agu_sb_wb_ready_i``

The SQ may free the operation's own entry by itself or offer it on the commit port. While the slot is in ``SLOT_ORDER`` and the SQ head equals ``sq_index``, that transfer is accepted and dropped, so it never arrives as a store after the writeback.

An atomic performs through the pipe drain path. It asks for the drain only while the ring is empty, with its line and the bank of its doubleword, and always urgent. It needs the line in E or M, and a miss requests ownership and retries after the fill. In the WB cycle of a ``done`` result the cache shows the doublewords it read on ``dc_sb_drain_line_wb_i``, and ``rdl_sb_amo`` computes the new lanes and the old value in that cycle. The drain data and mask then carry the atomic's bytes. LR and a failed SC write an empty mask, which puts back the bytes read. The snoop hold that covers a drain covers the atomic, so no snoop comes between its read and its write.

The ALU works on 64 bits. A word operation takes the word at ``addr[2]``, extends both sides (signed for AMOMIN and AMOMAX, zero otherwise) and places the result in both halves of the lanes, where the mask selects one. The old value of a word is returned sign-extended.

.. list-table::
   :header-rows: 1
   :widths: 14 34 26 26

   * - Operation
     - Bytes written
     - Written back
     - Reservation
   * - LR
     - none
     - old value
     - set to its line (``sb_coh_lr_valid_o``)
   * - SC
     - ``rs2`` if ``coh_sb_resv_valid_i`` and ``coh_sb_resv_line_i`` match its line in WB, else none
     - 0 on success, 1 on failure
     - cleared (``sb_coh_sc_valid_o``)
   * - AMO
     - ALU result
     - old value
     - unchanged

After an SC or AMO performs, its written bytes replace the operand, and the check record carries them with the SQ pointer, doubleword address and MDP index (an empty mask for a failed SC). The writeback is requested from the cycle after the check handshake. LR, FENCE and SFENCE.VMA write back without a check. A load that overlaps an SC or AMO in ``SLOT_ORDER`` or ``SLOT_PERFORM`` is answered ``overlap`` with ``WAIT_RETRY``, ahead of the ring, because the atomic's bytes exist only after its write.

``sb_lq_fence_active_o`` is high from the cycle after the commit of a FENCE with W before and R after (not TSO) or an SFENCE.VMA until its writeback is taken. The SFENCE.VMA request carries ``vaddr_given`` and ``asid_given`` from ``fence_pred`` bits 0 and 1, the VPN from address bits 47:12 and the ASID from data bits 15:0.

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
     - committed store
   * - ``sb_agu_drain_valid_ag_o``, ``sb_agu_drain_urgent_ag_o``, ``sb_agu_drain_ag_o``, ``agu_sb_drain_grant_ag_i``
     - out, in
     - pipe slot for the head's lookup or the atomic
   * - ``agu_sb_drain_result_valid_wb_i``, ``agu_sb_drain_result_wb_i``, ``agu_sb_drain_way_wb_i``
     - in
     - lookup or atomic outcome at WB, with the way found
   * - ``sb_agu_drain_head_o``
     - out
     - index of the head
   * - ``sb_dc_drain_start_valid_o``, ``sb_dc_drain_start_o``, ``dc_sb_drain_start_ready_i``
     - out, in
     - drain start beside the pipes
   * - ``dc_sb_drain_done_i``
     - in
     - the head's last doubleword is written
   * - ``sb_dc_drain_data_o``, ``sb_dc_drain_mask_o``, ``sb_dc_drain_next_data_o``
     - out
     - head bytes and mask, bytes of the entry after the head
   * - ``dc_way_drop_i``, ``sb_dc_head_way_o``
     - in, out
     - way drops, the head's known way
   * - ``agu_sb_fwd_valid_tag_i``, ``agu_sb_fwd_tag_i``, ``sb_agu_fwd_data_o``
     - in, out
     - forwarding lookup and answer
   * - ``mshr_sb_busy_i``
     - in
     - MSHR busy levels
   * - ``sb_lq_valid_o``, ``sb_top_empty_o``
     - out
     - entry valid bits, empty flag
   * - ``top_sb_barrier_valid_i``, ``top_sb_barrier_i``, ``sq_sb_head_i``
     - in
     - committed atomic, fence or SFENCE.VMA, and the SQ head
   * - ``sb_lq_fence_active_o``
     - out
     - an ordering fence or SFENCE.VMA waits
   * - ``dc_sb_drain_line_wb_i``
     - in
     - doublewords the drain read, in WB
   * - ``sb_coh_lr_valid_o``, ``sb_coh_lr_line_o``, ``sb_coh_sc_valid_o``, ``coh_sb_resv_valid_i``, ``coh_sb_resv_line_i``
     - out, in
     - reservation set, clear and current value
   * - ``sb_sq_atomic_check_valid_o``, ``sb_sq_atomic_check_o``, ``sq_sb_atomic_check_ready_i``
     - out, in
     - check of an SC's or AMO's written bytes
   * - ``sb_tlb_sfence_valid_o``, ``sb_tlb_sfence_o``, ``tlb_sb_sfence_done_i``
     - out, in
     - SFENCE.VMA request and completion
   * - ``sb_agu_wb_valid_o``, ``sb_agu_wb_o``, ``agu_sb_wb_ready_i``
     - out, in
     - writeback through the port register of a pipe whose DATA stage is empty

Checker and testbench
---------------------

``rtl/assert/rdl_sb_checker.sv`` asserts that the valid bits match the ring, that ready is high whenever an entry is free, that at most two entries have started, that a merge only targets the youngest entry, never a started one, and stays inside an offered entry's banks, that a started head's bytes and way stay stable, that a start carries the entry's way, set and disjoint banks, that lookups are asked only for an unstarted head without a way, that ``reserve`` is set exactly when the ring is full or the slot is busy, and that the forwarding pick is one-hot. For the slot it asserts that records arrive only into an empty slot, that an atomic drains only with an empty ring and writes at most one doubleword, that check and writeback are held until taken and never overlap, and that the SFENCE.VMA request lasts one cycle.

``make test-unit-sb`` builds ``tb_rdl_sb`` for the ring and ``tb_rdl_sb_atomic`` for the slot and runs each case on seeds 1, 7 and 23 from random initial values. The ring model predicts ready, the lookup request, the start offer, the head's way, the drain bytes and every forwarding answer in every cycle, acts as the pipe and the cache, and shares ``ring_model`` with the SQ bench. A store-once checker keeps the committed stores of every byte that have not drained. Each drain must consume exactly the stores merged into its entry with the newest bytes, and at the end the drained image must equal all commits applied in order. It must see a forwarding hit and a wait on a partly covering entry on pipe 2.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Traffic
   * - ``random_traffic``
     - stores to three lines, half with a known way, random lookup outcomes, busy MSHRs, forwarding, a rare reset
   * - ``full_urgent``
     - heavy commits with few grants and starts, so the buffer fills
   * - ``coalesce_start``
     - a store stream into one line with starts held back to each offset from 0 to 9
   * - ``reset_traffic``
     - resets of one to four cycles in traffic
   * - ``back_to_back``
     - starts and reads granted in 95% of the cycles, at least 200 entries started behind another
   * - ``way_drop``
     - drops in 60% of the cycles on entries, the commit port, coalescing stores and the head's lookup
   * - ``lookup_merge``
     - a store without a way sent into the head as its lookup returns, a quarter of them with the found way dropped

``tb_rdl_sb_atomic`` keeps the cache image and the program-order image, an SQ model that frees or offers the operation's own entry, and a reference ALU on signed and unsigned integers. Up to four retired stores precede each operation, often over its own doubleword with sign edge values. It checks the drain request, the written bytes, the check record, the writeback, the reservation pulses, the fence-active flag, the ``WAIT_RETRY`` answer, and that nothing writes back or reaches the TLB before older stores are in the cache. A FENCE without W before R must write back by the second cycle after its commit, and a pipe 2 load must be held by an SC or AMO over its bytes.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Traffic
   * - ``amo_ops``
     - 1,200 AMOs, every operation in both sizes
   * - ``lr_sc``
     - SC after LR to its line, to the other line or after the reservation is lost, and unpaired SCs
   * - ``fences``
     - FENCE with random sets, FENCE.TSO and SFENCE.VMA with every operand flag
   * - ``check_stall``
     - check and writeback ready in 10% of the cycles
   * - ``mixed_reset``
     - every kind, with a reset while the slot is busy
   * - ``alu_sweep``
     - a second ``rdl_sb_amo`` against the reference on every pair of edge values and 400 random pairs, as AMO and as SC

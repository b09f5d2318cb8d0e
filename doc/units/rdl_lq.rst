Load queue
==========

``rdl_lq`` holds the 32 load, LR, SC, AMO, FENCE and SFENCE.VMA operations that take a load queue entry. Entries are allocated in dispatch order at the tail and retired in order from the head, so an ``lq_ptr_t`` (index and wrap bit) names an entry for its whole life. The queue keeps each load's address, picks the three oldest loads to replay into the pipes, records what each load waits on, and tells the core how far loads may retire.

Every entry is built from flip-flops, because eligibility, wake-up and select compare all entries in every cycle. The RTL is in ``rtl/lq`` (file list ``rtl/lq/rdl_lq.f``), and ``rtl/assert/rdl_lq_checker.sv`` binds itself to every instance.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``rdl_lq``
     - head, tail, allocation, retire and flush, side table take, predictor index register files, committed entry read
   * - ``rdl_lq_entries``
     - entry fields and their updates, wake-up, the view of the retire check
   * - ``rdl_lq_issue``
     - eligibility, barrier holds, the three replay candidates, fields for fresh operands
   * - ``rdl_lq_status``
     - final and ready rules, ready index, replay and collision fields, training fields
   * - ``rdl_lq_barrier``
     - registered pointers to the oldest FENCE and SFENCE.VMA, and the atomic in flight after its commit
   * - ``rdl_lq_cross``
     - page-crossing side table and the registered oldest load pointer
   * - ``rdl_lq_select``
     - oldest-first select of up to three entries
   * - ``rdl_lq_pkg``
     - entry states and opcode decode

Entries
-------

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Field
     - Bits
     - Flops
     - Contents
   * - ``entry_state_q``
     - 3
     - 96
     - state, below
   * - ``entry_info_q``
     - 33
     - 1,056
     - ``lq_kept_info_t``: ROB tag, opcode, ``sq_boundary``
   * - ``entry_addr_q``
     - 48
     - 1,536
     - address from a park or a result
   * - ``entry_addr_fault_q``
     - 1
     - 32
     - set when the VA of a parked operand is out of range
   * - ``entry_outcome_q``
     - 64
     - 2,048
     - loaded bytes in their lanes once performed, otherwise the ``wait_t`` of the last result in bits 9:0
   * - ``entry_color_q``
     - 3
     - 96
     - predictor color, valid bit and two bits
   * - ``entry_exception_q``
     - 8
     - 256
     - exception bits from the retire check
   * - ``entry_marked_q``, ``entry_oldest_q``, ``entry_ordered_q``
     - 3
     - 96
     - mark, oldest-at-perform and ordered bits
   * - ``entry_issue_color_q``
     - 2
     - 64
     - global color when the load performed
   * - ``entry_setter_q``, ``entry_setter_color_q``
     - 14
     - 448
     - MDP index and dispatch color of the last store that set an exception bit
   * - ``retire_allowed_q``
     - 1
     - 32
     - the entry could retire in the previous cycle
   * - ``entry_part_q``, ``entry_part_second_q``
     - 2
     - 64
     - a split load has one part performed, and which

The head and tail add 12 flip-flops and a retire bit. The barrier pointers add 41 (the load barrier, 7 bits, and the SFENCE.VMA barrier with its LQ and SQ pointers, 13 bits, each for the queued entries and for the dispatched pair, and the atomic-in-flight bit), and the side table 82 (two entries of valid, owner index and second page number, 1 + 5 + 28 bits, and two 7-bit oldest load registers). The state, color, exception, mark, ordered and part bits, the retire-allowed vector and the pointers are reset, and the other fields are written before the state lets them be read.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - ``LQ_EMPTY``
     - free
   * - ``LQ_ADDR_WAIT``
     - allocated, address not yet known
   * - ``LQ_READY``
     - address known, not in a pipe, a candidate once eligible
   * - ``LQ_IN_FLIGHT``
     - granted to a pipe, result not yet back
   * - ``LQ_WAITING``
     - waiting on the event held in ``entry_outcome_q``
   * - ``LQ_PERFORMED``
     - complete, loaded bytes held
   * - ``LQ_FAULTED``
     - complete with an exception already written back
   * - ``LQ_COMMIT_WAIT``
     - an atomic, FENCE or SFENCE.VMA ready for its commit

The byte masks that the retire check sees are decoded from the size and the low three address bits rather than stored: the first part's mask from the offset upward, and a split load's second mask from lane 0 to its last byte. A split load in the last doubleword of a page is flagged as page-crossing and shows its side table entry. The waits and the lanes share ``entry_outcome_q``, so ``lq_rchk_load_o`` and ``lq_rchk_load_lanes_o`` hold meaningful address, mask and lanes only while ``performed`` is high.

Predictor index
~~~~~~~~~~~~~~~

The 12-bit MDP index of each entry is read by index only, so it sits in register files behind ``rdl_rf_pair`` instead of flip-flops. Each copy has an even and an odd bank of 16 words, because the two allocations of a cycle name one even and one odd entry and a 1R1W bank takes one write per cycle. A read returns the named entry and the next one a cycle later. Each bank is a ``fakeregfile_32x46`` macro with 16 words of 12 bits in use, and the four-entry proof build uses flip-flops with the same registered read. A macro has one read port, so each reader with its own address has a copy.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Copy
     - Read address
     - Readers
   * - ``u_head_mdp_index``
     - next head, every cycle
     - training fields of both retire slots (``lq_top_retire_train_o``) and the committed entry (``lq_top_commit_info_o``)
   * - ``u_collision_mdp_index``
     - replay index when ``top_lq_collision_take_i`` is high
     - ``lq_top_collision_load_index_o``, which stands in for the load index register of the held collision in ``rdl_top_train``

A macro returns an unknown word when the word it reads is written on the same edge, so the head copy registers such a write beside each bank (valid and 12 bits) and returns it instead, which covers a FENCE that retires soon after allocation. The collision copy needs no bypass, because a load named for replay is never allocated on the edge of the take. The pipe ports carry a zero MDP index. The two copies replace 384 flip-flops with four macros and 27 flip-flops.

Allocation, retire and flush
----------------------------

Each valid allocation slot takes the next entry at the tail, so slot 1 alone takes the tail entry. A new entry is ``LQ_ADDR_WAIT``, or ``LQ_COMMIT_WAIT`` for a FENCE. ``lq_top_free_count_o`` is 32 less the distance from head to tail and does not include this cycle's allocation or retire, so the dispatch logic must subtract what it has already sent.

The k-th valid retire slot retires the entry k places after the head, and slot 1 may retire the head when slot 0 is idle. The index given must equal that entry, and the entry must be complete. A flush moves the tail to the flush index and frees the entries from there to the old tail. The flush index must lie between the head after this cycle's retire and the tail. Within one cycle:

#. retire frees the oldest entries,
#. the flush frees the youngest entries and moves the tail, and anything aimed at a freed entry is ignored,
#. results, parks, grants and wait releases update the surviving entries,
#. allocation takes entries from the new tail and overrides anything else aimed at them.

Parks and results
-----------------

A park writes the address and fault flag into an ``LQ_ADDR_WAIT`` entry (``park_t.index`` holds the LQ pointer in its low 6 bits) and makes it ``LQ_READY``, or ``LQ_COMMIT_WAIT`` for an SFENCE.VMA, whose ``rs1`` is only kept for the store buffer. A result may arrive for an ``LQ_ADDR_WAIT`` entry, whose fresh operand went straight into a pipe, or for an ``LQ_IN_FLIGHT`` one. Every result writes the address, so the AGU must return the address it wants to replay with.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Result
     - Effect
   * - ``exception``
     - ``LQ_FAULTED``
   * - ``performed``
     - ``LQ_PERFORMED`` with the lanes, or ``LQ_COMMIT_WAIT`` for an LR, SC, AMO or SFENCE.VMA
   * - ``part.valid``
     - one part of a split load performed (see Split loads)
   * - otherwise
     - ``wait_on`` written, and ``LQ_WAITING``, or ``LQ_READY`` when the wait is released in the same cycle

The load pipe (pipe 2) brings plain loads only, and the queue treats it as a third pipe on every per-pipe port: parks, results, held first parts, part reads in DATA and side table takes. A slot 2 operand that loses pipe 2, or arrives while the load pipe is off, is parked on pipe 2's park port and replays through whichever pipe the AGU gives it. The queue does not read the load pipe enable.

Eligibility and candidates
--------------------------

A load is eligible when no store older than its ``sq_boundary`` has an unknown address, or when colors are enabled and its color is valid and no higher than the global color. A full SQ puts a store 24 entries before the boundary on the same index with the other wrap bit, which ``sq_ptr_older`` reads as unordered. The queue counts that store as older, here and wherever a wait compares a store with the SQ head. An LR, SC or AMO is always eligible, because it only translates. ``lq_agu_color_held_ag_o`` is high when some ``LQ_READY`` entry is held back by its color alone.

Two barriers hold younger entries. A load younger than a FENCE with W before and R after, or than an SFENCE.VMA, is not eligible, and neither is an LR, SC or AMO younger than an SFENCE.VMA. While ``sb_lq_fence_active_i`` is high no entry is eligible, because every entry left is younger than the committed barrier. ``rdl_lq_barrier`` finds the oldest barrier of each kind among the entries that stay into the next cycle and registers the oldest barrier of the dispatched pair beside it, so no select follows the dispatch decode. The queued barrier is used when there is one, so a barrier allocated in one cycle holds a load whose operand arrives in the next. FENCE.TSO and a FENCE without W before R hold nothing.

Candidate 0 is the oldest eligible ``LQ_READY`` entry, candidate 1 the next and candidate 2 the one after. The select lays the request vector out twice, from the head upward and then below the head. A log-depth prefix of two-bit counts, saturating at three, gives each bit the number of requests before it, and pick k is the request with k before it, so the three picks come out side by side. A grant makes the entry ``LQ_IN_FLIGHT`` from the next cycle, so it is never presented twice.

The AGU gives the free pipes to the candidates oldest first and never gives pipe 2 to an LR, SC or AMO. Pipes 0 and 1 always fit candidates 0 and 1, so candidate 2 can only take pipe 2, and the queue offers it only when it is a plain load. When the third eligible entry is an LR, SC or AMO, candidate 2 is withheld for that cycle rather than replaced by a later plain load, because finding that load would add a second prefix, about six gate levels, to the longest path of the queue.

Waits
-----

A wait is released by a level that is evaluated in every cycle, including the cycle in which the result writes it, so no wake-up is lost. A released entry is ``LQ_READY`` in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Wait
     - Id
     - Released when
   * - ``WAIT_RETRY``
     - none
     - at once
   * - ``WAIT_FILL``
     - MSHR id in ``id[2:0]``
     - ``mshr_lq_busy_i[id]`` is low
   * - ``WAIT_MSHR_FREE``
     - none
     - any ``mshr_lq_busy_i`` bit is low
   * - ``WAIT_STORE_DATA``
     - ``sq_ptr_t`` in ``id[5:0]``
     - ``sq_lq_data_valid_i`` of that store is high, or the SQ head has passed it
   * - ``WAIT_SQ_LEAVE``
     - ``sq_ptr_t`` in ``id[5:0]``
     - the SQ head has passed the store
   * - ``WAIT_SB_DRAIN``
     - store buffer index in ``id[1:0]``
     - ``sb_lq_valid_i[id]`` is low
   * - ``WAIT_ELIGIBLE``
     - none
     - the load is eligible
   * - ``WAIT_SIDE_TABLE``
     - none
     - at least two side table entries are free after this cycle's takes, or one is and the entry is the oldest load, LR or AMO
   * - ``WAIT_WALK``
     - any
     - ``tlb_lq_walk_busy_i`` is low

Split loads
-----------

A split load goes down one pipe as two parts (see :doc:`rdl_agu`). Each part counts as performed once its bytes are read, so a result can perform one part while the other waits. The result's ``part`` field names the performed part and ``wait_on`` the other part's wait. The entry keeps the performed lanes, sets ``entry_part_q`` and puts the part's page number into a side table entry, and the other part replays alone. While the second part is in DATA, the held first part presents its lanes and address with ``agu_lq_held_valid_wb_i``, and the queue writes them and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Field
     - First part performed
     - Second part performed
   * - ``entry_outcome_q``
     - lanes of the first part, the wait in lane 0
     - lanes of the second part, the wait in lane 7
   * - ``entry_addr_q``
     - VA of the second part with the access offset in bits 2:0
     - VA of the first part, from the held first part
   * - side table entry
     - page number of the first part
     - page number of the second part
   * - ``entry_part_second_q``
     - 0
     - 1

A split access starts at offset 1 or above and ends at offset 6 or below, so the performed part never uses the lane that holds the wait. The wait is packed into 8 bits: bit 7 marks a store wait, with bit 6 for ``WAIT_SQ_LEAVE`` and the SQ pointer in bits 5:0, and any other wait keeps its kind in bits 6:3 and the low three bits of its id.

The candidate of such an entry carries ``part`` for the other part, and the AGU reads the stored lanes through ``lq_agu_part_lanes_data_o`` in DATA. The lone part's result completes the load: a performed one writes its lanes beside the kept ones and its PA, and the entry keeps ``entry_part_q`` so the retire check still finds the first part through the side table. A waiting one writes its wait into the same lane. A fault gives ``LQ_FAULTED``, clears ``entry_part_q`` and frees the side table entry. A part performs alone only when the side table can take its page number, and otherwise the whole load replays.

The oldest-at-perform bit is written when a part performs alone, and the lone part's result keeps it only if it is still set. A result holding both parts, or one part alone, reaches the queue two cycles after the first part was read, so it sets the bit only if the head did not move in the previous cycle. A split load is ordered only if both parts were.

Page-crossing side table
------------------------

The side table keeps the page number of the second part of a load whose first doubleword is the last of its page, and of a part performed alone, until the owner retires, is flushed or faults. An entry holds its owner's index and the page number, so the load entry needs no extra field. Up to three performed page-crossing results can take entries in one cycle. Each takes the first entry that was free at the start of the cycle and not taken by a lower pipe. The pipe lets such a load perform only when at least two entries are free after this cycle's takes (``lq_agu_cross_free_o``), or one is free and the load is the oldest load, LR or AMO (``lq_agu_oldest_load_o``), so a take is never dropped. A full table always holds the oldest such entry's page, and FENCE, SFENCE.VMA and SC entries, which never need the table, are skipped.

The oldest pointer is found a cycle ahead: ``rdl_lq_select`` picks the oldest load-class entry that stays after this cycle's retire and flush, the first load-class allocation of the cycle is picked apart, and both are registered. The pointer is the first, or the second when no load-class entry stays.

Retire check, status and training
---------------------------------

The exception bits take ``(bits & ~clear) | set`` from the retire check in every cycle. The mark is set by the retire check or by a result that carries one, except that of an LR, SC or AMO. The oldest-at-perform bit is set when the entry is the head in the cycle its result is written and no committed LR, SC or AMO waits for its writeback, which the queue tracks with one bit from that retire until ``sb_lq_wb_done_i``. A load at the head behind an unretired FENCE or SFENCE.VMA does not get the bit, which costs only a replay if it is marked. The ordered bit is written by every result as ``performed && ordered``.

A load is final when the check pointer (``sq_lq_check_ptr_i``) has reached its ``sq_boundary``. The check pointer can be a full queue ahead of an old load's boundary, on the same index, so the queue compares the distances of both pointers from the SQ head (``sq_lq_head_i``). While the check pointer lies behind the SQ head, which happens only while it waits for an SC or AMO that has left for the store buffer, no load younger than that atomic is final.

An ordered load read the right bytes when it performed, so it needs no retire check. An exception bit can still be set on it by an older store that a younger older store overwrites and clears only at its own check, so its bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Load
     - Replay cause
     - May retire when
   * - ordered
     - marked and not oldest at perform
     - performed and no replay cause
   * - any other
     - ``rchk_lq_replay_i`` (exception bits, or marked and not oldest)
     - complete, final and no replay cause

An LR, SC, AMO, FENCE or SFENCE.VMA may commit once it is ``LQ_COMMIT_WAIT`` or ``LQ_FAULTED``, without being final, and is never named for replay or seen by the retire check.

``ready_index`` is the pointer of the oldest entry that may not retire, or the tail. The replay fields name the oldest performed, final entry with a replay cause, and are 0 when ``replay_valid`` is low. Entries retiring in the cycle are left out of both. An entry that could retire in the previous cycle is also left out of the replay, because the core retires on the registered status and its retire arrives a cycle later, so a load that was not retired is named one cycle later. A mark withdraws readiness within two cycles: the mark bit is written at the end of the mark's cycle and the status register in ``rdl_top`` shows it a cycle later. A marked ordered load waits to be final before it is named.

The collision fields are valid only for a load that is not ordered and has an exception bit set, so the predictor learns only from replays that exception bits caused. The training fields of each retiring entry (``lq_retire_train_t``) give its MDP index, issue and dispatch colors, ordered bit and whether it is a plain load. The issue color of any other entry was never tested, and in a FENCE or SFENCE.VMA entry it can be left from an earlier load or be unknown after reset, so you must not use it unless the plain load bit is set.

A load younger than an overlapping SC or AMO needs nothing from the queue. The SQ counts the atomic as an unknown address until its check, so in conservative mode the load waits. By color the load can pass it and read the old bytes, and the atomic's check then sets its exception bits and replays it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Use
   * - ``top_lq_alloc_valid_i``, ``top_lq_alloc_info_i``
     - in
     - up to two allocations in slot order
   * - ``lq_top_tail_o``, ``lq_top_free_count_o``
     - out
     - tail register, free entries from registers
   * - ``agu_lq_info_index_ag_i``, ``lq_agu_info_ag_o``
     - in, out
     - fields of a fresh operand, read combinationally
   * - ``lq_agu_issue_valid_ag_o``, ``lq_agu_issue_ag_o``, ``agu_lq_issue_grant_ag_i``
     - out, in
     - the three replay candidates, oldest first (candidate 2 always a plain load), and their grants
   * - ``agu_lq_park_valid_ag_i``, ``agu_lq_park_ag_i``
     - in
     - parked fresh operands of the three pipes
   * - ``agu_lq_result_valid_wb_i``, ``agu_lq_result_wb_i``, ``agu_lq_held_valid_wb_i``
     - in
     - results of the three pipes at WB, and the flag of a held first part
   * - ``agu_lq_part_index_data_i``, ``lq_agu_part_data_o``, ``lq_agu_part_lanes_data_o``
     - in, out
     - performed part and its lanes for a load in DATA
   * - ``sq_lq_oldest_unknown_valid_i``, ``sq_lq_oldest_unknown_i``
     - in
     - oldest store with an unknown address
   * - ``sq_lq_check_ptr_i``, ``sq_lq_data_valid_i``, ``sq_lq_head_i``
     - in
     - check pointer, store data present per entry, SQ head
   * - ``lq_agu_cross_free_o``, ``lq_agu_oldest_load_valid_o``, ``lq_agu_oldest_load_o``
     - out
     - free side table entries after this cycle's takes, oldest load, LR or AMO (registered)
   * - ``lq_rchk_side_ppn_o``
     - out
     - page number of each side table entry
   * - ``sb_lq_valid_i``, ``mshr_lq_busy_i``, ``tlb_lq_walk_busy_i``
     - in
     - store buffer entries in use, MSHRs busy, walk in flight
   * - ``sb_lq_fence_active_i``, ``sb_lq_wb_done_i``
     - in
     - a committed ordering fence or SFENCE.VMA has not written back, a committed operation's writeback was taken
   * - ``lq_agu_load_barrier_valid_o``, ``lq_agu_load_barrier_o``
     - out
     - oldest ordering FENCE or SFENCE.VMA (registered)
   * - ``lq_agu_sfence_valid_o``, ``lq_agu_sfence_lq_o``, ``lq_agu_sfence_sq_o``
     - out
     - oldest SFENCE.VMA with its LQ and SQ pointers (registered)
   * - ``top_lq_commit_index_i``, ``lq_top_commit_info_o``, ``lq_top_commit_addr_o``
     - in, out
     - fields of the committed operation for the store buffer
   * - ``top_lq_retire_valid_i``, ``top_lq_retire_index_i``
     - in
     - up to two retirements
   * - ``top_lq_flush_valid_i``, ``top_lq_flush_index_i``
     - in
     - first entry to discard
   * - ``lq_top_status_o``
     - out
     - load retire status, combinational from registers
   * - ``lq_top_retire_train_o``, ``lq_top_collision_o``
     - out
     - predictor fields of retiring entries and of the load named for replay
   * - ``top_lq_collision_take_i``, ``lq_top_collision_load_index_o``
     - in, out
     - the predictor takes the collision, and the load's MDP index follows a cycle later and is held until the next take

Every output except the info read comes from registers and the SQ, store buffer and MSHR levels. The longest path runs from ``sq_lq_oldest_unknown_i`` through eligibility, the count prefix of the select (six levels of saturating two-bit adds over 64 bits), the compare with the pick number and the one-hot field read to ``lq_agu_issue_ag_o``, and the three candidates share it. It was last timed with two candidates, at 1.34 ns through the queue at the slow corner, so the SQ must drive its oldest unknown pointer from a register or close to one.

Testbench
---------

``make test-unit-lq`` runs the cases below in ``build/unit_lq``, each on seeds 1, 2 and 3 from a random power-up state, and ``coverage-unit-lq`` runs one 50,000-cycle random case with coverage. A reference model that names entries by sequence number computes the candidates, fields, free count, tail, status, training fields and the view of the retire check, and the bench compares them with the RTL in every cycle. It allocates loads only, and the proof and the top-level tests cover the other kinds.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Traffic
   * - ``full_queue``
     - a full queue held for ten cycles and drained to empty
   * - ``flush_alloc_retire``
     - flushes in the same cycle as allocation and retire
   * - ``same_cycle_wake``
     - wake-ups that arrive only in the cycle the wait is written
   * - ``split_part``
     - split loads with one part performed, checked against the rules of Split loads without the model: masks, lanes, part fields, side table page and count, the lone part's candidate, and a discarded part after a fault
   * - ``three_picks``
     - three operations parked on the three pipes in all six assignments in one cycle, and one a cycle in all six orders, with the entries wrapping in half of the runs. The kinds are three loads, or an LR or AMO in any position, and candidate 2 must be offered exactly when the third is a load.
   * - ``load_pipe_marks``
     - three loads behind an older load whose results come back in one cycle, with each position on pipe 2, marked by a line event in TAG, DATA or WB or by the retire check in the next cycle. Only that load may be marked and named for replay.
   * - ``side_three``
     - three page-crossing loads performed in one cycle with both side table entries free and the oldest load-class entry on each pipe or elsewhere, with the takes, the free count and the refused loads on ``WAIT_SIDE_TABLE``
   * - ``fill_wake``
     - eight loads from the three pipes merged into one MSHR, offered three a cycle oldest first when the fill ends, the last passing TAG within the fill's 16-cycle pin
   * - ``random``
     - 20,000 cycles of allocation, parks, grants, results with random waits, retire, flushes, resets, check pointer movement, colors, marks, exception masks, ordered results and page-crossing loads refused and taken, with parks and results on all three pipes

The random case fails unless it reached every wait kind, full and empty queues, an ordered load ready before it is final and replayed by its mark, a collision, a replay held back a cycle, a full side table, the last entry taken by the oldest load, three candidates granted, candidate 2 granted alone and withheld for an atomic, and a park and a result on pipe 2.

``rdl_lq_checker`` asserts that the candidates are in age order, that candidate 2 is the third eligible entry and is offered exactly when it is a plain load (``a_third_candidate_valid``, ``a_third_candidate_oldest``), that pipe 2's candidates, parks and results name plain loads (``a_load_pipe_candidate_plain``, ``a_load_pipe_park_plain``, ``a_load_pipe_result_plain``), and that no two pipes park or return one entry in a cycle. Coverage reports the case items of the wait release function as missed, because it counts no lines inside functions.

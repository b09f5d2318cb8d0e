Load queue
==========

``rdl_lq`` holds the 32 loads, LR, AMO, SC, FENCE and SFENCE.VMA operations that take a load queue entry. Entries are allocated in dispatch order at the tail and retired in order from the head, so an entry is named by an ``lq_ptr_t`` (index and wrap bit) for its whole life. The queue keeps each load's address once it is known, picks the two oldest loads that can be replayed into the pipes, records what each load waits on, and tells the core how far loads may retire.

Every entry is a set of flip-flops, because each cycle compares all of them at once (eligibility, wake-up and select). The RTL is in ``rtl/lq``, listed in ``rtl/lq/rdl_lq.f``, and its assertions are in ``rtl/assert/rdl_lq_checker.sv``, which binds itself to every ``rdl_lq`` instance.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``rdl_lq``
     - head and tail, allocation, retire and flush pointers, the side table take, the predictor index register files, the committed entry read
   * - ``rdl_lq_entries``
     - entry fields and their update from allocation, parks, results, retire and flush, the wake-up of waiting entries, the view of the retire check
   * - ``rdl_lq_issue``
     - eligibility, barrier holds, the two replay candidates and the entry fields for fresh operands
   * - ``rdl_lq_status``
     - final and ready rules, the ready index, the replay and collision fields, training fields of retiring loads
   * - ``rdl_lq_barrier``
     - registered pointers to the oldest FENCE and SFENCE.VMA barriers, queued and just dispatched, and the atomic in flight after its commit
   * - ``rdl_lq_cross``
     - the page-crossing side table and the registered pointer to the oldest load, LR or AMO
   * - ``rdl_lq_select``
     - oldest-first two-way select, used for the candidates, the status and the barriers
   * - ``rdl_lq_pkg``
     - entry states and the opcode decode shared by the modules

Entries
-------

Each entry holds the fields below, in ``rdl_lq_entries`` (instance ``u_entries``). The flip-flop figures are for 32 entries, and the head and tail pointers add 12 more, with one bit that records a retire in the last cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - Field
     - Bits
     - Flops
     - Contents
   * - ``entry_state_q``
     - 3
     - 96
     - life-cycle state, below (``LQ_EMPTY`` marks a free entry)
   * - ``entry_info_q``
     - 33
     - 1,056
     - ``lq_kept_info_t`` from dispatch: ROB tag, opcode, ``sq_boundary``
   * - ``entry_addr_q``
     - 48
     - 1,536
     - address written by a park or by a result
   * - ``entry_addr_fault_q``
     - 1
     - 32
     - address fault flag of the parked operand, cleared at allocation
   * - ``entry_outcome_q``
     - 64
     - 2,048
     - loaded bytes in their doubleword lanes after a performed result, otherwise the ``wait_t`` of the last result in bits 9:0
   * - ``entry_color_q``
     - 3
     - 96
     - predictor color (``entry_color_t``)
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
     - a split load has one part performed, and that part is the second

The barrier pointers add 41 flip-flops: the load barrier (valid and LQ pointer, 7) and the SFENCE.VMA barrier (valid, LQ and SQ pointers, 13), each once for the queued entries and once for the dispatched pair, and the atomic-in-flight bit. The side table holds 82: two entries of a valid bit, the owner's index and the second page number (1 + 5 + 28 each), and two registers of the oldest load pointer (valid and LQ pointer, 7 each). A retire bit sits beside the part bits of the entries. The state, color, exception, mark, ordered and part bits, the retire-allowed vector and the pointers are reset. The other fields are written before they are read, as the state tells.

Predictor index
~~~~~~~~~~~~~~~

The MDP index of each entry (12 bits) is not held in flip-flops. It is read by index only, never compared across entries, so it is written at allocation into register files behind ``rdl_rf_pair``. Each copy is split into an even and an odd bank of 16 words, because the two allocations of a cycle always name one even and one odd entry, and a 1R1W bank takes one write per cycle. A read names one entry and returns that entry and the next one, one from each bank, a cycle later. Each bank maps to a ``fakeregfile_32x46`` macro with 16 of its 32 words and 12 of its 46 bits in use. In the four-entry build of the proofs the banks are flip-flops with the same registered read.

A 1R1W macro has one registered read port, so each reader that needs its own address has a copy of its own.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Copy
     - Read address
     - Readers
   * - ``u_head_mdp_index``
     - next head, every cycle
     - training fields of both retire slots (``lq_top_retire_train_o``) and the committed entry (``lq_top_commit_info_o``). Both name the head or the entry after it, which the copy returns.
   * - ``u_collision_mdp_index``
     - replay index, when ``top_lq_collision_take_i`` is high
     - ``lq_top_collision_load_index_o``, which stands in for the load index register of the held collision in ``rdl_top_train``

The collision load index is read on the take and appears in the next cycle, together with the valid of the held collision, on its own port rather than in ``lq_top_collision_o``. The pipe ports (``lq_agu_info_ag_o`` and the info of ``lq_agu_issue_ag_o``) carry a zero MDP index, because the pipes never read it. A macro returns an unknown word when the word it reads is written on the same edge. The head copy therefore registers such a write beside each bank (a valid bit and 12 data bits) and returns it instead, so it reads exactly what flip-flops would hold, even for a FENCE that retires soon after its allocation. The collision copy needs no such register, because a load named for replay is never allocated on the edge of the take. The two copies replace 384 flip-flops with four macros, 27 flip-flops (the two bypass registers and the parity of the taken collision) and the decode of the banks.

The byte masks that the retire check sees are not stored. They are decoded from the access size in the opcode and the low three address bits: the first part's mask from the offset upward, and for a split load the second part's mask from lane 0 to the last byte of the access. A split load with one part performed shows the mask of that part alone, and the other mask once the other part has performed (see Split loads below). A split load whose address lies in the last doubleword of a page is flagged as page-crossing, and the check is given the side table entry that it owns. The AGU builds the byte mask of a result in the same way, and the checker asserts that every performed result agrees. The wait of a result and the lanes of a performed load share ``entry_outcome_q``, because only an ``LQ_WAITING`` entry reads its wait and the retire check ignores the lanes of an entry that has not performed. Note that ``lq_rchk_load_o`` and ``lq_rchk_load_lanes_o`` therefore hold meaningful address, mask and lane values only while ``performed`` is high.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - ``LQ_EMPTY``
     - free
   * - ``LQ_ADDR_WAIT``
     - allocated, address not yet known to the queue
   * - ``LQ_READY``
     - address known and not in a pipe, a candidate once eligible
   * - ``LQ_IN_FLIGHT``
     - granted to a pipe, result not yet back
   * - ``LQ_WAITING``
     - waiting on the event held in ``entry_outcome_q``
   * - ``LQ_PERFORMED``
     - complete, loaded bytes held
   * - ``LQ_FAULTED``
     - complete with an exception that the pipe has already written back
   * - ``LQ_COMMIT_WAIT``
     - an atomic, FENCE or SFENCE.VMA that is ready for its commit

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Use
   * - ``top_lq_alloc_valid_i``, ``top_lq_alloc_info_i``
     - in
     - up to two allocations, in slot order
   * - ``lq_top_tail_o``
     - out
     - tail register
   * - ``lq_top_free_count_o``
     - out
     - free entries, from registers only
   * - ``agu_lq_info_index_ag_i``, ``lq_agu_info_ag_o``
     - in, out
     - entry fields for a fresh operand, read combinationally
   * - ``lq_agu_issue_valid_ag_o``, ``lq_agu_issue_ag_o``
     - out
     - the two replay candidates, oldest first
   * - ``agu_lq_issue_grant_ag_i``
     - in
     - grant of each candidate
   * - ``agu_lq_park_valid_ag_i``, ``agu_lq_park_ag_i``
     - in
     - parked fresh operands (address and fault flag)
   * - ``agu_lq_result_valid_wb_i``, ``agu_lq_result_wb_i``
     - in
     - pipe results at WB
   * - ``agu_lq_held_valid_wb_i``
     - in
     - the result fields of a pipe carry the held first part of a split load
   * - ``agu_lq_part_index_data_i``, ``lq_agu_part_data_o``, ``lq_agu_part_lanes_data_o``
     - in, out
     - the entry of each load in DATA holds a performed part, and its lanes, read combinationally
   * - ``sq_lq_oldest_unknown_valid_i``, ``sq_lq_oldest_unknown_i``
     - in
     - oldest store with an unknown address
   * - ``lq_agu_cross_free_o``
     - out
     - side table entries free after this cycle's takes
   * - ``lq_agu_oldest_load_valid_o``, ``lq_agu_oldest_load_o``
     - out
     - oldest load, LR or AMO in the queue (registered)
   * - ``lq_rchk_side_ppn_o``
     - out
     - second page number of each side table entry
   * - ``sq_lq_data_valid_i``, ``sq_lq_head_i``
     - in
     - store data present per SQ entry, SQ head
   * - ``sb_lq_valid_i``, ``mshr_lq_busy_i``
     - in
     - store buffer entries in use, MSHRs busy
   * - ``sb_lq_fence_active_i``
     - in
     - a committed FENCE with W before and R after, or a committed SFENCE.VMA, has not yet written back
   * - ``sb_lq_wb_done_i``
     - in
     - the store buffer writeback of a committed operation is taken by a pipe
   * - ``lq_agu_load_barrier_valid_o``, ``lq_agu_load_barrier_o``
     - out
     - oldest FENCE with W before and R after, or SFENCE.VMA, in the queue (registered)
   * - ``lq_agu_sfence_valid_o``, ``lq_agu_sfence_lq_o``, ``lq_agu_sfence_sq_o``
     - out
     - oldest SFENCE.VMA in the queue, with its LQ and SQ pointers (registered)
   * - ``top_lq_commit_index_i``, ``lq_top_commit_info_o``, ``lq_top_commit_addr_o``
     - in, out
     - entry fields of the committed operation for the store buffer, read combinationally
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
     - predictor fields of the retiring loads and of the load named for replay
   * - ``top_lq_collision_take_i``, ``lq_top_collision_load_index_o``
     - in, out
     - the predictor takes the collision, and the MDP index of the taken load follows in the next cycle and is held until the next take

Allocation, retire and flush
----------------------------

Each valid allocation slot takes the next entry at the tail, so slot 1 alone takes the tail entry and both slots take the tail and the entry after it. The new entry is ``LQ_ADDR_WAIT``, or ``LQ_COMMIT_WAIT`` for a FENCE, which has no operand. The free count is 32 less the distance from head to tail. It does not include this cycle's allocation or retire, so the dispatch logic must subtract what it has already sent.

The k-th valid retire slot retires the entry k places after the head. Slot 1 may retire the head when slot 0 is idle. The index given with each slot must equal that entry, and the entry must be complete.

A flush moves the tail to the flush index and frees every entry from there to the old tail. Anything addressed to a freed entry in the same cycle (park, grant or result) is ignored. The order inside one cycle is:

#. retire frees the oldest entries,
#. the flush frees the youngest entries and moves the tail,
#. results, parks, grants and wait releases update the surviving entries,
#. allocation takes entries from the new tail, overriding anything else aimed at them.

You may therefore allocate right after a flush in the same cycle. The flush index must lie between the head after this cycle's retire and the tail.

Parks and results
-----------------

A park writes the address and fault flag into an ``LQ_ADDR_WAIT`` entry (``park_t.index`` holds the LQ pointer in its low 6 bits) and makes it ``LQ_READY``. An SFENCE.VMA entry becomes ``LQ_COMMIT_WAIT`` instead, because its address (``rs1``) is only kept for the store buffer and is never translated. The AGU either parks it or passes it through a pipe without a lookup, and never faults it.

A result may come back for an ``LQ_ADDR_WAIT`` entry, when the fresh operand went straight into a pipe, or for an ``LQ_IN_FLIGHT`` entry. Every result writes the address, so that a fresh load that has to wait can be replayed with it. The AGU must return the address it wants to replay with. The outcome is then taken in this order:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Result
     - Effect
   * - ``exception``
     - ``LQ_FAULTED``
   * - ``performed``
     - ``LQ_PERFORMED``, lanes written, or ``LQ_COMMIT_WAIT`` for an LR, SC, AMO or SFENCE.VMA
   * - ``part.valid``
     - one part of a split load performed, as for a wait below (see Split loads)
   * - otherwise
     - ``wait_on`` written, and ``LQ_WAITING`` unless the wait is already released in this cycle, which gives ``LQ_READY``

Split loads
-----------

A split load goes down one pipe as two parts in consecutive cycles (see :doc:`rdl_agu`). Each part counts as performed once its bytes are read, so a result can perform one part while the other waits. The result's ``part`` field then names the performed part (``part.valid``, and ``part.second`` for the second), and ``wait_on`` gives the wait of the other part. The entry keeps the performed part's lanes and sets ``entry_part_q``, and the part's page number goes to a side table entry (below). The other part replays alone, and its result completes the load.

While the second part is in DATA, the held first part in WB presents its fields on the result port with ``agu_lq_held_valid_wb_i``. The queue writes its lanes and its address into the entry and changes nothing else, because the second part's result carries the lanes or the VA of one part only. A first part that did not perform gives its VA. The fields of a split load with one part performed are:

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
     - VA of the second part, with the access offset in bits 2:0
     - VA of the first part, from the held first part
   * - side table entry
     - page number of the first part
     - page number of the second part
   * - ``entry_part_second_q``
     - 0
     - 1

The performed part never uses the lane that holds the wait, because every split access starts at offset 1 or above and ends at offset 6 or below. The wait is packed into 8 bits: bit 7 marks a store wait, which keeps bit 6 for ``WAIT_SQ_LEAVE`` and the whole SQ pointer in bits 5:0, and any other wait keeps its kind in bits 6:3 and the low three bits of its id.

The replay candidate of such an entry carries ``part`` with the other part (``part.second`` set to replay the second part). The AGU reads the stored lanes through ``lq_agu_part_lanes_data_o`` when that part reaches DATA, so the value it writes back holds the bytes of both parts. A result for the entry is the lone part's result. A performed one writes its lanes beside the kept lanes and its PA into ``entry_addr_q``, and the entry keeps ``entry_part_q`` so that the retire check still finds the first performed part through the side table. A waiting one writes its wait into the same lane and its address. A fault writes ``LQ_FAULTED``, clears ``entry_part_q`` and frees the side table entry, so the performed part is discarded.

A part performs alone only when the side table can take its page number, by the rule for page-crossing loads below. Otherwise the pipe reports the wait of the part that waits, and the whole load replays.

The oldest-at-perform bit is written when a part performs alone, and the lone part's result keeps it only if it is still set. A result that holds both parts of a split load, or one part performed alone, reaches the queue two cycles after its first part was read, so it sets the bit only if the head did not move in the previous cycle. The ordered bit is kept from the part result in the same way, so a split load is ordered only if both of its parts were.

Eligibility and candidates
--------------------------

In conservative mode a load is eligible when no store older than its ``sq_boundary`` has an unknown address. The queue compares ``sq_lq_oldest_unknown_i`` with each entry's boundary. Note that a full SQ puts a store 24 entries before the boundary on the same index with the opposite wrap bit, which ``sq_ptr_older`` reads as unordered. The queue counts that case as older, so the load stays ineligible. The same rule is used wherever a wait compares a store with the SQ head.

An LR, SC or AMO only translates in the pipe, so it is eligible whatever the older store addresses and its color.

Two barriers hold younger entries. A load younger than a FENCE with W in its predecessor set and R in its successor set, or younger than an SFENCE.VMA, is not eligible. An LR, SC or AMO younger than an SFENCE.VMA is not eligible. While ``sb_lq_fence_active_i`` is high, no entry is eligible, because every entry left in the queue is younger than the committed barrier. Each entry makes one pointer comparison against the oldest barrier of its kind. ``rdl_lq_barrier`` finds both oldest barriers among the entries that stay into the next cycle, from their registered states and the next head, and registers the oldest barrier of each kind in the dispatched pair beside them, so no select follows the dispatch decode. The queued barrier is used when there is one, because every allocated entry is younger, and the dispatched one otherwise. A barrier allocated in one cycle therefore holds a load whose operand arrives in the next. The AGU applies the same pointers to fresh operands and to the SQ replay candidate (see :doc:`rdl_agu`). FENCE.TSO and a FENCE without W before R hold nothing.

Candidate 0 is the oldest ``LQ_READY`` entry that is eligible, and candidate 1 the next oldest. Oldest means nearest the head. The select lays the request vector out twice, first the entries from the head upward and then the entries below the head, and finds the first and second set bits with a log-depth prefix OR. The chosen entries' fields are read through a one-hot AND-OR. A grant in the cycle a candidate is presented makes that entry ``LQ_IN_FLIGHT`` from the next cycle, so it is never presented twice.

Waits
-----

A wait is released by a level condition that is evaluated every cycle, including the cycle in which the result writes it. A released entry becomes ``LQ_READY`` in the next cycle and can be a candidate again.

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

Load retire status
------------------

``ready_index`` is the pointer of the oldest entry that may not retire yet, or the tail when every entry may retire. Every load older than it may retire. ``replay_valid`` names the oldest performed entry that must be replayed, with its pointer and ROB tag, and the replay fields are 0 when it is low. The rules that decide both are given under the retire check below.

Timing
------

All outputs except the info read are derived from registers and from the SQ, store buffer and MSHR levels, so you should register them in the consumer where you can. The longest path runs from ``sq_lq_oldest_unknown_i`` through eligibility, the select and the field read to ``lq_agu_issue_ag_o``. At the slow corner, ``rdl_lq`` alone meets 2.5 ns when 0.5 ns is left on each side for the SQ and the AGU (1.34 ns through the queue). With the 1.0 ns port budgets of the top-level constraints that path misses by about 0.55 ns, so the SQ must drive its oldest unknown pointer from a register or close to one.

Verification
------------

The unit testbench in ``dv/unit/lq`` drives the queue with random allocation, parks, grants, results with random wait events, toggling wake-up levels, retire of complete head entries, flushes to random live pointers and resets in the middle of traffic. A reference model of the queue, which keeps entries by sequence number rather than by pointer, computes the candidates, the entry fields, the free count, the tail and the status, and the testbench compares them with the RTL every cycle. Three directed cases drive a full queue held for ten cycles and drained to empty, flushes in the same cycle as allocation and retire, and wake-ups that arrive only in the cycle the wait is written. The bound checker runs in every case.

Each case runs as its own simulation and prints one ``TEST lq.<case> PASS`` or ``TEST lq.<case> FAIL`` line. Run the targets from the repository root.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - Command
     - Runs
   * - ``make -f dv/unit/lq/unit.mk lint-unit-lq``
     - Verilator ``-Wall`` on the unit, and slang on the unit, checker and testbench
   * - ``make -f dv/unit/lq/unit.mk test-unit-lq``
     - the cases ``full_queue``, ``flush_alloc_retire``, ``same_cycle_wake``, ``split_part`` and ``random`` (20,000 cycles) with seeds 1, 2 and 3, each from a random power-up state
   * - ``make -f dv/unit/lq/unit.mk coverage-unit-lq``
     - one random run of 50,000 cycles with line and branch coverage

Results are written to ``build/unit_lq``. The random case fails if any of the cases it counts (full and empty queue, flush with allocation and retire, reset in mid-traffic, results for flushed entries, every wait kind written and released) was never reached.

The case items of the wait release function are reported as never hit by the coverage tool, because it does not count lines inside that function. Every wait kind is released in the test, which prints how often each was released.

The ``split_part`` case drives split loads with one part performed, without the model, and checks the values that the rules of Split loads give: a first part performed across a page with its second part waiting on a fill, a second part performed at the head with its first part waiting on store data (a store wait with the wrap bit set), and a first part whose second part then faults. It checks the masks, lanes, part fields, page offset and oldest bit that the retire check sees, the side table page and free count, the read of the stored lanes in DATA, the lone part's candidate with its address, the lanes of both parts after the lone result, and the discarded part after the fault. The random case never sends a part result.

The testbench allocates loads only. The LR, SC, AMO, FENCE and SFENCE.VMA kinds are covered by the proof and by the top-level atomic and fence tests. The proof (``make formal-lq``) allocates every opcode. Its reference holds an entry when a live barrier of its kind is older, by a search over all entries rather than by a pointer, and it asserts that a FENCE never leaves ``LQ_COMMIT_WAIT``, that an SFENCE.VMA never enters a pipe, that an atomic never becomes ``LQ_PERFORMED`` and that the ready index never stops at an entry in ``LQ_COMMIT_WAIT``. The checker asserts in simulation that both barrier pointers name the oldest barrier of their kind.

The proof's harness also sends part results, held first parts and the results of parts that replay alone, each on a split load in the right state, and keeps its own record of the entries with a part performed. It proves that the queue's part bits follow that record, that such an entry shows the retire check its performed bit, its part field and no mask for the part that has not performed, that its replay candidate names the other part, and that it owns a side table entry. The values of the lanes, the packed wait and the address of a part are not checked by the proof, and the unit case ``split_part`` checks them. The checker asserts in simulation that an entry with a part performed is a live split load that owns a side table entry, and that a held first part names an entry in a pipe.

Retire check and predictor fields
---------------------------------

Each entry also holds its predictor color (valid bit and two bits, written by the color result and cleared at allocation), eight exception bits, the mark bit, the oldest-at-perform bit, the ordered bit, the global color at issue and the MDP index and dispatch color of the last store that set an exception bit. The exception bits take ``(bits & ~clear) | set`` from the retire check in every cycle. The mark is set by the retire check or by a result that carries one, except the result of an LR, SC or AMO. The oldest-at-perform bit is set when the entry is the head in the cycle its result is written and no committed LR, SC or AMO waits for its writeback. An atomic leaves the queue at its commit, so the queue keeps one bit from the retire of an LR, SC or AMO entry until ``sb_lq_wb_done_i``. A load at the head behind an unretired FENCE or SFENCE.VMA does not get the bit either, which only costs a replay when the load is marked. The ordered bit is written by every result, as ``performed && ordered``, and is cleared at allocation. It is reset because it decides readiness.

A load is eligible when its older store addresses are known, or when colors are enabled and its color is valid and no higher than the global color. A split load follows the same rule, because the retire check and the marks see both of its doublewords. ``lq_agu_color_held_ag_o`` is high when some ``LQ_READY`` entry is held back by its color alone.

A load is final when the SQ's check pointer (``sq_lq_check_ptr_i``) has reached its ``sq_boundary``, that is when every older store has been checked. Because stores are checked ahead of retire, the check pointer can be a full queue ahead of the boundary of an old load, and the pointers then have the same index. The queue therefore compares the distances of both pointers from the SQ head (``sq_lq_head_i``). While the check pointer lies behind the SQ head, which happens only while it waits for an SC or AMO that has left for the store buffer, no load younger than that atomic is final. A performed load whose ordered bit is set is an ordered load. It started after every older store address was known, so its value cannot be changed by a later retire check. An exception bit on it can still be set by an older store that a younger older store overwrites, and that younger store clears the bit only at its own check. The queue therefore applies two rules to each entry:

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

An LR, SC, AMO, FENCE or SFENCE.VMA entry may retire (commit) once it is ``LQ_COMMIT_WAIT`` or ``LQ_FAULTED``, without waiting to be final, because its retire is a commit and its result comes from the store buffer after it. It is never named for replay, because it never becomes ``LQ_PERFORMED``, and the retire check does not see it for the same reason.

``ready_index`` is the oldest entry that may not retire, and the replay fields name the oldest performed, final entry with a replay cause. Entries retiring in the same cycle are left out of both. An entry that could retire in the previous cycle is also left out of the replay, because the core retires on the registered status and its retire reaches the queue one cycle later. A mark in that cycle would otherwise name a load that the core has already retired. A 32-bit register holds the entries that could retire, and a load that was not retired is named one cycle later. A mark withdraws readiness from every load within two cycles, because the mark bit is written at the end of the mark's cycle and the status port register at the top shows the change one cycle later. An ordered load that is marked before it is final waits to be final before it is named for replay, like any other load. The collision fields are valid only for a load that is not ordered and has an exception bit set, so the predictor is never trained on a replay that exception bits did not cause. The training fields of each retiring load (``lq_retire_train_t``) give its MDP index, issue color, dispatch color and ordered bit, and the retire side sends no success update for an ordered load.

The random case also puts one result in seven at the end of a page and refuses a page-crossing load that the side table could not take, as the pipe does. The model keeps the second page number of every load that holds an entry and checks, in every cycle, the free count after the takes, the oldest load pointer, the second mask and page-crossing flag of every performed entry and the page number that the retire check sees for it. The case fails unless it has seen page-crossing loads performed and refused, the last entry taken by the oldest load, a full table and a released ``WAIT_SIDE_TABLE``.

The unit testbench drives the check pointer, which runs ahead of the load boundaries up to the SQ tail, the replay decision, the colors, marks on performed loads, random exception set and clear masks with the setter of each set, and the ordered and mark bits of results. A result carries the byte mask of its size and address, as the AGU builds it, with random lanes and issue color. The model keeps the ordered, mark, oldest and exception bits, the byte mask, lanes, issue color and setter of each entry. It checks the ready index, the replay and collision fields (store index and color included), the MDP index, ordered bit and both colors of each retiring load, the color reads and the held flag. It also checks the view of the retire check in every cycle: the performed flag of every entry (a free entry must never look performed), the boundary, mark and exception bits of every live entry, and the doubleword address, byte mask, lanes and oldest bit of every performed entry. It flushes from a named replay now and then, as the core does, because a marked ordered load would otherwise be named until a random flush removed it. The random case fails unless it has seen an ordered load ready before it is final, an ordered load that stays ready while ``rchk_lq_replay_i`` is high, an ordered load replayed by its mark, a collision, a flush from a replay, a replay held back for a cycle and the retire of an ordered load.

The checker asserts that an ordered load is named for replay only when it is marked and was not the head when it performed, and that no collision names an ordered load.

Page-crossing side table
------------------------

The second part of a split load whose first doubleword is the last of its page lies in another page. The queue keeps the page number of that part in one of two side table entries, so that the retire check and the marks can find the second doubleword. A split load with one part performed alone also takes an entry, for the page number of that part, which it keeps until it retires, is flushed or faults. The entry holds its owner's index and the page number (``second_ppn`` of the result), and the owner finds its entry by comparing the two owner fields, so the load entry holds no extra field.

A performed page-crossing result takes the first entry that was free at the start of the cycle, pipe 0 first. The entry is freed in the cycle its owner retires or is flushed. The pipe lets such a load perform only when the table has room, so a take is never dropped (the checker asserts it):

* at least two entries are free after this cycle's takes (``lq_agu_cross_free_o``), or
* one is free and the load is the oldest load, LR or AMO in the queue (``lq_agu_oldest_load_o``).

The last entry therefore always goes to the oldest load-class entry. A full table always holds the entry of that entry, so the oldest page-crossing load always gets one once the older loads, LRs and AMOs have retired, none of which needs the table to do so. FENCE, SFENCE.VMA and SC entries are skipped, because they never need the table. The oldest pointer is found a cycle ahead, as the barrier pointers are: ``rdl_lq_select`` picks the oldest load-class entry that stays after this cycle's retire and flush, the first load-class allocation of the cycle is picked apart, and both are registered. The pointer is the first one, or the second when no load-class entry stays. A load refused by the pipe waits on ``WAIT_SIDE_TABLE`` until the same rule holds for it.

Atomics and overlapping loads
-----------------------------

The queue does nothing of its own for a load younger than an SC or AMO that overlaps it. The SQ counts an SC or AMO as an unknown store address until the store buffer has checked it, so in conservative mode the load waits until the atomic has written the L1. By color, in basic and aggressive mode, the load can pass the atomic and read the old bytes. The check of the atomic's written bytes at the head of the store buffer then sets the load's exception bits, and the load replays, because it cannot be final before that check. Its early writeback carries the stale value, as for any load that passed a store by color.

Store queue (rdl_sq)
====================

The store queue holds 24 stores from dispatch until they move to the store buffer. It is a circular buffer of flip-flop entries named by ``sq_ptr_t`` pointers, whose index runs from 0 to 23 and whose wrap bit toggles each time the index passes 23. Three pointer registers define the queue:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Register
     - Points to
   * - ``head_q``
     - the oldest entry that has not moved to the store buffer
   * - ``retire_ptr_q``
     - the oldest entry that is not yet committed
   * - ``tail_q``
     - the next entry to allocate

Entries from the head up to the retire pointer are committed, and entries from the retire pointer up to the tail are speculative. A flush never reaches a committed entry.

Entry fields
------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Contents
   * - ``valid_q``
     - 1
     - entry is between head and tail (reset)
   * - ``addr_state_q``
     - 3
     - address state, see below (reset)
   * - ``data_valid_q``
     - 1
     - store data is present (reset)
   * - ``info_q``
     - 39
     - ``sq_info_t`` from allocation: ROB tag, opcode and MDP index
   * - ``addr_q``
     - 48
     - the VA while the address is unknown, then the PA in bits 39:0
   * - ``addr_fault_q``
     - 1
     - address fault flag of a parked VA
   * - ``data_q``
     - 64
     - store data as the register value, low bytes significant

The byte mask of a store is not stored. It is recomputed from the opcode size and PA bits 2:0, which saves 192 flops, and the checker asserts that every ``done`` result carries exactly that mask. The wrap bit of an entry is not stored either. It follows from the head, because every valid entry at or above the head index has the head's wrap bit and every one below it has the opposite bit.

Address states
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - ``ADDR_PENDING``
     - allocated, fresh operand not yet parked and not yet back from a pipe
   * - ``ADDR_PARKED``
     - VA held in the entry, entry is a replay candidate
   * - ``ADDR_FLIGHT``
     - replay granted, waiting for its result at WB
   * - ``ADDR_KNOWN``
     - PA recorded, entry takes part in forwarding and can commit
   * - ``ADDR_FAULT``
     - exception reported, entry never forwards and never commits

The address is unknown in the first three states. A park (``agu_sq_park_valid_ag_i``) writes the VA and fault flag and moves a pending entry to ``ADDR_PARKED``. A grant of the issue candidate moves it to ``ADDR_FLIGHT``. A result at WB moves a pending or in-flight entry to ``ADDR_KNOWN`` when ``done`` is set, to ``ADDR_FAULT`` when ``exception`` is set, and back to ``ADDR_PARKED`` for any wait.

Note that a wait result must carry the VA in its ``addr`` field. A fresh operand that went straight through a pipe has never been written into the entry, so the SQ takes the VA to replay from the result. ``WAIT_RETRY`` and ``WAIT_WALK`` both make the entry a replay candidate again at once.

Allocation, flush and retire
----------------------------

In one cycle the queue applies a flush first and then allocation. With ``top_sq_flush_valid_i`` set, the tail becomes ``top_sq_flush_index_i`` and every entry from there up to the old tail is dropped. The valid slots of ``top_sq_alloc_valid_i`` then take consecutive entries from that point in slot order, so slot 1 takes the flush index itself when slot 0 is idle. Allocation resets the address state and the data flag, and it overrides any park, result or data that names the same index in that cycle.

Each valid retire slot advances the retire pointer by one. The retire indices must name the next uncommitted entries in order and must be older than a flush in the same cycle. Both rules are checked by assertions only.

``sq_top_free_count_o`` is 24 minus the distance from head to tail, taken from the pointer registers. It does not include the allocation or the commit of the current cycle, so the dispatch logic must subtract its own allocations.

Store data
----------

``top_sq_data_valid_i`` writes ``top_sq_data_i.data`` into the entry named by its pointer and sets the data flag. Data can arrive at any time after the allocation cycle, before or after the address. ``sq_lq_data_valid_o`` shows the data flag of every valid entry.

Replay candidate and oldest unknown address
-------------------------------------------

``sq_agu_issue_ag_o`` presents the oldest parked entry with its pointer, info, VA and fault flag, and ``sq_agu_issue_valid_ag_o`` is set when one exists. It is combinational from registers: a priority pick over the parked mask, ordered from the head, selects the fields with a one-hot AND-OR.

``sq_lq_oldest_unknown_o`` names the oldest valid entry whose address is unknown in the current cycle. It is driven by a register, which is loaded with the same pick made over the next cycle's unknown mask, so the port shows the value in the same cycle as a pick from the entry state would. The next mask is formed from the flush and the results at WB only. Parks and replay grants keep an address unknown, and the only entry that can leave is a committed head, whose address is known, so the late AG decisions and the commit handshake are not on this path. For the same reason the pick is ordered from ``head_q`` rather than from the next head. When no entry that stays is unknown, the register takes the first allocated pointer, or clears its valid bit when nothing is allocated.

Both picks, and the forwarding pick, use a prefix OR tree over the two laps of the queue, so their depth grows with the logarithm of the queue size.

Forwarding
----------

You send a lookup in TAG on ``agu_sq_fwd_valid_tag_i[p]`` with the load's ``sq_boundary``, PA and byte mask. The queue answers on ``sq_agu_fwd_data_o[p]`` in the next cycle (DATA). A store is a candidate when it is valid, its address is known, it is older than the boundary, its doubleword (PA bits 39:3) matches and its bytes overlap the load's. The youngest candidate is chosen.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Youngest candidate
     - ``overlap``
     - ``hit``
     - ``wait_on``
   * - none
     - 0
     - 0
     - ``WAIT_NONE``
   * - covers every load byte, data present
     - 1
     - 1
     - ``WAIT_NONE``
   * - covers every load byte, no data
     - 1
     - 0
     - ``WAIT_STORE_DATA``, store pointer
   * - covers the load in part
     - 1
     - 0
     - ``WAIT_SQ_LEAVE``, store pointer

On a hit, ``lanes`` holds the store data shifted left by the store's PA offset, so each byte sits in its doubleword lane. ``lanes`` has no meaning without a hit.

The age test compares the constant index of each entry with the boundary, using the wrap bit derived from the head. An entry whose wrap bit differs from the boundary's counts as older when its index is equal or higher, so an entry a full lap behind the boundary is still older. That case occurs when the queue is full and the boundary equals the tail. The pick and the cover test are made in TAG from the state at the start of the cycle, and the pick is held in a register (overlap, cover, data flag, pointer). Data and offset are read from the picked entry in DATA. This is safe because the entry cannot be rewritten before the end of DATA, even if it moves to the store buffer at the end of TAG. Data that arrives in the TAG cycle is not seen by that lookup.

Committed stores keep forwarding until they leave for the store buffer.

Commit to the store buffer
--------------------------

When the head is committed and its data is present, ``sq_sb_commit_valid_o`` is set with ``dw_addr`` (PA bits 39:3), the byte mask and the lanes. On ``sb_sq_commit_ready_i`` the head entry is freed and the head advances. One store leaves per cycle. The payload is held stable while ready is low.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 38 8 54

   * - Port
     - Dir
     - Use
   * - ``top_sq_alloc_valid_i``, ``top_sq_alloc_info_i``
     - in
     - allocation per dispatch slot
   * - ``sq_top_tail_o``, ``sq_top_free_count_o``
     - out
     - tail register and free entries
   * - ``agu_sq_info_index_ag_i``, ``sq_agu_info_ag_o``
     - in, out
     - combinational read of entry info per pipe
   * - ``sq_agu_issue_valid_ag_o``, ``sq_agu_issue_ag_o``, ``agu_sq_issue_grant_ag_i``
     - out, in
     - oldest parked store and its grant
   * - ``agu_sq_park_valid_ag_i``, ``agu_sq_park_ag_i``
     - in
     - parked fresh operand per pipe
   * - ``top_sq_data_valid_i``, ``top_sq_data_i``
     - in
     - store data
   * - ``agu_sq_result_valid_wb_i``, ``agu_sq_result_wb_i``
     - in
     - address result per pipe at WB
   * - ``agu_sq_fwd_valid_tag_i``, ``agu_sq_fwd_tag_i``, ``sq_agu_fwd_data_o``
     - in, out
     - forwarding lookup in TAG, answer in DATA
   * - ``sq_lq_oldest_unknown_valid_o``, ``sq_lq_oldest_unknown_o``
     - out
     - oldest unknown address for load eligibility
   * - ``sq_lq_data_valid_o``, ``sq_lq_head_o``
     - out
     - wake-up levels for the load queue
   * - ``top_sq_retire_valid_i``, ``top_sq_retire_index_i``
     - in
     - retire per slot
   * - ``top_sq_flush_valid_i``, ``top_sq_flush_index_i``
     - in
     - flush to a pointer
   * - ``sq_sb_commit_valid_o``, ``sq_sb_commit_o``, ``sb_sq_commit_ready_i``
     - out, in
     - committed store to the store buffer

Size and timing
---------------

Synthesis at the slow corner counts 3,883 flops, against a guide of 3,800. The entries take 3,840 of them (160 each, including the 3-bit predictor color), the pointers 18, the two forwarding pick registers 18 and the oldest-unknown register 7.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path inside the unit, layout estimate
     - Slack at 2.5 ns
   * - park valid (late in AG) to the parked address register
     - 4 ps
   * - park valid (late in AG) to the staged lanes
     - 6 ps
   * - ``head_q`` through the forwarding pick to ``fwd_pick_q``
     - 598 ps

``sq_lq_oldest_unknown_o`` and the staged stores no longer carry the head pointer into other units, so the SQ is not on the latest path of the design.

Assertions
----------

``rtl/assert/rdl_sq_checker.sv`` is bound into every instance. It checks that the valid bits match the pointers, that the retire pointer lies between head and tail, that allocation never overflows, that a flush never drops a committed entry, that retire indices are in order and name known addresses, that parks, results and data name live entries in the right state, that picks are one-hot, and that the commit payload is stable while ready is low.

Unit testbench
--------------

Run ``make test-unit-sq`` from the repository root. The target is defined in ``dv/unit/sq/unit.mk``. Set ``BUILD`` to change the build folder (``build`` by default). Each case runs with seeds 1, 7 and 23 and with random initial register values, and it ends with one ``TEST sq.<case> PASS`` or ``FAIL`` line. The testbench keeps its own model of the queue, with entries named by unbounded sequence numbers, and compares every output with it in every cycle. It also acts as the pipes, which park, replay and return results three cycles after issue, and drops AG, TAG and DATA operations on a flush.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Traffic
   * - ``random_traffic``
     - mixed allocation, data, parks, replays, results, retire, flush, backpressure and a rare reset
   * - ``full_empty``
     - alternating phases that fill the queue with the store buffer stalled and then drain it empty
   * - ``flush_alloc_retire``
     - frequent flushes to random live pointers, many in the same cycle as allocation and retire
   * - ``reset_traffic``
     - resets of one to four cycles in the middle of traffic

A case fails when it did not reach what it is about, for example a queue that was never full or a run without a forwarding hit, a wait on data or a wait on a partial cover.

Not built yet
-------------

* ``WAIT_WALK`` is released at once, like ``WAIT_RETRY``. With translation the queue will need a walk-done input.
* Atomics, fences and the memory dependence predictor do not use the queue yet. The opcode and MDP index are kept in every entry for them.

Retire check and predictor ports
--------------------------------

Each entry also keeps its predictor color, written by the color result and cleared at allocation. ``sq_top_retire_color_o`` gives the colors of the two oldest uncommitted entries and ``sq_lq_retire_ptr_o`` the retire pointer. ``sq_rchk_stage_valid_o``, ``sq_rchk_stage_o`` and ``sq_rchk_stage_lanes_o`` give the two entries that are the oldest uncommitted ones in the next cycle, with this cycle's retire, address and data writes applied, for the retire check. A park is decided late in AG, so the doubleword, mask and lanes that a park would give are formed beside the ones read from the entry, and the park valid only selects between them at the end. The unit testbench checks the staged stores in every cycle against its model: the valid bits, pointers and predictor indexes always, the address and byte mask once the address is known, and the data lanes once both address and data are present.

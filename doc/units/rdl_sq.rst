Store queue (rdl_sq)
====================

The store queue holds 24 stores from dispatch until they move to the store buffer. It is a circular buffer of flip-flop entries named by ``sq_ptr_t`` pointers, whose index runs from 0 to 23 and whose wrap bit toggles each time the index passes 23. Three pointers define the queue:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Pointer
     - Register
     - Points to
   * - ``head``
     - ``u_ring.head_q``
     - the oldest entry that has not moved to the store buffer
   * - ``retire_ptr_q``
     - ``retire_ptr_q``
     - the oldest entry that is not yet committed
   * - stage pointer
     - ``stage_ptr_q``
     - the oldest entry not yet handed to the store check
   * - check pointer
     - ``check_ptr_q``
     - the oldest entry whose check is not complete, shown on ``sq_lq_check_ptr_o``
   * - ``tail``
     - ``u_ring.tail_q``
     - the next entry to allocate

Entries from the head up to the retire pointer are committed, and entries from the retire pointer up to the tail are speculative. A flush never reaches a committed entry.

Head and tail are kept by ``rdl_ring_ptr`` (``rtl/common``), the pointer helper that the store buffer also uses. It advances the head by one on a pop, moves the tail back to a rewind pointer and then forward by the push count, and gives the valid mask (``live_o``, entries from the head up to the tail) and the mask of entries that survive this cycle's rewind (``kept_o``, from the head up to the rewind pointer). The queue has no valid register per entry. An entry is valid exactly when it lies between head and tail.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - ``rdl_ring_ptr`` port
     - Dir
     - Use
   * - ``pop_i``
     - in
     - advance the head by one entry
   * - ``rewind_valid_i``, ``rewind_ptr_i``
     - in
     - move the tail back to a pointer before the push (SQ flush)
   * - ``push_count_i``
     - in
     - entries allocated in this cycle, taken after the rewind
   * - ``head_o``, ``tail_o``
     - out
     - pointer registers, wrap bit above the index
   * - ``push_base_o``, ``tail_next_o``
     - out
     - first allocated pointer and the tail of the next cycle
   * - ``used_o``
     - out
     - entries from head to tail
   * - ``live_o``, ``kept_o``
     - out
     - valid mask, and valid entries that a rewind in this cycle does not drop

Modules
-------

``rdl_sq`` holds the entries and instantiates the blocks below, which read them through packed views. The masks that the picks work on (the next cycle's unknown and parked entries) are formed with the entries, because they come from the address states.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``rdl_sq``
     - ring pointers, entry fields and address states, allocation, store data, parks and results, info reads, readout of the replay candidate
   * - ``rdl_sq_pick``
     - replay candidate register and its picks, oldest unknown address register
   * - ``rdl_sq_cross``
     - page-crossing side table
   * - ``rdl_sq_fwd``
     - forwarding search in TAG, held pick, answer in DATA
   * - ``rdl_sq_stage``
     - stage and check pointers, staged stores for ``rdl_rchk``, atomic check handshake, check colors and ``set_bits_q``
   * - ``rdl_sq_commit``
     - retire pointer, committed head, commit to the store buffer, predictor fields of the leaving store, operand read for the store buffer
   * - ``rdl_sq_pkg``
     - entry mask and kept info types, side table type, the oldest, youngest and one-hot helpers, and the lanes and second doubleword of a split store

Entry fields
------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Contents
   * - ``addr_state_q``
     - 3
     - address state with the fault flag of a parked VA, see below (reset)
   * - ``data_valid_q``
     - 1
     - store data is present (reset)
   * - ``info_q``
     - 31
     - ``sq_info_t`` from allocation without the fence sets: ROB tag, opcode and MDP index
   * - ``addr_q``
     - 48
     - the VA while the address is unknown, then the PA in bits 39:0
   * - ``data_q``
     - 64
     - store data as the register value, low bytes significant
   * - ``set_bits_q``
     - 1
     - the store's check set an exception bit, kept for the predictor

The fence sets (``fence_pred``, ``fence_succ``) of the opcode are not stored, because a FENCE never takes an SQ entry and no operation that does take one carries them. They read as zero on ``sq_agu_info_ag_o`` and in the info of ``sq_agu_issue_ag_o``, and every other field reads back as allocated.

The byte mask of a store is not stored. It is recomputed from the opcode size and PA bits 2:0, which saves 192 flops, and the checker asserts that every ``done`` result carries exactly that mask (both parts of a split store). The wrap bit of an entry is not stored either. It follows from the head, because every valid entry at or above the head index has the head's wrap bit and every one below it has the opposite bit.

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
   * - ``ADDR_PARKED_VA_FAULT``
     - as ``ADDR_PARKED``, for a VA parked with ``addr_fault`` set
   * - ``ADDR_FLIGHT_VA_FAULT``
     - as ``ADDR_FLIGHT``, after the grant of such an entry

The address of a store is unknown in the first three states and in the last two. LR, SC, AMO and SFENCE.VMA entries take their address in the LQ entry, so they stay in ``ADDR_PENDING``. LR and SFENCE.VMA never count as unknown addresses. An SC or AMO counts as unknown while it is in the queue and, once it has left for the store buffer, its pointer is shown as the oldest unknown address until its check, so that no load that performs past it is taken as ordered. A park (``agu_sq_park_valid_ag_i``) writes the VA and moves a pending entry to ``ADDR_PARKED``, or to ``ADDR_PARKED_VA_FAULT`` when its fault flag is set. The fault flag has no register of its own. It is read from the state, and the issue candidate carries it in ``addr_fault``. A grant of the issue candidate moves it to the matching flight state. A result at WB moves a pending or in-flight entry to ``ADDR_KNOWN`` when ``done`` is set, to ``ADDR_FAULT`` when ``exception`` is set, and back to ``ADDR_PARKED`` for any wait.

Note that a wait result must carry the VA in its ``addr`` field. A fresh operand that went straight through a pipe has never been written into the entry, so the SQ takes the VA to replay from the result. ``WAIT_RETRY`` and ``WAIT_WALK`` both make the entry a replay candidate again at once.

Allocation, flush and retire
----------------------------

In one cycle the queue applies a flush first and then allocation. With ``top_sq_flush_valid_i`` set, the tail becomes ``top_sq_flush_index_i`` and every entry from there up to the old tail is dropped. The flush is the ring helper's rewind, so the entries that stay are its ``kept_o`` mask. The valid slots of ``top_sq_alloc_valid_i`` then take consecutive entries from that point in slot order, so slot 1 takes the flush index itself when slot 0 is idle. Allocation resets the address state and the data flag, and it overrides any park, result or data that names the same index in that cycle.

Each valid retire slot advances the retire pointer by one. The retire indices must name the next uncommitted entries in order and must be older than a flush in the same cycle. Both rules are checked by assertions only.

``sq_top_free_count_o`` is 24 minus the distance from head to tail, taken from the pointer registers. It does not include the allocation or the commit of the current cycle, so the dispatch logic must subtract its own allocations.

Store data
----------

``top_sq_data_valid_i`` writes ``top_sq_data_i.data`` into the entry named by its pointer and sets the data flag. Data can arrive at any time after the allocation cycle, before or after the address. ``sq_lq_data_valid_o`` shows the data flag of every valid entry.

Replay candidate and oldest unknown address
-------------------------------------------

``sq_agu_issue_ag_o`` presents the oldest parked entry with its pointer, info, VA and fault flag, and ``sq_agu_issue_valid_ag_o`` is set when one exists. The pointer of the candidate is held in a register (``issue_ptr_q``), and the fields are read from the entry through a one-hot AND-OR. The register is loaded with the oldest entry that is parked in the next cycle. Two picks are made over the entries that stay parked, with and without the current candidate, and the grant chooses between them late in the cycle. A fresh operand parked in the cycle then replaces the pick when it is older. A pick from the head pointer and the entry states in the AG cycle itself reached the tag RAM address about 0.39 ns too late.

``sq_lq_oldest_unknown_o`` names the oldest valid store, SC or AMO whose address is unknown in the current cycle. It is driven by a register, which is loaded with the same pick made over the next cycle's unknown mask, so the port shows the value in the same cycle as a pick from the entry state would. The next mask is formed from the flush and the results at WB only. Parks and replay grants keep an address unknown, and the only entry that can leave is a committed head, whose address is known, so the late AG decisions and the commit handshake are not on this path. For the same reason the pick is ordered from the current head rather than from the next head. When no entry that stays is unknown, the register takes the pointer of the first allocated store, SC or AMO, or clears its valid bit when none is allocated. When the stage pointer will lie behind the head in the next cycle, the register takes the stage pointer instead.

Both picks, and the forwarding pick, use a prefix OR tree over the two laps of the queue, so their depth grows with the logarithm of the queue size.

Split stores
------------

A store whose bytes cross an 8-byte boundary keeps one entry. Its address field holds the PA of the first part, and whether it is split, and whether it crosses a page, follows from the size and PA bits 11:0, so the entry needs no field of its own. Both parts use the same 8 byte lanes, because the store data is rotated left by PA[2:0] rather than shifted. The first part takes the lanes from PA[2:0] up, and the second part the lanes below PA[2:0].

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Doubleword
   * - first
     - PA[39:3]
   * - second, same page
     - {PA[39:12], PA[11:3] + 1}
   * - second, next page
     - {side table PPN, 0}

Store way
---------

Each entry keeps a ``store_way_t`` of 4 bits in flip-flops (``way_q``, reset), because every entry compares it with the cache's way drop in every cycle. A store result with ``done`` writes the way that the pipe sends with it on ``agu_sq_way_wb_i[p]``. The pipe sets ``known`` when the store found its line in E or M in TAG, its parts lie in one line and no drop of that set and way came while it was in TAG, DATA or WB. An entry whose way is known and whose address, bits 11:6, and way match ``dc_way_drop_i`` in a cycle clears ``known`` at the end of that cycle. The commit transfer carries the head's way, so the store buffer sees the same drops in the same cycle. Allocation clears ``known``.

The side table has two entries of valid bit, owner index and the PPN of the second part (34 bits each). ``rdl_sq_cross`` writes an entry when a result with ``done`` arrives for a store that crosses a page, from the result's ``second_ppn``, pipe 0 first, into an entry that was free at the start of the cycle. An entry is freed when its owner leaves for the store buffer or is flushed. The AGU lets such a store finish only when the table has room for it, so a take always finds a free entry, which the checker asserts. ``sq_agu_cross_free_o`` gives the entries free after this cycle's takes, and ``sq_agu_retire_ptr_o`` the oldest unretired store. A store that finds no room comes back as ``WAIT_SIDE_TABLE`` and is parked. A parked store that crosses a page is not offered as the replay candidate while the table would refuse it in the next cycle, that is unless two entries are free, or one is free and the store is at the retire pointer. The entry that a leaving store frees counts as free one cycle later, so the commit handshake with the store buffer does not reach the candidate register. A store parked from AG in the current cycle is offered without this test, to keep the late park off the path, and if it is granted while the table is full, it waits again. The oldest unretired store therefore always gets an entry, because a younger store takes one only while two are free.

Forwarding
----------

You send a lookup in TAG on ``agu_sq_fwd_valid_tag_i[p]`` with the load's ``sq_boundary``, PA and byte mask. The queue answers on ``sq_agu_fwd_data_o[p]`` in the next cycle (DATA). A store is a candidate when it is valid, its address is known, it is older than the boundary, and the lanes of its part in the load's doubleword overlap the load's bytes. The youngest candidate is chosen, and covering is tested against the lanes of that part. The second doubleword of a store inside a page is matched by decrementing the lookup's PA[11:3] once per pipe, and that of a page-crossing store by comparing the lookup with the two side table entries.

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

On a hit, ``lanes`` holds the store data rotated left by the store's PA offset, so each byte sits in its doubleword lane. ``lanes`` has no meaning without a hit.

The age test compares the constant index of each entry with the boundary, using the wrap bit derived from the head. An entry whose wrap bit differs from the boundary's counts as older when its index is equal or higher, so an entry a full lap behind the boundary is still older. That case occurs when the queue is full and the boundary equals the tail. The pick and the cover test are made in TAG from the state at the start of the cycle, and the pick is held in a register (overlap, cover, data flag, pointer). Data and offset are read from the picked entry in DATA. This is safe because the entry cannot be rewritten before the end of DATA, even if it moves to the store buffer at the end of TAG. Data that arrives in the TAG cycle is not seen by that lookup.

Committed stores keep forwarding until they leave for the store buffer.

An SC or AMO is never a candidate, because its address is written into its LQ entry and never into its SQ entry, which stays in ``ADDR_PENDING``. The atomic therefore counts as an unknown address for a younger load, from its allocation until its check at the store buffer head. In conservative mode such a load is not eligible before that check, so it reads the L1 after the atomic has written it. In basic and aggressive mode the load can issue by color, as past any store whose address is unknown. If it overlaps the atomic and issues before the atomic has committed, it reads the old value and performs, and the atomic's check sets its bits and replays it at retire. Only the store buffer holds such a load back, with ``WAIT_RETRY`` from the atomic's commit until its write (see :doc:`rdl_sb`). Making the load wait earlier would need the atomic's PA in its SQ entry, which the pipes do not send, because the WB stage does not carry the atomic's SQ pointer.

Store check
-----------

Stores are checked against the performed loads in program order, ahead of their retire. The stage pointer names the oldest store not yet handed to ``rdl_rchk``. Each cycle the queue offers the entries at the stage pointer and the one after it on ``sq_rchk_stage_o`` and ``sq_rchk_stage_lanes_o``, and ``sq_rchk_stage_valid_o`` marks those that will be checked in the next cycle. ``rdl_rchk`` loads its staged store registers from them, and ``sq_rchk_check_valid_o`` repeats the valid bits one cycle later, in the cycle of the check. The stage pointer then advances by the number staged, and the check pointer takes the old stage pointer one cycle later, when the checks are complete. A flush that drops entries at or before either pointer pulls it back to the flush pointer. A dropped store that was already checked needs no undo, because every load it checked is younger and is flushed with it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Entry at the stage pointer
     - Staged
   * - store
     - once its address is known and its data is present (data written in the same cycle counts), and never after a fault
   * - LR, SFENCE.VMA
     - at once, with an empty byte mask
   * - SC, AMO
     - never from the entry, see below

Slot 1 is staged only together with slot 0, so at most two stores are checked per cycle. A split store is staged alone in slot 0, with its first part in slot 0 and its second part in slot 1, both with the store's pointer, and the stage pointer advances by one. A split store behind a staged store in slot 0 waits for the next cycle. The two parts name different doublewords, so the pair rule of ``rdl_rchk`` never applies to them, and the check color and ``set_bits_q`` of both slots go to the one entry. A store address written back in cycle *t* is in the entry from *t* + 1, so the store is staged in *t* + 1 at the earliest and checked in *t* + 2. A load that passed TAG in *t* - 1 or earlier has recorded its bytes in the LQ by then. The pipes retry a load that overlaps an older store written back in its TAG cycle (``WAIT_RETRY``), so that load is never performed with a stale value after the check.

SC and AMO leave for the store buffer at commit without a check, and the stage pointer stops at each of them. Once such an entry has left, the stage pointer lies behind the head, and ``sq_sb_atomic_check_ready_o`` is high. The store buffer presents the performed atomic on ``sb_sq_atomic_check_valid_i`` with ``sb_sq_atomic_check_i`` (``atomic_check_t``: SQ pointer, doubleword address, the bytes it wrote, lanes and MDP index). The handshake stages the atomic in slot 0 and advances the stage pointer, and the check follows in the next cycle like any staged store's. The atomic may write back from the cycle after the handshake. The SQ pointer of the payload must equal the stage pointer, which the checker asserts. A failed SC is presented with an empty byte mask.

Each check result is kept in ``set_bits_q`` of the checked entry from the ``rchk_sq_store_set_i`` bits of the check cycle. ``sq_top_check_color_o`` gives the dispatch colors of the entries checked in the current cycle, so that the LQ can record the setter's color.

Commit to the store buffer
--------------------------

When the head is committed, its data is present and its check is complete (the head is older than the check pointer), ``sq_sb_commit_valid_o`` is set with ``dw_addr`` (PA bits 39:3), the byte mask and the lanes. An SC or AMO head needs no check, and an LR head needs no data. The store buffer drops the transfer of every entry that is not a store. On ``sb_sq_commit_ready_i`` the head entry is freed and the head advances. One store leaves per cycle. A split store is sent as two transfers, the first part and then the second, each with its own doubleword and lanes, and the entry is freed after the second (``commit_second_q``). A store across a line therefore opens two store buffer entries in order, and a store inside a line coalesces its second part into the entry of its first part unless that entry has already started to drain. Both transfers carry the entry's way. The payload is held stable while ready is low. When a store leaves, ``sq_top_leave_valid_o`` and ``sq_top_leave_train_o`` give its MDP index, dispatch color and check result, and the store's predictor update is made then, because its check may come after its retire.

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
     - combinational read of entry info per pipe, fence sets zero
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
   * - ``sq_lq_check_ptr_o``
     - out
     - oldest store whose check is not complete
   * - ``sq_rchk_stage_valid_o``, ``sq_rchk_stage_o``, ``sq_rchk_stage_lanes_o``
     - out
     - stores staged for the check in the next cycle
   * - ``sq_rchk_check_valid_o``, ``rchk_sq_store_set_i``
     - out, in
     - staged stores checked in this cycle, and whether each set a bit
   * - ``sq_top_check_color_o``
     - out
     - dispatch colors of the stores checked in this cycle
   * - ``sb_sq_atomic_check_valid_i``, ``sb_sq_atomic_check_i``, ``sq_sb_atomic_check_ready_o``
     - in, out
     - performed SC or AMO presented for its check
   * - ``top_sq_retire_valid_i``, ``top_sq_retire_index_i``
     - in
     - retire per slot
   * - ``top_sq_flush_valid_i``, ``top_sq_flush_index_i``
     - in
     - flush to a pointer
   * - ``sq_sb_commit_valid_o``, ``sq_sb_commit_o``, ``sb_sq_commit_ready_i``
     - out, in
     - committed store to the store buffer
   * - ``sq_top_leave_valid_o``, ``sq_top_leave_train_o``
     - out
     - predictor fields of the store that leaves
   * - ``sq_agu_cross_free_o``, ``sq_agu_retire_ptr_o``
     - out
     - side table entries free after this cycle's takes, and the oldest unretired store

Size and timing
---------------

The table counts the main registers from the RTL, and :doc:`../flow` gives the unit's flops against its guide.

.. list-table::
   :header-rows: 1
   :widths: 50 15 15 20

   * - Registers
     - Count
     - Width
     - Flops
   * - entries (fields listed above, with the 3-bit predictor color, without the MDP index)
     - 24
     - 139
     - 3,336
   * - head, tail, retire, stage and check pointers
     - 5
     - 6
     - 30
   * - check valid bits
     - 1
     - 2
     - 2
   * - replay candidate register
     - 1
     - 7
     - 7
   * - forwarding pick registers
     - 2
     - 9
     - 18
   * - oldest-unknown register
     - 1
     - 7
     - 7
   * - side table (valid, owner, second-part PPN)
     - 2
     - 34
     - 68
   * - second commit transfer, split pair in the check
     - 2
     - 1
     - 2

An entry keeps no valid bit, no fault bit and no fence sets. A valid bit and a fault bit per entry and a full ``sq_info_t`` would add 240 flops.

The MDP index of each entry (12 bits) is kept in register files behind ``rdl_rf_pair`` instead of flip-flops, which replaces 288 flops with four macros and 52 bypass flops. It is written at allocation and read by index only. Each copy has an even and an odd bank of 12 words, because the two allocations of a cycle name one even and one odd entry and a 1R1W bank takes one write per cycle, and a read returns the named entry and the next one a cycle later. Each bank maps to a ``fakeregfile_32x46`` macro, and the four-entry build of the proofs keeps them in flip-flops.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Copy
     - Read address
     - Readers
   * - ``u_stage_mdp_index``
     - next stage pointer, every cycle
     - the two staged stores (``sq_rchk_stage_o``)
   * - ``u_head_mdp_index``
     - head, every cycle
     - the leave training of the head (``sq_top_leave_train_o``). The head of the next cycle is the head or the entry after it, so the commit handshake stays off the read address.

The pipe ports (``sq_agu_info_ag_o`` and the info of ``sq_agu_issue_ag_o``) carry a zero MDP index, because the pipes never read it. A macro returns an unknown word when the word it reads is written on the same edge, which happens when an LR or SFENCE.VMA is staged in the cycle after its allocation. Each bank of both copies therefore registers such a write (a valid bit and 12 data bits) and returns it instead, so the copies read exactly what flip-flops would hold.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path inside the unit, layout estimate
     - Slack at 2.5 ns
   * - park valid (late in AG) to the staged lanes
     - 6 ps
   * - park valid (late in AG) to the address state
     - 10 ps
   * - ``u_ring.head_q`` through the valid mask and the forwarding pick to ``fwd_pick_q``
     - 658 ps

``sq_lq_oldest_unknown_o``, the replay candidate and the staged stores do not carry the head pointer into other units. A park of the same cycle is merged into the candidate register ``issue_ptr_q``, where the worst path of the design with ideal clocks ends (see ``doc/flow.rst``). Taking a parked store into the registered pick one cycle after its park would remove that merge.

Assertions
----------

``rtl/assert/rdl_sq_checker.sv`` is bound into every instance. It checks that the valid mask of the ring helper matches a count of the distance from the head, that the retire pointer lies between head and tail, that allocation never overflows, that a flush never drops a committed entry, that retire indices are in order and name known addresses, that parks, results and data name live entries in the right state, that picks are one-hot, and that the commit payload is stable while ready is low. For the store check it asserts that only checked stores and atomics leave, that the check pointer trails the stage pointer by at most two entries, that the stage pointer stays between a store buffer's depth behind the head and the tail, that staging is in order, and that a performed atomic names the stage pointer. While an atomic waits behind the head, it is the oldest unknown address.

Unit testbench
--------------

Run ``make test-unit-sq`` from the repository root. The target is defined in ``dv/unit/sq/unit.mk``. Set ``BUILD`` to change the build folder (``build`` by default). Each case runs with seeds 1, 7 and 23 and with random initial register values, and it ends with one ``TEST sq.<case> PASS`` or ``FAIL`` line. The testbench keeps its own model of the queue, with entries named by unbounded sequence numbers, and compares every output with it in every cycle. Allocation, flush and commit move the order through ``ring_model`` in ``dv/unit/common/rdl_ring_model_pkg.sv``, which the store buffer testbench shares. Allocated info is random in every field, and the model clears the fence sets before it compares the info reads. It also acts as the pipes, which park, replay and return results three cycles after issue, and drops AG, TAG and DATA operations on a flush.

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
   * - ``atomics``
     - as ``random_traffic`` with LR, SC and AMO entries, and performed atomics presented on the check port
   * - ``split_stores``
     - as ``random_traffic`` with 60% of the stores split, many across a page into one shared next page, and more lookups
   * - ``way_drop``
     - as ``random_traffic`` with a way drop in 40% of the cycles, most of them aimed at a live entry or the head. The case fails unless ways were dropped in entries, at the commit port and in the cycle of a store's own result

Every case splits 10% of the stores. The model computes the lanes and second doubleword of a split store itself, keeps the second-part PPN that it gave each result, and acts as the AGU for the side table: it counts the page-crossing stores whose address is known and gives ``WAIT_SIDE_TABLE`` instead of ``done`` when the rule above refuses a store. The model also keeps the stage and check pointers. It expects a store to be staged exactly in the first cycle in which it is the oldest unchecked entry, holds its address from an earlier cycle and has its data, and it checks the staged fields, the check valid bits, the check pointer, the commit rule and the predictor fields of every store that leaves. Every result carries a random way, known in 70% of the cases, and every case drops ways in 5% of the cycles. The model keeps each entry's way and compares the way on the commit port. A case fails when it did not reach what it is about, for example a queue that was never full or a run without a forwarding hit, a wait on data or a wait on a partial cover.

Predictor ports
---------------

Each entry also keeps its predictor color, written by the color result and cleared at allocation.
